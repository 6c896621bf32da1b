// Cover points of the test plan at the block level

module bdn_tb_cover
  import bdn_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             job_start,
    input logic                             traffic,
    input logic                             log_pushed,
    input fault_cause_e                     log_cause,
    input logic                             log_dropped,
    input logic                             conceal_slverr_mode,
    input logic         [DECOMPRESSORS-1:0] dispatch_valid,
    input logic         [DECOMPRESSORS-1:0] dispatch_ready,
    input dispatch_t    [DECOMPRESSORS-1:0] dispatch,
    input fetch_event_t                     fetch_event,
    input logic                             stale,
    input logic         [     TRACKERS-1:0] tracker_busy,
    input logic         [     TRACKERS-1:0] tracker_quarantine,
    input logic                             miss_stall,
    input logic                             region_stall,
    input logic                             region_plane,
    input logic                             alloc_fire,
    input logic                             alloc_plane,
    input logic         [     SECTOR_W+1:0] alloc_past_end,
    input logic                             window_skip,
    input logic                             marker_push,
    input logic                             marker_plane,
    input logic         [              1:0] marker_waiting,
    input logic         [              1:0] marker_active,
    input logic                             verify_decide,
    input logic                             verify_failed,
    input logic                             verify_crc_match,
    input logic                             header_ack_valid,
    input logic                             header_ack_ready,
    input data_ack_t                        header_ack
);

  // Concealed dispatches. The SLVERR of the concealment mode is added at the
  // decompressor's output, so the dispatch alone does not show it.
  logic conceal_plain;
  logic conceal_slverr;

  always_comb begin
    conceal_plain  = 1'b0;
    conceal_slverr = 1'b0;
    for (int unit = 0; unit < DECOMPRESSORS; unit++) begin
      if (dispatch_valid[unit] && dispatch_ready[unit] && dispatch[unit].source == SOURCE_CONCEAL) begin
        if (dispatch[unit].slverr || conceal_slverr_mode) conceal_slverr = 1'b1;
        else conceal_plain = 1'b1;
      end
    end
  end

  // Traffic seen in the two cycles before a reset. The history has no reset
  // of its own, because it must still hold the cycles before the reset edge.
  logic [1:0] traffic_history_q = '0;

  always_ff @(posedge clk) traffic_history_q <= {traffic_history_q[0], rst_n && traffic};

  // Every point but the last one counts only out of reset. Flops start from
  // random values, and before the first reset edge they can look like an event.

  // Fault causes logged
  c_cause_crc :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_CRC);
  c_cause_length :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_LENGTH);
  c_cause_header :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_HEADER);
  c_cause_header_tag :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_HEADER_TAG);
  c_cause_ecc :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_ECC);
  c_cause_read_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_READ_TIMEOUT);
  c_cause_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_READ_ERROR);
  c_cause_header_read :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_HEADER_READ);
  c_cause_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_WRITE_ERROR);
  c_cause_write_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_WRITE_TIMEOUT);
  c_cause_header_write :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_HEADER_WRITE);
  c_cause_partial_write :
  cover property (@(posedge clk) disable iff (!rst_n) log_pushed && log_cause == CAUSE_PARTIAL_WRITE);
  c_fault_log_full :
  cover property (@(posedge clk) disable iff (!rst_n) log_dropped);

  // Read path outcomes
  c_conceal :
  cover property (@(posedge clk) disable iff (!rst_n) conceal_plain);
  c_conceal_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) conceal_slverr);
  c_merge :
  cover property (@(posedge clk) disable iff (!rst_n) fetch_event.tile_merged);
  c_stale_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) stale);
  c_trackers_busy :
  cover property (@(posedge clk) disable iff (!rst_n) tracker_busy == '1);
  c_miss_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) miss_stall);

  // Verify read outcomes
  c_verify_header :
  cover property (@(posedge clk) disable iff (!rst_n) verify_decide && !verify_failed && verify_crc_match);
  c_verify_length :
  cover property (@(posedge clk) disable iff (!rst_n) verify_decide && !verify_failed && !verify_crc_match);
  c_verify_failed :
  cover property (@(posedge clk) disable iff (!rst_n) verify_decide && verify_failed);

  // Ring regions and windows
  c_straddle_luma :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_plane == PLANE_LUMA && !alloc_past_end[SECTOR_W+1] && alloc_past_end != '0);
  c_straddle_chroma :
  cover property (@(posedge clk) disable iff (!rst_n)
      alloc_fire && alloc_plane == PLANE_CHROMA && !alloc_past_end[SECTOR_W+1] && alloc_past_end != '0);
  c_region_full_luma :
  cover property (@(posedge clk) disable iff (!rst_n) region_stall && region_plane == PLANE_LUMA);
  c_region_full_chroma :
  cover property (@(posedge clk) disable iff (!rst_n) region_stall && region_plane == PLANE_CHROMA);
  c_window_skip :
  cover property (@(posedge clk) disable iff (!rst_n) window_skip);
  c_marker_replaced :
  cover property (@(posedge clk) disable iff (!rst_n)
      marker_push && marker_waiting[marker_plane] && marker_active[marker_plane]);

  // Write side
  c_header_invalidated :
  cover property (@(posedge clk) disable iff (!rst_n)
      header_ack_valid && header_ack_ready && header_ack.header.mode == MODE_INVALID);

  // Job boundaries
  c_job_switch_reads :
  cover property (@(posedge clk) disable iff (!rst_n) job_start && (tracker_busy | tracker_quarantine) != '0);
  c_reset_traffic :
  cover property (@(posedge clk) !rst_n && traffic_history_q != '0);

endmodule
