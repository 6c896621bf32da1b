// Prefetch and miss engine. It owns the DRAM read channel, prefetches both
// reference windows into the ring, looks up every codec tile request, serves
// misses from its own buffer and dispatches requests in order to the two
// decompressors. This level shares the header lookup and index write ports
// and keeps its own copy of the ring's row slot tags for fault marks. A fill
// end waits in a small queue until the ring has written the fill's last word,
// and the index write port leaves from a register. A fault mark written while
// its tile's fill is in flight travels with the fill, and the fill end writes
// the tile faulted.

module bdn_fetch
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input job_desc_t job_desc,
    input logic      job_active,
    input logic      job_start,
    input logic      job_drain,
    input logic      job_abort,
    input logic      job_abort_issue,

    // Codec tile requests
    input  logic      apt_fch_valid,
    input  tile_pos_t apt_fch_pos,
    output logic      fch_apt_ready,
    output logic      fch_apt_route_valid,
    output logic      fch_apt_route_dcp,

    // Header manager
    output logic           fch_hdr_beat_valid,
    output header_beat_t   fch_hdr_beat,
    output logic           fch_hdr_lookup_valid,
    output tile_pos_t      fch_hdr_lookup_pos,
    input  logic           hdr_fch_lookup_valid,
    input  header_lookup_t hdr_fch_lookup,

    // Ring
    output logic                                     fch_rng_index_rd_valid,
    output tile_pos_t                                fch_rng_index_rd_pos,
    output logic                                     fch_rng_index_rd_demand,
    input  logic                                     rng_fch_index_rd_valid,
    input  index_result_t                            rng_fch_index_rd_result,
    output logic                                     fch_rng_index_wr_valid,
    output tile_pos_t                                fch_rng_index_wr_pos,
    output index_entry_t                             fch_rng_index_wr_entry,
    output logic                                     fch_rng_index_wr_walk,
    input  logic          [          1:0][ROW_W-1:0] rng_fch_window_first,
    input  logic          [          1:0][ROW_W-1:0] rng_fch_tail_row,
    output logic                                     fch_rng_alloc_valid,
    output logic                                     fch_rng_alloc_plane,
    output logic          [    ROW_W-1:0]            fch_rng_alloc_row,
    output logic          [SECTORS_W-1:0]            fch_rng_alloc_sectors,
    input  logic                                     rng_fch_alloc_ready,
    input  logic          [ SECTOR_W-1:0]            rng_fch_alloc_sector,
    output logic                                     fch_rng_free_valid,
    output logic                                     fch_rng_free_plane,
    output logic          [    ROW_W-1:0]            fch_rng_free_upto,
    input  logic                                     rng_fch_free_ready,
    output logic                                     fch_rng_fill_valid,
    output fill_word_t                               fch_rng_fill_word,
    input  logic                                     rng_fch_fill_ready,
    input  logic                                     rng_fch_fill_written,
    output logic                                     fch_rng_load_valid,
    output load_request_t                            fch_rng_load_request,
    input  logic                                     rng_fch_load_ready,

    // Decompressors
    output logic            [DECOMPRESSORS-1:0] fch_dcp_valid,
    output dispatch_t       [DECOMPRESSORS-1:0] fch_dcp_dispatch,
    input  logic            [DECOMPRESSORS-1:0] dcp_fch_ready,
    output logic            [DECOMPRESSORS-1:0] fch_dcp_word_valid,
    output load_word_t      [DECOMPRESSORS-1:0] fch_dcp_word,
    input  logic            [DECOMPRESSORS-1:0] dcp_fch_load_done,
    input  logic            [DECOMPRESSORS-1:0] dcp_fch_mark_valid,
    input  tile_pos_t       [DECOMPRESSORS-1:0] dcp_fch_mark_pos,
    input  fault_cause_e    [DECOMPRESSORS-1:0] dcp_fch_mark_cause,
    input  logic            [DECOMPRESSORS-1:0] dcp_fch_verify_valid,
    input  verify_request_t [DECOMPRESSORS-1:0] dcp_fch_verify,
    output logic            [DECOMPRESSORS-1:0] fch_dcp_verify_ready,

    // DRAM read channel
    output logic [  DRAM_ID_W-1:0] m_axi_arid,
    output logic [DRAM_ADDR_W-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [  DRAM_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,

    // Faults, counters and idle
    output logic          fch_job_fault_valid,
    output fault_record_t fch_job_fault,
    input  logic          job_fch_fault_ready,
    output logic          fch_job_stale,
    output fetch_event_t  fch_job_event,
    output logic          fch_job_idle
);

  localparam int unsigned MARK_W = $bits(tile_pos_t) + $bits(fault_cause_e);
  localparam int unsigned FILL_END_DEPTH = 4;
  localparam int unsigned FILL_END_PTR_W = 2;

  // Reads
  logic prefetch_tracker_valid;
  read_request_t prefetch_tracker_request;
  logic tracker_prefetch_ready;
  logic miss_tracker_valid;
  read_request_t miss_tracker_request;
  logic tracker_miss_ready;
  logic tracker_event_fire;
  read_event_t tracker_event;
  fetch_event_t tracker_read_event;
  fetch_event_t job_event;
  logic verify_tracker_valid;
  read_request_t verify_tracker_request;
  logic tracker_verify_ready;

  // Header lookups
  logic prefetch_lookup_valid;
  tile_pos_t prefetch_lookup_pos;
  logic miss_lookup_valid;
  tile_pos_t miss_lookup_pos;

  // Index writes
  logic prefetch_index_valid;
  tile_pos_t prefetch_index_pos;
  index_entry_t prefetch_index_entry;
  logic prefetch_index_ready;
  logic index_write_valid;
  tile_pos_t index_write_pos;
  index_entry_t index_write_entry;
  logic index_write_walk;
  logic index_write_fill;
  logic index_write_fill_q;
  logic index_mark_valid_q;
  tile_pos_t index_mark_pos_q;
  fault_cause_e index_mark_cause_q;
  logic fill_done_valid_q;
  fill_done_t fill_done_q;

  // Fill ends
  logic fill_end;
  fill_end_t fill_end_push;
  fill_end_t [FILL_END_DEPTH-1:0] fill_end_q;
  logic [FILL_END_DEPTH-1:0] fill_end_valid_q;
  logic [FILL_END_PTR_W-1:0] fill_end_head_q;
  logic [FILL_END_PTR_W-1:0] fill_end_tail_q;
  logic [FILL_END_PTR_W:0] fill_written_q;
  fill_end_t fill_end_head;
  logic fill_end_faulted;
  fault_cause_e fill_end_cause;
  logic fill_end_ready;
  logic fill_event_last;
  logic fill_end_retire_busy;
  logic fill_retire_busy;
  logic mark_wait;
  logic verify_mark_wait;

  // Dispatch queue
  logic [QUEUE_W:0] queue_count;
  logic lookup_queue_valid;
  queue_entry_t lookup_queue_entry;
  logic lookup_retire;
  logic [ROW_W-1:0] lookup_retire_upto;
  logic miss_request_valid;
  logic [QUEUE_W-1:0] miss_request_slot;
  tile_pos_t miss_request_pos;
  logic miss_assign_valid;
  logic [QUEUE_W-1:0] miss_assign_slot;
  logic [MISS_W-1:0] miss_assign_entry;
  logic miss_assign_none;
  logic [MISS_W-1:0] miss_query_entry;
  miss_status_t miss_query_status;
  logic [2:0] miss_release_valid;
  logic [2:0][MISS_W-1:0] miss_release_entry;
  logic miss_stream_valid;
  logic miss_stream_target;
  stream_request_t miss_stream_request;
  logic [DECOMPRESSORS-1:0] miss_stream_room;

  // Retirement
  logic retire_plane;
  logic [ROW_W-1:0] retire_upto;
  logic tracker_retire_busy;
  logic prefetch_retire_busy;

  // Fault marks
  logic [DECOMPRESSORS-1:0] mark_valid;
  logic [DECOMPRESSORS-1:0][MARK_W-1:0] mark_data;
  logic [DECOMPRESSORS-1:0] mark_pop;
  logic [DECOMPRESSORS-1:0][1:0] mark_count;
  tile_pos_t mark_pos;
  fault_cause_e mark_cause;
  logic mark_pick;
  logic mark_any;
  logic mark_owned;
  logic [SLOT_W-1:0] mark_slot;
  logic [ROW_SLOTS-1:0] slot_valid_q;
  logic [ROW_SLOTS-1:0][ROW_W-1:0] slot_row_q;
  logic [SLOT_W-1:0] walk_slot;

  logic tracker_idle;
  logic prefetch_idle;
  logic lookup_idle;
  logic dispatch_idle;
  logic miss_idle;

  // Verify reads
  logic tracker_fault_valid;
  fault_record_t tracker_fault;
  logic tracker_fault_ready;
  logic verify_fault_valid;
  fault_record_t verify_fault;
  logic verify_fault_ready;
  logic fault_verify_q;
  logic fault_pick_verify;
  logic verify_mark_valid;
  tile_pos_t verify_mark_pos;
  fault_cause_e verify_mark_cause;
  logic verify_mark_ready;
  logic verify_mark_owned;
  logic [SLOT_W-1:0] verify_mark_slot;
  logic verify_idle;

  bdn_fetch_tracker u_tracker (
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
      .index_mark_valid        (index_mark_valid_q),
      .index_mark_pos          (index_mark_pos_q),
      .index_mark_cause        (index_mark_cause_q),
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
      .fch_job_fault_valid     (tracker_fault_valid),
      .fch_job_fault           (tracker_fault),
      .job_fch_fault_ready     (tracker_fault_ready),
      .fch_job_stale           (fch_job_stale),
      .retire_plane            (retire_plane),
      .retire_upto             (retire_upto),
      .tracker_retire_busy     (tracker_retire_busy),
      .tracker_idle            (tracker_idle)
  );

  bdn_fetch_prefetch u_prefetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .job_desc                (job_desc),
      .job_active              (job_active),
      .job_start               (job_start),
      .job_drain               (job_drain),
      .job_abort               (job_abort),
      .rng_fch_window_first    (rng_fch_window_first),
      .rng_fch_tail_row        (rng_fch_tail_row),
      .miss_lookup_valid       (miss_lookup_valid),
      .prefetch_lookup_valid   (prefetch_lookup_valid),
      .prefetch_lookup_pos     (prefetch_lookup_pos),
      .hdr_fch_lookup_valid    (hdr_fch_lookup_valid),
      .hdr_fch_lookup          (hdr_fch_lookup),
      .fch_rng_alloc_valid     (fch_rng_alloc_valid),
      .fch_rng_alloc_plane     (fch_rng_alloc_plane),
      .fch_rng_alloc_row       (fch_rng_alloc_row),
      .fch_rng_alloc_sectors   (fch_rng_alloc_sectors),
      .rng_fch_alloc_ready     (rng_fch_alloc_ready),
      .rng_fch_alloc_sector    (rng_fch_alloc_sector),
      .prefetch_index_valid    (prefetch_index_valid),
      .prefetch_index_pos      (prefetch_index_pos),
      .prefetch_index_entry    (prefetch_index_entry),
      .prefetch_index_ready    (prefetch_index_ready),
      .prefetch_tracker_valid  (prefetch_tracker_valid),
      .prefetch_tracker_request(prefetch_tracker_request),
      .tracker_prefetch_ready  (tracker_prefetch_ready),
      .index_mark_valid        (index_mark_valid_q),
      .index_mark_pos          (index_mark_pos_q),
      .index_mark_cause        (index_mark_cause_q),
      .verify_mark_valid       (verify_mark_valid),
      .verify_mark_pos         (verify_mark_pos),
      .verify_mark_cause       (verify_mark_cause),
      .tracker_event_fire      (tracker_event_fire),
      .tracker_event           (tracker_event),
      .retire_plane            (retire_plane),
      .retire_upto             (retire_upto),
      .prefetch_retire_busy    (prefetch_retire_busy),
      .prefetch_idle           (prefetch_idle)
  );

  bdn_fetch_lookup u_lookup (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apt_fch_valid          (apt_fch_valid),
      .apt_fch_pos            (apt_fch_pos),
      .fch_apt_ready          (fch_apt_ready),
      .fch_rng_index_rd_valid (fch_rng_index_rd_valid),
      .fch_rng_index_rd_pos   (fch_rng_index_rd_pos),
      .fch_rng_index_rd_demand(fch_rng_index_rd_demand),
      .rng_fch_index_rd_valid (rng_fch_index_rd_valid),
      .rng_fch_index_rd_result(rng_fch_index_rd_result),
      .queue_count            (queue_count),
      .lookup_queue_valid     (lookup_queue_valid),
      .lookup_queue_entry     (lookup_queue_entry),
      .lookup_retire          (lookup_retire),
      .lookup_retire_upto     (lookup_retire_upto),
      .lookup_idle            (lookup_idle)
  );

  bdn_fetch_dispatch u_dispatch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .lookup_queue_valid  (lookup_queue_valid),
      .lookup_queue_entry  (lookup_queue_entry),
      .lookup_retire       (lookup_retire),
      .lookup_retire_upto  (lookup_retire_upto),
      .queue_count         (queue_count),
      .fill_done_valid     (fill_done_valid_q),
      .fill_done           (fill_done_q),
      .miss_request_valid  (miss_request_valid),
      .miss_request_slot   (miss_request_slot),
      .miss_request_pos    (miss_request_pos),
      .miss_assign_valid   (miss_assign_valid),
      .miss_assign_slot    (miss_assign_slot),
      .miss_assign_entry   (miss_assign_entry),
      .miss_assign_none    (miss_assign_none),
      .miss_query_entry    (miss_query_entry),
      .miss_query_status   (miss_query_status),
      .miss_release_valid  (miss_release_valid),
      .miss_release_entry  (miss_release_entry),
      .miss_stream_valid   (miss_stream_valid),
      .miss_stream_target  (miss_stream_target),
      .miss_stream_request (miss_stream_request),
      .miss_stream_room    (miss_stream_room),
      .retire_plane        (retire_plane),
      .retire_upto         (retire_upto),
      .tracker_retire_busy (fill_retire_busy),
      .prefetch_retire_busy(prefetch_retire_busy),
      .fch_rng_free_valid  (fch_rng_free_valid),
      .fch_rng_free_plane  (fch_rng_free_plane),
      .fch_rng_free_upto   (fch_rng_free_upto),
      .rng_fch_free_ready  (rng_fch_free_ready),
      .fch_rng_load_valid  (fch_rng_load_valid),
      .fch_rng_load_request(fch_rng_load_request),
      .rng_fch_load_ready  (rng_fch_load_ready),
      .fch_dcp_valid       (fch_dcp_valid),
      .fch_dcp_dispatch    (fch_dcp_dispatch),
      .dcp_fch_ready       (dcp_fch_ready),
      .dcp_fch_load_done   (dcp_fch_load_done),
      .fch_apt_route_valid (fch_apt_route_valid),
      .fch_apt_route_dcp   (fch_apt_route_dcp),
      .dispatch_idle       (dispatch_idle)
  );

  bdn_fetch_miss u_miss (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .miss_request_valid  (miss_request_valid),
      .miss_request_slot   (miss_request_slot),
      .miss_request_pos    (miss_request_pos),
      .miss_assign_valid   (miss_assign_valid),
      .miss_assign_slot    (miss_assign_slot),
      .miss_assign_entry   (miss_assign_entry),
      .miss_assign_none    (miss_assign_none),
      .miss_query_entry    (miss_query_entry),
      .miss_query_status   (miss_query_status),
      .miss_release_valid  (miss_release_valid),
      .miss_release_entry  (miss_release_entry),
      .miss_stream_valid   (miss_stream_valid),
      .miss_stream_target  (miss_stream_target),
      .miss_stream_request (miss_stream_request),
      .miss_stream_room    (miss_stream_room),
      .fch_dcp_word_valid  (fch_dcp_word_valid),
      .fch_dcp_word        (fch_dcp_word),
      .miss_lookup_valid   (miss_lookup_valid),
      .miss_lookup_pos     (miss_lookup_pos),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .miss_tracker_valid  (miss_tracker_valid),
      .miss_tracker_request(miss_tracker_request),
      .tracker_miss_ready  (tracker_miss_ready),
      .tracker_event_fire  (tracker_event_fire),
      .tracker_event       (tracker_event),
      .miss_idle           (miss_idle)
  );

  bdn_fetch_verify u_verify (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_desc              (job_desc),
      .job_abort             (job_abort),
      .dcp_fch_verify_valid  (dcp_fch_verify_valid),
      .dcp_fch_verify        (dcp_fch_verify),
      .fch_dcp_verify_ready  (fch_dcp_verify_ready),
      .verify_tracker_valid  (verify_tracker_valid),
      .verify_tracker_request(verify_tracker_request),
      .tracker_verify_ready  (tracker_verify_ready),
      .tracker_event_fire    (tracker_event_fire),
      .tracker_event         (tracker_event),
      .verify_fault_valid    (verify_fault_valid),
      .verify_fault          (verify_fault),
      .verify_fault_ready    (verify_fault_ready),
      .verify_mark_valid     (verify_mark_valid),
      .verify_mark_pos       (verify_mark_pos),
      .verify_mark_cause     (verify_mark_cause),
      .verify_mark_ready     (verify_mark_ready),
      .verify_idle           (verify_idle)
  );

  // Fault records, tracker first. A verify record that was offered keeps the
  // port until it is taken, so the record on the port never changes.
  assign fault_pick_verify = verify_fault_valid && (!tracker_fault_valid || fault_verify_q);
  assign fch_job_fault_valid = tracker_fault_valid || verify_fault_valid;
  assign fch_job_fault = fault_pick_verify ? verify_fault : tracker_fault;
  assign tracker_fault_ready = job_fch_fault_ready && !fault_pick_verify;
  assign verify_fault_ready = job_fch_fault_ready && fault_pick_verify;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fault_verify_q <= 1'b0;
    else fault_verify_q <= fault_pick_verify && !job_fch_fault_ready;
  end

  // Header lookup port, misses first
  assign fch_hdr_lookup_valid = miss_lookup_valid || prefetch_lookup_valid;
  assign fch_hdr_lookup_pos   = miss_lookup_valid ? miss_lookup_pos : prefetch_lookup_pos;

  // Fault marks from the decompressors
  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_mark
    bdn_fifo #(
        .WIDTH(MARK_W),
        .DEPTH(2)
    ) u_mark_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(dcp_fch_mark_valid[d]),
        .push_data ({dcp_fch_mark_pos[d], dcp_fch_mark_cause[d]}),
        /* verilator lint_off PINCONNECTEMPTY */  // credits leave room
        .push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop_valid (mark_valid[d]),
        .pop_data  (mark_data[d]),
        .pop_ready (mark_pop[d]),
        .count     (mark_count[d])
    );
  end

  assign mark_any = mark_valid != '0;
  assign mark_pick = !mark_valid[0];
  assign {mark_pos, mark_cause} = mark_data[mark_pick];

  assign mark_slot = mark_pos.plane ? {2'b10, mark_pos.row[4:0]} : {1'b0, mark_pos.row[5:0]};
  assign walk_slot = prefetch_index_pos.plane ? {2'b10, prefetch_index_pos.row[4:0]}
      : {1'b0, prefetch_index_pos.row[5:0]};
  assign mark_owned = slot_valid_q[mark_slot] && slot_row_q[mark_slot] == mark_pos.row
      && mark_pos.row >= rng_fch_tail_row[mark_pos.plane];

  // A verify read ends long after its tile was decoded, so its mark passes the same row check
  assign verify_mark_slot = verify_mark_pos.plane ? {2'b10, verify_mark_pos.row[4:0]}
      : {1'b0, verify_mark_pos.row[5:0]};
  assign verify_mark_owned = slot_valid_q[verify_mark_slot]
      && slot_row_q[verify_mark_slot] == verify_mark_pos.row
      && verify_mark_pos.row >= rng_fch_tail_row[verify_mark_pos.plane];

  // Fill end queue
  // A fill end waits here until the ring reports the fill's last word written,
  // so a lookup finds the tile present only once its whole record is in the
  // banks. A fill end that carried no word into the ring, a timeout, leaves as
  // soon as it reaches the head. Written pulses come one per last word in fill
  // order, and one that arrives while a timeout is at the head is counted.
  // Four entries are enough, because a last word is written at most three
  // cycles after the ring accepts it, and the queue takes at most one entry a
  // cycle.
  assign fill_end = tracker_event_fire && tracker_event.last && tracker_event.kind == READ_FILL;
  assign fill_end_push = '{
          pos: tracker_event.pos,
          failed: tracker_event.failed,
          cause: tracker_event.cause,
          sector: tracker_event.sector,
          header: tracker_event.header,
          carried: tracker_event.has_data,
          marked: tracker_event.marked,
          mark_cause: tracker_event.mark_cause
      };
  assign fill_end_head = fill_end_q[fill_end_head_q];
  assign fill_end_faulted = fill_end_head.failed || fill_end_head.marked;
  assign fill_end_cause = fill_end_head.marked ? fill_end_head.mark_cause : fill_end_head.cause;
  assign fill_end_ready = fill_end_valid_q[fill_end_head_q]
      && (!fill_end_head.carried || fill_written_q != '0 || rng_fch_fill_written);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_end_valid_q <= '0;
      fill_end_head_q  <= '0;
      fill_end_tail_q  <= '0;
      fill_written_q   <= '0;
    end else begin
      if (fill_end_ready) begin
        fill_end_valid_q[fill_end_head_q] <= 1'b0;
        fill_end_head_q <= fill_end_head_q + 1'b1;
      end
      if (fill_end) begin
        fill_end_valid_q[fill_end_tail_q] <= 1'b1;
        fill_end_tail_q <= fill_end_tail_q + 1'b1;
      end
      if (rng_fch_fill_written != (fill_end_ready && fill_end_head.carried)) begin
        fill_written_q <= rng_fch_fill_written ? fill_written_q + 1'b1 : fill_written_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_end) fill_end_q[fill_end_tail_q] <= fill_end_push;
  end

  // A mark for a tile whose last fill event is in the event register or the
  // fill end queue would be overwritten by the fill end, so the mark waits.
  // Earlier marks go with the fill instead. The last event of a fill counts
  // from the cycle it is offered to the ring, also while it is held.
  assign fill_event_last = tracker_event.kind == READ_FILL && tracker_event.last
      && (fch_rng_fill_valid || tracker_event_fire);

  always_comb begin
    mark_wait = fill_event_last && tracker_event.pos == mark_pos;
    verify_mark_wait = fill_event_last && tracker_event.pos == verify_mark_pos;
    fill_end_retire_busy = fch_rng_index_wr_valid && fch_rng_index_wr_pos.plane == retire_plane
        && fch_rng_index_wr_pos.row <= retire_upto;
    for (int e = 0; e < FILL_END_DEPTH; e++) begin
      if (fill_end_valid_q[e]) begin
        if (fill_end_q[e].pos == mark_pos) mark_wait = 1'b1;
        if (fill_end_q[e].pos == verify_mark_pos) verify_mark_wait = 1'b1;
        if (fill_end_q[e].pos.plane == retire_plane && fill_end_q[e].pos.row <= retire_upto) begin
          fill_end_retire_busy = 1'b1;
        end
      end
    end
  end

  // Rows stay busy until their index write has left the register
  assign fill_retire_busy = tracker_retire_busy || fill_end_retire_busy;

  // Index write port: fill ends, then marks, then the prefetcher
  always_comb begin
    mark_pop = '0;
    verify_mark_ready = 1'b0;
    prefetch_index_ready = 1'b0;
    index_write_valid = 1'b0;
    index_write_walk = 1'b0;
    index_write_fill = 1'b0;
    index_write_pos = prefetch_index_pos;
    index_write_entry = prefetch_index_entry;
    if (fill_end_ready) begin
      index_write_valid = 1'b1;
      index_write_fill = 1'b1;
      index_write_pos = fill_end_head.pos;
      index_write_entry = '{
          state: fill_end_faulted ? ENTRY_FAULTED : ENTRY_PRESENT,
          cause: fill_end_faulted ? fill_end_cause : CAUSE_NONE,
          sector: fill_end_head.sector,
          header: fill_end_head.header
      };
    end else if (mark_any && !mark_wait) begin
      mark_pop[mark_pick] = 1'b1;
      index_write_valid = mark_owned;
      index_write_pos = mark_pos;
      index_write_entry = '{state: ENTRY_FAULTED, cause: mark_cause, sector: '0, header: '0};
    end else if (verify_mark_valid && !verify_mark_wait) begin
      verify_mark_ready = 1'b1;
      index_write_valid = verify_mark_owned;
      index_write_pos = verify_mark_pos;
      index_write_entry = '{
          state: ENTRY_FAULTED,
          cause: verify_mark_cause,
          sector: '0,
          header: '0
      };
    end else begin
      prefetch_index_ready = 1'b1;
      index_write_valid = prefetch_index_valid;
      index_write_walk = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fch_rng_index_wr_valid <= 1'b0;
      fch_rng_index_wr_walk  <= 1'b0;
      index_write_fill_q     <= 1'b0;
    end else begin
      fch_rng_index_wr_valid <= index_write_valid;
      if (index_write_valid) fch_rng_index_wr_walk <= index_write_walk;
      index_write_fill_q <= index_write_valid && index_write_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (index_write_valid) begin
      fch_rng_index_wr_pos   <= index_write_pos;
      fch_rng_index_wr_entry <= index_write_entry;
    end
  end

  // Copy of the marks on the write port, for the trackers and the
  // prefetcher's read stage to compare with their fills. A register of its
  // own keeps those compares off the port flops, which drive the ring index's
  // forwarding.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) index_mark_valid_q <= 1'b0;
    else index_mark_valid_q <= index_write_valid && !index_write_walk && !index_write_fill;
  end

  always_ff @(posedge clk) begin
    if (index_write_valid && !index_write_walk && !index_write_fill) begin
      index_mark_pos_q   <= index_write_pos;
      index_mark_cause_q <= index_write_entry.cause;
    end
  end

  // Own copy of the ring's row slot tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_row_q   <= '0;
    end else if (job_start) begin
      slot_valid_q <= '0;
    end else if (prefetch_index_ready && prefetch_index_valid && prefetch_index_pos.col == '0) begin
      slot_valid_q[walk_slot] <= 1'b1;
      slot_row_q[walk_slot]   <= prefetch_index_pos.row;
    end
  end

  // Fill ends reach merged requests one cycle after their index write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done_valid_q <= 1'b0;
      fill_done_q       <= '0;
    end else begin
      fill_done_valid_q <= index_write_fill_q;
      if (index_write_fill_q) begin
        fill_done_q <= '{
            pos: fch_rng_index_wr_pos,
            failed: fch_rng_index_wr_entry.state == ENTRY_FAULTED,
            cause: fch_rng_index_wr_entry.cause
        };
      end
    end
  end

  // Bandwidth events: the lookup's class of each request and the reads
  always_comb begin
    job_event = tracker_read_event;
    job_event.tile_hit = lookup_queue_valid && lookup_queue_entry.source == SOURCE_RING
        && !lookup_queue_entry.wait_fill;
    job_event.tile_merged = lookup_queue_valid && lookup_queue_entry.source == SOURCE_RING
        && lookup_queue_entry.wait_fill;
    job_event.tile_missed = lookup_queue_valid && lookup_queue_entry.source == SOURCE_MISS;
    job_event.tile_faulted = lookup_queue_valid && lookup_queue_entry.source == SOURCE_CONCEAL;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fch_job_event <= '0;
    else fch_job_event <= job_event;
  end

  assign fch_job_idle = tracker_idle && prefetch_idle && lookup_idle && dispatch_idle && miss_idle
      && (mark_count == '0) && (fill_end_valid_q == '0) && !fch_rng_index_wr_valid
      && !fill_done_valid_q && verify_idle;

endmodule
