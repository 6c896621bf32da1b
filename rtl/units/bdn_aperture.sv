// Codec AXI4 slave aperture, a write half toward the compressor and a read
// half toward the fetch engine and the decompressors. Address bit 25 names
// the frame parity of each burst, and each half sees the job as accepting,
// holding or refusing that burst depending on whether it matches the active
// job's parity.

module bdn_aperture
  import bdn_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic          [   CODEC_ID_W-1:0] s_axi_awid,
    input  logic          [   APT_ADDR_W-1:0] s_axi_awaddr,
    input  logic          [              7:0] s_axi_awlen,
    input  logic          [              2:0] s_axi_awsize,
    input  logic          [              1:0] s_axi_awburst,
    input  logic                              s_axi_awvalid,
    output logic                              s_axi_awready,
    input  logic          [   AXI_DATA_W-1:0] s_axi_wdata,
    input  logic          [   AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                              s_axi_wlast,
    input  logic                              s_axi_wvalid,
    output logic                              s_axi_wready,
    output logic          [   CODEC_ID_W-1:0] s_axi_bid,
    output logic          [              1:0] s_axi_bresp,
    output logic                              s_axi_bvalid,
    input  logic                              s_axi_bready,
    input  logic          [   CODEC_ID_W-1:0] s_axi_arid,
    input  logic          [   APT_ADDR_W-1:0] s_axi_araddr,
    input  logic          [              7:0] s_axi_arlen,
    input  logic          [              2:0] s_axi_arsize,
    input  logic          [              1:0] s_axi_arburst,
    input  logic                              s_axi_arvalid,
    output logic                              s_axi_arready,
    output logic          [   CODEC_ID_W-1:0] s_axi_rid,
    output logic          [   AXI_DATA_W-1:0] s_axi_rdata,
    output logic          [              1:0] s_axi_rresp,
    output logic                              s_axi_rlast,
    output logic                              s_axi_rvalid,
    input  logic                              s_axi_rready,
    input  job_desc_t                         job_desc,
    input  logic                              job_apt_accept,
    input  logic                              job_apt_hold,
    input  logic                              job_apt_parity,
    output logic                              apt_cmp_valid,
    output tile_xfer_t                        apt_cmp_xfer,
    input  logic                              cmp_apt_ready,
    output logic                              apt_job_tile_valid,
    output tile_pos_t                         apt_job_tile_pos,
    output logic                              apt_fch_valid,
    output tile_pos_t                         apt_fch_pos,
    input  logic                              fch_apt_ready,
    input  logic                              fch_apt_route_valid,
    input  logic                              fch_apt_route_dcp,
    input  logic          [DECOMPRESSORS-1:0] dcp_apt_valid,
    input  read_beat_t    [DECOMPRESSORS-1:0] dcp_apt_beat,
    output logic          [DECOMPRESSORS-1:0] apt_dcp_ready,
    output logic                              apt_job_fault_valid,
    output fault_record_t                     apt_job_fault,
    input  logic                              job_apt_fault_ready,
    output logic                              apt_job_illegal_read,
    output logic                              apt_job_refused_write,
    output logic                              apt_job_idle
);

  localparam int unsigned APT_PARITY_BIT = 25;

  logic write_idle;
  logic read_idle;
  logic refused_write_q;

  // Job state per burst
  logic write_own;
  logic write_accept;
  logic write_hold;
  logic read_own;
  logic read_accept;
  logic read_hold;

  // WLAST is redundant with the AW length, the checker compares them
  /* verilator lint_off UNUSEDSIGNAL */
  logic wlast_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign wlast_unused = s_axi_wlast;

  // Job state per burst
  assign write_own = (s_axi_awaddr[APT_PARITY_BIT] == job_apt_parity);
  assign write_accept = job_apt_accept && write_own;
  assign write_hold = job_apt_hold && !write_accept;
  assign read_own = (s_axi_araddr[APT_PARITY_BIT] == job_apt_parity);
  assign read_accept = job_apt_accept && read_own;
  assign read_hold = job_apt_hold && !read_accept;

  bdn_aperture_write u_write (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axi_awid         (s_axi_awid),
      .s_axi_awaddr       (s_axi_awaddr),
      .s_axi_awlen        (s_axi_awlen),
      .s_axi_awsize       (s_axi_awsize),
      .s_axi_awburst      (s_axi_awburst),
      .s_axi_awvalid      (s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .s_axi_wdata        (s_axi_wdata),
      .s_axi_wstrb        (s_axi_wstrb),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .s_axi_bid          (s_axi_bid),
      .s_axi_bresp        (s_axi_bresp),
      .s_axi_bvalid       (s_axi_bvalid),
      .s_axi_bready       (s_axi_bready),
      .job_desc           (job_desc),
      .burst_accept       (write_accept),
      .burst_hold         (write_hold),
      .apt_cmp_valid      (apt_cmp_valid),
      .apt_cmp_xfer       (apt_cmp_xfer),
      .cmp_apt_ready      (cmp_apt_ready),
      .apt_job_tile_valid (apt_job_tile_valid),
      .apt_job_tile_pos   (apt_job_tile_pos),
      .apt_job_fault_valid(apt_job_fault_valid),
      .apt_job_fault      (apt_job_fault),
      .job_apt_fault_ready(job_apt_fault_ready),
      .write_idle         (write_idle)
  );

  bdn_aperture_read u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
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
      .burst_accept        (read_accept),
      .burst_hold          (read_hold),
      .apt_fch_valid       (apt_fch_valid),
      .apt_fch_pos         (apt_fch_pos),
      .fch_apt_ready       (fch_apt_ready),
      .fch_apt_route_valid (fch_apt_route_valid),
      .fch_apt_route_dcp   (fch_apt_route_dcp),
      .dcp_apt_valid       (dcp_apt_valid),
      .dcp_apt_beat        (dcp_apt_beat),
      .apt_dcp_ready       (apt_dcp_ready),
      .apt_job_illegal_read(apt_job_illegal_read),
      .read_idle           (read_idle)
  );

  assign apt_job_idle = write_idle && read_idle;

  // Write answered with SLVERR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refused_write_q <= 1'b0;
    else refused_write_q <= s_axi_bvalid && s_axi_bready && (s_axi_bresp == AXI_RESP_SLVERR);
  end

  assign apt_job_refused_write = refused_write_q;

endmodule
