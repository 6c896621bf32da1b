// Formal harness of the fetch engine's read trackers

module bdn_fetch_tracker_formal
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
#(
    parameter int unsigned TIMEOUT = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           prefetch_tracker_valid,
    input read_request_t                  prefetch_tracker_request,
    input logic                           miss_tracker_valid,
    input read_request_t                  miss_tracker_request,
    input logic                           m_axi_arready,
    input logic          [ DRAM_ID_W-1:0] m_axi_rid,
    input logic          [AXI_DATA_W-1:0] m_axi_rdata,
    input logic          [           1:0] m_axi_rresp,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           rng_fch_fill_ready,
    input logic                           job_fch_fault_ready,
    input logic                           retire_plane,
    input logic          [     ROW_W-1:0] retire_upto
);

  // Each read carries a tag of ours in its miss entry field, which the
  // tracker hands back with every beat and timeout of that read
  localparam int unsigned TAGS = 4;
  localparam int unsigned TAG_BITS = 2;
  localparam int unsigned AGE_W = 8;

  job_desc_t job_desc;
  logic tracker_prefetch_ready;
  logic tracker_miss_ready;
  logic [DRAM_ID_W-1:0] m_axi_arid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DRAM_ADDR_W-1:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic fch_hdr_beat_valid;
  header_beat_t fch_hdr_beat;
  logic fch_rng_fill_valid;
  fill_word_t fch_rng_fill_word;
  logic fch_job_fault_valid;
  fault_record_t fch_job_fault;
  logic fch_job_stale;
  logic tracker_retire_busy;
  logic tracker_idle;
  fetch_event_t tracker_read_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic tracker_event_fire;
  read_event_t tracker_event;

  always_comb begin
    job_desc = '0;
    job_desc.read_timeout = TIMEOUT_W'(TIMEOUT);
  end

  bdn_fetch_tracker u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_desc                (job_desc),
      .prefetch_tracker_valid  (prefetch_tracker_valid),
      .prefetch_tracker_request(prefetch_tracker_request),
      .tracker_prefetch_ready  (tracker_prefetch_ready),
      .miss_tracker_valid      (miss_tracker_valid),
      .miss_tracker_request    (miss_tracker_request),
      .tracker_miss_ready      (tracker_miss_ready),
      .verify_tracker_valid    (1'b0),
      .verify_tracker_request  ('0),
      .tracker_verify_ready    (),
      .m_axi_arid              (m_axi_arid),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arsize            (m_axi_arsize),
      .m_axi_arburst           (m_axi_arburst),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready),
      .tracker_read_event      (tracker_read_event),
      .tracker_event_fire      (tracker_event_fire),
      .tracker_event           (tracker_event),
      .fch_hdr_beat_valid      (fch_hdr_beat_valid),
      .fch_hdr_beat            (fch_hdr_beat),
      .fch_rng_fill_valid      (fch_rng_fill_valid),
      .fch_rng_fill_word       (fch_rng_fill_word),
      .rng_fch_fill_ready      (rng_fch_fill_ready),
      .fch_job_fault_valid     (fch_job_fault_valid),
      .fch_job_fault           (fch_job_fault),
      .job_fch_fault_ready     (job_fch_fault_ready),
      .fch_job_stale           (fch_job_stale),
      .retire_plane            (retire_plane),
      .retire_upto             (retire_upto),
      .tracker_retire_busy     (tracker_retire_busy),
      .tracker_idle            (tracker_idle)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // Request side
  logic miss_fire;
  logic prefetch_fire;
  logic request_fire;
  logic [TAG_BITS-1:0] request_tag;
  logic ar_fire;
  logic end_fire;
  logic [TAG_BITS-1:0] event_tag;

  assign miss_fire = miss_tracker_valid && tracker_miss_ready;
  assign prefetch_fire = prefetch_tracker_valid && tracker_prefetch_ready;
  assign request_fire = miss_fire || prefetch_fire;
  assign request_tag = miss_fire ? miss_tracker_request.entry[TAG_BITS-1:0]
      : prefetch_tracker_request.entry[TAG_BITS-1:0];
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign event_tag = tracker_event.entry[TAG_BITS-1:0];
  assign end_fire = tracker_event_fire && tracker_event.last;

  // Reads in flight, by tag
  logic [TAGS-1:0] open_q;
  logic [TAGS-1:0] issued_q;
  logic [TAGS-1:0][AGE_W-1:0] age_q;
  logic [TAG_BITS-1:0] address_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= '0;
      issued_q <= '0;
    end else begin
      if (request_fire) address_tag_q <= request_tag;
      for (int t = 0; t < TAGS; t++) begin
        if (issued_q[t] && age_q[t] != '1) age_q[t] <= age_q[t] + 1'b1;
        if (ar_fire && address_tag_q == TAG_BITS'(t)) begin
          issued_q[t] <= 1'b1;
          age_q[t]    <= '0;
        end
        if (end_fire && event_tag == TAG_BITS'(t)) begin
          open_q[t]   <= 1'b0;
          issued_q[t] <= 1'b0;
        end
        if (request_fire && request_tag == TAG_BITS'(t)) open_q[t] <= 1'b1;
      end
    end
  end

  // Environment
  always_comb begin
    assume (rst_n == !init_q);
    if (miss_tracker_valid) begin
      assume (miss_tracker_request.entry[MISS_W-1:TAG_BITS] == '0);
      assume (!open_q[miss_tracker_request.entry[TAG_BITS-1:0]]);
      assume (miss_tracker_request.header.sectors >= SECTORS_W'(1));
      assume (miss_tracker_request.header.sectors <= SECTORS_W'(MAX_SECTORS));
    end
    if (prefetch_tracker_valid) begin
      assume (prefetch_tracker_request.entry[MISS_W-1:TAG_BITS] == '0);
      assume (!open_q[prefetch_tracker_request.entry[TAG_BITS-1:0]]);
      assume (prefetch_tracker_request.header.sectors >= SECTORS_W'(1));
      assume (prefetch_tracker_request.header.sectors <= SECTORS_W'(MAX_SECTORS));
    end
    if (miss_tracker_valid && prefetch_tracker_valid) begin
      assume (miss_tracker_request.entry != prefetch_tracker_request.entry);
    end
  end

  // Reads that have expired inside their tracker, or whose last event waits
  // in the event register
  logic [TAGS-1:0] tag_expired;
  logic [TAGS-1:0] tag_ending;

  always_comb begin
    tag_expired = '0;
    for (int k = 0; k < TRACKERS; k++) begin
      if (u_dut.busy_q[k] && u_dut.expired_q[k]) begin
        tag_expired[u_dut.info_q[k].entry[TAG_BITS-1:0]] = 1'b1;
      end
    end
    tag_ending = '0;
    if (u_dut.event_valid_q && u_dut.event_q.last) begin
      tag_ending[u_dut.event_q.entry[TAG_BITS-1:0]] = 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // No beat or timeout for a read that has ended or never started
      if (tracker_event_fire) begin
        assert (open_q[event_tag]);
        assert (issued_q[event_tag]);
      end

      // An issued read has ended, expired or is inside its timeout
      for (int t = 0; t < TAGS; t++) begin
        if (issued_q[t] && age_q[t] > AGE_W'(TIMEOUT + 1)) begin
          assert (tag_expired[t] || tag_ending[t]);
        end
      end
    end
  end

  // Reachability of an end by data, an end by timeout and a dropped response
  always_comb begin
    if (rst_n) begin
      cover (end_fire && tracker_event.has_data);
      cover (end_fire && !tracker_event.has_data);
      cover (fch_job_stale);
    end
  end

endmodule
