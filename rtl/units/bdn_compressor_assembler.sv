// Record assembler of the compressor. It takes one tile at a time from the
// lanes, picks the record mode from the substream lengths and the constant
// flag, and writes the record words into one half of a two-record buffer while
// the CRC runs over them. A compressed record is built by re-packing the four
// substream buffers behind the prefix, a raw or constant record straight from
// the tile slot. The other half streams out to the write engine meanwhile.

module bdn_compressor_assembler
  import bdn_pkg::*;
#(
    parameter int unsigned TILE_SLOT_W = 2,
    parameter int unsigned LANE_ADDR_W = 4,
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned ROWS = TILE_ROWS,
    parameter int unsigned SAMPLE_BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    localparam int unsigned LANE_WORD_W = LANE_ADDR_W - 1
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          depth10,
    input  logic         [      TAG_W-1:0]                                target_tag,
    // Tiles from the lanes
    input  logic                                                          scan_asm_valid,
    input  logic         [TILE_SLOT_W-1:0]                                scan_asm_slot,
    input  logic                                                          scan_asm_half,
    input  logic                                                          scan_asm_invalidate,
    input  logic         [       ROWS-1:0][LENGTH_W-1:0]                  scan_asm_length,
    output logic                                                          asm_scan_ready,
    // Tile slot being assembled
    output logic         [TILE_SLOT_W-1:0]                                asm_scan_slot,
    input  logic         [       ROWS-1:0][    COLS-1:0][SAMPLE_BITS-1:0] scan_asm_samples,
    input  tile_pos_t                                                     scan_asm_pos,
    input  logic                                                          scan_asm_constant,
    output logic                                                          asm_scan_release,
    output logic                                                          asm_scan_release_lanes,
    // Substream buffers
    output logic         [       ROWS-1:0]                                asm_lane_read_enable,
    output logic         [LANE_ADDR_W-1:0]                                asm_lane_read_addr,
    input  logic         [       ROWS-1:0][  WORD_W-1:0]                  lane_asm_read_data,
    // Write engine
    output logic                                                          cmp_wre_valid,
    output record_word_t                                                  cmp_wre_word,
    input  logic                                                          wre_cmp_ready,
    output logic                                                          asm_scan_idle
);

  localparam int unsigned RECORD_SLOTS = 2;
  localparam int unsigned RECORD_ADDR_W = 1 + WORD_INDEX_W;
  localparam int unsigned TOTAL_W = LENGTH_W + 3;
  localparam int unsigned ACC_W = 2 * WORD_W;
  localparam int unsigned CHUNK_LENGTH_W = $clog2(WORD_W + 1);
  localparam int unsigned FILL_W = $clog2(WORD_W);
  localparam int unsigned ROW_INDEX_W = $clog2(ROWS);
  localparam int unsigned RAW_BITS_NARROW = PREFIX_W + ROWS * COLS * DEPTH_NARROW;
  localparam int unsigned RAW_BITS_WIDE = PREFIX_W + ROWS * COLS * DEPTH_WIDE;
  localparam int unsigned RAW_SECTORS_NARROW = (RAW_BITS_NARROW + SECTOR_BITS - 1) / SECTOR_BITS;
  localparam int unsigned RAW_SECTORS_WIDE = (RAW_BITS_WIDE + SECTOR_BITS - 1) / SECTOR_BITS;
  localparam int unsigned RECORD_BITS = 2 * RAW_SECTORS_WIDE * WORD_W;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_SUM,
    BUILD_DECIDE,
    BUILD_PACK,
    BUILD_FIXED,
    BUILD_TAIL
  } build_state_e;

  typedef struct packed {
    logic                    half;
    logic [WORD_INDEX_W-1:0] last_index;
    tile_pos_t               pos;
    tile_header_t            header;
    logic [CRC_W-1:0]        crc;
  } record_desc_t;

  build_state_e build_state_q;
  logic [TILE_SLOT_W-1:0] build_slot_q;
  logic build_half_q;
  logic build_invalidate_q;
  logic [ROWS-1:0][LENGTH_W-1:0] build_length_q;
  logic [TOTAL_W-1:0] build_total_q;
  logic [RECORD_SLOTS-1:0] record_busy_q;
  logic record_half_q;
  tile_header_t build_header_q;
  tile_pos_t build_pos_q;
  logic [WORD_INDEX_W-1:0] build_last_index_q;
  logic [WORD_INDEX_W-1:0] build_index_q;

  // Writer stage
  logic write_valid_q;
  logic write_last_q;
  logic [WORD_INDEX_W-1:0] write_index_q;
  logic [WORD_W-1:0] write_word_q;
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_next;

  logic record_free;
  logic build_start;
  logic build_done;

  assign record_free = !record_busy_q[record_half_q];
  assign build_start = (build_state_q == BUILD_IDLE) && scan_asm_valid && record_free;
  assign asm_scan_ready = build_start;
  assign asm_scan_slot = build_slot_q;
  assign build_done = write_valid_q && write_last_q;
  assign asm_scan_release = build_done;
  assign asm_scan_release_lanes = !build_invalidate_q;

  // Mode decision
  logic [TOTAL_W-1:0] length_sum;
  logic [TOTAL_W-1:0] raw_bits;
  logic [SECTORS_W-1:0] decide_sectors;
  tile_mode_e decide_mode;
  tile_header_t decide_bare;
  tile_header_t decide_header;
  logic [ROWS-1:0][WORD_INDEX_W-1:0] lane_last_word;
  logic [ROWS-1:0][CHUNK_LENGTH_W-1:0] lane_last_length;

  always_comb begin
    length_sum = TOTAL_W'(PREFIX_W);
    for (int r = 0; r < ROWS; r++) length_sum = length_sum + TOTAL_W'(build_length_q[r]);
  end

  always_comb begin
    raw_bits = depth10 ? TOTAL_W'(RAW_BITS_WIDE) : TOTAL_W'(RAW_BITS_NARROW);
    if (build_invalidate_q) begin
      decide_mode = MODE_INVALID;
      decide_sectors = '0;
    end else if (scan_asm_constant) begin
      decide_mode = MODE_CONSTANT;
      decide_sectors = SECTORS_W'(1);
    end else if (build_total_q < raw_bits) begin
      decide_mode = MODE_COMPRESSED;
      decide_sectors = record_sectors(build_total_q[10:0]);
    end else begin
      decide_mode = MODE_RAW;
      decide_sectors = depth10 ? SECTORS_W'(RAW_SECTORS_WIDE) : SECTORS_W'(RAW_SECTORS_NARROW);
    end
    decide_bare.mode = decide_mode;
    decide_bare.sectors = decide_sectors;
    decide_bare.tag = target_tag;
    decide_bare.reserved = '0;
    decide_bare.parity = 1'b0;
    decide_header = decide_bare;
    decide_header.parity = header_parity(decide_bare);

    for (int r = 0; r < ROWS; r++) begin
      logic [LENGTH_W-1:0] length_less;
      length_less = build_length_q[r] - 1'b1;
      lane_last_word[r] = WORD_INDEX_W'(length_less[LENGTH_W-1:FILL_W]);
      lane_last_length[r] = CHUNK_LENGTH_W'(length_less[FILL_W-1:0]) + 1'b1;
    end
  end

  // Compressed chunk sequencer
  logic [ROWS-1:0][WORD_INDEX_W-1:0] chunk_last_word_q;
  logic [ROWS-1:0][CHUNK_LENGTH_W-1:0] chunk_last_length_q;
  logic chunk_prefix_q;
  logic [ROW_INDEX_W-1:0] chunk_lane_q;
  logic [LANE_WORD_W-1:0] chunk_word_q;
  logic chunk_final;
  logic chunk_issue;
  logic [CHUNK_LENGTH_W-1:0] chunk_length;

  assign chunk_issue = (build_state_q == BUILD_PACK);
  assign chunk_final = !chunk_prefix_q && (chunk_lane_q == ROW_INDEX_W'(ROWS - 1))
                     && (WORD_INDEX_W'(chunk_word_q) == chunk_last_word_q[chunk_lane_q]);

  always_comb begin
    if (chunk_prefix_q) chunk_length = CHUNK_LENGTH_W'(PREFIX_W);
    else if (WORD_INDEX_W'(chunk_word_q) == chunk_last_word_q[chunk_lane_q])
      chunk_length = chunk_last_length_q[chunk_lane_q];
    else chunk_length = CHUNK_LENGTH_W'(WORD_W);

    asm_lane_read_enable = '0;
    if (chunk_issue && !chunk_prefix_q) asm_lane_read_enable[chunk_lane_q] = 1'b1;
    asm_lane_read_addr = {build_half_q, chunk_word_q};
  end

  // Packer, one cycle behind the sequencer
  logic pack_valid_q;
  logic pack_prefix_q;
  logic [ROW_INDEX_W-1:0] pack_lane_q;
  logic [CHUNK_LENGTH_W-1:0] pack_length_q;
  logic [ACC_W-1:0] acc_q;
  logic [FILL_W-1:0] fill_q;
  logic [WORD_W-1:0] pack_chunk;
  logic [ACC_W-1:0] acc_merged;
  logic [FILL_W+1:0] fill_total;
  logic [PREFIX_W-1:0] build_prefix;

  // Length fields of rows the tile does not have stay zero, and so does the CRC field
  always_comb begin
    build_prefix = '0;
    build_prefix[ROWS*LENGTH_W-1:0] = build_length_q;
    pack_chunk = pack_prefix_q ? WORD_W'(build_prefix) : lane_asm_read_data[pack_lane_q];
    acc_merged = acc_q | (ACC_W'(pack_chunk) << fill_q);
    fill_total = (FILL_W + 2)'(fill_q) + (FILL_W + 2)'(pack_length_q);
  end

  // Fixed records from the tile slot
  logic [RECORD_BITS-1:0] fixed_record;
  logic [SAMPLE_BITS-1:0] constant_second;

  always_comb begin
    fixed_record = '0;
    constant_second = scan_asm_pos.plane ? scan_asm_samples[0][1] : scan_asm_samples[0][0];
    if (build_invalidate_q) begin
      fixed_record = '0;
    end else if (scan_asm_constant) begin
      if (depth10) begin
        fixed_record[PREFIX_W+:DEPTH_WIDE] = scan_asm_samples[0][0][DEPTH_WIDE-1:0];
        fixed_record[PREFIX_W+DEPTH_WIDE+:DEPTH_WIDE] = constant_second[DEPTH_WIDE-1:0];
      end else begin
        fixed_record[PREFIX_W+:DEPTH_NARROW] = scan_asm_samples[0][0][DEPTH_NARROW-1:0];
        fixed_record[PREFIX_W+DEPTH_NARROW+:DEPTH_NARROW] = constant_second[DEPTH_NARROW-1:0];
      end
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        fixed_record[r*LENGTH_W+:LENGTH_W] = depth10 ? LENGTH_W'(COLS * DEPTH_WIDE)
                                                     : LENGTH_W'(COLS * DEPTH_NARROW);
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          if (depth10) begin
            fixed_record[PREFIX_W+(r*COLS+c)*DEPTH_WIDE+:DEPTH_WIDE] =
                scan_asm_samples[r][c][DEPTH_WIDE-1:0];
          end else begin
            fixed_record[PREFIX_W+(r*COLS+c)*DEPTH_NARROW+:DEPTH_NARROW] =
                scan_asm_samples[r][c][DEPTH_NARROW-1:0];
          end
        end
      end
    end
  end

  // Build control
  logic next_write_valid;
  logic [WORD_W-1:0] next_write_word;

  always_comb begin
    next_write_valid = 1'b0;
    next_write_word  = '0;
    case (build_state_q)
      BUILD_FIXED: begin
        next_write_valid = 1'b1;
        next_write_word  = fixed_record[build_index_q*WORD_W+:WORD_W];
      end
      BUILD_PACK: begin
        next_write_valid = pack_valid_q && fill_total[FILL_W];
        next_write_word  = acc_merged[WORD_W-1:0];
      end
      BUILD_TAIL: begin
        next_write_valid = pack_valid_q ? fill_total[FILL_W] : 1'b1;
        next_write_word  = pack_valid_q ? acc_merged[WORD_W-1:0] : acc_q[WORD_W-1:0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state_q <= BUILD_IDLE;
      build_index_q <= '0;
      chunk_prefix_q <= 1'b0;
      chunk_lane_q <= '0;
      chunk_word_q <= '0;
      pack_valid_q <= 1'b0;
      pack_prefix_q <= 1'b0;
      pack_lane_q <= '0;
      pack_length_q <= '0;
      acc_q <= '0;
      fill_q <= '0;
    end else begin
      pack_valid_q <= chunk_issue;
      if (chunk_issue) begin
        pack_prefix_q <= chunk_prefix_q;
        pack_lane_q   <= chunk_lane_q;
        pack_length_q <= chunk_length;
      end

      if (next_write_valid) build_index_q <= build_index_q + 1'b1;

      if (pack_valid_q) begin
        if (fill_total[FILL_W]) acc_q <= acc_merged >> WORD_W;
        else acc_q <= acc_merged;
        fill_q <= fill_total[FILL_W-1:0];
      end else if (build_state_q == BUILD_TAIL) begin
        acc_q  <= acc_q >> WORD_W;
        fill_q <= '0;
      end

      case (build_state_q)
        BUILD_IDLE: begin
          if (build_start) build_state_q <= BUILD_SUM;
        end
        BUILD_SUM: begin
          build_state_q <= BUILD_DECIDE;
        end
        BUILD_DECIDE: begin
          build_index_q <= '0;
          acc_q <= '0;
          fill_q <= '0;
          chunk_prefix_q <= 1'b1;
          chunk_lane_q <= '0;
          chunk_word_q <= '0;
          build_state_q <= (decide_mode == MODE_COMPRESSED) ? BUILD_PACK : BUILD_FIXED;
        end
        BUILD_PACK: begin
          if (chunk_prefix_q) begin
            chunk_prefix_q <= 1'b0;
          end else if (WORD_INDEX_W'(chunk_word_q) == chunk_last_word_q[chunk_lane_q]) begin
            chunk_word_q <= '0;
            chunk_lane_q <= chunk_lane_q + 1'b1;
          end else begin
            chunk_word_q <= chunk_word_q + 1'b1;
          end
          if (chunk_final) build_state_q <= BUILD_TAIL;
        end
        BUILD_FIXED: begin
          if (build_index_q == build_last_index_q) build_state_q <= BUILD_IDLE;
        end
        BUILD_TAIL: begin
          if (next_write_valid && build_index_q == build_last_index_q) build_state_q <= BUILD_IDLE;
        end
        default: build_state_q <= BUILD_IDLE;
      endcase
    end
  end

  // Tile and record bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_slot_q <= '0;
      build_half_q <= 1'b0;
      build_invalidate_q <= 1'b0;
      build_length_q <= '0;
      build_total_q <= '0;
      build_header_q <= '0;
      build_pos_q <= '0;
      build_last_index_q <= '0;
      chunk_last_word_q <= '0;
      chunk_last_length_q <= '0;
    end else begin
      if (build_start) begin
        build_slot_q <= scan_asm_slot;
        build_half_q <= scan_asm_half;
        build_invalidate_q <= scan_asm_invalidate;
        build_length_q <= scan_asm_length;
      end
      if (build_state_q == BUILD_SUM) build_total_q <= length_sum;
      if (build_state_q == BUILD_DECIDE) begin
        build_header_q <= decide_header;
        build_pos_q <= scan_asm_pos;
        build_last_index_q <= (decide_mode == MODE_INVALID) ? '0
                            : WORD_INDEX_W'({decide_sectors - 1'b1, 1'b1});
        chunk_last_word_q <= lane_last_word;
        chunk_last_length_q <= lane_last_length;
      end
    end
  end

  // Writer and CRC
  logic [CRC_IN_W-1:0] crc_input;

  assign crc_input = {crc_q, write_word_q};

  always_comb begin
    for (int o = 0; o < CRC_W; o++) crc_next[o] = ^(CRC_MATRIX[o] & crc_input);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      write_last_q <= 1'b0;
      write_index_q <= '0;
      crc_q <= '0;
    end else begin
      write_valid_q <= next_write_valid;
      if (next_write_valid) begin
        write_index_q <= build_index_q;
        write_last_q  <= (build_index_q == build_last_index_q);
      end
      if (build_state_q == BUILD_DECIDE) crc_q <= crc_seed(scan_asm_pos, target_tag);
      else if (write_valid_q) crc_q <= crc_next;
    end
  end

  always_ff @(posedge clk) begin
    if (next_write_valid) write_word_q <= next_write_word;
  end

  // Record buffer
  logic emit_read;
  logic [RECORD_ADDR_W-1:0] emit_read_addr;
  logic [WORD_W-1:0] record_read_data;

  bdn_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(RECORD_SLOTS * (1 << WORD_INDEX_W))
  ) u_record (
      .clk         (clk),
      .read_enable (emit_read),
      .read_addr   (emit_read_addr),
      .read_data   (record_read_data),
      .write_enable(write_valid_q),
      .write_addr  ({record_half_q, write_index_q}),
      .write_data  (write_word_q)
  );

  // Finished records in order
  record_desc_t done_desc;
  record_desc_t emit_desc;
  logic emit_desc_valid;
  logic emit_desc_pop;

  always_comb begin
    done_desc.half = record_half_q;
    done_desc.last_index = build_last_index_q;
    done_desc.pos = build_pos_q;
    done_desc.header = build_header_q;
    done_desc.crc = (build_header_q.mode == MODE_INVALID) ? '0 : crc_next;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // One entry per record half, so the queue never overflows
  bdn_fifo #(
      .WIDTH($bits(record_desc_t)),
      .DEPTH(RECORD_SLOTS)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(build_done),
      .push_data (done_desc),
      .push_ready(),
      .pop_valid (emit_desc_valid),
      .pop_data  (emit_desc),
      .pop_ready (emit_desc_pop),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_busy_q <= '0;
      record_half_q <= 1'b0;
    end else begin
      for (int h = 0; h < RECORD_SLOTS; h++) begin
        if (build_state_q == BUILD_DECIDE && record_half_q == 1'(h)) record_busy_q[h] <= 1'b1;
        else if (emit_desc_pop && emit_desc.half == 1'(h)) record_busy_q[h] <= 1'b0;
      end
      if (build_done) record_half_q <= !record_half_q;
    end
  end

  // Emission
  logic [WORD_INDEX_W-1:0] emit_index_q;
  logic emit_inflight_q;
  logic emit_first_q;
  logic emit_last_q;
  tile_pos_t emit_pos_q;
  tile_header_t emit_header_q;
  logic [CRC_W-1:0] emit_crc_q;
  logic [OUT_COUNT_W-1:0] out_count;
  record_word_t out_word;

  assign emit_read = emit_desc_valid
                   && ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(emit_inflight_q)
                       < (OUT_COUNT_W + 1)'(OUT_DEPTH));
  assign emit_read_addr = {emit_desc.half, emit_index_q};
  assign emit_desc_pop = emit_read && (emit_index_q == emit_desc.last_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_index_q <= '0;
      emit_inflight_q <= 1'b0;
      emit_first_q <= 1'b0;
      emit_last_q <= 1'b0;
      emit_pos_q <= '0;
      emit_header_q <= '0;
      emit_crc_q <= '0;
    end else begin
      emit_inflight_q <= emit_read;
      if (emit_read) begin
        emit_index_q <= emit_desc_pop ? '0 : emit_index_q + 1'b1;
        emit_first_q <= (emit_index_q == '0);
        emit_last_q <= emit_desc_pop;
        emit_pos_q <= emit_desc.pos;
        emit_header_q <= emit_desc.header;
        emit_crc_q <= emit_desc.crc;
      end
    end
  end

  always_comb begin
    out_word.pos = emit_pos_q;
    out_word.header = emit_header_q;
    out_word.last = emit_last_q;
    out_word.data = record_read_data;
    if (emit_first_q) out_word.data[PREFIX_W-1-:CRC_W] = emit_crc_q;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  bdn_fifo #(
      .WIDTH($bits(record_word_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(emit_inflight_q),
      .push_data (out_word),
      .push_ready(),
      .pop_valid (cmp_wre_valid),
      .pop_data  (cmp_wre_word),
      .pop_ready (wre_cmp_ready),
      .count     (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign asm_scan_idle = (build_state_q == BUILD_IDLE) && (record_busy_q == '0)
                       && !write_valid_q && !emit_inflight_q && !cmp_wre_valid;

endmodule
