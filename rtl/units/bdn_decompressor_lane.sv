// One row lane of the reconstruction wavefront, two samples per step. The
// row above arrives from the previous lane one step late, so the above and
// above-left pairs are plain registers. For luma the second sample is picked
// among precomputed sums once the first is known, so the dependent sample
// costs one add and a compare. The row width and depths are parameters for
// the round-trip proof, and the defaults give the block's lane.

module bdn_decompressor_lane
  import bdn_pkg::*;
#(
    parameter bit FIRST_ROW = 1'b0,
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned SAMPLE_BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       depth10,
    input  logic                                       chroma,
    input  logic                                       step,
    input  logic                                       active,
    input  logic                                       pair_literal,
    input  logic [   SAMPLE_BITS-1:0]                  pair_value0,
    input  logic [   SAMPLE_BITS-1:0]                  pair_value1,
    input  logic [               1:0][SAMPLE_BITS-1:0] above_pair,
    input  logic [               1:0][SAMPLE_BITS-1:0] above_left_pair,
    output logic [$clog2(COLS/2)-1:0]                  pair_index,
    output logic [               1:0][SAMPLE_BITS-1:0] sample_pair,
    output logic [               1:0][SAMPLE_BITS-1:0] left_pair
);

  localparam int unsigned PAIR_W = $clog2(COLS / 2);

  logic [PAIR_W-1:0] pair_q;
  logic [1:0][SAMPLE_BITS-1:0] left_q;

  logic [SAMPLE_BITS-1:0] mask;
  logic [SAMPLE_BITS-1:0] mid_scale;
  logic first_pair;

  assign mask = depth10 ? SAMPLE_BITS'((1 << DEPTH_WIDE) - 1) : SAMPLE_BITS'((1 << DEPTH_NARROW) - 1);
  assign mid_scale = depth10 ? SAMPLE_BITS'(1 << (DEPTH_WIDE - 1)) :
                               SAMPLE_BITS'(1 << (DEPTH_NARROW - 1));
  assign first_pair = (pair_q == '0);

  function automatic logic [SAMPLE_BITS-1:0] med(input logic [SAMPLE_BITS-1:0] a,
                                                 input logic [SAMPLE_BITS-1:0] b,
                                                 input logic [SAMPLE_BITS-1:0] c);
    logic [SAMPLE_BITS-1:0] low;
    logic [SAMPLE_BITS-1:0] high;
    low  = (a <= b) ? a : b;
    high = (a <= b) ? b : a;
    if (c >= high) return low;
    else if (c <= low) return high;
    else return a + b - c;
  endfunction

  // First sample of the pair
  logic [SAMPLE_BITS-1:0] predict0;
  logic [SAMPLE_BITS-1:0] sample0;

  always_comb begin
    logic [SAMPLE_BITS-1:0] left0;
    logic [SAMPLE_BITS-1:0] corner0;
    left0   = chroma ? left_q[0] : left_q[1];
    corner0 = chroma ? above_left_pair[0] : above_left_pair[1];
    if (first_pair) predict0 = FIRST_ROW ? mid_scale : above_pair[0];
    else predict0 = FIRST_ROW ? left0 : med(left0, above_pair[0], corner0);
  end

  assign sample0 = pair_literal ? pair_value0 : (predict0 + pair_value0) & mask;

  // Second sample, luma by candidate selection
  logic [SAMPLE_BITS-1:0] chroma_predict1;
  logic [SAMPLE_BITS-1:0] chroma_sample1;
  logic [SAMPLE_BITS-1:0] luma_sample1;
  logic [SAMPLE_BITS-1:0] sample1;

  always_comb begin
    if (first_pair) chroma_predict1 = FIRST_ROW ? mid_scale : above_pair[1];
    else
      chroma_predict1 = FIRST_ROW ? left_q[1] : med(left_q[1], above_pair[1], above_left_pair[1]);
  end

  assign chroma_sample1 = (chroma_predict1 + pair_value1) & mask;

  always_comb begin
    logic [SAMPLE_BITS-1:0] left_sum;
    logic [SAMPLE_BITS-1:0] above_sum;
    logic [SAMPLE_BITS-1:0] gradient_sum;
    logic                   left_low;
    logic                   corner_high;
    logic                   corner_low;
    left_sum     = (sample0 + pair_value1) & mask;
    above_sum    = (above_pair[1] + pair_value1) & mask;
    gradient_sum = (sample0 + above_pair[1] - above_pair[0] + pair_value1) & mask;
    left_low     = (sample0 <= above_pair[1]);
    corner_high  = (above_pair[0] >= sample0) && (above_pair[0] >= above_pair[1]);
    corner_low   = (above_pair[0] <= sample0) && (above_pair[0] <= above_pair[1]);
    if (FIRST_ROW) luma_sample1 = left_sum;
    else if (corner_high) luma_sample1 = left_low ? left_sum : above_sum;
    else if (corner_low) luma_sample1 = left_low ? above_sum : left_sum;
    else luma_sample1 = gradient_sum;
  end

  assign sample1 = pair_literal ? pair_value1 : chroma ? chroma_sample1 : luma_sample1;

  assign sample_pair = {sample1, sample0};
  assign left_pair = left_q;
  assign pair_index = pair_q;

  // Row position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
      left_q <= '0;
    end else if (step && active) begin
      pair_q <= pair_q + 1'b1;
      left_q <= sample_pair;
    end
  end

endmodule
