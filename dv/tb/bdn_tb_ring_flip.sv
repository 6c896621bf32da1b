// Double-bit errors in the ring's RAM model, placed in the first word of a
// tile's record once its fill has landed. The codec's read of the tile is
// held on read_gate until then.

module bdn_tb_ring_flip (
    input logic        clk,
    input logic        ar_handshake,
    input logic [39:0] araddr
);
  import bdn_tb_pkg::*;

  localparam int Banks = 8;
  localparam int Words = 2048;
  localparam longint ArmLimit = 200_000;
  localparam longint LandLimit = 20_000;

  longint         cycle = 0;
  logic   [136:0] code_q;
  int             bits_q        [    2];
  logic           scan_q = 1'b0;
  int             active = -1;
  int             hits_q        [Banks];

  // Each bank scans for the encoded word and flips every copy
  for (genvar bank = 0; bank < Banks; bank++) begin : g_scan
    always @(posedge clk) begin
      int count;
      count = 0;
      if (scan_q) begin
        for (int address = 0; address < Words; address++) begin
          if (bdn_tb_top.u_dut.u_ring.g_bank[bank].u_bank.u_ram.memory_q[address] == code_q) begin
            bdn_tb_top.u_dut.u_ring.g_bank[bank].u_bank.u_ram.test_flip(11'(address),
                                                                        8'(bits_q[0]));
            bdn_tb_top.u_dut.u_ring.g_bank[bank].u_bank.u_ram.test_flip(11'(address),
                                                                        8'(bits_q[1]));
            count++;
          end
        end
      end
      hits_q[bank] <= count;
    end
  end

  always @(posedge clk) begin
    int total;
    cycle++;

    // Arm on the slot's first record read
    if (ar_handshake)
      foreach (flip_requests[i])
      if (flip_requests[i].slot == longint'(araddr) && flip_requests[i].armed == 0) begin
        flip_requests[i].armed = cycle;
        flip_requests[i].next_scan = cycle + 8;
      end

    // Result of the scan started two cycles ago
    if (active >= 0 && !scan_q) begin
      total = 0;
      foreach (hits_q[bank]) total += hits_q[bank];
      if (total > 0) begin
        read_gate.delete(flip_requests[active].tile);
        flip_requests.delete(active);
        flips_done++;
      end
      active = -1;
    end
    scan_q <= 1'b0;

    // Start one scan, or give up on a record that never lands
    if (active < 0) begin
      foreach (flip_requests[i]) begin
        if (flip_requests[i].posted == 0) flip_requests[i].posted = cycle;
        if ((flip_requests[i].armed == 0 && cycle - flip_requests[i].posted > ArmLimit) ||
            (flip_requests[i].armed > 0 && cycle - flip_requests[i].armed > LandLimit)) begin
          $display("[tb] ERROR ring flip: record of the slot at %010h %s at cycle %0d",
                   flip_requests[i].slot,
                   flip_requests[i].armed == 0 ? "never read" : "never found in the ring", cycle);
          flip_errors++;
          read_gate.delete(flip_requests[i].tile);
          flip_requests.delete(i);
          break;
        end
        if (flip_requests[i].armed > 0 && cycle >= flip_requests[i].next_scan) begin
          flip_requests[i].next_scan = cycle + 8;
          code_q <= bdn_pkg::secded_encode(flip_requests[i].word);
          bits_q <= flip_requests[i].bits;
          scan_q <= 1'b1;
          active = i;
          break;
        end
      end
    end
  end

endmodule
