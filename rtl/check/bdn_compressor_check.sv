// Assertions bound to bdn_compressor

// Assertions sample rst_n through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_compressor_check
  import bdn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the depth matters here
    input job_desc_t                    job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         apt_cmp_valid,
    input tile_xfer_t                   apt_cmp_xfer,
    input logic                         cmp_apt_ready,
    input logic                         cmp_wre_valid,
    input record_word_t                 cmp_wre_word,
    input logic                         wre_cmp_ready,
    input logic                         cmp_job_idle,
    input logic         [TILE_ROWS-1:0] lane_done
);

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset checks start from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  // Input handshake
  property valid_held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  assert_input_held :
  assert property (valid_held(apt_cmp_valid, cmp_apt_ready));

  assert_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apt_cmp_valid && !cmp_apt_ready |=> $stable(
      apt_cmp_xfer
  ));

  // Output handshake
  assert_output_held :
  assert property (valid_held(cmp_wre_valid, wre_cmp_ready));

  assert_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_wre_valid && !wre_cmp_ready |=> $stable(
      cmp_wre_word
  ));

  // No transfer in reset
  assert_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !cmp_apt_ready && !cmp_wre_valid);

  // Tile framing on the input
  logic [$clog2(TILE_XFERS)-1:0] input_xfer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) input_xfer_q <= '0;
    else if (apt_cmp_valid && cmp_apt_ready) begin
      input_xfer_q <= apt_cmp_xfer.last ? '0 : input_xfer_q + 1'b1;
    end
  end

  assert_input_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apt_cmp_valid && !apt_cmp_xfer.invalidate
                   |-> apt_cmp_xfer.last == (input_xfer_q == '1));

  assert_invalidate_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apt_cmp_valid && apt_cmp_xfer.invalidate
                   |-> apt_cmp_xfer.last && input_xfer_q == '0);

  // Lanes in lockstep
  assert_lanes_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) lane_done == '0 || lane_done == '1);

  // Record length and header
  logic [WORD_INDEX_W-1:0] output_word_q;
  tile_header_t output_header_q;
  tile_pos_t output_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_word_q <= '0;
      output_header_q <= '0;
      output_pos_q <= '0;
    end else if (cmp_wre_valid && wre_cmp_ready) begin
      output_word_q <= cmp_wre_word.last ? '0 : output_word_q + 1'b1;
      output_header_q <= cmp_wre_word.header;
      output_pos_q <= cmp_wre_word.pos;
    end
  end

  logic [WORD_INDEX_W-1:0] output_last_index;

  assign output_last_index = (cmp_wre_word.header.mode == MODE_INVALID) ? '0
                           : WORD_INDEX_W'({cmp_wre_word.header.sectors - 1'b1, 1'b1});

  assert_record_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid |-> cmp_wre_word.last == (output_word_q == output_last_index));

  assert_record_header_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid && output_word_q != '0
                   |-> cmp_wre_word.header == output_header_q && cmp_wre_word.pos == output_pos_q);

  assert_header_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid |-> ^cmp_wre_word.header == 1'b0
                                     && cmp_wre_word.header.reserved == '0);

  assert_sectors_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid && cmp_wre_word.header.mode != MODE_INVALID
                   |-> cmp_wre_word.header.sectors != '0
                       && cmp_wre_word.header.sectors <= SECTORS_W'(MAX_SECTORS));

  assert_invalid_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid && cmp_wre_word.header.mode == MODE_INVALID
                   |-> cmp_wre_word.header.sectors == '0 && cmp_wre_word.data == '0);

  assert_busy_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) apt_cmp_valid && cmp_apt_ready |=> !cmp_job_idle);

  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_job_idle |-> !cmp_wre_valid);

  // Round trip. Every record is decoded here from the format rules alone, and
  // the decoded tile must equal the tile that went in. Tiles leave in the
  // order they came, and a reset drops the ones inside.
  typedef logic [TILE_ROWS-1:0][TILE_COLS-1:0][SAMPLE_W-1:0] tile_samples_t;

  typedef struct packed {
    logic          invalidate;
    logic          chroma;
    logic          depth10;
    tile_samples_t samples;
  } tile_capture_t;

  localparam int unsigned RECORD_BITS = MAX_WORDS * WORD_W;

  function automatic int unsigned record_field(input logic [RECORD_BITS-1:0] bits,
                                               input int unsigned start, input int unsigned width);
    int unsigned value = 0;
    for (int unsigned b = 0; b < width; b++) begin
      if (start + b < RECORD_BITS && bits[start+b]) value = value | (1 << b);
    end
    return value;
  endfunction

  function automatic int unsigned predict(input int unsigned decoded[TILE_ROWS][TILE_COLS],
                                          input int unsigned row, input int unsigned column,
                                          input int unsigned distance, input int unsigned depth);
    int unsigned left;
    int unsigned above;
    int unsigned corner;
    int unsigned low;
    int unsigned high;
    if (row == 0) return (column < distance) ? (1 << (depth - 1)) : decoded[0][column-distance];
    above = decoded[row-1][column];
    if (column < distance) return above;
    left   = decoded[row][column-distance];
    corner = decoded[row-1][column-distance];
    low    = (left < above) ? left : above;
    high   = (left < above) ? above : left;
    if (corner >= high) return low;
    if (corner <= low) return high;
    return left + above - corner;
  endfunction

  function automatic logic record_decodes_to(input logic [RECORD_BITS-1:0] bits,
                                             input tile_mode_e mode, input tile_capture_t tile);
    int unsigned decoded[TILE_ROWS][TILE_COLS];
    int unsigned depth;
    int unsigned modulus;
    int unsigned distance;
    int unsigned pointer;
    int unsigned row_end;
    int unsigned k;
    int unsigned k_max;
    int unsigned quotient[2];
    int unsigned mapped[2];
    int unsigned width;
    int unsigned column;
    int unsigned residual;

    if (tile.invalidate) return mode == MODE_INVALID;
    depth    = tile.depth10 ? 10 : 8;
    modulus  = 1 << depth;
    distance = tile.chroma ? 2 : 1;
    k_max    = depth - 1;

    unique case (mode)
      MODE_CONSTANT: begin
        for (int unsigned r = 0; r < TILE_ROWS; r++) begin
          for (int unsigned c = 0; c < TILE_COLS; c++) begin
            decoded[r][c] =
                record_field(bits, PREFIX_W + ((tile.chroma && c[0]) ? depth : 0), depth);
          end
        end
      end
      MODE_RAW: begin
        for (int unsigned r = 0; r < TILE_ROWS; r++) begin
          for (int unsigned c = 0; c < TILE_COLS; c++) begin
            decoded[r][c] = record_field(bits, PREFIX_W + (r * TILE_COLS + c) * depth, depth);
          end
        end
      end
      MODE_COMPRESSED: begin
        pointer = PREFIX_W;
        for (int unsigned r = 0; r < TILE_ROWS; r++) begin
          row_end = pointer + record_field(bits, r * LENGTH_W, LENGTH_W);
          k = tile.depth10 ? K_START_10 : K_START_8;
          for (int unsigned pair = 0; pair < TILE_COLS / 2; pair++) begin
            for (int unsigned v = 0; v < 2; v++) begin
              quotient[v] = 0;
              while (quotient[v] < UNARY_MAX && record_field(
                  bits, pointer, 1
              ) == 1) begin
                quotient[v]++;
                pointer++;
              end
              if (quotient[v] < UNARY_MAX) pointer++;
            end
            for (int unsigned v = 0; v < 2; v++) begin
              width = (quotient[v] == UNARY_MAX) ? depth : k;
              mapped[v] = record_field(bits, pointer, width);
              if (quotient[v] < UNARY_MAX) mapped[v] = ((quotient[v] << k) | mapped[v]) % modulus;
              pointer = pointer + width;
            end
            if (quotient[0] + quotient[1] == 0) k = (k == 0) ? 0 : k - 1;
            else if (quotient[0] + quotient[1] >= K_UP_SUM) k = (k >= k_max) ? k_max : k + 1;
            for (int unsigned v = 0; v < 2; v++) begin
              column = 2 * pair + v;
              residual = mapped[v][0] ? modulus - (mapped[v] + 1) / 2 : mapped[v] / 2;
              decoded[r][column] = (predict(decoded, r, column, distance, depth) + residual) %
                  modulus;
            end
          end
          if (pointer != row_end) return 1'b0;
        end
      end
      default: return 1'b0;
    endcase

    for (int unsigned r = 0; r < TILE_ROWS; r++) begin
      for (int unsigned c = 0; c < TILE_COLS; c++) begin
        if (decoded[r][c] != 32'(tile.samples[r][c])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The checks a decompressor makes on a record, written from the format
  // rules: prefix against header, CRC over the implied sectors with the CRC
  // field read as zero, and zeros from the record end to the sector end
  function automatic logic record_passes_checks(
      input logic [RECORD_BITS-1:0] bits, input tile_mode_e mode,
      input logic [SECTORS_W-1:0] header_sectors, input tile_pos_t pos, input logic [TAG_W-1:0] tag,
      input logic depth10);
    int unsigned depth;
    int unsigned size;
    int unsigned length;
    int unsigned sectors;
    logic [15:0] crc;
    logic feedback;

    depth = depth10 ? 10 : 8;
    size  = PREFIX_W;
    for (int unsigned r = 0; r < TILE_ROWS; r++) begin
      length = record_field(bits, r * LENGTH_W, LENGTH_W);
      unique case (mode)
        MODE_CONSTANT: if (length != 0) return 1'b0;
        MODE_RAW: if (length != TILE_COLS * depth) return 1'b0;
        MODE_COMPRESSED:
        if (length < TILE_COLS || length > TILE_COLS * (UNARY_MAX + depth)) return 1'b0;
        default: return 1'b0;
      endcase
      size = size + length;
    end
    if (mode == MODE_CONSTANT) size = PREFIX_W + 2 * depth;
    if (mode == MODE_COMPRESSED && size >= PREFIX_W + TILE_SAMPLES * depth) return 1'b0;
    sectors = (size + SECTOR_BITS - 1) / SECTOR_BITS;
    if (sectors != 32'(header_sectors)) return 1'b0;

    for (int unsigned b = size; b < sectors * SECTOR_BITS; b++) begin
      if (bits[b]) return 1'b0;
    end

    crc = 16'hffff ^ {pos.plane, pos.row, pos.col} ^ {tag, 8'h00};
    for (int unsigned b = 0; b < sectors * SECTOR_BITS; b++) begin
      feedback = crc[15] ^ (bits[b] && (b < 48 || b > 63));
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc == 16'(record_field(bits, 48, 16));
  endfunction

  tile_capture_t capture_q;
  tile_capture_t tiles_q[$];
  logic [MAX_WORDS-1:0][WORD_W-1:0] record_q;
  logic roundtrip_check_q;
  logic roundtrip_ok_q;
  logic record_checks_ok_q;

  always @(posedge clk) begin
    tile_capture_t captured;
    logic [MAX_WORDS-1:0][WORD_W-1:0] record;
    roundtrip_check_q <= 1'b0;
    if (!rst_n) begin
      tiles_q.delete();
      roundtrip_ok_q <= 1'b0;
      record_checks_ok_q <= 1'b0;
    end else begin
      if (apt_cmp_valid && cmp_apt_ready) begin
        captured = capture_q;
        for (int i = 0; i < BEAT_SAMPLES; i++) begin
          captured.samples[input_xfer_q[2:1]][{input_xfer_q[0], 4'(i)}] = apt_cmp_xfer.samples[i] &
              depth_mask(job_desc.depth10);
        end
        captured.invalidate = apt_cmp_xfer.invalidate;
        captured.chroma = apt_cmp_xfer.pos.plane;
        captured.depth10 = job_desc.depth10;
        capture_q <= captured;
        if (apt_cmp_xfer.last) tiles_q.push_back(captured);
      end
      if (cmp_wre_valid && wre_cmp_ready) begin
        record = record_q;
        record[output_word_q] = cmp_wre_word.data;
        record_q <= record;
        if (cmp_wre_word.last) begin
          roundtrip_check_q <= 1'b1;
          record_checks_ok_q <= cmp_wre_word.header.mode == MODE_INVALID || record_passes_checks(
              record,
              cmp_wre_word.header.mode,
              cmp_wre_word.header.sectors,
              cmp_wre_word.pos,
              job_desc.target_tag,
              job_desc.depth10
          );
          if (tiles_q.size() == 0) begin
            roundtrip_ok_q <= 1'b0;
          end else begin
            roundtrip_ok_q <=
                record_decodes_to(record, cmp_wre_word.header.mode, tiles_q.pop_front());
          end
        end
      end
    end
  end

  assert_round_trip :
  assert property (@(posedge clk) disable iff (!rst_n) roundtrip_check_q |-> roundtrip_ok_q);

  // Every record passes the decompressor's checks, so an intact record
  // raises no fault
  assert_record_checks :
  assert property (@(posedge clk) disable iff (!rst_n) roundtrip_check_q |-> record_checks_ok_q);

endmodule

bind bdn_compressor bdn_compressor_check u_bdn_compressor_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_desc     (job_desc),
    .apt_cmp_valid(apt_cmp_valid),
    .apt_cmp_xfer (apt_cmp_xfer),
    .cmp_apt_ready(cmp_apt_ready),
    .cmp_wre_valid(cmp_wre_valid),
    .cmp_wre_word (cmp_wre_word),
    .wre_cmp_ready(wre_cmp_ready),
    .cmp_job_idle (cmp_job_idle),
    .lane_done    (lane_done)
);
