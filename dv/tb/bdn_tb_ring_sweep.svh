// Single-bit errors in every word of the ring, shared with bdn_tb_ring_sweep

int ring_sweep_bit = 3;
int ring_sweeps_asked = 0;
int ring_sweeps_done[8];
