// Formal harness of the write path: write engine and header manager together

module bdn_write_engine_formal
  import bdn_pkg::*;
(
    input logic                         clk,
    input logic                         job_abort,
    input logic                         job_drain,
    input logic                         cmp_wre_valid,
    input record_word_t                 cmp_wre_word,
    input logic         [          1:0] record_tile,
    input logic                         m_axi_awready,
    input logic                         m_axi_wready,
    input logic         [DRAM_ID_W-1:0] m_axi_bid,
    input logic         [          1:0] m_axi_bresp,
    input logic                         m_axi_bvalid,
    input logic                         job_wre_fault_ready,
    input logic                         job_hdr_fault_ready
);

  // Records go to three tiles of luma row 0. Columns 0 and 1 share a header
  // line, column 8 sits in the next one, and column 0 is the tile we watch.
  localparam int unsigned TILES = 3;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned CREDIT_W = 3;
  localparam logic [DRAM_ADDR_W-1:0] WatchSlot = DRAM_ADDR_W'('h2000);
  localparam logic [DRAM_ADDR_W-1:0] WatchLine = DRAM_ADDR_W'('h1000);

  function automatic logic [COL_W-1:0] tile_col(input logic [1:0] tile);
    return (tile == 2'd0) ? COL_W'(0) : (tile == 2'd1) ? COL_W'(1) : COL_W'(8);
  endfunction

  logic rst_n;
  job_desc_t job_desc;

  // Write engine and header manager
  logic wre_hdr_valid;
  data_ack_t wre_hdr_ack;
  logic hdr_wre_ready;
  logic hdr_wre_valid;
  header_line_t hdr_wre_line;
  logic wre_hdr_ready;
  logic wre_hdr_done_valid;
  logic wre_hdr_done_ok;
  logic [DRAM_ID_W-1:0] m_axi_awid;
  logic [DRAM_ADDR_W-1:0] m_axi_awaddr;
  logic m_axi_awvalid;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  // Only the watched tile's header in a beat is checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic wre_cmp_ready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic wre_job_fault_valid;
  fault_record_t wre_job_fault;
  logic wre_job_idle;
  logic hdr_fch_lookup_valid;
  header_lookup_t hdr_fch_lookup;
  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic hdr_job_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    job_desc = '0;
    job_desc.width_tiles = WINDOW_W'(16);
    job_desc.height_rows = (ROW_W + 1)'(2);
    job_desc.target_tag = TAG_W'(8'h5a);
    job_desc.target_header_base[PLANE_LUMA] = BASE_W'(1);
    job_desc.target_header_base[PLANE_CHROMA] = BASE_W'(3);
    job_desc.target_data_base[PLANE_LUMA] = BASE_W'(2);
    job_desc.target_data_base[PLANE_CHROMA] = BASE_W'(4);
    job_desc.write_timeout = TIMEOUT_W'(3);
  end

  bdn_write_engine u_wre (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_abort          (job_abort),
      .cmp_wre_valid      (cmp_wre_valid),
      .cmp_wre_word       (cmp_wre_word),
      .wre_cmp_ready      (wre_cmp_ready),
      .wre_hdr_valid      (wre_hdr_valid),
      .wre_hdr_ack        (wre_hdr_ack),
      .hdr_wre_ready      (hdr_wre_ready),
      .hdr_wre_valid      (hdr_wre_valid),
      .hdr_wre_line       (hdr_wre_line),
      .wre_hdr_ready      (wre_hdr_ready),
      .wre_hdr_done_valid (wre_hdr_done_valid),
      .wre_hdr_done_ok    (wre_hdr_done_ok),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .wre_job_fault_valid(wre_job_fault_valid),
      .wre_job_fault      (wre_job_fault),
      .job_wre_fault_ready(job_wre_fault_ready),
      .wre_job_idle       (wre_job_idle)
  );

  bdn_header_mgr u_hdr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (1'b0),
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
      .job_hdr_fault_ready (job_hdr_fault_ready),
      .hdr_job_idle        (hdr_job_idle)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // Handshakes
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ack_fire;
  logic aw_watch_data;
  logic aw_watch_line;
  logic w_watch_header;
  logic ack_watch_valid;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ack_fire = wre_hdr_valid && hdr_wre_ready;
  assign aw_watch_data = !m_axi_awid[DRAM_ID_W-1] && (m_axi_awaddr == WatchSlot);
  assign aw_watch_line = m_axi_awid[DRAM_ID_W-1] && (m_axi_awaddr == WatchLine);
  // A beat that would give the watched tile a valid header, if it is a line
  assign w_watch_header = (m_axi_wstrb[1:0] == 2'b11) && (m_axi_wdata[1:0] != MODE_INVALID);
  assign ack_watch_valid = (wre_hdr_ack.pos.col == '0) && (wre_hdr_ack.header.mode != MODE_INVALID);

  // Writes outstanding per ID, and whether each is a data write of the
  // watched tile
  logic [(1<<DRAM_ID_W)-1:0] pending_q;
  logic [(1<<DRAM_ID_W)-1:0] pending_watch_q;
  // OKAYs of the watched tile's data writes not yet matched by a valid ack
  logic [CREDIT_W-1:0] credit_q;
  logic okay_seen_q;
  logic okay_watch;

  assign okay_watch = b_fire && pending_watch_q[m_axi_bid] && !m_axi_bresp[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q       <= '0;
      pending_watch_q <= '0;
      credit_q        <= '0;
      okay_seen_q     <= 1'b0;
    end else begin
      if (b_fire) pending_q[m_axi_bid] <= 1'b0;
      if (aw_fire) begin
        pending_q[m_axi_awid]       <= 1'b1;
        pending_watch_q[m_axi_awid] <= aw_watch_data;
      end
      if (okay_watch) okay_seen_q <= 1'b1;
      // A saturated count stops rising, which can only make the check harder
      if (okay_watch && !(ack_fire && ack_watch_valid) && (credit_q != '1)) begin
        credit_q <= credit_q + 1'b1;
      end else if (ack_fire && ack_watch_valid && !okay_watch && (credit_q != '0)) begin
        credit_q <= credit_q - 1'b1;
      end
    end
  end

  // Write bursts follow the AW order, and the beats of a burst may go out
  // before its AW handshake, at most one burst ahead. Whichever side comes
  // first keeps what the check at the other side needs.
  logic [SEQ_W-1:0] aw_count_q;
  logic [SEQ_W-1:0] w_count_q;
  logic [SEQ_W-1:0] count_diff;
  logic w_last_fire;
  logic [(1<<SEQ_W)-1:0] aw_line_q;
  logic [(1<<SEQ_W)-1:0] aw_early_q;
  logic [(1<<SEQ_W)-1:0] w_valid_q;
  logic [(1<<SEQ_W)-1:0] w_early_q;

  assign count_diff  = aw_count_q - w_count_q;
  assign w_last_fire = w_fire && m_axi_wlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      aw_line_q  <= '0;
      aw_early_q <= '0;
      w_valid_q  <= '0;
      w_early_q  <= '0;
    end else begin
      if (aw_fire) begin
        aw_count_q             <= aw_count_q + 1'b1;
        aw_line_q[aw_count_q]  <= aw_watch_line;
        aw_early_q[aw_count_q] <= !okay_seen_q;
      end
      if (w_last_fire) begin
        w_count_q            <= w_count_q + 1'b1;
        w_valid_q[w_count_q] <= w_watch_header;
        w_early_q[w_count_q] <= !okay_seen_q;
      end
    end
  end

  // Environment. DRAM answers only writes it has taken and answers a write
  // before its ID is used again, which the write engine's linger period
  // ensures for answers within two timeout periods.
  always_comb begin
    assume (record_tile < 2'(TILES));
    assume (cmp_wre_word.pos.plane == PLANE_LUMA);
    assume (cmp_wre_word.pos.row == '0);
    assume (cmp_wre_word.pos.col == tile_col(record_tile));
    if (m_axi_bvalid) assume (pending_q[m_axi_bid]);
    if (aw_fire) assume (!pending_q[m_axi_awid] || (b_fire && m_axi_bid == m_axi_awid));
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // The write engine half: a valid header of the watched tile goes to the
      // header manager only for an OKAY of that tile's data write, once each
      if (ack_fire && ack_watch_valid) assert (credit_q != '0);

      // End to end: a header line write that gives the watched tile a valid
      // header, its AW and its data beat, comes after such an OKAY
      if (w_last_fire && (count_diff != '0) && !count_diff[SEQ_W-1]) begin
        if (aw_line_q[w_count_q] && w_watch_header) begin
          assert (!aw_early_q[w_count_q] && okay_seen_q);
        end
      end else if (w_last_fire && aw_fire) begin
        if (aw_watch_line && w_watch_header) assert (okay_seen_q);
      end
      if (aw_fire && (count_diff == '1)) begin
        if (aw_watch_line && w_valid_q[aw_count_q]) begin
          assert (!w_early_q[aw_count_q] && okay_seen_q);
        end
      end
      assert ((count_diff == '1) || !count_diff[SEQ_W-1]);
    end
  end

  // Reachability of a valid header line write of the watched tile
  always_comb begin
    if (rst_n) begin
      cover (w_last_fire && (count_diff == SEQ_W'(1)) && aw_line_q[w_count_q] && w_watch_header);
      cover (ack_fire && ack_watch_valid);
    end
  end

endmodule
