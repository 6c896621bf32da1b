// Round-trip harness of the whole units: symbolic tiles go through
// bdn_compressor, and its records and headers are loaded into
// bdn_decompressor, both built at a small tile. The harness plays the
// aperture, the write engine, the fetch engine and the ring or the miss
// buffer. Every output beat must carry the input samples, and no fault may be
// raised. With HOLDS set, the input, the write engine, the record load and
// the output may pause at will for up to HOLDS cycles in all.

module bdn_codec_units_formal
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
    parameter int unsigned BEAT = 2,
    parameter int unsigned BEAT_NARROW = 4,
    parameter int unsigned BEAT_WIDE = 2,
    parameter int unsigned TILES = 1,
    parameter int unsigned HOLDS = 0,
    parameter int unsigned FINISH_BY = 42
) (
    input logic                                                clk,
    input logic      [TILES-1:0][ROWS-1:0][COLS-1:0][BITS-1:0] tile_in,
    input tile_pos_t [TILES-1:0]                               pos_in,
    input logic      [TILES-1:0]                               miss_in,
    input logic                                                depth10_in,
    input logic      [TAG_W-1:0]                               tag_in,
    input logic                                                input_gap,
    input logic                                                write_hold,
    input logic                                                load_gap,
    input logic                                                output_hold
);

  localparam int unsigned TILE_W = $clog2(TILES + 1);
  localparam int unsigned PAIRS = COLS / 2;
  localparam int unsigned XFERS = ROWS * COLS / BEAT;
  localparam int unsigned XFER_W = $clog2(XFERS);
  localparam int unsigned COLUMN_W = $clog2(COLS);
  localparam int unsigned BEAT_COLUMN_W = $clog2(BEAT);
  localparam int unsigned RECORD_WORDS = 2;
  localparam int unsigned RECORD_BITS = RECORD_WORDS * WORD_W;
  localparam int unsigned BIT_ADDR_W = LENGTH_W + 3;
  localparam int unsigned CODE_W = 2 * (ESCAPE + BITS);
  localparam int unsigned CODE_LENGTH_W = $clog2(CODE_W + 1);
  localparam int unsigned CYCLE_W = 8;

  // Reset in the first cycle only, the tiles and the job taken there
  logic init_q = 1'b1;
  logic rst_n;
  logic [CYCLE_W-1:0] cycle_q = '0;
  logic [TILES-1:0][ROWS-1:0][COLS-1:0][BITS-1:0] tile_q;
  tile_pos_t [TILES-1:0] pos_q;
  logic [TILES-1:0] miss_q;
  logic depth10_q;
  logic [TAG_W-1:0] tag_q;
  logic [BITS-1:0] mask;

  assign rst_n = !init_q;
  assign mask  = depth10_q ? BITS'((1 << DEPTH_WIDE) - 1) : BITS'((1 << DEPTH_NARROW) - 1);

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
    if (init_q) begin
      pos_q <= pos_in;
      miss_q <= miss_in;
      depth10_q <= depth10_in;
      tag_q <= tag_in;
      for (int t = 0; t < TILES; t++) begin
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            tile_q[t][r][c] <= tile_in[t][r][c] & (depth10_in ? BITS'((1 << DEPTH_WIDE) - 1)
                                                              : BITS'((1 << DEPTH_NARROW) - 1));
          end
        end
      end
    end
  end

  job_desc_t job;

  always_comb begin
    job = '0;
    job.depth10 = depth10_q;
    job.target_tag = tag_q;
    job.reference_tag = tag_q;
  end

  // Holds, HOLDS cycles at most in all
  logic holding;
  logic [$clog2(HOLDS+2)-1:0] holds_q = '0;

  assign holding = (HOLDS != 0) && (input_gap || write_hold || load_gap || output_hold);

  always_ff @(posedge clk) begin
    if (rst_n && holding) holds_q <= holds_q + 1'b1;
  end

  always_comb begin
    assume (holds_q <= $clog2(HOLDS + 2)'(HOLDS));
  end

  // Aperture: the tiles back to back, BEAT samples per transfer
  logic [TILE_W+XFER_W-1:0] in_count_q = '0;
  logic in_held_q = 1'b0;
  logic in_valid;
  logic in_ready;
  tile_xfer_t in_xfer;
  logic [TILE_W-1:0] in_tile;
  logic [XFER_W-1:0] in_index;
  logic [XFER_W-COLUMN_W+BEAT_COLUMN_W-1:0] in_row;
  logic [COLUMN_W-BEAT_COLUMN_W-1:0] in_part;

  assign in_tile = TILE_W'(in_count_q >> XFER_W);
  assign in_index = XFER_W'(in_count_q);
  assign {in_row, in_part} = in_index;
  assign in_valid = rst_n && in_tile < TILE_W'(TILES) && (in_held_q || !(holding && input_gap));

  always_comb begin
    in_xfer = '0;
    in_xfer.pos = pos_q[in_tile];
    in_xfer.last = (in_index == XFER_W'(XFERS - 1));
    for (int i = 0; i < BEAT; i++) begin
      in_xfer.samples[i] = SAMPLE_W'(tile_q[in_tile][in_row][{in_part, BEAT_COLUMN_W'(i)}]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      in_held_q <= in_valid && !in_ready;
      if (in_valid && in_ready) in_count_q <= in_count_q + 1'b1;
    end
  end

  // Compressor
  logic cmp_valid;
  record_word_t cmp_word;
  logic cmp_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cmp_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cmp_ready = !(holding && write_hold);

  bdn_compressor #(
      .COLS           (COLS),
      .ROWS           (ROWS),
      .SAMPLE_BITS    (BITS),
      .DEPTH_NARROW   (DEPTH_NARROW),
      .DEPTH_WIDE     (DEPTH_WIDE),
      .K_START_NARROW (K_START_NARROW),
      .K_START_WIDE   (K_START_WIDE),
      .K_MAX_NARROW   (K_MAX_NARROW),
      .K_MAX_WIDE     (K_MAX_WIDE),
      .ESCAPE         (ESCAPE),
      .BEAT           (BEAT),
      .LANE_HALF_WORDS(2)
  ) u_cmp (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_desc     (job),
      .apt_cmp_valid(in_valid),
      .apt_cmp_xfer (in_xfer),
      .cmp_apt_ready(in_ready),
      .cmp_wre_valid(cmp_valid),
      .cmp_wre_word (cmp_word),
      .wre_cmp_ready(cmp_ready),
      .cmp_job_idle (cmp_idle)
  );

  // Write engine: records and headers kept per tile
  logic [TILE_W-1:0] out_tile_q = '0;
  logic out_word_q = 1'b0;
  logic [TILES-1:0][RECORD_WORDS-1:0][WORD_W-1:0] record_q;
  tile_header_t [TILES-1:0] header_q;
  tile_pos_t [TILES-1:0] record_pos_q;
  logic [TILES-1:0] record_done_q = '0;

  always_ff @(posedge clk) begin
    if (rst_n && cmp_valid && cmp_ready && out_tile_q < TILE_W'(TILES)) begin
      record_q[out_tile_q][out_word_q] <= cmp_word.data;
      header_q[out_tile_q] <= cmp_word.header;
      record_pos_q[out_tile_q] <= cmp_word.pos;
      out_word_q <= !cmp_word.last;
      if (cmp_word.last) begin
        record_done_q[out_tile_q] <= 1'b1;
        out_tile_q <= out_tile_q + 1'b1;
      end
    end
  end

  // Fetch engine: each record dispatched once it is written, from the ring
  // or from the miss buffer
  logic [TILE_W-1:0] dispatch_tile_q = '0;
  logic dispatch_valid;
  logic dispatch_ready;
  dispatch_t dispatch;

  assign dispatch_valid = rst_n && dispatch_tile_q < TILE_W'(TILES) && record_done_q[dispatch_tile_q];

  always_comb begin
    dispatch = '0;
    dispatch.pos = record_pos_q[dispatch_tile_q];
    dispatch.header = header_q[dispatch_tile_q];
    dispatch.source = miss_q[dispatch_tile_q] ? SOURCE_MISS : SOURCE_RING;
    dispatch.cause = CAUSE_NONE;
  end

  // Ring or miss buffer: one quad per record, after its dispatch
  logic load_open_q = 1'b0;
  logic [TILE_W-1:0] load_tile_q = '0;
  logic load_valid;
  load_word_t load_word;

  assign load_valid = load_open_q && !(holding && load_gap);

  always_comb begin
    load_word = '0;
    load_word.last = 1'b1;
    load_word.index = '0;
    load_word.data[0] = record_q[load_tile_q][0];
    load_word.data[1] = record_q[load_tile_q][1];
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (dispatch_valid && dispatch_ready) begin
        dispatch_tile_q <= dispatch_tile_q + 1'b1;
        load_open_q <= 1'b1;
        load_tile_q <= dispatch_tile_q;
      end else if (load_valid && u_dcp.load_active_q) begin
        load_open_q <= 1'b0;
      end
    end
  end

  // Decompressor
  logic load_done;
  logic mark_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  tile_pos_t mark_pos;
  fault_cause_e mark_cause;
  verify_request_t verify;
  fault_record_t fault;
  logic dcp_idle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic verify_valid;
  logic fault_valid;
  logic beat_valid;
  read_beat_t beat;
  logic beat_ready;

  assign beat_ready = !(holding && output_hold);

  bdn_decompressor #(
      .COLS          (COLS),
      .ROWS          (ROWS),
      .SAMPLE_BITS   (BITS),
      .DEPTH_NARROW  (DEPTH_NARROW),
      .DEPTH_WIDE    (DEPTH_WIDE),
      .K_START_NARROW(K_START_NARROW),
      .K_START_WIDE  (K_START_WIDE),
      .K_MAX_NARROW  (K_MAX_NARROW),
      .K_MAX_WIDE    (K_MAX_WIDE),
      .ESCAPE        (ESCAPE),
      .BEAT_NARROW   (BEAT_NARROW),
      .BEAT_WIDE     (BEAT_WIDE)
  ) u_dcp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job),
      .fch_dcp_valid       (dispatch_valid),
      .fch_dcp_dispatch    (dispatch),
      .dcp_fch_ready       (dispatch_ready),
      .rng_dcp_word_valid  (load_valid && !miss_q[load_tile_q]),
      .rng_dcp_word        (load_word),
      .fch_dcp_word_valid  (load_valid && miss_q[load_tile_q]),
      .fch_dcp_word        (load_word),
      .dcp_fch_load_done   (load_done),
      .dcp_fch_mark_valid  (mark_valid),
      .dcp_fch_mark_pos    (mark_pos),
      .dcp_fch_mark_cause  (mark_cause),
      .dcp_fch_verify_valid(verify_valid),
      .dcp_fch_verify      (verify),
      .fch_dcp_verify_ready(1'b1),
      .dcp_job_fault_valid (fault_valid),
      .dcp_job_fault       (fault),
      .job_dcp_fault_ready (1'b1),
      .dcp_apt_valid       (beat_valid),
      .dcp_apt_beat        (beat),
      .apt_dcp_ready       (beat_ready),
      .dcp_job_idle        (dcp_idle)
  );

  // Output beats in raster order
  localparam int unsigned BEATS_NARROW = ROWS * COLS / BEAT_NARROW;
  localparam int unsigned BEATS_WIDE = ROWS * COLS / BEAT_WIDE;
  localparam int unsigned BEAT_W = $clog2(BEATS_WIDE);

  logic [TILE_W-1:0] beat_tile_q = '0;
  logic [BEAT_W-1:0] beat_index_q = '0;
  logic [TILES-1:0] finished_q = '0;
  logic beat_fire;
  logic [BEAT_W-1:0] beat_last;
  logic [$clog2(ROWS*COLS)-1:0] beat_first_sample;
  int unsigned beat_samples;

  assign beat_fire = beat_valid && beat_ready;
  assign beat_last = depth10_q ? BEAT_W'(BEATS_WIDE - 1) : BEAT_W'(BEATS_NARROW - 1);
  assign beat_samples = depth10_q ? BEAT_WIDE : BEAT_NARROW;
  assign beat_first_sample = $clog2(ROWS * COLS)'(beat_index_q * beat_samples);

  always_ff @(posedge clk) begin
    if (rst_n && beat_fire) begin
      beat_index_q <= beat.last ? '0 : beat_index_q + 1'b1;
      if (beat.last) begin
        beat_tile_q <= beat_tile_q + 1'b1;
        if (beat_tile_q < TILE_W'(TILES)) finished_q[beat_tile_q] <= 1'b1;
      end
    end
  end

  // Encoder side per tile, row and pair, for the steps of the proof below
  localparam int unsigned LANE_COUNT_W = TILE_W + COLUMN_W;
  localparam int unsigned PAIR_COUNT_W = TILE_W + COLUMN_W - 1;

  logic [ROWS-1:0][TILES-1:0][COLS-1:0][BITS-1:0] residual_q;
  logic [ROWS-1:0][TILES-1:0][PAIRS-1:0][K_W-1:0] code_k_q;
  logic [ROWS-1:0][TILES-1:0][PAIRS-1:0][CODE_W-1:0] code_q;
  logic [ROWS-1:0][TILES-1:0][PAIRS-1:0][CODE_LENGTH_W-1:0] code_length_q;
  logic [ROWS-1:0][TILES-1:0][LENGTH_W-1:0] length_q;
  logic [ROWS-1:0][LANE_COUNT_W-1:0] residual_count_q = '0;
  logic [ROWS-1:0][PAIR_COUNT_W-1:0] k_count_q = '0;
  logic [ROWS-1:0][PAIR_COUNT_W-1:0] code_count_q = '0;
  logic [ROWS-1:0][TILE_W-1:0] length_count_q = '0;
  logic [ROWS-1:0][PAIR_COUNT_W-1:0] emit_count_q = '0;
  logic [ROWS-1:0][TILE_W-1:0] take_count_q = '0;
  logic [ROWS-1:0][PAIR_COUNT_W-1:0] pop_count_q = '0;
  logic [ROWS-1:0][TILES-1:0][PAIRS:0][BIT_ADDR_W-1:0] code_offset;
  logic [TILES-1:0][ROWS-1:0][BIT_ADDR_W-1:0] row_start;
  logic [TILES-1:0][BIT_ADDR_W-1:0] record_end;
  logic [TILES-1:0][RECORD_BITS-1:0] record_bits;
  logic [BIT_ADDR_W-1:0] depth;

  assign depth = depth10_q ? BIT_ADDR_W'(DEPTH_WIDE) : BIT_ADDR_W'(DEPTH_NARROW);

  for (genvar r = 0; r < ROWS; r++) begin : g_trace
    logic [  TILE_W-1:0] residual_tile;
    logic [  TILE_W-1:0] k_tile;
    logic [  TILE_W-1:0] code_tile;
    logic [  TILE_W-1:0] emit_tile;
    logic [  TILE_W-1:0] parse_tile;
    logic [  TILE_W-1:0] pop_tile;
    logic [COLUMN_W-1:0] residual_column;
    logic [COLUMN_W-2:0] k_pair;
    logic [COLUMN_W-2:0] code_pair;
    logic [COLUMN_W-2:0] emit_pair;

    assign {residual_tile, residual_column} = residual_count_q[r];
    assign {k_tile, k_pair} = k_count_q[r];
    assign {code_tile, code_pair} = code_count_q[r];
    assign {emit_tile, emit_pair} = emit_count_q[r];
    assign pop_tile = TILE_W'(pop_count_q[r] >> (COLUMN_W - 1));
    assign parse_tile = take_count_q[r] - 1'b1;

    always_ff @(posedge clk) begin
      if (rst_n) begin
        if (u_cmp.g_lane[r].u_lane.valid_s2 && residual_tile < TILE_W'(TILES)) begin
          residual_q[r][residual_tile][residual_column] <= u_cmp.g_lane[r].u_lane.residual & mask;
          residual_count_q[r] <= residual_count_q[r] + 1'b1;
        end
        if (u_cmp.g_lane[r].u_lane.pair_fire && k_tile < TILE_W'(TILES)) begin
          code_k_q[r][k_tile][k_pair] <= u_cmp.g_lane[r].u_lane.rice_k;
          k_count_q[r] <= k_count_q[r] + 1'b1;
        end
        if (u_cmp.g_lane[r].u_lane.valid_s5 && code_tile < TILE_W'(TILES)) begin
          code_q[r][code_tile][code_pair] <= u_cmp.g_lane[r].u_lane.code_s5;
          code_length_q[r][code_tile][code_pair] <= u_cmp.g_lane[r].u_lane.code_length_s5;
          code_count_q[r] <= code_count_q[r] + 1'b1;
        end
        if (u_cmp.lane_done[r] && length_count_q[r] < TILE_W'(TILES)) begin
          length_q[r][length_count_q[r]] <= u_cmp.lane_length_s6[r];
          length_count_q[r] <= length_count_q[r] + 1'b1;
        end
        if (u_dcp.pair_valid[r]) emit_count_q[r] <= emit_count_q[r] + 1'b1;
        if (u_dcp.tile_take[r]) take_count_q[r] <= take_count_q[r] + 1'b1;
        if (u_dcp.residual_pop[r]) pop_count_q[r] <= pop_count_q[r] + 1'b1;
      end
    end

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      always_comb begin
        code_offset[r][t][0] = '0;
        for (int i = 0; i < PAIRS; i++) begin
          code_offset[r][t][i+1] = code_offset[r][t][i] + BIT_ADDR_W'(code_length_q[r][t][i]);
        end
      end
    end

    // The parser stands on the start of each code with the lane's k, and its
    // window holds the record from there
    always_comb begin
      if (rst_n && u_dcp.g_parse[r].u_parser.active_q && parse_tile < TILE_W'(TILES)) begin
        if (header_q[parse_tile].mode == MODE_COMPRESSED) begin
          assert (u_dcp.g_parse[r].u_parser.pointer_q
                  == row_start[parse_tile][r]
                     + code_offset[r][parse_tile][u_dcp.g_parse[r].u_parser.pair_q]);
          assert (u_dcp.g_parse[r].u_parser.k_q
                  == code_k_q[r][parse_tile][u_dcp.g_parse[r].u_parser.pair_q]);
        end
        assert (u_dcp.g_parse[r].u_parser.window_q
                == 64'(record_bits[parse_tile] >> u_dcp.g_parse[r].u_parser.pointer_q));
      end
    end

    // Residuals out of the parser, samples out of the wavefront
    always_comb begin
      if (rst_n && u_dcp.pair_valid[r] && emit_tile < TILE_W'(TILES)) begin
        if (header_q[emit_tile].mode == MODE_COMPRESSED) begin
          assert (u_dcp.pair_data[r][BITS-1:0] == residual_q[r][emit_tile][2*emit_pair]);
          assert (u_dcp.pair_data[r][2*BITS-1:BITS] == residual_q[r][emit_tile][2*emit_pair+1]);
        end else begin
          assert (u_dcp.pair_data[r][BITS-1:0] == tile_q[emit_tile][r][2*emit_pair]);
          assert (u_dcp.pair_data[r][2*BITS-1:BITS] == tile_q[emit_tile][r][2*emit_pair+1]);
        end
      end
      if (rst_n && u_dcp.residual_pop[r] && pop_tile < TILE_W'(TILES)) begin
        assert (u_dcp.lane_pair[r][0] == tile_q[pop_tile][r][2*u_dcp.lane_pair_index[r]]);
        assert (u_dcp.lane_pair[r][1] == tile_q[pop_tile][r][2*u_dcp.lane_pair_index[r]+1]);
      end
    end
  end

  // Record layout of each tile as the format gives it
  for (genvar t = 0; t < TILES; t++) begin : g_layout
    assign record_bits[t] = record_q[t];

    always_comb begin
      logic [BIT_ADDR_W-1:0] offset;
      offset = BIT_ADDR_W'(PREFIX_W);
      for (int r = 0; r < ROWS; r++) begin
        row_start[t][r] = offset;
        unique case (header_q[t].mode)
          MODE_RAW: offset = offset + BIT_ADDR_W'(COLS) * depth;
          MODE_CONSTANT: offset = offset;
          default: offset = offset + BIT_ADDR_W'(length_q[r][t]);
        endcase
      end
      record_end[t] = offset;
    end
  end

  // Record slots of the decompressor. With two tiles at most, tile t goes to
  // slot t, which no later tile reuses.
  logic [TILES-1:0] loaded_q = '0;
  logic [ROWS-1:0][TILES-1:0][COLS-1:0] written_q = '0;

  always_ff @(posedge clk) begin
    if (rst_n && load_valid && u_dcp.load_active_q) loaded_q[load_tile_q] <= 1'b1;
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_written
    always_ff @(posedge clk) begin
      if (rst_n && u_dcp.residual_pop[r] && g_trace[r].pop_tile < TILE_W'(TILES)) begin
        written_q[r][g_trace[r].pop_tile][2*u_dcp.lane_pair_index[r]]   <= 1'b1;
        written_q[r][g_trace[r].pop_tile][2*u_dcp.lane_pair_index[r]+1] <= 1'b1;
      end
    end
  end

  // CRC of each record as the format gives it, the CRC field read as zero
  logic [TILES-1:0][CRC_W-1:0] record_crc;

  for (genvar t = 0; t < TILES; t++) begin : g_crc
    logic [WORD_W-1:0] first_word;

    always_comb begin
      first_word = record_q[t][0];
      first_word[PREFIX_W-1-:CRC_W] = '0;
      record_crc[t] = crc_word_parallel(crc_word_parallel(crc_seed(pos_q[t], tag_q), first_word),
                                        record_q[t][1]);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < TILES; t++) begin
        if (record_done_q[t]) assert (record_q[t][0][PREFIX_W-1-:CRC_W] == record_crc[t]);
        if (loaded_q[t] && t < 2) begin
          assert (u_dcp.slot_record[t%2][0] == record_q[t][0]);
          assert (u_dcp.slot_record[t%2][1] == record_q[t][1]);
          assert (u_dcp.slot_pos_q[t%2] == pos_q[t]);
        end
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            if (written_q[r][t][c] && t < 2) begin
              assert (u_dcp.u_output.sample_q[t%2][r][c] == tile_q[t][r][c]);
            end
          end
        end
      end
    end
  end

  function automatic logic [CODE_W-1:0] code_at(input logic [RECORD_BITS-1:0] bits,
                                                input logic [BIT_ADDR_W-1:0] start,
                                                input logic [CODE_LENGTH_W-1:0] length);
    return CODE_W'(bits >> start) & ~({CODE_W{1'b1}} << length);
  endfunction

  // Properties. The steps from the lanes' codes to the output samples are
  // asserted one by one, so that a failure points at the step that broke.
  always_comb begin
    if (rst_n) begin
      for (int t = 0; t < TILES; t++) begin
        for (int r = 0; r < ROWS; r++) begin
          // The lane's length is the sum of its pair codes
          if (u_cmp.lane_done[r] && length_count_q[r] == TILE_W'(t)) begin
            assert (BIT_ADDR_W'(u_cmp.lane_length_s6[r]) == code_offset[r][t][PAIRS]);
          end

          // The record holds the codes back to back behind the prefix
          if (record_done_q[t] && header_q[t].mode == MODE_COMPRESSED) begin
            for (int i = 0; i < PAIRS; i++) begin
              assert (code_at(record_bits[t], row_start[t][r] + code_offset[r][t][i],
                              code_length_q[r][t][i]) == code_q[r][t][i]);
            end
          end
        end

        // A valid header whose mode and sector count agree, and a prefix
        // that matches the mode
        if (record_done_q[t]) begin
          assert (header_q[t].parity == header_parity(header_q[t]));
          assert (header_q[t].reserved == '0);
          assert (header_q[t].tag == tag_q);
          assert (header_q[t].mode != MODE_INVALID);
          assert (header_q[t].sectors == SECTORS_W'(1));
          assert (record_pos_q[t] == pos_q[t]);
          assert (record_end[t] <= BIT_ADDR_W'(RECORD_BITS));
        end
      end

      // Output beats carry the input samples, and a tile ends on its last beat
      if (beat_valid && beat_tile_q < TILE_W'(TILES)) begin
        assert (!beat.slverr);
        assert (beat.last == (beat_index_q == beat_last));
        for (int i = 0; i < BEAT_SAMPLES; i++) begin
          if (i < beat_samples) begin
            assert (beat.samples[i] == SAMPLE_W'(tile_q[beat_tile_q][(beat_first_sample + i) / COLS][
                    (beat_first_sample + i) % COLS]));
          end else begin
            assert (beat.samples[i] == '0);
          end
        end
      end
      assert (beat_tile_q <= TILE_W'(TILES));

      // An intact record raises no fault
      assert (!fault_valid);
      assert (!mark_valid);
      assert (!verify_valid);

      // Every tile is decoded in time
      if (cycle_q == CYCLE_W'(FINISH_BY + HOLDS)) assert (&finished_q);
    end
  end

  // Reachability of each record mode on both planes and depths
  always_comb begin
    if (rst_n) begin
      cover (finished_q[TILES-1]);
      cover (finished_q[0] && header_q[0].mode == MODE_COMPRESSED && pos_q[0].plane);
      cover (finished_q[0] && header_q[0].mode == MODE_COMPRESSED && !pos_q[0].plane && depth10_q);
      cover (finished_q[0] && header_q[0].mode == MODE_RAW);
      cover (finished_q[0] && header_q[0].mode == MODE_CONSTANT && pos_q[0].plane);
      cover (finished_q[0] && header_q[0].mode == MODE_CONSTANT && !pos_q[0].plane);
    end
  end

endmodule
