// Assertions on the codec aperture, bound into every bdn_aperture

// Assertions sample rst_n through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_aperture_check
  import bdn_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            s_axi_awvalid,
    input logic                                            s_axi_awparity,
    input logic                                            s_axi_awready,
    input logic                                            s_axi_wvalid,
    input logic                                            s_axi_wready,
    input logic                                            s_axi_wlast,
    input logic          [                 CODEC_ID_W-1:0] s_axi_bid,
    input logic          [                            1:0] s_axi_bresp,
    input logic                                            s_axi_bvalid,
    input logic                                            s_axi_bready,
    input logic                                            s_axi_arvalid,
    input logic                                            s_axi_arparity,
    input logic                                            s_axi_arready,
    input logic          [                 CODEC_ID_W-1:0] s_axi_rid,
    input logic          [                 AXI_DATA_W-1:0] s_axi_rdata,
    input logic          [                            1:0] s_axi_rresp,
    input logic                                            s_axi_rlast,
    input logic                                            s_axi_rvalid,
    input logic                                            s_axi_rready,
    input logic                                            depth10,
    input logic                                            job_apt_accept,
    input logic                                            job_apt_hold,
    input logic                                            job_apt_parity,
    input logic                                            write_accept,
    input logic                                            read_legal,
    input logic                                            apt_cmp_valid,
    input tile_xfer_t                                      apt_cmp_xfer,
    input logic                                            cmp_apt_ready,
    input logic                                            apt_fch_valid,
    input tile_pos_t                                       apt_fch_pos,
    input logic                                            fch_apt_ready,
    input logic                                            fch_apt_route_valid,
    input logic          [              DECOMPRESSORS-1:0] dcp_apt_valid,
    input read_beat_t    [              DECOMPRESSORS-1:0] dcp_apt_beat,
    input logic          [              DECOMPRESSORS-1:0] apt_dcp_ready,
    input logic                                            apt_job_fault_valid,
    input fault_record_t                                   apt_job_fault,
    input logic                                            job_apt_fault_ready,
    input logic                                            write_fault_wait,
    input logic          [                            8:0] write_beats_left,
    input logic          [$clog2(READS_OUTSTANDING+1)-1:0] read_outstanding,
    input logic          [$clog2(READS_OUTSTANDING+1)-1:0] route_count
);

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset checks start from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  logic [2:0] xfer_count_q;
  logic [DECOMPRESSORS-1:0][3:0] dcp_beat_q;
  logic cmp_fire;

  assign cmp_fire = apt_cmp_valid && cmp_apt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_count_q <= '0;
      dcp_beat_q   <= '0;
    end else begin
      if (cmp_fire) xfer_count_q <= apt_cmp_xfer.last ? '0 : xfer_count_q + 1'b1;
      for (int d = 0; d < DECOMPRESSORS; d++) begin
        if (dcp_apt_valid[d] && apt_dcp_ready[d]) begin
          dcp_beat_q[d] <= dcp_apt_beat[d].last ? '0 : dcp_beat_q[d] + 1'b1;
        end
      end
    end
  end

  // Reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !s_axi_bvalid && !s_axi_rvalid && !apt_cmp_valid &&
                   !apt_fch_valid && !apt_job_fault_valid && !s_axi_awready && !s_axi_wready &&
                   !s_axi_arready);

  // Held outputs
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));
  a_cmp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apt_cmp_valid && !cmp_apt_ready |=> apt_cmp_valid && $stable(
      apt_cmp_xfer
  ));
  a_fch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apt_fch_valid && !fch_apt_ready |=> apt_fch_valid && $stable(
      apt_fch_pos
  ));
  a_fault_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apt_job_fault_valid && !job_apt_fault_ready |=> apt_job_fault_valid && $stable(
      apt_job_fault
  ));

  // Job state and frame parity
  a_hold_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_apt_hold && !job_apt_accept |-> !s_axi_awready && !s_axi_arready);
  a_hold_other_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_apt_hold && s_axi_awvalid && s_axi_awparity != job_apt_parity |->
                   !s_axi_awready);
  a_hold_other_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
                   job_apt_hold && s_axi_arvalid && s_axi_arparity != job_apt_parity |->
                   !s_axi_arready);
  a_refuse_other_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_awvalid && s_axi_awready && s_axi_awparity != job_apt_parity |->
                   !write_accept);
  a_refuse_other_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_arvalid && s_axi_arready && s_axi_arparity != job_apt_parity |->
                   !read_legal);
  a_accept_own_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_awvalid && s_axi_awready |->
                   write_accept == (job_apt_accept && s_axi_awparity == job_apt_parity));

  // Compressor transfers: eight per data tile, one per invalidation
  a_xfer_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_fire |-> (apt_cmp_xfer.last == (apt_cmp_xfer.invalidate || xfer_count_q == 3'd7)) &&
      (!apt_cmp_xfer.invalidate || xfer_count_q == '0));
  a_invalidate_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_fire && apt_cmp_xfer.invalidate |-> apt_cmp_xfer.samples == '0);

  // Codec W beats end where the AW length says
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axi_wvalid && s_axi_wready |-> s_axi_wlast == (write_beats_left == 9'd1));

  // Read tiles and routes
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) read_outstanding <= 6'(READS_OUTSTANDING));
  a_route_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fch_apt_route_valid |-> route_count < 6'(READS_OUTSTANDING));
  a_route_bound :
  assert property (@(posedge clk) disable iff (!rst_n) route_count <= read_outstanding);

  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_dcp
    a_dcp_last :
    assert property (@(posedge clk) disable iff (!rst_n)
                     dcp_apt_valid[d] && apt_dcp_ready[d] |-> dcp_apt_beat[d].last ==
        (dcp_beat_q[d] == (depth10 ? 4'd15 : 4'd7)));
  end

  // A burst held in setup by a full fault queue, counted once per burst
  c_write_fault_wait :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(write_fault_wait));

endmodule

bind bdn_aperture bdn_aperture_check u_aperture_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awparity     (s_axi_awaddr[APT_PARITY_BIT]),
    .s_axi_awready      (s_axi_awready),
    .s_axi_wvalid       (s_axi_wvalid),
    .s_axi_wready       (s_axi_wready),
    .s_axi_wlast        (s_axi_wlast),
    .s_axi_bid          (s_axi_bid),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arparity     (s_axi_araddr[APT_PARITY_BIT]),
    .s_axi_arready      (s_axi_arready),
    .s_axi_rid          (s_axi_rid),
    .s_axi_rdata        (s_axi_rdata),
    .s_axi_rresp        (s_axi_rresp),
    .s_axi_rlast        (s_axi_rlast),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .depth10            (job_desc.depth10),
    .job_apt_accept     (job_apt_accept),
    .job_apt_hold       (job_apt_hold),
    .job_apt_parity     (job_apt_parity),
    .write_accept       (u_write.aw_push_entry.accept),
    .read_legal         (u_read.burst_push_entry.legal),
    .apt_cmp_valid      (apt_cmp_valid),
    .apt_cmp_xfer       (apt_cmp_xfer),
    .cmp_apt_ready      (cmp_apt_ready),
    .apt_fch_valid      (apt_fch_valid),
    .apt_fch_pos        (apt_fch_pos),
    .fch_apt_ready      (fch_apt_ready),
    .fch_apt_route_valid(fch_apt_route_valid),
    .dcp_apt_valid      (dcp_apt_valid),
    .dcp_apt_beat       (dcp_apt_beat),
    .apt_dcp_ready      (apt_dcp_ready),
    .apt_job_fault_valid(apt_job_fault_valid),
    .apt_job_fault      (apt_job_fault),
    .job_apt_fault_ready(job_apt_fault_ready),
    .write_fault_wait   (u_write.state_q == u_write.BURST_SETUP && !u_write.fault_push_ready),
    .write_beats_left   (u_write.beats_left_q),
    .read_outstanding   (u_read.outstanding_q),
    .route_count        (u_read.route_count)
);
