// One flipped bit in every word of every ring bank, once per request

module bdn_tb_ring_sweep (
    input logic clk
);
  import bdn_tb_pkg::*;

  localparam int Banks = 8;
  localparam int Words = 2048;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_sweep
    always @(posedge clk) begin
      if (ring_sweeps_done[bank] < ring_sweeps_asked) begin
        for (int address = 0; address < Words; address++)
        bdn_tb_top.u_dut.u_ring.g_bank[bank].u_bank.u_ram.test_flip(11'(address),
                                                                    8'(ring_sweep_bit));
        ring_sweeps_done[bank] = ring_sweeps_asked;
      end
    end
  end

endmodule
