// Assertions bound to bdn_header_mgr

// The reset assertion samples rst_n at the clock, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_header_mgr_check
  import bdn_pkg::*;
#(
    localparam int unsigned KEY_W   = 1 + ROW_W + 3,
    localparam int unsigned HEADERS = 8
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  job_start,
    input logic                                                  wre_hdr_valid,
    input tile_pos_t                                             wre_hdr_ack_pos,
    input logic                                                  hdr_wre_ready,
    input logic                                                  hdr_wre_valid,
    input header_line_t                                          hdr_wre_line,
    input logic                                                  wre_hdr_ready,
    input logic                                                  wre_hdr_done_valid,
    input logic                                                  fch_hdr_lookup_valid,
    input logic                                                  hdr_fch_lookup_valid,
    input logic                                                  hdr_job_fault_valid,
    input fault_record_t                                         hdr_job_fault,
    input logic                                                  job_hdr_fault_ready,
    input logic                                                  hdr_job_idle,
    input logic                                                  ack_take,
    input data_ack_t                                             ack,
    input logic                                                  flush_fire,
    input logic          [  KEY_W-1:0]                           open_key_q,
    input logic          [HEADERS-1:0]                           open_mask_q,
    input logic          [HEADERS-1:0][$bits(tile_header_t)-1:0] open_headers_q
);

  localparam int unsigned TILES = 1 << $bits(tile_pos_t);

  property valid_held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  // Handshakes
  assert_line_held :
  assert property (valid_held(hdr_wre_valid, wre_hdr_ready));

  assert_line_stable :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_wre_valid && !wre_hdr_ready |=> $stable(
      hdr_wre_line
  ));

  assert_fault_held :
  assert property (valid_held(hdr_job_fault_valid, job_hdr_fault_ready));

  assert_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hdr_job_fault_valid && !job_hdr_fault_ready |=> $stable(
      hdr_job_fault
  ));

  assert_line_strobe_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hdr_wre_valid |-> hdr_wre_line.strb[15:8] == {
                       {2{hdr_wre_line.strb[14]}}, {2{hdr_wre_line.strb[12]}},
                       {2{hdr_wre_line.strb[10]}}, {2{hdr_wre_line.strb[8]}}}
                     && hdr_wre_line.strb[7:0] == {
                       {2{hdr_wre_line.strb[6]}}, {2{hdr_wre_line.strb[4]}},
                       {2{hdr_wre_line.strb[2]}}, {2{hdr_wre_line.strb[0]}}}
                     && hdr_wre_line.strb != '0);

  // Lookup latency
  assert_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fch_hdr_lookup_valid |-> ##2 hdr_fch_lookup_valid);

  assert_lookup_requested :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_fch_lookup_valid |-> $past(
      fch_hdr_lookup_valid, 2
  ));

  // Header after data, and a line holds the last header taken for each tile
  logic acked_q[TILES];
  logic [$bits(tile_header_t)-1:0] acked_header_q[TILES];
  logic [HEADERS-1:0] flush_unacked;
  logic [HEADERS-1:0] flush_stale;

  always_comb begin
    for (int header = 0; header < HEADERS; header++) begin
      flush_unacked[header] = open_mask_q[header] && !acked_q[{open_key_q, 3'(header)}];
      flush_stale[header] = open_mask_q[header] &&
          (open_headers_q[header] != acked_header_q[{open_key_q, 3'(header)}]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tile = 0; tile < TILES; tile++) acked_q[tile] <= 1'b0;
    end else if (job_start) begin
      for (int tile = 0; tile < TILES; tile++) acked_q[tile] <= 1'b0;
    end else if (wre_hdr_valid && hdr_wre_ready) begin
      acked_q[wre_hdr_ack_pos] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ack_take) acked_header_q[ack.pos] <= ack.header;
  end

  assert_header_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) flush_fire |-> flush_unacked == '0);

  assert_header_latest :
  assert property (@(posedge clk) disable iff (!rst_n) flush_fire |-> flush_stale == '0);

  // One outstanding write per line
  logic [2:0] outstanding_q[1<<KEY_W];
  logic [KEY_W-1:0] sent_keys[$];
  logic [KEY_W-1:0] done_key;

  always_comb begin
    done_key = '0;
    if (sent_keys.size() != 0) done_key = sent_keys[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int key = 0; key < (1 << KEY_W); key++) outstanding_q[key] <= '0;
      sent_keys.delete();
    end else begin
      if (wre_hdr_done_valid && sent_keys.size() != 0) begin
        outstanding_q[done_key] <= outstanding_q[done_key] - 1'b1;
        void'(sent_keys.pop_front());
      end
      if (flush_fire) begin
        outstanding_q[open_key_q] <= outstanding_q[open_key_q] + 1'b1;
        sent_keys.push_back(open_key_q);
      end
    end
  end

  assert_one_line_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   flush_fire |-> outstanding_q[open_key_q] == '0
                                  || (wre_hdr_done_valid && done_key == open_key_q
                                      && outstanding_q[open_key_q] == 3'd1));

  assert_done_has_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wre_hdr_done_valid |-> sent_keys.size() != 0);

  // Quiet when idle and in reset
  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hdr_job_idle |-> !hdr_wre_valid && !hdr_job_fault_valid
                                    && !hdr_fch_lookup_valid && sent_keys.size() == 0);

  // Simulation can start with reset low and no falling edge, so the flops
  // only take their reset at the first clock. Quiet is checked from the
  // second clock of a reset, and this checker-only flag starts at zero.
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  assert_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !hdr_wre_valid && !hdr_job_fault_valid
                                              && !hdr_fch_lookup_valid && !hdr_wre_ready);

  // A tile's header fault leaves once per job, and a job starts with
  // nothing left to log
  logic fault_sent_q[TILES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tile = 0; tile < TILES; tile++) fault_sent_q[tile] <= 1'b0;
    end else if (job_start) begin
      for (int tile = 0; tile < TILES; tile++) fault_sent_q[tile] <= 1'b0;
    end else if (hdr_job_fault_valid && job_hdr_fault_ready) begin
      fault_sent_q[hdr_job_fault.pos] <= 1'b1;
    end
  end

  assert_fault_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hdr_job_fault_valid && job_hdr_fault_ready |-> !fault_sent_q[hdr_job_fault.pos]);

  assert_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> hdr_job_idle);

  assert_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hdr_job_fault_valid |-> hdr_job_fault.cause inside
                       {CAUSE_HEADER, CAUSE_HEADER_TAG, CAUSE_HEADER_READ, CAUSE_READ_TIMEOUT,
                        CAUSE_READ_ERROR});

endmodule

bind bdn_header_mgr bdn_header_mgr_check u_header_mgr_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .job_start           (job_start),
    .wre_hdr_valid       (wre_hdr_valid),
    .wre_hdr_ack_pos     (wre_hdr_ack.pos),
    .hdr_wre_ready       (hdr_wre_ready),
    .hdr_wre_valid       (hdr_wre_valid),
    .hdr_wre_line        (hdr_wre_line),
    .wre_hdr_ready       (wre_hdr_ready),
    .wre_hdr_done_valid  (wre_hdr_done_valid),
    .fch_hdr_lookup_valid(fch_hdr_lookup_valid),
    .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
    .hdr_job_fault_valid (hdr_job_fault_valid),
    .hdr_job_fault       (hdr_job_fault),
    .job_hdr_fault_ready (job_hdr_fault_ready),
    .hdr_job_idle        (hdr_job_idle),
    .ack_take            (ack_take),
    .ack                 (ack),
    .flush_fire          (flush_fire),
    .open_key_q          (open_key_q),
    .open_mask_q         (open_mask_q),
    .open_headers_q      (open_headers_q)
);
