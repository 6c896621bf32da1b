// Round-trip harness: compressor lanes, lane parsers and reconstruction lanes
// on one symbolic tile. The lanes scan the tile from reset, their substreams
// are packed back to back into a record, the parsers read it and the
// wavefront rebuilds the tile, which must equal the input. With STALLS set,
// the record load and the output hold the parsers and the wavefront at will
// for up to STALLS cycles in all, as they can in bdn_decompressor. A raw or
// constant RECORD_MODE lays the tile out here as the assembler would, and
// only the decode side is then the RTL's. The scan
// control, the record packing, the residual queues and the wavefront steering
// are written here after bdn_compressor and bdn_decompressor, so they are not
// the units' own.

module bdn_codec_roundtrip_formal
  import bdn_pkg::*;
#(
    parameter int unsigned ROWS = 2,
    parameter int unsigned COLS = 4,
    parameter int unsigned BITS = 4,
    parameter int unsigned DEPTH_NARROW = 3,
    parameter int unsigned DEPTH_WIDE = 4,
    parameter int unsigned K_START_NARROW = 1,
    parameter int unsigned K_START_WIDE = 1,
    parameter int unsigned K_MAX_NARROW = 2,
    parameter int unsigned K_MAX_WIDE = 3,
    parameter int unsigned ESCAPE = 4,
    parameter int unsigned LANE_WORD_BITS = 16,
    parameter int unsigned PARSE_WORD_BITS = 32,
    parameter int unsigned WINDOW_BITS = 16,
    parameter int unsigned RESIDUAL_DEPTH = 4,
    parameter int unsigned STALLS = 0,
    parameter int unsigned RECORD_MODE = MODE_COMPRESSED
) (
    input logic                                clk,
    input logic [ROWS-1:0][COLS-1:0][BITS-1:0] tile_in,
    input logic                                chroma_in,
    input logic                                depth10_in,
    input logic [ROWS-1:0]                     record_hold,
    input logic                                output_hold
);

  localparam tile_mode_e RECORD_KIND = tile_mode_e'(RECORD_MODE);
  localparam int unsigned PAIRS = COLS / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned ROW_BITS_MAX = COLS * (ESCAPE + BITS);
  localparam int unsigned LANE_WORDS = (ROW_BITS_MAX + LANE_WORD_BITS - 1) / LANE_WORD_BITS;
  localparam int unsigned LANE_ADDR_W = $clog2(LANE_WORDS) + 1;
  localparam int unsigned RECORD_BITS = ROWS * ROW_BITS_MAX;
  localparam int unsigned RECORD_WORDS = (RECORD_BITS + PARSE_WORD_BITS - 1) / PARSE_WORD_BITS;
  localparam int unsigned BIT_ADDR_W = $clog2(RECORD_BITS + 3 * PARSE_WORD_BITS);
  localparam int unsigned OFFSET_W = $clog2(PARSE_WORD_BITS);
  localparam int unsigned RESIDUAL_W = 2 + 2 * BITS;
  localparam int unsigned RESIDUAL_COUNT_W = $clog2(RESIDUAL_DEPTH + 1);
  localparam int unsigned CYCLE_W = 7;
  // Scan, lane pipeline, buffer read, parse and wavefront all end well before
  // this cycle, which the depth of the proof must pass
  localparam int unsigned FINISH_BY = 24 + STALLS;

  // Reset in the first cycle only, the tile and its kind taken there
  logic init_q = 1'b1;
  logic rst_n;
  logic [CYCLE_W-1:0] cycle_q = '0;
  logic [ROWS-1:0][COLS-1:0][BITS-1:0] tile_q;
  logic chroma_q;
  logic depth10_q;
  logic [BITS-1:0] mask;

  assign rst_n = !init_q;
  assign mask = depth10_q ? BITS'((1 << DEPTH_WIDE) - 1) : BITS'((1 << DEPTH_NARROW) - 1);

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
    if (init_q) begin
      chroma_q  <= chroma_in;
      depth10_q <= depth10_in;
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          tile_q[r][c] <= tile_in[r][c] & (depth10_in ? BITS'((1 << DEPTH_WIDE) - 1)
                                                      : BITS'((1 << DEPTH_NARROW) - 1));
        end
      end
    end
  end

  // Column scan, one column per cycle from cycle 1
  logic scan_valid;
  logic [$clog2(COLS)-1:0] scan_column;

  assign scan_valid = (cycle_q >= CYCLE_W'(1)) && (cycle_q <= CYCLE_W'(COLS));
  assign scan_column = $clog2(COLS)'(cycle_q - 1'b1);

  // Compressor lanes
  logic [ROWS-1:0] lane_done;
  logic [ROWS-1:0][LENGTH_W-1:0] lane_length;
  logic buffer_read;
  logic [LANE_ADDR_W-1:0] buffer_addr;
  logic [ROWS-1:0][LANE_WORD_BITS-1:0] buffer_data;

  for (genvar r = 0; r < ROWS; r++) begin : g_encode
    bdn_compressor_lane #(
        .FIRST_ROW     (r == 0),
        .COLS          (COLS),
        .HALF_WORDS    (LANE_WORDS),
        .SAMPLE_BITS   (BITS),
        .DEPTH_NARROW  (DEPTH_NARROW),
        .DEPTH_WIDE    (DEPTH_WIDE),
        .K_START_NARROW(K_START_NARROW),
        .K_START_WIDE  (K_START_WIDE),
        .K_MAX_NARROW  (K_MAX_NARROW),
        .K_MAX_WIDE    (K_MAX_WIDE),
        .ESCAPE        (ESCAPE),
        .WORD_BITS     (LANE_WORD_BITS)
    ) u_lane (
        .clk                 (clk),
        .rst_n               (rst_n),
        .depth10             (depth10_q),
        .scan_lane_valid_s1  (scan_valid),
        .scan_lane_column_s1 (scan_column),
        .scan_lane_chroma_s1 (chroma_q),
        .scan_lane_half_s1   (1'b0),
        .scan_lane_sample_s1 (tile_q[r][scan_column]),
        .scan_lane_above_s1  (tile_q[(r==0)?0 : r-1][scan_column]),
        .lane_scan_done_s6   (lane_done[r]),
        .lane_scan_length_s6 (lane_length[r]),
        .asm_lane_read_enable(buffer_read),
        .asm_lane_read_addr  (buffer_addr),
        .lane_asm_read_data  (buffer_data[r])
    );
  end

  // Substream read-out, one buffer word per cycle after the lanes finish
  logic read_active_q = 1'b0;
  logic read_data_q = 1'b0;
  logic [LANE_ADDR_W-1:0] read_index_q = '0;
  logic [LANE_ADDR_W-1:0] store_index_q;
  logic record_built_q = 1'b0;
  logic [ROWS-1:0][LANE_WORDS*LANE_WORD_BITS-1:0] substream_q;
  logic [ROWS-1:0][LENGTH_W-1:0] length_q;

  assign buffer_read = read_active_q;
  assign buffer_addr = read_index_q;

  always_ff @(posedge clk) begin
    if (lane_done[0]) begin
      read_active_q <= 1'b1;
      read_index_q  <= '0;
      length_q      <= lane_length;
    end else if (read_active_q) begin
      if (read_index_q == LANE_ADDR_W'(LANE_WORDS - 1)) read_active_q <= 1'b0;
      read_index_q <= read_index_q + 1'b1;
    end
    read_data_q   <= read_active_q;
    store_index_q <= read_index_q;
    if (read_data_q) begin
      for (int r = 0; r < ROWS; r++) begin
        substream_q[r][store_index_q*LANE_WORD_BITS+:LANE_WORD_BITS] <= buffer_data[r];
      end
    end
    if (read_data_q && store_index_q == LANE_ADDR_W'(LANE_WORDS - 1)) record_built_q <= 1'b1;
  end

  // Record of the substreams back to back, as the assembler lays them out
  // behind the prefix. Buffer words past a row's end are not written by the
  // lane, so the row is cut to its length.
  logic [RECORD_BITS-1:0] record;
  logic [ROWS-1:0][BIT_ADDR_W-1:0] row_start;
  logic [ROWS-1:0][BIT_ADDR_W-1:0] row_length;
  logic [BIT_ADDR_W-1:0] depth;

  assign depth = depth10_q ? BIT_ADDR_W'(DEPTH_WIDE) : BIT_ADDR_W'(DEPTH_NARROW);

  always_comb begin
    logic [BIT_ADDR_W-1:0] offset;
    record = '0;
    offset = '0;
    for (int r = 0; r < ROWS; r++) begin
      logic [RECORD_BITS-1:0] row_bits;
      row_start[r] = offset;
      unique case (RECORD_KIND)
        MODE_RAW: begin
          row_length[r] = BIT_ADDR_W'(COLS) * depth;
          for (int c = 0; c < COLS; c++) begin
            record = record | (RECORD_BITS'(tile_q[r][c]) << (offset + BIT_ADDR_W'(c) * depth));
          end
        end
        MODE_CONSTANT: begin
          row_length[r] = '0;
          record = RECORD_BITS'(tile_q[0][0]) | (RECORD_BITS'(tile_q[0][chroma_q]) << depth);
        end
        default: begin
          row_length[r] = BIT_ADDR_W'(length_q[r]);
          row_bits = RECORD_BITS'(substream_q[r]) & ~({RECORD_BITS{1'b1}} << length_q[r]);
          record = record | (row_bits << offset);
        end
      endcase
      offset = offset + row_length[r];
    end
  end

  // A constant record is only written for a tile of one value per component
  always_comb begin
    if (rst_n && RECORD_KIND == MODE_CONSTANT) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) assume (tile_q[r][c] == tile_q[0][chroma_q && c[0]]);
      end
    end
  end

  // Stalls, STALLS cycles at most
  logic [ROWS-1:0] stall_record;
  logic stall_output;
  logic [$clog2(STALLS+2)-1:0] stalls_q = '0;

  assign stall_record = (STALLS != 0) ? record_hold : '0;
  assign stall_output = (STALLS != 0) && output_hold;

  always_ff @(posedge clk) begin
    if (|stall_record || stall_output) stalls_q <= stalls_q + 1'b1;
  end

  always_comb begin
    assume (stalls_q <= $clog2(STALLS + 2)'(STALLS));
  end

  // Parsers
  logic [ROWS-1:0] pending_q = '1;
  logic [ROWS-1:0] tile_take;
  logic [ROWS-1:0][BIT_ADDR_W-1:0] fetch_addr;
  logic [ROWS-1:0][2:0][PARSE_WORD_BITS-1:0] fetch_words;
  logic [ROWS-1:0] pair_ready;
  logic [ROWS-1:0] pair_valid;
  logic [ROWS-1:0][RESIDUAL_W-1:0] pair_data;
  logic [ROWS-1:0] row_done;
  logic [ROWS-1:0][BIT_ADDR_W-1:0] row_end;
  logic [ROWS-1:0] residual_valid;
  logic [ROWS-1:0][RESIDUAL_W-1:0] residual;
  logic [ROWS-1:0] residual_pop;
  logic [ROWS-1:0][RESIDUAL_COUNT_W-1:0] residual_count;

  always_ff @(posedge clk) begin
    pending_q <= pending_q & ~tile_take;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_parse
    /* verilator lint_off UNUSEDSIGNAL */
    logic fetch_next;
    logic [BIT_ADDR_W-OFFSET_W-1:0] parse_word;
    /* verilator lint_on UNUSEDSIGNAL */

    // Words past the record read as zero
    always_comb begin
      for (int j = 0; j < 3; j++) begin
        logic [BIT_ADDR_W-OFFSET_W-1:0] index;
        index = fetch_addr[r][BIT_ADDR_W-1:OFFSET_W] + (BIT_ADDR_W - OFFSET_W)'(j);
        fetch_words[r][j] = '0;
        for (int w = 0; w < RECORD_WORDS; w++) begin
          if (index == (BIT_ADDR_W - OFFSET_W)'(w)) begin
            fetch_words[r][j] = PARSE_WORD_BITS'(record >> (w * PARSE_WORD_BITS));
          end
        end
      end
    end

    assign pair_ready[r] = (residual_count[r] <= RESIDUAL_COUNT_W'(RESIDUAL_DEPTH - 2));

    bdn_decompressor_parser #(
        .BIT_ADDR_W    (BIT_ADDR_W),
        .COLS          (COLS),
        .SAMPLE_BITS   (BITS),
        .DEPTH_NARROW  (DEPTH_NARROW),
        .DEPTH_WIDE    (DEPTH_WIDE),
        .K_START_NARROW(K_START_NARROW),
        .K_START_WIDE  (K_START_WIDE),
        .K_MAX_NARROW  (K_MAX_NARROW),
        .K_MAX_WIDE    (K_MAX_WIDE),
        .ESCAPE        (ESCAPE),
        .WORD_BITS     (PARSE_WORD_BITS),
        .WINDOW_BITS   (WINDOW_BITS)
    ) u_parser (
        .clk           (clk),
        .rst_n         (rst_n),
        .depth10       (depth10_q),
        .tile_valid    (record_built_q && pending_q[r]),
        .tile_start    (row_start[r]),
        .tile_mode     (RECORD_KIND),
        .tile_duplicate(RECORD_KIND == MODE_CONSTANT && !chroma_q),
        .tile_chroma   (chroma_q),
        .tile_take     (tile_take[r]),
        .fetch_addr    (fetch_addr[r]),
        .fetch_next    (fetch_next),
        .fetch_words   (fetch_words[r]),
        .parse_word    (parse_word),
        .record_ready  (!stall_record[r]),
        .pair_ready    (pair_ready[r]),
        .pair_valid    (pair_valid[r]),
        .pair_literal  (pair_data[r][RESIDUAL_W-1]),
        .pair_chroma   (pair_data[r][RESIDUAL_W-2]),
        .pair_value0   (pair_data[r][BITS-1:0]),
        .pair_value1   (pair_data[r][2*BITS-1:BITS]),
        .row_done      (row_done[r]),
        .row_end       (row_end[r])
    );

    /* verilator lint_off PINCONNECTEMPTY */
    bdn_fifo #(
        .WIDTH(RESIDUAL_W),
        .DEPTH(RESIDUAL_DEPTH)
    ) u_residuals (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(pair_valid[r]),
        .push_data (pair_data[r]),
        .push_ready(),
        .pop_valid (residual_valid[r]),
        .pop_data  (residual[r]),
        .pop_ready (residual_pop[r]),
        .count     (residual_count[r])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Wavefront, lane r one step behind lane r-1
  logic [ROWS-1:1] wave_q;
  logic [ROWS-1:0] lane_active;
  logic step;
  logic [ROWS-1:0][PAIR_W-1:0] lane_pair_index;
  logic [ROWS-1:0][1:0][BITS-1:0] lane_pair;
  logic [ROWS-1:0][1:0][BITS-1:0] lane_left;
  logic [ROWS-1:0][1:0][BITS-1:0] above_q;
  logic [ROWS-1:0][1:0][BITS-1:0] above_left_q;

  // The output holds lane 0 only at a tile's first pair
  assign lane_active = {
    wave_q, residual_valid[0] && !(stall_output && lane_pair_index[0] == '0)
  };
  assign step = &(~wave_q | residual_valid[ROWS-1:1]);
  assign residual_pop = step ? lane_active : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wave_q <= '0;
    end else if (step) begin
      wave_q <= lane_active[ROWS-2:0];
      for (int r = 1; r < ROWS; r++) begin
        above_q[r]      <= lane_pair[r-1];
        above_left_q[r] <= lane_left[r-1];
      end
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_decode
    bdn_decompressor_lane #(
        .FIRST_ROW   (r == 0),
        .COLS        (COLS),
        .SAMPLE_BITS (BITS),
        .DEPTH_NARROW(DEPTH_NARROW),
        .DEPTH_WIDE  (DEPTH_WIDE)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .depth10        (depth10_q),
        .chroma         (residual[r][RESIDUAL_W-2]),
        .step           (step),
        .active         (lane_active[r]),
        .pair_literal   (residual[r][RESIDUAL_W-1]),
        .pair_value0    (residual[r][BITS-1:0]),
        .pair_value1    (residual[r][2*BITS-1:BITS]),
        .above_pair     (above_q[r]),
        .above_left_pair(above_left_q[r]),
        .pair_index     (lane_pair_index[r]),
        .sample_pair    (lane_pair[r]),
        .left_pair      (lane_left[r])
    );
  end

  // Decoded tile
  logic [ROWS-1:0][COLS-1:0][BITS-1:0] decoded_q;
  logic [ROWS-1:0][PAIRS:0] pairs_written_q = '0;
  logic finished_q = 1'b0;

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      if (residual_pop[r]) begin
        decoded_q[r][2*lane_pair_index[r]]   <= lane_pair[r][0];
        decoded_q[r][2*lane_pair_index[r]+1] <= lane_pair[r][1];
        pairs_written_q[r] <= pairs_written_q[r] + 1'b1;
      end
    end
    if (residual_pop[ROWS-1] && lane_pair_index[ROWS-1] == PAIR_W'(PAIRS - 1)) finished_q <= 1'b1;
  end

  // Encoder side per sample and per pair, for the steps of the proof below
  localparam int unsigned CODE_W = 2 * (ESCAPE + BITS);
  localparam int unsigned CODE_LENGTH_W = $clog2(CODE_W + 1);

  logic [ROWS-1:0][COLS-1:0][BITS-1:0] residual_q;
  logic [ROWS-1:0][PAIRS-1:0][K_W-1:0] code_k_q;
  logic [ROWS-1:0][PAIRS-1:0][CODE_W-1:0] code_q;
  logic [ROWS-1:0][PAIRS-1:0][CODE_LENGTH_W-1:0] code_length_q;
  logic [ROWS-1:0][$clog2(COLS)-1:0] residual_index_q = '0;
  logic [ROWS-1:0][PAIR_W-1:0] k_index_q = '0;
  logic [ROWS-1:0][PAIR_W-1:0] code_index_q = '0;
  logic [ROWS-1:0][PAIR_W-1:0] emit_index_q = '0;
  logic [ROWS-1:0][PAIRS:0][BIT_ADDR_W-1:0] code_offset;

  for (genvar r = 0; r < ROWS; r++) begin : g_trace
    always_ff @(posedge clk) begin
      if (g_encode[r].u_lane.valid_s2) begin
        residual_q[r][residual_index_q[r]] <= g_encode[r].u_lane.residual & mask;
        residual_index_q[r] <= residual_index_q[r] + 1'b1;
      end
      if (g_encode[r].u_lane.pair_fire) begin
        code_k_q[r][k_index_q[r]] <= g_encode[r].u_lane.rice_k;
        k_index_q[r] <= k_index_q[r] + 1'b1;
      end
      if (g_encode[r].u_lane.valid_s5) begin
        code_q[r][code_index_q[r]] <= g_encode[r].u_lane.code_s5;
        code_length_q[r][code_index_q[r]] <= g_encode[r].u_lane.code_length_s5;
        code_index_q[r] <= code_index_q[r] + 1'b1;
      end
      if (pair_valid[r]) emit_index_q[r] <= emit_index_q[r] + 1'b1;
    end

    always_comb begin
      code_offset[r][0] = '0;
      for (int i = 0; i < PAIRS; i++) begin
        code_offset[r][i+1] = code_offset[r][i] + BIT_ADDR_W'(code_length_q[r][i]);
      end
    end

    // The parser stands on the start of each code with the lane's k
    always_comb begin
      if (rst_n && g_parse[r].u_parser.active_q) begin
        if (RECORD_KIND == MODE_COMPRESSED) begin
          assert (g_parse[r].u_parser.pointer_q
                  == row_start[r] + code_offset[r][g_parse[r].u_parser.pair_q]);
          assert (g_parse[r].u_parser.k_q == code_k_q[r][g_parse[r].u_parser.pair_q]);
        end
        assert (g_parse[r].u_parser.window_q
                == WINDOW_BITS'(record >> g_parse[r].u_parser.pointer_q));
      end
    end
  end

  function automatic logic [CODE_W-1:0] code_at(input logic [RECORD_BITS-1:0] bits,
                                                input logic [BIT_ADDR_W-1:0] start,
                                                input logic [CODE_LENGTH_W-1:0] length);
    return CODE_W'(bits >> start) & ~({CODE_W{1'b1}} << length);
  endfunction

  // Properties. The steps from the lane's codes to the decoded samples are
  // asserted one by one, so that each later check can lean on the earlier
  // ones, which the solver assumes once they have passed.
  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < ROWS; r++) begin
        // The lane's length is the sum of its pair codes
        if (lane_done[r]) assert (BIT_ADDR_W'(lane_length[r]) == code_offset[r][PAIRS]);

        // The buffer holds the codes back to back, and so does the record
        if (record_built_q && RECORD_KIND == MODE_COMPRESSED) begin
          for (int i = 0; i < PAIRS; i++) begin
            assert (code_at(RECORD_BITS'(substream_q[r]), code_offset[r][i], code_length_q[r][i])
                    == code_q[r][i]);
            assert (code_at(record, row_start[r] + code_offset[r][i], code_length_q[r][i])
                    == code_q[r][i]);
          end
        end

        // Residuals out of the parser and samples out of the wavefront
        if (pair_valid[r] && RECORD_KIND == MODE_COMPRESSED) begin
          assert (pair_data[r][BITS-1:0] == residual_q[r][2*emit_index_q[r]]);
          assert (pair_data[r][2*BITS-1:BITS] == residual_q[r][2*emit_index_q[r]+1]);
        end
        if (pair_valid[r] && RECORD_KIND != MODE_COMPRESSED) begin
          assert (pair_data[r][BITS-1:0] == tile_q[r][2*emit_index_q[r]]);
          assert (pair_data[r][2*BITS-1:BITS] == tile_q[r][2*emit_index_q[r]+1]);
        end
        if (residual_pop[r]) begin
          assert (lane_pair[r][0] == tile_q[r][2*lane_pair_index[r]]);
          assert (lane_pair[r][1] == tile_q[r][2*lane_pair_index[r]+1]);
        end
      end

      // Decoded tile equals the input
      if (finished_q) assert (decoded_q == tile_q);

      // Each parser consumes exactly the bits its lane wrote
      for (int r = 0; r < ROWS; r++) begin
        if (row_done[r]) assert (row_end[r] == row_start[r] + row_length[r]);
      end

      // Every sample is written once, and the tile is done in time
      for (int r = 0; r < ROWS; r++) assert (pairs_written_q[r] <= (PAIRS + 1)'(PAIRS));
      if (cycle_q == CYCLE_W'(FINISH_BY)) assert (finished_q);
    end
  end

  // Reachability of both planes, an escape in either value of a pair, and
  // a parser held by its queue and by the record load
  always_comb begin
    if (rst_n) begin
      cover (finished_q && chroma_q);
      cover (finished_q && !chroma_q && depth10_q);
      cover (g_encode[0].u_lane.pair_fire && g_encode[0].u_lane.pair_escape == 2'b01);
      cover (g_encode[ROWS-1].u_lane.pair_fire && g_encode[ROWS-1].u_lane.pair_escape == 2'b10);
      cover (g_parse[0].u_parser.pair_valid_s2 && !pair_ready[0]);
      cover (g_parse[ROWS-1].u_parser.active_q && g_parse[ROWS-1].u_parser.pair_q != '0
             && stall_record[ROWS-1]);
    end
  end

endmodule
