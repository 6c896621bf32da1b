// Bandon-FBC top level. The codec writes tiles through the aperture into the
// compressor and the write engine, and reads its reference back through the
// fetch engine, the ring and two decompressors. Job control sequences frames
// and collects faults from every unit.

module bdn_fbc
  import bdn_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,

    // Codec AXI4 slave
    input  logic [  CODEC_ID_W-1:0] s_axi_awid,
    input  logic [  APT_ADDR_W-1:0] s_axi_awaddr,
    input  logic [             7:0] s_axi_awlen,
    input  logic [             2:0] s_axi_awsize,
    input  logic [             1:0] s_axi_awburst,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [  AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [  CODEC_ID_W-1:0] s_axi_bid,
    output logic [             1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    input  logic [  CODEC_ID_W-1:0] s_axi_arid,
    input  logic [  APT_ADDR_W-1:0] s_axi_araddr,
    input  logic [             7:0] s_axi_arlen,
    input  logic [             2:0] s_axi_arsize,
    input  logic [             1:0] s_axi_arburst,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [  CODEC_ID_W-1:0] s_axi_rid,
    output logic [  AXI_DATA_W-1:0] s_axi_rdata,
    output logic [             1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    // DRAM AXI4 master
    output logic [   DRAM_ID_W-1:0] m_axi_awid,
    output logic [ DRAM_ADDR_W-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata,
    output logic [  AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    input  logic [   DRAM_ID_W-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    output logic [   DRAM_ID_W-1:0] m_axi_arid,
    output logic [ DRAM_ADDR_W-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    input  logic [   DRAM_ID_W-1:0] m_axi_rid,
    input  logic [  AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,

    // APB4 registers
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output logic                    irq
);

  logic block_rst_n;

  // Job control outputs
  job_desc_t job_desc;
  logic job_active;
  logic job_start;
  logic job_apt_accept;
  logic job_apt_hold;
  logic job_apt_parity;
  logic job_drain;
  logic job_abort;
  logic job_abort_issue;

  // Write path
  logic apt_cmp_valid;
  tile_xfer_t apt_cmp_xfer;
  logic cmp_apt_ready;
  logic apt_job_tile_valid;
  tile_pos_t apt_job_tile_pos;
  logic cmp_wre_valid;
  record_word_t cmp_wre_word;
  logic wre_cmp_ready;
  logic wre_hdr_valid;
  data_ack_t wre_hdr_ack;
  logic hdr_wre_ready;
  logic hdr_wre_valid;
  header_line_t hdr_wre_line;
  logic wre_hdr_ready;
  logic wre_hdr_done_valid;
  logic wre_hdr_done_ok;

  // Read requests and routing
  logic apt_fch_valid;
  tile_pos_t apt_fch_pos;
  logic fch_apt_ready;
  logic fch_apt_route_valid;
  logic fch_apt_route_dcp;

  // Header manager read side
  logic fch_hdr_beat_valid;
  header_beat_t fch_hdr_beat;
  logic fch_hdr_lookup_valid;
  tile_pos_t fch_hdr_lookup_pos;
  logic hdr_fch_lookup_valid;
  header_lookup_t hdr_fch_lookup;

  // Ring
  logic fch_rng_index_rd_valid;
  tile_pos_t fch_rng_index_rd_pos;
  logic fch_rng_index_rd_demand;
  logic rng_fch_index_rd_valid;
  index_result_t rng_fch_index_rd_result;
  logic fch_rng_index_wr_valid;
  tile_pos_t fch_rng_index_wr_pos;
  index_entry_t fch_rng_index_wr_entry;
  logic fch_rng_index_wr_walk;
  logic [1:0][ROW_W-1:0] rng_fch_window_first;
  logic [1:0][ROW_W-1:0] rng_fch_tail_row;
  logic fch_rng_alloc_valid;
  logic fch_rng_alloc_plane;
  logic [ROW_W-1:0] fch_rng_alloc_row;
  logic [SECTORS_W-1:0] fch_rng_alloc_sectors;
  logic rng_fch_alloc_ready;
  logic [SECTOR_W-1:0] rng_fch_alloc_sector;
  logic fch_rng_free_valid;
  logic fch_rng_free_plane;
  logic [ROW_W-1:0] fch_rng_free_upto;
  logic rng_fch_free_ready;
  logic fch_rng_fill_valid;
  fill_word_t fch_rng_fill_word;
  logic rng_fch_fill_ready;
  logic rng_fch_fill_written;
  logic fch_rng_load_valid;
  load_request_t fch_rng_load_request;
  logic rng_fch_load_ready;
  logic [DECOMPRESSORS-1:0] rng_dcp_word_valid;
  load_word_t [DECOMPRESSORS-1:0] rng_dcp_word;
  logic [CORRECTED_W-1:0] rng_job_ecc_corrected;

  // Decompressors
  logic [DECOMPRESSORS-1:0] fch_dcp_valid;
  dispatch_t [DECOMPRESSORS-1:0] fch_dcp_dispatch;
  logic [DECOMPRESSORS-1:0] dcp_fch_ready;
  logic [DECOMPRESSORS-1:0] fch_dcp_word_valid;
  load_word_t [DECOMPRESSORS-1:0] fch_dcp_word;
  logic [DECOMPRESSORS-1:0] dcp_fch_load_done;
  logic [DECOMPRESSORS-1:0] dcp_fch_mark_valid;
  tile_pos_t [DECOMPRESSORS-1:0] dcp_fch_mark_pos;
  fault_cause_e [DECOMPRESSORS-1:0] dcp_fch_mark_cause;
  logic [DECOMPRESSORS-1:0] dcp_fch_verify_valid;
  verify_request_t [DECOMPRESSORS-1:0] dcp_fch_verify;
  logic [DECOMPRESSORS-1:0] fch_dcp_verify_ready;
  logic [DECOMPRESSORS-1:0] dcp_apt_valid;
  read_beat_t [DECOMPRESSORS-1:0] dcp_apt_beat;
  logic [DECOMPRESSORS-1:0] apt_dcp_ready;

  // Faults, counters and idle
  logic apt_job_fault_valid;
  fault_record_t apt_job_fault;
  logic job_apt_fault_ready;
  logic apt_job_illegal_read;
  logic apt_job_refused_write;
  logic wre_job_fault_valid;
  fault_record_t wre_job_fault;
  logic job_wre_fault_ready;
  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic job_hdr_fault_ready;
  logic fch_job_fault_valid;
  fault_record_t fch_job_fault;
  logic job_fch_fault_ready;
  logic fch_job_stale;
  logic [DECOMPRESSORS-1:0] dcp_job_fault_valid;
  fault_record_t [DECOMPRESSORS-1:0] dcp_job_fault;
  logic [DECOMPRESSORS-1:0] job_dcp_fault_ready;
  logic apt_job_idle;
  logic cmp_job_idle;
  logic wre_job_idle;
  logic hdr_job_idle;
  logic fch_job_idle;
  logic [DECOMPRESSORS-1:0] dcp_job_idle;
  fetch_event_t fch_job_event;
  write_event_t wre_job_event;

  bdn_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(block_rst_n)
  );

  bdn_job_ctrl u_job_ctrl (
      .clk                  (clk),
      .rst_n                (block_rst_n),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (pprot),
      .pready               (pready),
      .prdata               (prdata),
      .pslverr              (pslverr),
      .irq                  (irq),
      .job_desc             (job_desc),
      .job_active           (job_active),
      .job_start            (job_start),
      .job_apt_accept       (job_apt_accept),
      .job_apt_hold         (job_apt_hold),
      .job_apt_parity       (job_apt_parity),
      .job_drain            (job_drain),
      .job_abort            (job_abort),
      .job_abort_issue      (job_abort_issue),
      .apt_job_tile_valid   (apt_job_tile_valid),
      .apt_job_tile_pos     (apt_job_tile_pos),
      .apt_job_idle         (apt_job_idle),
      .cmp_job_idle         (cmp_job_idle),
      .wre_job_idle         (wre_job_idle),
      .hdr_job_idle         (hdr_job_idle),
      .fch_job_idle         (fch_job_idle),
      .dcp_job_idle         (dcp_job_idle),
      .apt_job_fault_valid  (apt_job_fault_valid),
      .apt_job_fault        (apt_job_fault),
      .job_apt_fault_ready  (job_apt_fault_ready),
      .wre_job_fault_valid  (wre_job_fault_valid),
      .wre_job_fault        (wre_job_fault),
      .job_wre_fault_ready  (job_wre_fault_ready),
      .hdr_job_fault_valid  (hdr_job_fault_valid),
      .hdr_job_fault        (hdr_job_fault),
      .job_hdr_fault_ready  (job_hdr_fault_ready),
      .fch_job_fault_valid  (fch_job_fault_valid),
      .fch_job_fault        (fch_job_fault),
      .job_fch_fault_ready  (job_fch_fault_ready),
      .dcp_job_fault_valid  (dcp_job_fault_valid),
      .dcp_job_fault        (dcp_job_fault),
      .job_dcp_fault_ready  (job_dcp_fault_ready),
      .apt_job_illegal_read (apt_job_illegal_read),
      .apt_job_refused_write(apt_job_refused_write),
      .rng_job_ecc_corrected(rng_job_ecc_corrected),
      .fch_job_stale        (fch_job_stale),
      .fch_job_event        (fch_job_event),
      .wre_job_event        (wre_job_event)
  );

  bdn_aperture u_aperture (
      .clk                 (clk),
      .rst_n               (block_rst_n),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .job_desc            (job_desc),
      .job_apt_accept      (job_apt_accept),
      .job_apt_hold        (job_apt_hold),
      .job_apt_parity      (job_apt_parity),
      .apt_cmp_valid       (apt_cmp_valid),
      .apt_cmp_xfer        (apt_cmp_xfer),
      .cmp_apt_ready       (cmp_apt_ready),
      .apt_job_tile_valid  (apt_job_tile_valid),
      .apt_job_tile_pos    (apt_job_tile_pos),
      .apt_fch_valid       (apt_fch_valid),
      .apt_fch_pos         (apt_fch_pos),
      .fch_apt_ready       (fch_apt_ready),
      .fch_apt_route_valid (fch_apt_route_valid),
      .fch_apt_route_dcp   (fch_apt_route_dcp),
      .dcp_apt_valid       (dcp_apt_valid),
      .dcp_apt_beat        (dcp_apt_beat),
      .apt_dcp_ready       (apt_dcp_ready),
      .apt_job_fault_valid (apt_job_fault_valid),
      .apt_job_fault       (apt_job_fault),
      .job_apt_fault_ready (job_apt_fault_ready),
      .apt_job_illegal_read(apt_job_illegal_read),
      .apt_job_refused_write(apt_job_refused_write),
      .apt_job_idle        (apt_job_idle)
  );

  bdn_compressor u_compressor (
      .clk          (clk),
      .rst_n        (block_rst_n),
      .job_desc     (job_desc),
      .apt_cmp_valid(apt_cmp_valid),
      .apt_cmp_xfer (apt_cmp_xfer),
      .cmp_apt_ready(cmp_apt_ready),
      .cmp_wre_valid(cmp_wre_valid),
      .cmp_wre_word (cmp_wre_word),
      .wre_cmp_ready(wre_cmp_ready),
      .cmp_job_idle (cmp_job_idle)
  );

  bdn_write_engine u_write_engine (
      .clk                (clk),
      .rst_n              (block_rst_n),
      .job_desc           (job_desc),
      .job_abort          (job_abort),
      .job_abort_issue    (job_abort_issue),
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
      .wre_job_event      (wre_job_event),
      .job_wre_fault_ready(job_wre_fault_ready),
      .wre_job_idle       (wre_job_idle)
  );

  bdn_header_mgr u_header_mgr (
      .clk                 (clk),
      .rst_n               (block_rst_n),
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
      .fch_hdr_beat_valid  (fch_hdr_beat_valid),
      .fch_hdr_beat        (fch_hdr_beat),
      .fch_hdr_lookup_valid(fch_hdr_lookup_valid),
      .fch_hdr_lookup_pos  (fch_hdr_lookup_pos),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .hdr_job_fault_valid (hdr_job_fault_valid),
      .hdr_job_fault       (hdr_job_fault),
      .job_hdr_fault_ready (job_hdr_fault_ready),
      .hdr_job_idle        (hdr_job_idle)
  );

  bdn_ring u_ring (
      .clk                    (clk),
      .rst_n                  (block_rst_n),
      .job_desc               (job_desc),
      .job_start              (job_start),
      .fch_rng_index_rd_valid (fch_rng_index_rd_valid),
      .fch_rng_index_rd_pos   (fch_rng_index_rd_pos),
      .fch_rng_index_rd_demand(fch_rng_index_rd_demand),
      .rng_fch_index_rd_valid (rng_fch_index_rd_valid),
      .rng_fch_index_rd_result(rng_fch_index_rd_result),
      .fch_rng_index_wr_valid (fch_rng_index_wr_valid),
      .fch_rng_index_wr_pos   (fch_rng_index_wr_pos),
      .fch_rng_index_wr_entry (fch_rng_index_wr_entry),
      .fch_rng_index_wr_walk  (fch_rng_index_wr_walk),
      .rng_fch_window_first   (rng_fch_window_first),
      .rng_fch_tail_row       (rng_fch_tail_row),
      .fch_rng_alloc_valid    (fch_rng_alloc_valid),
      .fch_rng_alloc_plane    (fch_rng_alloc_plane),
      .fch_rng_alloc_row      (fch_rng_alloc_row),
      .fch_rng_alloc_sectors  (fch_rng_alloc_sectors),
      .rng_fch_alloc_ready    (rng_fch_alloc_ready),
      .rng_fch_alloc_sector   (rng_fch_alloc_sector),
      .fch_rng_free_valid     (fch_rng_free_valid),
      .fch_rng_free_plane     (fch_rng_free_plane),
      .fch_rng_free_upto      (fch_rng_free_upto),
      .rng_fch_free_ready     (rng_fch_free_ready),
      .fch_rng_fill_valid     (fch_rng_fill_valid),
      .fch_rng_fill_word      (fch_rng_fill_word),
      .rng_fch_fill_ready     (rng_fch_fill_ready),
      .rng_fch_fill_written   (rng_fch_fill_written),
      .fch_rng_load_valid     (fch_rng_load_valid),
      .fch_rng_load_request   (fch_rng_load_request),
      .rng_fch_load_ready     (rng_fch_load_ready),
      .rng_dcp_word_valid     (rng_dcp_word_valid),
      .rng_dcp_word           (rng_dcp_word),
      .rng_job_ecc_corrected  (rng_job_ecc_corrected)
  );

  bdn_fetch u_fetch (
      .clk                    (clk),
      .rst_n                  (block_rst_n),
      .job_desc               (job_desc),
      .job_active             (job_active),
      .job_start              (job_start),
      .job_drain              (job_drain),
      .job_abort              (job_abort),
      .job_abort_issue        (job_abort_issue),
      .apt_fch_valid          (apt_fch_valid),
      .apt_fch_pos            (apt_fch_pos),
      .fch_apt_ready          (fch_apt_ready),
      .fch_apt_route_valid    (fch_apt_route_valid),
      .fch_apt_route_dcp      (fch_apt_route_dcp),
      .fch_hdr_beat_valid     (fch_hdr_beat_valid),
      .fch_hdr_beat           (fch_hdr_beat),
      .fch_hdr_lookup_valid   (fch_hdr_lookup_valid),
      .fch_hdr_lookup_pos     (fch_hdr_lookup_pos),
      .hdr_fch_lookup_valid   (hdr_fch_lookup_valid),
      .hdr_fch_lookup         (hdr_fch_lookup),
      .fch_rng_index_rd_valid (fch_rng_index_rd_valid),
      .fch_rng_index_rd_pos   (fch_rng_index_rd_pos),
      .fch_rng_index_rd_demand(fch_rng_index_rd_demand),
      .rng_fch_index_rd_valid (rng_fch_index_rd_valid),
      .rng_fch_index_rd_result(rng_fch_index_rd_result),
      .fch_rng_index_wr_valid (fch_rng_index_wr_valid),
      .fch_rng_index_wr_pos   (fch_rng_index_wr_pos),
      .fch_rng_index_wr_entry (fch_rng_index_wr_entry),
      .fch_rng_index_wr_walk  (fch_rng_index_wr_walk),
      .rng_fch_window_first   (rng_fch_window_first),
      .rng_fch_tail_row       (rng_fch_tail_row),
      .fch_rng_alloc_valid    (fch_rng_alloc_valid),
      .fch_rng_alloc_plane    (fch_rng_alloc_plane),
      .fch_rng_alloc_row      (fch_rng_alloc_row),
      .fch_rng_alloc_sectors  (fch_rng_alloc_sectors),
      .rng_fch_alloc_ready    (rng_fch_alloc_ready),
      .rng_fch_alloc_sector   (rng_fch_alloc_sector),
      .fch_rng_free_valid     (fch_rng_free_valid),
      .fch_rng_free_plane     (fch_rng_free_plane),
      .fch_rng_free_upto      (fch_rng_free_upto),
      .rng_fch_free_ready     (rng_fch_free_ready),
      .fch_rng_fill_valid     (fch_rng_fill_valid),
      .fch_rng_fill_word      (fch_rng_fill_word),
      .rng_fch_fill_ready     (rng_fch_fill_ready),
      .rng_fch_fill_written   (rng_fch_fill_written),
      .fch_rng_load_valid     (fch_rng_load_valid),
      .fch_rng_load_request   (fch_rng_load_request),
      .rng_fch_load_ready     (rng_fch_load_ready),
      .fch_dcp_valid          (fch_dcp_valid),
      .fch_dcp_dispatch       (fch_dcp_dispatch),
      .dcp_fch_ready          (dcp_fch_ready),
      .fch_dcp_word_valid     (fch_dcp_word_valid),
      .fch_dcp_word           (fch_dcp_word),
      .dcp_fch_load_done      (dcp_fch_load_done),
      .dcp_fch_mark_valid     (dcp_fch_mark_valid),
      .dcp_fch_mark_pos       (dcp_fch_mark_pos),
      .dcp_fch_mark_cause     (dcp_fch_mark_cause),
      .dcp_fch_verify_valid   (dcp_fch_verify_valid),
      .dcp_fch_verify         (dcp_fch_verify),
      .fch_dcp_verify_ready   (fch_dcp_verify_ready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .fch_job_fault_valid    (fch_job_fault_valid),
      .fch_job_fault          (fch_job_fault),
      .job_fch_fault_ready    (job_fch_fault_ready),
      .fch_job_stale          (fch_job_stale),
      .fch_job_event          (fch_job_event),
      .fch_job_idle           (fch_job_idle)
  );

  // Decompressors
  for (genvar unit = 0; unit < DECOMPRESSORS; unit++) begin : g_decompressor
    bdn_decompressor u_decompressor (
        .clk                (clk),
        .rst_n              (block_rst_n),
        .job_desc           (job_desc),
        .fch_dcp_valid      (fch_dcp_valid[unit]),
        .fch_dcp_dispatch   (fch_dcp_dispatch[unit]),
        .dcp_fch_ready      (dcp_fch_ready[unit]),
        .rng_dcp_word_valid (rng_dcp_word_valid[unit]),
        .rng_dcp_word       (rng_dcp_word[unit]),
        .fch_dcp_word_valid (fch_dcp_word_valid[unit]),
        .fch_dcp_word       (fch_dcp_word[unit]),
        .dcp_fch_load_done  (dcp_fch_load_done[unit]),
        .dcp_fch_mark_valid (dcp_fch_mark_valid[unit]),
        .dcp_fch_mark_pos   (dcp_fch_mark_pos[unit]),
        .dcp_fch_mark_cause (dcp_fch_mark_cause[unit]),
        .dcp_fch_verify_valid(dcp_fch_verify_valid[unit]),
        .dcp_fch_verify     (dcp_fch_verify[unit]),
        .fch_dcp_verify_ready(fch_dcp_verify_ready[unit]),
        .dcp_job_fault_valid(dcp_job_fault_valid[unit]),
        .dcp_job_fault      (dcp_job_fault[unit]),
        .job_dcp_fault_ready(job_dcp_fault_ready[unit]),
        .dcp_apt_valid      (dcp_apt_valid[unit]),
        .dcp_apt_beat       (dcp_apt_beat[unit]),
        .apt_dcp_ready      (apt_dcp_ready[unit]),
        .dcp_job_idle       (dcp_job_idle[unit])
    );
  end

endmodule
