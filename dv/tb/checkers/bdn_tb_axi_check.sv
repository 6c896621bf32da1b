// Handshake rules of one AXI4 port, seen from outside the block

module bdn_tb_axi_check #(
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned ID_W   = 6,
    parameter bit          DROPS  = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [  ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       7:0] awlen,
    input logic [       2:0] awsize,
    input logic [       1:0] awburst,
    input logic              awvalid,
    input logic              awready,
    input logic [     127:0] wdata,
    input logic [      15:0] wstrb,
    input logic              wlast,
    input logic              wvalid,
    input logic              wready,
    input logic [  ID_W-1:0] bid,
    input logic [       1:0] bresp,
    input logic              bvalid,
    input logic              bready,
    input logic [  ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              arvalid,
    input logic              arready,
    input logic [  ID_W-1:0] rid,
    input logic [     127:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast,
    input logic              rvalid,
    input logic              rready
);

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset checks start from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  // Burst lengths in handshake order, W beats counted against them. W may
  // run ahead of its address, so finished W bursts wait for their AW too.
  int aw_lens[$];
  int w_lens[$];
  int w_count;
  int ar_lens[int][$];
  int r_count[int];
  // Reads that the DRAM model dropped never get data, so they are skipped
  // by their handshake number
  int ar_numbers[int][$];
  int ar_total;
  logic wlast_error;
  logic rlast_error;
  logic r_unexpected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_count <= 0;
      ar_lens.delete();
      r_count.delete();
      ar_numbers.delete();
      ar_total = 0;
      wlast_error  <= 1'b0;
      rlast_error  <= 1'b0;
      r_unexpected <= 1'b0;
    end else begin
      int w_next;
      wlast_error  <= 1'b0;
      rlast_error  <= 1'b0;
      r_unexpected <= 1'b0;

      if (awvalid && awready) aw_lens.push_back(int'(awlen));
      w_next = w_count;
      if (wvalid && wready) begin
        w_next = w_count + 1;
        if (wlast) begin
          w_lens.push_back(w_next - 1);
          w_next = 0;
        end
      end
      w_count <= w_next;
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens.pop_front() != w_lens.pop_front()) wlast_error <= 1'b1;
      end
      if (aw_lens.size() > 0 && w_next > aw_lens[0] + 1) wlast_error <= 1'b1;

      if (arvalid && arready) begin
        ar_lens[int'(arid)].push_back(int'(arlen));
        ar_numbers[int'(arid)].push_back(++ar_total);
      end
      if (rvalid && rready) begin
        int id;
        id = int'(rid);
        if (DROPS)
          while (ar_numbers.exists(
              id
          ) && ar_numbers[id].size() > 0 && bdn_tb_pkg::dropped_reads.exists(
              ar_numbers[id][0]
          )) begin
            void'(ar_numbers[id].pop_front());
            void'(ar_lens[id].pop_front());
          end
        if (!ar_lens.exists(id) || ar_lens[id].size() == 0) begin
          if (ADDR_W != 40 || !bdn_tb_pkg::injected_r_beat) r_unexpected <= 1'b1;
        end else begin
          if (!r_count.exists(id)) r_count[id] = 0;
          if (rlast != (r_count[id] == ar_lens[id][0])) rlast_error <= 1'b1;
          if (rlast || r_count[id] == ar_lens[id][0]) begin
            void'(ar_lens[id].pop_front());
            void'(ar_numbers[id].pop_front());
            r_count[id] = 0;
          end else begin
            r_count[id] = r_count[id] + 1;
          end
        end
      end
    end
  end

  // Valid held until ready, payload stable while stalled
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  // Burst ends
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_error);
  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n) !rlast_error);
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) !r_unexpected);

  // Known valids after reset, all low in reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, bvalid, arvalid, rvalid}
  ));
  a_reset_awvalid :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !awvalid);
  a_reset_wvalid :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !wvalid);
  a_reset_bvalid :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !bvalid);
  a_reset_arvalid :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !arvalid);
  a_reset_rvalid :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !rvalid);

endmodule
