// Formal harness of the fetch engine's read trackers

module bdn_fetch_tracker_formal
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
#(
    parameter int unsigned TRACKER_COUNT = 2,
    parameter int unsigned TIMEOUT = 1,
    parameter bit INVARIANTS = 1'b0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           job_abort_issue,
    input logic                           prefetch_tracker_valid,
    input read_request_t                  prefetch_tracker_request,
    input logic                           miss_tracker_valid,
    input read_request_t                  miss_tracker_request,
    input logic                           verify_tracker_valid,
    input read_request_t                  verify_tracker_request,
    input logic                           index_mark_valid,
    input tile_pos_t                      index_mark_pos,
    input fault_cause_e                   index_mark_cause,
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

  // Every read carries a tag of ours in its miss entry field, which the
  // tracker hands back with each of its beats and timeouts. Every response
  // beat carries its owner's tag in its low data bits, so a beat that reaches
  // an event names the read it was sent for.
  localparam int unsigned TAG_W = MISS_W;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned IDS = 2 * TRACKER_COUNT;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned R_W = 1 + DRAM_ID_W + AXI_DATA_W + 2 + 1;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
  } owner_t;

  typedef struct packed {
    logic dropped;
    logic [DRAM_ID_W-1:0] id;
    logic [AXI_DATA_W-1:TAG_W+1] unused;
    owner_t owner;
    logic [1:0] resp;
    logic last;
  } skid_entry_t;

  job_desc_t job_desc;
  logic tracker_prefetch_ready;
  logic tracker_miss_ready;
  logic tracker_verify_ready;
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

  bdn_fetch_tracker #(
      .TRACKER_COUNT(TRACKER_COUNT)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_desc                (job_desc),
      .job_abort_issue         (job_abort_issue),
      .prefetch_tracker_valid  (prefetch_tracker_valid),
      .prefetch_tracker_request(prefetch_tracker_request),
      .tracker_prefetch_ready  (tracker_prefetch_ready),
      .miss_tracker_valid      (miss_tracker_valid),
      .miss_tracker_request    (miss_tracker_request),
      .tracker_miss_ready      (tracker_miss_ready),
      .verify_tracker_valid    (verify_tracker_valid),
      .verify_tracker_request  (verify_tracker_request),
      .tracker_verify_ready    (tracker_verify_ready),
      .index_mark_valid        (index_mark_valid),
      .index_mark_pos          (index_mark_pos),
      .index_mark_cause        (index_mark_cause),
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

  // Requests and handshakes
  logic miss_fire;
  logic verify_fire;
  logic prefetch_fire;
  logic request_fire;
  logic [TAG_W-1:0] request_tag;
  logic ar_fire;
  logic port_fire;
  logic end_fire;
  logic [TAG_W-1:0] event_tag;
  logic [DRAM_ID_W-1:0] new_id;

  assign miss_fire = miss_tracker_valid && tracker_miss_ready;
  assign verify_fire = verify_tracker_valid && tracker_verify_ready;
  assign prefetch_fire = prefetch_tracker_valid && tracker_prefetch_ready;
  assign request_fire = miss_fire || verify_fire || prefetch_fire;
  assign request_tag = miss_fire ? miss_tracker_request.entry
      : verify_fire ? verify_tracker_request.entry : prefetch_tracker_request.entry;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign port_fire = m_axi_rvalid && m_axi_rready;
  assign event_tag = tracker_event.entry;
  assign end_fire = tracker_event_fire && tracker_event.last;
  assign new_id = {u_dut.free_tracker, u_dut.generation_q[u_dut.free_tracker]};

  // Owner of the burst at the port, by the rule below
  owner_t [IDS-1:0] latest_q;
  logic [IDS-1:0] burst_q;
  owner_t [IDS-1:0] burst_owner_q;
  owner_t port_owner;

  assign port_owner = burst_q[m_axi_rid] ? burst_owner_q[m_axi_rid] : latest_q[m_axi_rid];

  // Reads by tag: requested, address accepted with its ID, answered by its
  // own last beat in time, and the cycles with RREADY high since the address
  // until that beat. A read is answered in time when its last beat is taken
  // within the first TIMEOUT such cycles. The tag alone does not name the
  // read at the port, because a stale burst on the tracker's other ID may
  // carry the same tag.
  logic [TAGS-1:0] open_q;
  logic [TAGS-1:0] issued_q;
  logic [TAGS-1:0] answered_q;
  logic [TAGS-1:0][AGE_W-1:0] age_q;
  logic [TAGS-1:0][DRAM_ID_W-1:0] read_id_q;
  logic [TAG_W-1:0] address_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= '0;
      issued_q   <= '0;
      answered_q <= '0;
    end else begin
      if (request_fire) address_tag_q <= request_tag;
      for (int t = 0; t < TAGS; t++) begin
        if (issued_q[t] && !answered_q[t] && m_axi_rready && age_q[t] != '1) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
        if (issued_q[t] && port_fire && m_axi_rlast && m_axi_rid == read_id_q[t]
            && port_owner == {1'b1, TAG_W'(t)} && age_q[t] < AGE_W'(TIMEOUT)) begin
          answered_q[t] <= 1'b1;
        end
        if (ar_fire && address_tag_q == TAG_W'(t)) begin
          issued_q[t]   <= 1'b1;
          answered_q[t] <= 1'b0;
          age_q[t]      <= '0;
          read_id_q[t]  <= m_axi_arid;
        end
        if (end_fire && event_tag == TAG_W'(t)) begin
          open_q[t]   <= 1'b0;
          issued_q[t] <= 1'b0;
        end
        if (request_fire && request_tag == TAG_W'(t)) open_q[t] <= 1'b1;
      end
    end
  end

  // Responses by ID. A burst belongs to the latest read whose address was
  // accepted with its ID before the burst's first beat, and bursts of one ID
  // do not interleave, so a beat that follows a beat without last continues
  // that burst.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latest_q <= '0;
      burst_q  <= '0;
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (port_fire && m_axi_rid == DRAM_ID_W'(i)) begin
          burst_q[i] <= !m_axi_rlast;
          if (!burst_q[i]) burst_owner_q[i] <= port_owner;
        end
        if (ar_fire && m_axi_arid == DRAM_ID_W'(i)) begin
          latest_q[i] <= '{valid: 1'b1, tag: address_tag_q};
        end
      end
    end
  end

  // Skid entries as seen from outside
  skid_entry_t skid_main;
  skid_entry_t skid_spare;

  assign skid_main  = u_dut.u_r_skid.main_data_q;
  assign skid_spare = u_dut.u_r_skid.spare_data_q;

  // Environment. A new read's tag differs from every tag that a beat with
  // the new read's ID may still carry and from every tag that a tracker or
  // the event register still holds, so a beat handed to the wrong read always
  // shows. Sixteen tags leave at least three free at eight trackers. The data
  // bits above the owner are zero, since the tracker never looks at them.
  function automatic logic tag_taken(input logic [TAG_W-1:0] tag);
    tag_taken = open_q[tag] || (latest_q[new_id].valid && latest_q[new_id].tag == tag)
        || (burst_q[new_id] && burst_owner_q[new_id].valid && burst_owner_q[new_id].tag == tag)
        || (u_dut.u_r_skid.main_valid_q && skid_main.id == new_id
            && skid_main.owner.valid && skid_main.owner.tag == tag)
        || (u_dut.u_r_skid.spare_valid_q && skid_spare.id == new_id
            && skid_spare.owner.valid && skid_spare.owner.tag == tag)
        || (u_dut.event_q.entry == tag);
    for (int k = 0; k < TRACKER_COUNT; k++) begin
      if (u_dut.info_q[k].entry == tag) tag_taken = 1'b1;
    end
  endfunction

  always_comb begin
    assume (rst_n == !init_q);
    if (miss_tracker_valid) assume (!tag_taken(miss_tracker_request.entry));
    if (verify_tracker_valid) assume (!tag_taken(verify_tracker_request.entry));
    if (prefetch_tracker_valid) assume (!tag_taken(prefetch_tracker_request.entry));
    if (m_axi_rvalid) begin
      assume (m_axi_rid < DRAM_ID_W'(IDS));
      assume (m_axi_rdata[TAG_W:0] == port_owner);
      assume (m_axi_rdata[AXI_DATA_W-1:TAG_W+1] == '0);
    end
  end

  // Reads that have expired inside their tracker, or whose last event waits
  // in the event register
  logic [TAGS-1:0] tag_expired;
  logic [TAGS-1:0] tag_ending;
  owner_t event_owner;

  always_comb begin
    tag_expired = '0;
    for (int k = 0; k < TRACKER_COUNT; k++) begin
      if (u_dut.busy_q[k] && u_dut.expired_q[k]) tag_expired[u_dut.info_q[k].entry] = 1'b1;
    end
    tag_ending = '0;
    if (u_dut.event_valid_q && u_dut.event_q.last) tag_ending[u_dut.event_q.entry] = 1'b1;
  end

  assign event_owner = tracker_event.data[TAG_W:0];

  // Properties
  always_comb begin
    if (rst_n) begin
      // No beat, timeout or end of a read that has ended or was never issued
      if (tracker_event_fire) begin
        assert (open_q[event_tag]);
        assert (issued_q[event_tag]);
      end

      // Data only from the read's own response
      if (tracker_event_fire && tracker_event.has_data) begin
        assert (event_owner.valid && event_owner.tag == event_tag);
      end

      // A read not answered in time has expired or ends, and a read expires
      // only once its time has run out unanswered
      for (int t = 0; t < TAGS; t++) begin
        if (issued_q[t] && !answered_q[t] && age_q[t] > AGE_W'(TIMEOUT)) begin
          assert (tag_expired[t] || tag_ending[t]);
        end
        if (tag_expired[t]) assert (!answered_q[t] && age_q[t] >= AGE_W'(TIMEOUT));
      end
    end
  end

  // Strengthening invariants, which tie the trackers, the port, the skid
  // and the event register to the reads and bursts above
  function automatic logic [TRACKER_W-1:0] id_tracker(input logic [DRAM_ID_W-1:0] id);
    id_tracker = id[DRAM_ID_W-1:1];
  endfunction

  function automatic logic entry_match(input skid_entry_t entry);
    logic [TRACKER_W-1:0] k;
    k = id_tracker(entry.id);
    entry_match = !entry.dropped && u_dut.busy_q[k] && u_dut.issued_q[k] && !u_dut.expired_q[k]
        && (u_dut.generation_q[k] == entry.id[0]);
  endfunction

  function automatic logic entry_owned(input skid_entry_t entry);
    entry_owned = entry.owner.valid &&
        (entry.owner.tag == u_dut.info_q[id_tracker(entry.id)].entry);
  endfunction

  logic [TRACKER_W-1:0] address_tracker;
  logic [TRACKER_W-1:0] port_tracker;
  logic [TRACKER_W-1:0] main_tracker;
  logic [TRACKER_W-1:0] spare_tracker;
  logic main_valid;
  logic spare_valid;

  assign address_tracker = id_tracker(m_axi_arid);
  assign port_tracker = id_tracker(m_axi_rid);
  assign main_tracker = id_tracker(skid_main.id);
  assign spare_tracker = id_tracker(skid_spare.id);
  assign main_valid = u_dut.u_r_skid.main_valid_q;
  assign spare_valid = u_dut.u_r_skid.spare_valid_q;

  always_comb begin
    if (INVARIANTS && rst_n) begin
      // Address register
      if (m_axi_arvalid) begin
        assert (address_tracker < TRACKER_W'(TRACKER_COUNT));
        assert (u_dut.busy_q[address_tracker] && !u_dut.issued_q[address_tracker]);
        assert (m_axi_arid[0] == u_dut.generation_q[address_tracker]);
        assert (address_tag_q == u_dut.info_q[address_tracker].entry);
        assert (latest_q[m_axi_arid] != {1'b1, address_tag_q});
        if (burst_q[m_axi_arid]) assert (burst_owner_q[m_axi_arid] != {1'b1, address_tag_q});
      end

      for (int k = 0; k < TRACKER_COUNT; k++) begin
        // Tracker states
        assert (u_dut.timer_q[k] <= TIMEOUT_W'(TIMEOUT));
        if (u_dut.busy_q[k] && !u_dut.issued_q[k]) begin
          assert (m_axi_arvalid && address_tracker == TRACKER_W'(k));
        end
        if (u_dut.issued_q[k] || u_dut.expired_q[k]) assert (u_dut.busy_q[k]);
        if (u_dut.expired_q[k]) assert (u_dut.issued_q[k]);
        if (u_dut.quarantine_q[k] && u_dut.busy_q[k]) assert (u_dut.expired_q[k]);
        if (u_dut.port_open_q[k]) begin
          assert (u_dut.busy_q[k] && u_dut.issued_q[k] && !u_dut.expired_q[k]);
        end
        if (u_dut.port_burst_q[k]) assert (u_dut.port_open_q[k]);

        // Tags of busy trackers are open, issued with the tracker, and unique
        if (u_dut.busy_q[k]) begin
          assert (open_q[u_dut.info_q[k].entry]);
          assert (issued_q[u_dut.info_q[k].entry] == u_dut.issued_q[k]);
          if (u_dut.event_valid_q && u_dut.event_q.last) begin
            assert (u_dut.event_q.entry != u_dut.info_q[k].entry);
          end
          for (int j = 0; j < k; j++) begin
            if (u_dut.busy_q[j]) assert (u_dut.info_q[j].entry != u_dut.info_q[k].entry);
          end
        end

        // Age of a running read against its timer, and its port window
        if (u_dut.busy_q[k] && u_dut.issued_q[k] && !u_dut.expired_q[k]) begin
          assert (age_q[u_dut.info_q[k].entry] + AGE_W'(u_dut.timer_q[k]) == AGE_W'(TIMEOUT));
          assert (u_dut.port_open_q[k] == !answered_q[u_dut.info_q[k].entry]);
          if (!u_dut.port_open_q[k]) assert (u_dut.timer_q[k] < TIMEOUT_W'(TIMEOUT));
          assert (read_id_q[u_dut.info_q[k].entry] == {k[TRACKER_W-1:0], u_dut.generation_q[k]});
        end

        // Port: the latest read with the tracker's ID is its open read, and a
        // burst on that ID that is not being dropped is that read's own
        if (u_dut.port_open_q[k]) begin
          assert (latest_q[{k[TRACKER_W-1:0], u_dut.generation_q[k]}]
              == {1'b1, u_dut.info_q[k].entry});
        end
        if (u_dut.port_burst_q[k]) begin
          assert (burst_q[{k[TRACKER_W-1:0], u_dut.generation_q[k]}]);
          assert (!u_dut.drop_q[k][u_dut.generation_q[k]]);
          assert (burst_owner_q[{k[TRACKER_W-1:0], u_dut.generation_q[k]}]
              == {1'b1, u_dut.info_q[k].entry});
        end
        for (int g = 0; g < 2; g++) begin
          if (burst_q[{k[TRACKER_W-1:0], 1'(g)}] && !u_dut.drop_q[k][g]) begin
            assert (u_dut.port_burst_q[k] && u_dut.generation_q[k] == 1'(g));
          end
          if (u_dut.drop_q[k][g]) begin
            assert (burst_q[{k[TRACKER_W-1:0], 1'(g)}]);
            if ((u_dut.port_open_q[k] || (u_dut.busy_q[k] && !u_dut.issued_q[k]))
                && u_dut.generation_q[k] == 1'(g)) begin
              assert (burst_owner_q[{k[TRACKER_W-1:0], 1'(g)}] != {1'b1, u_dut.info_q[k].entry});
            end
          end
        end
      end

      // Open and issued tags belong to a busy tracker or to the end waiting
      // in the event register
      for (int t = 0; t < TAGS; t++) begin
        if (open_q[t] || issued_q[t]) begin
          logic found;
          found = u_dut.event_valid_q && u_dut.event_q.last && u_dut.event_q.entry == TAG_W'(t);
          for (int k = 0; k < TRACKER_COUNT; k++) begin
            if (u_dut.busy_q[k] && u_dut.info_q[k].entry == TAG_W'(t)) found = 1'b1;
          end
          assert (found);
        end
        if (issued_q[t]) assert (open_q[t]);
      end

      // Event register
      if (u_dut.event_valid_q) begin
        assert (open_q[u_dut.event_q.entry] && issued_q[u_dut.event_q.entry]);
        if (u_dut.event_q.has_data) begin
          assert (u_dut.event_q.data[TAG_W:0] == {1'b1, u_dut.event_q.entry});
        end
      end

      // Skid entries: a beat taken at the port for a read still matches only
      // that read, and one waiting behind a held beat leaves before its
      // tracker could issue its generation again
      if (spare_valid) assert (main_valid);
      if (main_valid) begin
        assert (skid_main.id < DRAM_ID_W'(IDS));
        if (entry_match(skid_main)) assert (entry_owned(skid_main));
        if (entry_match(skid_main) && skid_main.last) begin
          assert (!u_dut.port_open_q[main_tracker]);
          if (spare_valid) assert (skid_spare.dropped || spare_tracker != main_tracker);
        end
      end
      if (spare_valid) begin
        assert (skid_spare.id < DRAM_ID_W'(IDS));
        if (entry_match(skid_spare)) assert (entry_owned(skid_spare));
        if (entry_match(skid_spare) && skid_spare.last) begin
          assert (!u_dut.port_open_q[spare_tracker]);
        end
        if (!skid_spare.dropped && u_dut.generation_q[spare_tracker] == skid_spare.id[0]) begin
          assert (entry_match(skid_spare));
        end
        if (entry_match(skid_main)) begin
          assert (u_dut.timer_q[main_tracker] < TIMEOUT_W'(TIMEOUT));
          if (!skid_spare.dropped && u_dut.busy_q[spare_tracker]
              && u_dut.issued_q[spare_tracker] && !u_dut.expired_q[spare_tracker]
              && u_dut.generation_q[spare_tracker] != skid_spare.id[0]) begin
            assert (u_dut.timer_q[main_tracker] < u_dut.timer_q[spare_tracker]);
          end
        end
      end
    end
  end

  // Reachability of an end by data, an end by timeout, a dropped response, a
  // verify read, the eighth timeout of a header row, a stale beat with the ID
  // of an open read, and a read whose timer is held by a full skid
  always_comb begin
    if (rst_n) begin
      cover (end_fire && tracker_event.has_data);
      cover (end_fire && !tracker_event.has_data);
      cover (fch_job_stale);
      cover (verify_fire);
      cover (end_fire && !tracker_event.has_data && tracker_event.kind == READ_HEADER_ROW);
      cover (port_fire && u_dut.port_drop && u_dut.port_open_q[port_tracker]
          && u_dut.generation_q[port_tracker] == m_axi_rid[0]);
      cover (u_dut.port_open_q != '0 && !m_axi_rready && u_dut.u_r_skid.spare_valid_q);
    end
  end

endmodule
