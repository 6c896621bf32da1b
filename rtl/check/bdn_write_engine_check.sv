// Assertions bound to bdn_write_engine

// The reset assertion samples rst_n at the clock, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_write_engine_check
  import bdn_pkg::*;
#(
    parameter int unsigned REUSE_PERIODS = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic          [  TIMEOUT_W-1:0] write_timeout,
    input logic                            job_abort,
    input logic                            job_abort_issue,
    input logic                            aw_load_retry,
    input logic                            wre_hdr_valid,
    input data_ack_t                       wre_hdr_ack,
    input logic                            hdr_wre_ready,
    input logic                            hdr_wre_valid,
    input logic                            wre_hdr_ready,
    input logic                            wre_hdr_done_valid,
    input logic          [  DRAM_ID_W-1:0] m_axi_awid,
    input logic          [DRAM_ADDR_W-1:0] m_axi_awaddr,
    input logic          [            7:0] m_axi_awlen,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic          [ AXI_DATA_W-1:0] m_axi_wdata,
    input logic          [ AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                            m_axi_wlast,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic          [  DRAM_ID_W-1:0] m_axi_bid,
    input logic                            m_axi_bresp_error,
    input logic                            m_axi_bvalid,
    input logic                            wre_job_fault_valid,
    input fault_record_t                   wre_job_fault,
    input logic                            job_wre_fault_ready,
    input logic                            wre_job_idle,
    input logic                            aw_record,
    input tile_pos_t                       aw_pos
);

  property valid_held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  // Handshakes
  assert_aw_held :
  assert property (valid_held(m_axi_awvalid, m_axi_awready));

  assert_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  assert_w_held :
  assert property (valid_held(m_axi_wvalid, m_axi_wready));

  assert_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  assert_ack_held :
  assert property (valid_held(wre_hdr_valid, hdr_wre_ready));

  assert_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wre_hdr_valid && !hdr_wre_ready |=> $stable(
      wre_hdr_ack
  ));

  assert_fault_held :
  assert property (valid_held(wre_job_fault_valid, job_wre_fault_ready));

  assert_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wre_job_fault_valid && !job_wre_fault_ready |=> $stable(
      wre_job_fault
  ));

  // Burst shapes
  assert_record_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && aw_record
                   |-> m_axi_awlen[0] && m_axi_awlen < 8'(MAX_WORDS) && m_axi_awaddr[7:0] == '0);

  assert_line_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !aw_record
                   |-> m_axi_awlen == '0 && m_axi_awaddr[3:0] == '0);

  assert_record_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && m_axi_wstrb != '1 |-> m_axi_wlast);

  // W beats of each burst match its AW length, in AW order
  logic [7:0] aw_lengths[$];
  logic [7:0] w_lengths[$];
  logic [7:0] w_beats_q;
  logic burst_mismatch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats_q <= '0;
      burst_mismatch_q <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lengths.push_back(m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) begin
        w_beats_q <= m_axi_wlast ? '0 : w_beats_q + 1'b1;
        if (m_axi_wlast) w_lengths.push_back(w_beats_q);
      end
      burst_mismatch_q <= 1'b0;
      if (aw_lengths.size() != 0 && w_lengths.size() != 0) begin
        burst_mismatch_q <= (aw_lengths[0] != w_lengths[0]);
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

  assert_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n) !burst_mismatch_q);

  // Writes owed a response per ID in AW order. DRAM answers the writes of
  // one ID in that order, and a write not answered within REUSE_PERIODS of
  // the write timeouts at its AW handshake never is, so a response answers
  // the oldest write of its ID that is still inside that window, whatever the
  // design makes of it.
  typedef struct {
    logic      record;
    tile_pos_t pos;
    longint    number;
    longint    deadline;
  } owed_write_t;

  localparam int unsigned TILES = 1 << $bits(tile_pos_t);

  owed_write_t owed_writes[1<<DRAM_ID_W][$];
  longint aw_number_q;
  owed_write_t answered;
  logic answered_valid;
  int answered_index;
  longint cycle_q;
  logic response_okay;
  logic ack_valid_header;
  // OKAYs of a tile's data writes not yet used by a valid header
  int okay_count_q[TILES];
  // The last data write of each tile, and whether its OKAY came and is unused
  longint last_write_q[TILES];
  logic last_okay_q[TILES];

  always_comb begin
    answered_index = 0;
    while (answered_index < owed_writes[m_axi_bid].size() &&
           owed_writes[m_axi_bid][answered_index].deadline < cycle_q) begin
      answered_index++;
    end
    answered_valid = m_axi_bvalid && (answered_index < owed_writes[m_axi_bid].size());
    answered = '{record: 1'b0, pos: '0, number: 0, deadline: 0};
    if (answered_valid) answered = owed_writes[m_axi_bid][answered_index];
  end

  assign response_okay = answered_valid && answered.record && !m_axi_bresp_error;
  assign ack_valid_header = wre_hdr_valid && hdr_wre_ready &&
      wre_hdr_ack.header.mode != MODE_INVALID;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < (1 << DRAM_ID_W); id++) owed_writes[id].delete();
      for (int tile = 0; tile < TILES; tile++) begin
        okay_count_q[tile] <= 0;
        last_write_q[tile] <= -1;
        last_okay_q[tile]  <= 1'b0;
      end
      aw_number_q <= 0;
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (answered_valid) owed_writes[m_axi_bid].delete(answered_index);
      for (int id = 0; id < (1 << DRAM_ID_W); id++) begin
        while (owed_writes[id].size() != 0 && owed_writes[id][0].deadline < cycle_q) begin
          void'(owed_writes[id].pop_front());
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        owed_writes[m_axi_awid].push_back(
            '{record: aw_record, pos: aw_pos, number: aw_number_q,
            deadline: cycle_q + longint'(REUSE_PERIODS) * longint'(write_timeout)});
        aw_number_q <= aw_number_q + 1;
        if (aw_record) begin
          last_write_q[aw_pos] <= aw_number_q;
          last_okay_q[aw_pos]  <= 1'b0;
        end
      end
      if (response_okay && ack_valid_header && answered.pos == wre_hdr_ack.pos) begin
        okay_count_q[answered.pos] <= okay_count_q[answered.pos];
      end else begin
        if (ack_valid_header) okay_count_q[wre_hdr_ack.pos] <= okay_count_q[wre_hdr_ack.pos] - 1;
        if (response_okay) okay_count_q[answered.pos] <= okay_count_q[answered.pos] + 1;
      end
      if (ack_valid_header) last_okay_q[wre_hdr_ack.pos] <= 1'b0;
      if (response_okay && answered.number == last_write_q[answered.pos]) begin
        last_okay_q[answered.pos] <= 1'b1;
      end
    end
  end

  // A valid header goes to the header manager only after an OKAY of its
  // tile's data write, once per OKAY. Counted, because the next record of a
  // tile can be answered while this one's header waits.
  assert_header_after_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wre_hdr_valid && wre_hdr_ack.header.mode != MODE_INVALID
                   |-> okay_count_q[wre_hdr_ack.pos] > 0);

  // Never while the tile's last data write is owed or has failed, and a late
  // OKAY of an earlier attempt does not stand in for it
  assert_header_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ack_valid_header |-> last_okay_q[wre_hdr_ack.pos]);

  assert_ack_header_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wre_hdr_valid |-> ^wre_hdr_ack.header == 1'b0);

  // Line outcomes never outnumber lines
  int lines_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lines_open_q <= 0;
    else
      lines_open_q <= lines_open_q + int'(hdr_wre_valid && wre_hdr_ready) - int'(wre_hdr_done_valid);
  end

  assert_done_has_line :
  assert property (@(posedge clk) disable iff (!rst_n) wre_hdr_done_valid |-> lines_open_q > 0);

  // Quiet when idle and in reset
  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wre_job_idle |-> !m_axi_awvalid && !m_axi_wvalid && !wre_hdr_valid
                                    && !wre_job_fault_valid && lines_open_q == 0);

  // Simulation can start with reset low and no falling edge, so the flops
  // only take their reset at the first clock. Quiet is checked from the
  // second clock of a reset, and this checker-only flag starts at zero.
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  assert_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !m_axi_awvalid && !m_axi_wvalid && !wre_hdr_valid
                                              && !wre_job_fault_valid && !wre_hdr_done_valid);

  // No retry enters the AW stage from the CTRL.abort write on
  assert_abort_no_retry :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort || job_abort_issue |-> !aw_load_retry);

  assert_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wre_job_fault_valid |-> wre_job_fault.cause inside
                       {CAUSE_WRITE_ERROR, CAUSE_WRITE_TIMEOUT, CAUSE_HEADER_WRITE});

endmodule

bind bdn_write_engine bdn_write_engine_check #(
    .REUSE_PERIODS(REUSE_PERIODS)
) u_write_engine_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .write_timeout      (job_desc.write_timeout),
    .job_abort          (job_abort),
    .job_abort_issue    (job_abort_issue),
    .aw_load_retry      (aw_load && track_retry[pick_index_q]),
    .wre_hdr_valid      (wre_hdr_valid),
    .wre_hdr_ack        (wre_hdr_ack),
    .hdr_wre_ready      (hdr_wre_ready),
    .hdr_wre_valid      (hdr_wre_valid),
    .wre_hdr_ready      (wre_hdr_ready),
    .wre_hdr_done_valid (wre_hdr_done_valid),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bid          (m_axi_bid),
    .m_axi_bresp_error  (m_axi_bresp[1]),
    .m_axi_bvalid       (m_axi_bvalid),
    .wre_job_fault_valid(wre_job_fault_valid),
    .wre_job_fault      (wre_job_fault),
    .job_wre_fault_ready(job_wre_fault_ready),
    .wre_job_idle       (wre_job_idle),
    .aw_record          (aw_index_q < WRITE_W'(ENTRIES)),
    .aw_pos             (entry_pos_q[aw_index_q[ENTRY_W-1:0]])
);
