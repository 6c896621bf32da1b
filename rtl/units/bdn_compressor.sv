// Compressor. Incoming tiles are captured into a small ring of tile slots,
// then four row lanes scan a slot one column per clock, so a tile takes 32
// cycles and the next one starts right behind it. The assembler takes the
// finished tiles in order and streams each record to the write engine. A slot
// is held until its record is built, because raw and constant records are
// taken from the samples.

module bdn_compressor
  import bdn_pkg::*;
#(
    parameter int unsigned TILE_SLOTS = 3,
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned ROWS = TILE_ROWS,
    parameter int unsigned SAMPLE_BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    parameter int unsigned K_START_NARROW = K_START_8,
    parameter int unsigned K_START_WIDE = K_START_10,
    parameter int unsigned K_MAX_NARROW = K_MAX_8,
    parameter int unsigned K_MAX_WIDE = K_MAX_10,
    parameter int unsigned ESCAPE = UNARY_MAX,
    // Samples taken from each transfer, fewer than a row
    parameter int unsigned BEAT = BEAT_SAMPLES,
    parameter int unsigned LANE_HALF_WORDS = 8
) (
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the depth and the target tag matter here
    input  job_desc_t    job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         apt_cmp_valid,
    input  tile_xfer_t   apt_cmp_xfer,
    output logic         cmp_apt_ready,
    output logic         cmp_wre_valid,
    output record_word_t cmp_wre_word,
    input  logic         wre_cmp_ready,
    output logic         cmp_job_idle
);

  localparam int unsigned TILE_SLOT_W = (TILE_SLOTS > 1) ? $clog2(TILE_SLOTS) : 1;
  localparam int unsigned XFER_W = $clog2(ROWS * COLS / BEAT);
  localparam int unsigned COLUMN_W = $clog2(COLS);
  localparam int unsigned BEAT_W = $clog2(BEAT);
  localparam int unsigned ROW_XFER_W = COLUMN_W - BEAT_W;
  localparam int unsigned ROW_INDEX_W = XFER_W - ROW_XFER_W;
  localparam int unsigned LANE_ADDR_W = $clog2(LANE_HALF_WORDS) + 1;
  localparam int unsigned LANE_HALVES = 2;
  localparam logic [SAMPLE_BITS-1:0] MASK_NARROW = SAMPLE_BITS'((1 << DEPTH_NARROW) - 1);
  localparam logic [SAMPLE_BITS-1:0] MASK_WIDE = SAMPLE_BITS'((1 << DEPTH_WIDE) - 1);

  typedef logic [ROWS-1:0][COLS-1:0][SAMPLE_BITS-1:0] tile_samples_t;

  typedef struct packed {
    logic [TILE_SLOT_W-1:0] slot;
    logic                   half;
  } lane_tag_t;

  typedef struct packed {
    logic [TILE_SLOT_W-1:0]        slot;
    logic                          half;
    logic                          invalidate;
    logic [ROWS-1:0][LENGTH_W-1:0] length;
  } lane_result_t;

  function automatic logic [TILE_SLOT_W-1:0] slot_next(input logic [TILE_SLOT_W-1:0] slot);
    return (slot == TILE_SLOT_W'(TILE_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Tile slots
  tile_samples_t                                    slot_samples_q         [TILE_SLOTS];
  tile_pos_t                                        slot_pos_q             [TILE_SLOTS];
  logic          [ TILE_SLOTS-1:0]                  slot_full_q;
  logic          [ TILE_SLOTS-1:0]                  slot_scanned_q;
  logic          [ TILE_SLOTS-1:0]                  slot_invalidate_q;
  logic          [ TILE_SLOTS-1:0]                  slot_constant_q;

  // Capture
  logic                                             accept_q;
  logic          [TILE_SLOT_W-1:0]                  capture_slot_q;
  logic          [     XFER_W-1:0]                  capture_xfer_q;
  logic          [SAMPLE_BITS-1:0]                  capture_even_q;
  logic          [SAMPLE_BITS-1:0]                  capture_odd_q;
  logic                                             capture_constant_q;
  logic                                             apt_fire;
  logic                                             capture_last;
  logic                                             capture_invalidate;
  logic          [       BEAT-1:0][SAMPLE_BITS-1:0] capture_samples;
  logic          [SAMPLE_BITS-1:0]                  capture_reference_even;
  logic          [SAMPLE_BITS-1:0]                  capture_reference_odd;
  logic                                             capture_beat_constant;
  logic                                             capture_tile_constant;
  logic          [ROW_INDEX_W-1:0]                  capture_row;
  logic          [ ROW_XFER_W-1:0]                  capture_column_half;

  assign cmp_apt_ready = accept_q && !slot_full_q[capture_slot_q];
  assign apt_fire = apt_cmp_valid && cmp_apt_ready;
  assign capture_invalidate = apt_cmp_xfer.invalidate;
  assign capture_last = apt_cmp_xfer.last;
  assign capture_row = capture_xfer_q[XFER_W-1:ROW_XFER_W];
  assign capture_column_half = capture_xfer_q[ROW_XFER_W-1:0];

  always_comb begin
    for (int i = 0; i < BEAT; i++) begin
      capture_samples[i] = SAMPLE_BITS'(apt_cmp_xfer.samples[i])
                         & (job_desc.depth10 ? MASK_WIDE : MASK_NARROW);
    end

    if (capture_xfer_q == '0) begin
      capture_reference_even = capture_samples[0];
      capture_reference_odd  = apt_cmp_xfer.pos.plane ? capture_samples[1] : capture_samples[0];
    end else begin
      capture_reference_even = capture_even_q;
      capture_reference_odd  = capture_odd_q;
    end

    capture_beat_constant = 1'b1;
    for (int i = 0; i < BEAT; i += 2) begin
      if (capture_samples[i] != capture_reference_even) capture_beat_constant = 1'b0;
      if (capture_samples[i+1] != capture_reference_odd) capture_beat_constant = 1'b0;
    end
    capture_tile_constant = capture_beat_constant && ((capture_xfer_q == '0) || capture_constant_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      capture_slot_q <= '0;
      capture_xfer_q <= '0;
      capture_even_q <= '0;
      capture_odd_q <= '0;
      capture_constant_q <= 1'b0;
    end else begin
      accept_q <= 1'b1;
      if (apt_fire) begin
        capture_even_q <= capture_reference_even;
        capture_odd_q <= capture_reference_odd;
        capture_constant_q <= capture_tile_constant;
        if (capture_last) begin
          capture_xfer_q <= '0;
          capture_slot_q <= slot_next(capture_slot_q);
        end else begin
          capture_xfer_q <= capture_xfer_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apt_fire && !capture_invalidate) begin
      for (int i = 0; i < BEAT; i++) begin
        slot_samples_q[capture_slot_q][capture_row][{
          capture_column_half, BEAT_W'(i)
        }] <= capture_samples[i];
      end
    end
    if (apt_fire && capture_xfer_q == '0) slot_pos_q[capture_slot_q] <= apt_cmp_xfer.pos;
  end

  // Scan control
  logic                                      scan_active_q;
  logic      [   COLUMN_W-1:0]               scan_column_q;
  logic      [TILE_SLOT_W-1:0]               scan_slot_q;
  logic                                      scan_chroma_q;
  logic                                      scan_half_q;
  logic      [TILE_SLOT_W-1:0]               scan_next_q;
  logic                                      scan_next_half_q;
  logic      [LANE_HALVES-1:0]               lane_half_busy_q;
  logic                                      scan_ready;
  logic                                      scan_start;
  logic                                      scan_invalidate;
  logic                                      lanes_empty;
  logic                                      lane_tag_valid;
  lane_tag_t                                 lane_tag;
  logic                                      lane_done_s6;
  logic      [       ROWS-1:0][LENGTH_W-1:0] lane_length_s6;
  logic                                      asm_scan_release;
  logic                                      asm_scan_release_lanes;
  logic                                      lane_release;
  logic                                      lane_release_half_q;
  logic      [TILE_SLOT_W-1:0]               asm_scan_slot;

  assign scan_ready = slot_full_q[scan_next_q] && !slot_scanned_q[scan_next_q];
  assign scan_start = scan_ready && !slot_invalidate_q[scan_next_q]
                    && !lane_half_busy_q[scan_next_half_q]
                    && (!scan_active_q || scan_column_q == COLUMN_W'(COLS - 1));
  assign lanes_empty = !scan_active_q && !lane_tag_valid;
  assign scan_invalidate = scan_ready && slot_invalidate_q[scan_next_q] && lanes_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_column_q <= '0;
      scan_slot_q <= '0;
      scan_chroma_q <= 1'b0;
      scan_half_q <= 1'b0;
      scan_next_q <= '0;
      scan_next_half_q <= 1'b0;
    end else begin
      if (scan_start) begin
        scan_active_q <= 1'b1;
        scan_column_q <= '0;
        scan_slot_q <= scan_next_q;
        scan_chroma_q <= slot_pos_q[scan_next_q].plane;
        scan_half_q <= scan_next_half_q;
        scan_next_half_q <= !scan_next_half_q;
      end else if (scan_active_q) begin
        if (scan_column_q == COLUMN_W'(COLS - 1)) scan_active_q <= 1'b0;
        scan_column_q <= scan_column_q + 1'b1;
      end
      if (scan_start || scan_invalidate) scan_next_q <= slot_next(scan_next_q);
    end
  end

  // Halves are taken and given back in tile order
  assign lane_release = asm_scan_release && asm_scan_release_lanes;

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= '0;
      slot_scanned_q <= '0;
      slot_invalidate_q <= '0;
      slot_constant_q <= '0;
    end else begin
      for (int s = 0; s < TILE_SLOTS; s++) begin
        if (apt_fire && capture_last && capture_slot_q == TILE_SLOT_W'(s)) begin
          slot_full_q[s] <= 1'b1;
          slot_invalidate_q[s] <= capture_invalidate;
          slot_constant_q[s] <= capture_tile_constant && !capture_invalidate;
        end else if (asm_scan_release && asm_scan_slot == TILE_SLOT_W'(s)) begin
          slot_full_q[s] <= 1'b0;
        end
        if ((scan_start || scan_invalidate) && scan_next_q == TILE_SLOT_W'(s)) begin
          slot_scanned_q[s] <= 1'b1;
        end else if (asm_scan_release && asm_scan_slot == TILE_SLOT_W'(s)) begin
          slot_scanned_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_half_busy_q <= '0;
      lane_release_half_q <= 1'b0;
    end else begin
      for (int h = 0; h < LANE_HALVES; h++) begin
        if (scan_start && scan_next_half_q == 1'(h)) lane_half_busy_q[h] <= 1'b1;
        else if (lane_release && lane_release_half_q == 1'(h)) lane_half_busy_q[h] <= 1'b0;
      end
      if (lane_release) lane_release_half_q <= !lane_release_half_q;
    end
  end

  // Column read
  logic                                 scan_lane_valid_s1;
  logic [COLUMN_W-1:0]                  scan_lane_column_s1;
  logic                                 scan_lane_chroma_s1;
  logic                                 scan_lane_half_s1;
  logic [    ROWS-1:0][SAMPLE_BITS-1:0] scan_lane_sample_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scan_lane_valid_s1 <= 1'b0;
    else scan_lane_valid_s1 <= scan_active_q;
  end

  always_ff @(posedge clk) begin
    if (scan_active_q) begin
      scan_lane_column_s1 <= scan_column_q;
      scan_lane_chroma_s1 <= scan_chroma_q;
      scan_lane_half_s1   <= scan_half_q;
      for (int r = 0; r < ROWS; r++) begin
        scan_lane_sample_s1[r] <= slot_samples_q[scan_slot_q][r][scan_column_q];
      end
    end
  end

  // Lanes
  /* verilator lint_off UNUSEDSIGNAL */
  // Lanes 1 to 3 finish in the same cycle as lane 0, which the checker confirms
  logic [ROWS-1:0] lane_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROWS-1:0] asm_lane_read_enable;
  logic [LANE_ADDR_W-1:0] asm_lane_read_addr;
  logic [ROWS-1:0][WORD_W-1:0] lane_asm_read_data;

  for (genvar r = 0; r < ROWS; r++) begin : g_lane
    bdn_compressor_lane #(
        .FIRST_ROW     (r == 0),
        .COLS          (COLS),
        .HALF_WORDS    (LANE_HALF_WORDS),
        .SAMPLE_BITS   (SAMPLE_BITS),
        .DEPTH_NARROW  (DEPTH_NARROW),
        .DEPTH_WIDE    (DEPTH_WIDE),
        .K_START_NARROW(K_START_NARROW),
        .K_START_WIDE  (K_START_WIDE),
        .K_MAX_NARROW  (K_MAX_NARROW),
        .K_MAX_WIDE    (K_MAX_WIDE),
        .ESCAPE        (ESCAPE)
    ) u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .depth10             (job_desc.depth10),
        .scan_lane_valid_s1  (scan_lane_valid_s1),
        .scan_lane_column_s1 (scan_lane_column_s1),
        .scan_lane_chroma_s1 (scan_lane_chroma_s1),
        .scan_lane_half_s1   (scan_lane_half_s1),
        .scan_lane_sample_s1 (scan_lane_sample_s1[r]),
        .scan_lane_above_s1  (scan_lane_sample_s1[(r==0)?0 : r-1]),
        .lane_scan_done_s6   (lane_done[r]),
        .lane_scan_length_s6 (lane_length_s6[r]),
        .asm_lane_read_enable(asm_lane_read_enable[r]),
        .asm_lane_read_addr  (asm_lane_read_addr),
        .lane_asm_read_data  (lane_asm_read_data[r])
    );
  end

  // The lanes run in lockstep and lane 0 speaks for all of them
  assign lane_done_s6 = lane_done[0];

  /* verilator lint_off PINCONNECTEMPTY */
  bdn_fifo #(
      .WIDTH($bits(lane_tag_t)),
      .DEPTH(LANE_HALVES)
  ) u_lane_tag (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(scan_start),
      .push_data ({scan_next_q, scan_next_half_q}),
      .push_ready(),
      .pop_valid (lane_tag_valid),
      .pop_data  (lane_tag),
      .pop_ready (lane_done_s6),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Finished tiles in order
  lane_result_t result_push;
  lane_result_t lane_result;
  logic         result_valid;
  logic         result_pop;
  logic         result_idle;

  always_comb begin
    result_push.slot = lane_done_s6 ? lane_tag.slot : scan_next_q;
    result_push.half = lane_tag.half;
    result_push.invalidate = !lane_done_s6;
    result_push.length = lane_length_s6;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // One entry per tile slot, so the queue never overflows
  bdn_fifo #(
      .WIDTH($bits(lane_result_t)),
      .DEPTH(TILE_SLOTS)
  ) u_result (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lane_done_s6 || scan_invalidate),
      .push_data (result_push),
      .push_ready(),
      .pop_valid (result_valid),
      .pop_data  (lane_result),
      .pop_ready (result_pop),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Assembler
  logic asm_idle;

  bdn_compressor_assembler #(
      .TILE_SLOT_W (TILE_SLOT_W),
      .LANE_ADDR_W (LANE_ADDR_W),
      .COLS        (COLS),
      .ROWS        (ROWS),
      .SAMPLE_BITS (SAMPLE_BITS),
      .DEPTH_NARROW(DEPTH_NARROW),
      .DEPTH_WIDE  (DEPTH_WIDE)
  ) u_assembler (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .depth10               (job_desc.depth10),
      .target_tag            (job_desc.target_tag),
      .scan_asm_valid        (result_valid),
      .scan_asm_slot         (lane_result.slot),
      .scan_asm_half         (lane_result.half),
      .scan_asm_invalidate   (lane_result.invalidate),
      .scan_asm_length       (lane_result.length),
      .asm_scan_ready        (result_pop),
      .asm_scan_slot         (asm_scan_slot),
      .scan_asm_samples      (slot_samples_q[asm_scan_slot]),
      .scan_asm_pos          (slot_pos_q[asm_scan_slot]),
      .scan_asm_constant     (slot_constant_q[asm_scan_slot]),
      .asm_scan_release      (asm_scan_release),
      .asm_scan_release_lanes(asm_scan_release_lanes),
      .asm_lane_read_enable  (asm_lane_read_enable),
      .asm_lane_read_addr    (asm_lane_read_addr),
      .lane_asm_read_data    (lane_asm_read_data),
      .cmp_wre_valid         (cmp_wre_valid),
      .cmp_wre_word          (cmp_wre_word),
      .wre_cmp_ready         (wre_cmp_ready),
      .asm_scan_idle         (asm_idle)
  );

  assign result_idle  = !result_valid;
  assign cmp_job_idle = (slot_full_q == '0) && (capture_xfer_q == '0) && result_idle && asm_idle;

endmodule
