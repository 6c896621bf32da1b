// Cover points of the compressor: record sizes at the raw size and escapes
// of full-scale chroma steps

module bdn_tb_cover_codec
  import bdn_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    depth10,
    input logic                                    chroma_s1,
    input logic                                    decide,
    input logic [ LENGTH_W+2:0]                    total,
    input logic [ LENGTH_W+2:0]                    raw_bits,
    input logic                                    pair_fire,
    input logic [TILE_ROWS-1:0][1:0]               escape,
    input logic [TILE_ROWS-1:0][1:0][SAMPLE_W-1:0] value
);

  // The lanes take two cycles from the scan to the pair stage, without stalls
  logic [1:0] chroma_q;

  always_ff @(posedge clk) chroma_q <= {chroma_q[0], chroma_s1};

  logic full_escape;

  always_comb begin
    full_escape = 1'b0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      for (int side = 0; side < 2; side++) begin
        if (escape[row][side] && value[row][side] == depth_mask(depth10)) full_escape = 1'b1;
      end
    end
  end

  c_size_at_raw_8 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && !depth10 && total == raw_bits);
  c_size_under_raw_8 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && !depth10 && total == raw_bits - 1'b1);
  c_size_at_raw_10 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && depth10 && total == raw_bits);
  c_size_under_raw_10 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && depth10 && total == raw_bits - 1'b1);
  c_escape_full_chroma_10 :
  cover property (@(posedge clk) disable iff (!rst_n) pair_fire && depth10 && chroma_q[1] && full_escape);

endmodule

// Bound here rather than in bdn_tb_bind.sv, so that the compressor bench,
// which has no bdn_fbc, counts these points too. The assembler's state is
// compared with the encoding of BUILD_DECIDE (2), because Verilator cannot
// name an enum item of a parameterized instance from a bind.
bind bdn_compressor bdn_tb_cover_codec u_tb_cover_codec (
    .clk(clk),
    .rst_n(rst_n),
    .depth10(job_desc.depth10),
    .chroma_s1(scan_lane_chroma_s1),
    .decide   (3'(u_assembler.build_state_q) == 3'd2
        && !u_assembler.build_invalidate_q && !u_assembler.scan_asm_constant),
    .total(u_assembler.build_total_q),
    .raw_bits(u_assembler.raw_bits),
    .pair_fire(g_lane[0].u_lane.pair_fire),
    .escape({
      g_lane[3].u_lane.pair_escape,
      g_lane[2].u_lane.pair_escape,
      g_lane[1].u_lane.pair_escape,
      g_lane[0].u_lane.pair_escape
    }),
    .value({
      g_lane[3].u_lane.pair_value[1],
      g_lane[3].u_lane.pair_value[0],
      g_lane[2].u_lane.pair_value[1],
      g_lane[2].u_lane.pair_value[0],
      g_lane[1].u_lane.pair_value[1],
      g_lane[1].u_lane.pair_value[0],
      g_lane[0].u_lane.pair_value[1],
      g_lane[0].u_lane.pair_value[0]
    })
);
