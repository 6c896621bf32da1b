// One row lane of the compressor. It takes one sample of its row per clock
// together with the sample above, predicts it with MED, maps the residual and
// Rice codes it a pair at a time. Pair codes are packed into the words of the
// lane's substream buffer, which holds two tiles so that the assembler can
// read one tile while the lane writes the next. The sizes and Rice constants
// are parameters so that the round-trip proof can run a small tile, and the
// defaults give the block's lane.

module bdn_compressor_lane
  import bdn_pkg::*;
#(
    parameter bit FIRST_ROW = 1'b0,
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned HALF_WORDS = 8,
    parameter int unsigned SAMPLE_BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    parameter int unsigned K_START_NARROW = K_START_8,
    parameter int unsigned K_START_WIDE = K_START_10,
    parameter int unsigned K_MAX_NARROW = K_MAX_8,
    parameter int unsigned K_MAX_WIDE = K_MAX_10,
    parameter int unsigned ESCAPE = UNARY_MAX,
    parameter int unsigned WORD_BITS = WORD_W,
    localparam int unsigned COLUMN_W = $clog2(COLS),
    localparam int unsigned WORD_ADDR_W = $clog2(HALF_WORDS),
    localparam int unsigned ADDR_W = WORD_ADDR_W + 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   depth10,
    input  logic                   scan_lane_valid_s1,
    input  logic [   COLUMN_W-1:0] scan_lane_column_s1,
    input  logic                   scan_lane_chroma_s1,
    input  logic                   scan_lane_half_s1,
    input  logic [SAMPLE_BITS-1:0] scan_lane_sample_s1,
    input  logic [SAMPLE_BITS-1:0] scan_lane_above_s1,
    output logic                   lane_scan_done_s6,
    output logic [   LENGTH_W-1:0] lane_scan_length_s6,
    input  logic                   asm_lane_read_enable,
    input  logic [     ADDR_W-1:0] asm_lane_read_addr,
    output logic [  WORD_BITS-1:0] lane_asm_read_data
);

  localparam int unsigned PAIR_W = 2 * (ESCAPE + SAMPLE_BITS);
  localparam int unsigned PAIR_LENGTH_W = $clog2(PAIR_W + 1);
  localparam int unsigned UNARY_W = 2 * ESCAPE;
  localparam int unsigned UNARY_LENGTH_W = $clog2(UNARY_W + 1);
  localparam int unsigned QUOTIENT_W = $clog2(ESCAPE + 1);
  localparam int unsigned PACK_W = WORD_BITS + PAIR_W;
  localparam int unsigned FILL_W = $clog2(WORD_BITS);

  // Neighbour history
  logic [SAMPLE_BITS-1:0] sample_left1_q;
  logic [SAMPLE_BITS-1:0] sample_left2_q;
  logic [SAMPLE_BITS-1:0] above_left1_q;
  logic [SAMPLE_BITS-1:0] above_left2_q;

  always_ff @(posedge clk) begin
    if (scan_lane_valid_s1) begin
      sample_left1_q <= scan_lane_sample_s1;
      sample_left2_q <= sample_left1_q;
      above_left1_q  <= scan_lane_above_s1;
      above_left2_q  <= above_left1_q;
    end
  end

  localparam logic [SAMPLE_BITS-1:0] MID_NARROW = SAMPLE_BITS'(1 << (DEPTH_NARROW - 1));
  localparam logic [SAMPLE_BITS-1:0] MID_WIDE = SAMPLE_BITS'(1 << (DEPTH_WIDE - 1));

  // MED prediction
  logic [SAMPLE_BITS-1:0] predict_left;
  logic [SAMPLE_BITS-1:0] predict_above;
  logic [SAMPLE_BITS-1:0] predict_corner;
  logic [SAMPLE_BITS-1:0] predict_low;
  logic [SAMPLE_BITS-1:0] predict_high;
  logic [SAMPLE_BITS-1:0] predict_gradient;
  logic [SAMPLE_BITS-1:0] predict_median;
  logic [SAMPLE_BITS-1:0] predict_value;
  logic                   predict_first;

  always_comb begin
    predict_left = scan_lane_chroma_s1 ? sample_left2_q : sample_left1_q;
    predict_corner = scan_lane_chroma_s1 ? above_left2_q : above_left1_q;
    predict_above = scan_lane_above_s1;
    predict_first = scan_lane_chroma_s1 ? (scan_lane_column_s1 < COLUMN_W'(2))
                                        : (scan_lane_column_s1 == '0);

    if (predict_left < predict_above) begin
      predict_low  = predict_left;
      predict_high = predict_above;
    end else begin
      predict_low  = predict_above;
      predict_high = predict_left;
    end
    predict_gradient = predict_left + predict_above - predict_corner;

    if (predict_corner >= predict_high) predict_median = predict_low;
    else if (predict_corner <= predict_low) predict_median = predict_high;
    else predict_median = predict_gradient;

    if (FIRST_ROW) begin
      if (predict_first) predict_value = depth10 ? MID_WIDE : MID_NARROW;
      else predict_value = predict_left;
    end else begin
      if (predict_first) predict_value = predict_above;
      else predict_value = predict_median;
    end
  end

  logic                   valid_s2;
  logic                   pair_s2;
  logic                   pair_first_s2;
  logic                   last_s2;
  logic                   half_s2;
  logic [SAMPLE_BITS-1:0] sample_s2;
  logic [SAMPLE_BITS-1:0] predict_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= scan_lane_valid_s1;
  end

  always_ff @(posedge clk) begin
    if (scan_lane_valid_s1) begin
      pair_s2 <= scan_lane_column_s1[0];
      pair_first_s2 <= (scan_lane_column_s1[COLUMN_W-1:1] == '0);
      last_s2 <= (scan_lane_column_s1 == COLUMN_W'(COLS - 1));
      half_s2 <= scan_lane_half_s1;
      sample_s2 <= scan_lane_sample_s1;
      predict_s2 <= predict_value;
    end
  end

  // Residual and zigzag map
  logic [SAMPLE_BITS-1:0] residual;
  logic [SAMPLE_BITS-1:0] mapped;

  always_comb begin
    residual = sample_s2 - predict_s2;
    mapped   = '0;
    if (depth10) begin
      mapped[DEPTH_WIDE-1:0] = {residual[DEPTH_WIDE-2:0], 1'b0} ^ {DEPTH_WIDE{residual[DEPTH_WIDE-1]}};
    end else begin
      mapped[DEPTH_NARROW-1:0] = {residual[DEPTH_NARROW-2:0], 1'b0}
                               ^ {DEPTH_NARROW{residual[DEPTH_NARROW-1]}};
    end
  end

  logic                   valid_s3;
  logic                   pair_s3;
  logic                   pair_first_s3;
  logic                   last_s3;
  logic                   half_s3;
  logic [SAMPLE_BITS-1:0] mapped_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      pair_s3 <= pair_s2;
      pair_first_s3 <= pair_first_s2;
      last_s3 <= last_s2;
      half_s3 <= half_s2;
      mapped_s3 <= mapped;
    end
  end

  // Rice pieces of a pair
  logic [SAMPLE_BITS-1:0] mapped_even_q;
  logic [K_W-1:0] rice_k_q;

  always_ff @(posedge clk) begin
    if (valid_s3 && !pair_s3) mapped_even_q <= mapped_s3;
  end

  logic                   pair_fire;
  logic [        K_W-1:0] rice_k;
  logic [        K_W-1:0] rice_k_next;
  logic [        K_W-1:0] rice_k_max;
  logic [SAMPLE_BITS-1:0] pair_value           [2];
  logic [SAMPLE_BITS-1:0] pair_quotient        [2];
  logic [ QUOTIENT_W-1:0] pair_quotient_clipped[2];
  logic [            1:0] pair_escape;
  logic [     ESCAPE-1:0] pair_unary_part      [2];
  logic [ QUOTIENT_W-1:0] pair_unary_length    [2];
  logic [SAMPLE_BITS-1:0] pair_remainder       [2];
  logic [        K_W-1:0] pair_remainder_length[2];
  logic [   QUOTIENT_W:0] pair_quotient_sum;

  always_comb begin
    pair_fire = valid_s3 && pair_s3;
    rice_k = pair_first_s3 ? (depth10 ? K_W'(K_START_WIDE) : K_W'(K_START_NARROW)) : rice_k_q;
    rice_k_max = depth10 ? K_W'(K_MAX_WIDE) : K_W'(K_MAX_NARROW);
    pair_value[0] = mapped_even_q;
    pair_value[1] = mapped_s3;

    for (int v = 0; v < 2; v++) begin
      pair_quotient[v] = pair_value[v] >> rice_k;
      pair_escape[v] = (pair_quotient[v] >= SAMPLE_BITS'(ESCAPE));
      pair_quotient_clipped[v] = pair_escape[v] ? QUOTIENT_W'(ESCAPE)
                                                : QUOTIENT_W'(pair_quotient[v]);
      for (int b = 0; b < ESCAPE; b++) begin
        pair_unary_part[v][b] = (QUOTIENT_W'(b) < pair_quotient_clipped[v]);
      end
      pair_unary_length[v] = pair_escape[v] ? QUOTIENT_W'(ESCAPE) : pair_quotient_clipped[v] + 1'b1;
      pair_remainder[v] = pair_escape[v] ? pair_value[v]
                                         : pair_value[v] & ~({SAMPLE_BITS{1'b1}} << rice_k);
      pair_remainder_length[v] = pair_escape[v] ? (depth10 ? K_W'(DEPTH_WIDE) : K_W'(DEPTH_NARROW))
                                                : rice_k;
    end


    // Parameter step
    pair_quotient_sum = (QUOTIENT_W + 1)'(pair_quotient_clipped[0])
                      + (QUOTIENT_W + 1)'(pair_quotient_clipped[1]);
    if (pair_quotient_sum == '0) rice_k_next = (rice_k == '0) ? '0 : rice_k - 1'b1;
    else if (pair_quotient_sum >= (QUOTIENT_W + 1)'(K_UP_SUM))
      rice_k_next = (rice_k >= rice_k_max) ? rice_k_max : rice_k + 1'b1;
    else rice_k_next = rice_k;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rice_k_q <= '0;
    else if (pair_fire) rice_k_q <= rice_k_next;
  end

  logic                   valid_s4;
  logic                   last_s4;
  logic                   half_s4;
  logic [     ESCAPE-1:0] unary_s4           [2];
  logic [ QUOTIENT_W-1:0] unary_length_s4    [2];
  logic [SAMPLE_BITS-1:0] remainder_s4       [2];
  logic [        K_W-1:0] remainder_length_s4[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= pair_fire;
  end

  always_ff @(posedge clk) begin
    if (pair_fire) begin
      last_s4 <= last_s3;
      half_s4 <= half_s3;
      unary_s4 <= pair_unary_part;
      unary_length_s4 <= pair_unary_length;
      remainder_s4 <= pair_remainder;
      remainder_length_s4 <= pair_remainder_length;
    end
  end

  // Pair code
  logic [UNARY_LENGTH_W-1:0] code_unary_length;
  logic [ PAIR_LENGTH_W-1:0] code_second_offset;
  logic [ PAIR_LENGTH_W-1:0] code_length;
  logic [        PAIR_W-1:0] code;

  always_comb begin
    code_unary_length = UNARY_LENGTH_W'(unary_length_s4[0]) + UNARY_LENGTH_W'(unary_length_s4[1]);
    code_second_offset = PAIR_LENGTH_W'(code_unary_length) + PAIR_LENGTH_W'(remainder_length_s4[0]);
    code_length = code_second_offset + PAIR_LENGTH_W'(remainder_length_s4[1]);
    code = PAIR_W'(unary_s4[0])
         | (PAIR_W'(unary_s4[1]) << unary_length_s4[0])
         | (PAIR_W'(remainder_s4[0]) << code_unary_length)
         | (PAIR_W'(remainder_s4[1]) << code_second_offset);
  end

  logic                     valid_s5;
  logic                     last_s5;
  logic                     half_s5;
  logic [       PAIR_W-1:0] code_s5;
  logic [PAIR_LENGTH_W-1:0] code_length_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s5 <= 1'b0;
    else valid_s5 <= valid_s4;
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      last_s5 <= last_s4;
      half_s5 <= half_s4;
      code_s5 <= code;
      code_length_s5 <= code_length;
    end
  end

  // Word packer
  logic [     PACK_W-1:0] window_q;
  logic [     FILL_W-1:0] fill_q;
  logic [WORD_ADDR_W-1:0] word_q;
  logic [   LENGTH_W-1:0] bits_q;
  logic                   flush_q;
  logic                   flush_half_q;
  logic [     PACK_W-1:0] window_merged;
  logic [       FILL_W:0] fill_total;
  logic                   word_full;

  assign window_merged = window_q | (PACK_W'(code_s5) << fill_q);
  assign fill_total = (FILL_W + 1)'(fill_q) + (FILL_W + 1)'(code_length_s5);
  assign word_full = fill_total[FILL_W];

  // The flush slot is the idle cycle after a tile's last pair, because the
  // next tile's first pair reaches the packer one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      fill_q <= '0;
      word_q <= '0;
      bits_q <= '0;
      flush_q <= 1'b0;
      flush_half_q <= 1'b0;
    end else begin
      flush_q <= valid_s5 && last_s5;
      if (valid_s5) flush_half_q <= half_s5;
      if (flush_q) begin
        window_q <= '0;
        fill_q   <= '0;
        word_q   <= '0;
        bits_q   <= '0;
      end else if (valid_s5) begin
        bits_q <= bits_q + LENGTH_W'(code_length_s5);
        if (word_full) begin
          window_q <= window_merged >> WORD_BITS;
          fill_q   <= fill_total[FILL_W-1:0];
          word_q   <= word_q + 1'b1;
        end else begin
          window_q <= window_merged;
          fill_q   <= fill_total[FILL_W-1:0];
        end
      end
    end
  end

  assign lane_scan_done_s6   = flush_q;
  assign lane_scan_length_s6 = bits_q;

  // Substream buffer
  logic                 buffer_write_enable;
  logic [   ADDR_W-1:0] buffer_write_addr;
  logic [WORD_BITS-1:0] buffer_write_data;

  always_comb begin
    if (flush_q) begin
      buffer_write_enable = (fill_q != '0);
      buffer_write_addr   = {flush_half_q, word_q};
      buffer_write_data   = window_q[WORD_BITS-1:0];
    end else begin
      buffer_write_enable = valid_s5 && word_full;
      buffer_write_addr   = {half_s5, word_q};
      buffer_write_data   = window_merged[WORD_BITS-1:0];
    end
  end

  bdn_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(2 * HALF_WORDS)
  ) u_buffer (
      .clk         (clk),
      .read_enable (asm_lane_read_enable),
      .read_addr   (asm_lane_read_addr),
      .read_data   (lane_asm_read_data),
      .write_enable(buffer_write_enable),
      .write_addr  (buffer_write_addr),
      .write_data  (buffer_write_data)
  );

endmodule
