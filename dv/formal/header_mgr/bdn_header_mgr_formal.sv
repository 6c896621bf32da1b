// Formal harness of the header manager's write side

module bdn_header_mgr_formal
  import bdn_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            job_start,
    input logic            job_drain,
    input logic            job_abort,
    input logic            wre_hdr_valid,
    input data_ack_t       wre_hdr_ack,
    input logic            wre_hdr_ready,
    input logic            wre_hdr_done_valid,
    input logic            wre_hdr_done_ok,
    input logic      [1:0] ack_tile
);

  // Three tiles of plane 0, row 0: columns 0 and 1 share a header line and
  // column 8 sits in the next one
  localparam int unsigned TILES = 3;
  localparam int unsigned COUNT_W = 4;

  function automatic logic [COL_W-1:0] tile_col(input logic [1:0] tile);
    return (tile == 2'd0) ? COL_W'(0) : (tile == 2'd1) ? COL_W'(1) : COL_W'(8);
  endfunction

  job_desc_t job_desc;
  logic hdr_wre_ready;
  logic hdr_wre_valid;
  header_line_t hdr_wre_line;
  /* verilator lint_off UNUSEDSIGNAL */
  logic hdr_fch_lookup_valid;
  header_lookup_t hdr_fch_lookup;
  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic hdr_job_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_desc = '0;

  bdn_header_mgr u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .job_drain           (job_drain),
      .job_abort           (job_abort),
      .wre_hdr_valid       (wre_hdr_valid),
      .wre_hdr_ack         (wre_hdr_ack),
      .hdr_wre_ready       (hdr_wre_ready),
      .hdr_wre_valid       (hdr_wre_valid),
      .hdr_wre_line        (hdr_wre_line),
      .wre_hdr_ready       (wre_hdr_ready),
      .wre_hdr_done_valid  (wre_hdr_done_valid),
      .wre_hdr_done_ok     (wre_hdr_done_ok),
      .fch_hdr_beat_valid  (1'b0),
      .fch_hdr_beat        ('0),
      .fch_hdr_lookup_valid(1'b0),
      .fch_hdr_lookup_pos  ('0),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .hdr_job_fault_valid (hdr_job_fault_valid),
      .hdr_job_fault       (hdr_job_fault),
      .job_hdr_fault_ready (1'b1),
      .hdr_job_idle        (hdr_job_idle)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // Acknowledgments in, lines out and lines answered
  logic ack_fire;
  logic line_fire;
  logic [COUNT_W-1:0] lines_open_q;
  // Acknowledgments not yet matched by a write, sticky once it saturates
  logic [TILES-1:0][COUNT_W-1:0] owed_q;
  logic [TILES-1:0] in_line;
  tile_header_t [7:0] line_header;

  assign line_header = hdr_wre_line.data;

  assign ack_fire = wre_hdr_valid && hdr_wre_ready;
  assign line_fire = hdr_wre_valid && wre_hdr_ready;

  always_comb begin
    for (int t = 0; t < TILES; t++) begin
      logic [2:0] slot;
      slot = tile_col(2'(t)) [2:0];
      in_line[t] = hdr_wre_line.addr == {'0, tile_col(2'(t)) [5:3], 4'h0} &&
          hdr_wre_line.strb[2*slot] && hdr_wre_line.strb[2*slot+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_open_q <= '0;
      owed_q       <= '0;
    end else begin
      lines_open_q <= lines_open_q + COUNT_W'(line_fire) - COUNT_W'(wre_hdr_done_valid);
      for (int t = 0; t < TILES; t++) begin
        if (owed_q[t] != '1) begin
          owed_q[t] <= owed_q[t] + COUNT_W'(ack_fire && ack_tile == 2'(t))
              - COUNT_W'(line_fire && in_line[t] && owed_q[t] != '0);
        end
      end
    end
  end

  // Environment. The header's tag names its tile so that a header placed in
  // the wrong slot or line shows up.
  always_comb begin
    assume (rst_n == !init_q);
    assume (!job_start);
    assume (ack_tile < 2'(TILES));
    if (wre_hdr_valid) begin
      assume (wre_hdr_ack.pos.plane == PLANE_LUMA);
      assume (wre_hdr_ack.pos.row == '0);
      assume (wre_hdr_ack.pos.col == tile_col(ack_tile));
      assume (wre_hdr_ack.header.tag[1:0] == ack_tile);
    end
    if (wre_hdr_done_valid) assume (lines_open_q != '0);
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      if (line_fire) begin
        for (int t = 0; t < TILES; t++) begin
          logic [2:0] slot;
          slot = tile_col(2'(t)) [2:0];
          if (in_line[t]) begin
            // A header leaves only after an acknowledgment of its own tile,
            // and no more often than its tile was acknowledged
            assert (owed_q[t] != '0);
            assert (line_header[slot].tag[1:0] == 2'(t));
          end
        end
        // Only the two lines of our tiles, and strobes only on their headers
        assert (hdr_wre_line.strb != '0);
        if (hdr_wre_line.addr == DRAM_ADDR_W'(0))
          assert (hdr_wre_line.strb[15:4] == '0);
          else assert (hdr_wre_line.addr == DRAM_ADDR_W'(16) && hdr_wre_line.strb[15:2] == '0);
      end
    end
  end

  // Reachability of a combined line and of a second line
  always_comb begin
    if (rst_n) begin
      cover (line_fire && in_line[0] && in_line[1]);
      cover (line_fire && in_line[2]);
    end
  end

endmodule
