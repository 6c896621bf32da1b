// Ring double-bit errors of the fault campaign, shared with bdn_tb_ring_flip

typedef struct {
  longint     slot;
  bit [127:0] word;
  int         bits[2];
  int         tile;
  longint     posted;
  longint     armed;
  longint     next_scan;
} bdn_tb_flip_t;

bdn_tb_flip_t flip_requests[$];
bit read_gate[int];
int flip_errors = 0;
int flips_done = 0;

// Handshake numbers of the DRAM reads that the DRAM model dropped
bit dropped_reads[int];
