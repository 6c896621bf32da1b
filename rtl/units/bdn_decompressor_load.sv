// Record load and checks of the decompressor. A dispatched record is taken a
// quad per clock from the ring or the miss buffer into its record slot, and
// one stage later the CRC runs over the quad while the first quad's prefix
// gives the lane offsets and the length checks. A cycle after the last quad's
// CRC, the decision compares the prefix with the header and picks the fault
// cause, or a verify read of the sectors that the prefix implies.

module bdn_decompressor_load
  import bdn_pkg::*;
#(
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned ROWS = TILE_ROWS,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    parameter int unsigned ESCAPE = UNARY_MAX,
    parameter int unsigned BIT_ADDR_W = LENGTH_W + 3,
    parameter int unsigned RECORD_WORDS = MAX_WORDS
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           depth10,
    input  logic                                                           load_start,
    input  logic                                                           load_start_slot,
    input  logic                                                           load_start_ring,
    input  logic         [SECTORS_W-1:0]                                   load_start_sectors,
    input  tile_pos_t    [          1:0]                                   slot_pos,
    input  tile_mode_e   [          1:0]                                   slot_mode,
    input  logic         [          1:0][   SECTORS_W-1:0]                 slot_sectors,
    input  logic         [          1:0][       TAG_W-1:0]                 slot_tag,
    input  logic                                                           rng_dcp_word_valid,
    input  load_word_t                                                     rng_dcp_word,
    input  logic                                                           fch_dcp_word_valid,
    input  load_word_t                                                     fch_dcp_word,
    output logic                                                           dcp_fch_load_done,
    output logic                                                           load_active,
    output logic                                                           load_first,
    output logic                                                           load_slot,
    output logic                                                           prefix_valid,
    output logic                                                           prefix_slot,
    output logic         [          1:0][RECORD_WORDS-1:0][    WORD_W-1:0] slot_record,
    output logic         [          1:0][WORD_INDEX_W-1:0]                 slot_words,
    output logic         [          1:0][WORD_INDEX_W-1:0]                 slot_loaded,
    output logic         [          1:0][        ROWS-1:1][BIT_ADDR_W-1:0] slot_start,
    output logic         [          1:0][  BIT_ADDR_W-1:0]                 slot_total,
    output logic         [          1:0][   SECTORS_W-1:0]                 slot_verify_sectors,
    output logic                                                           decide_valid,
    output logic                                                           decide_slot,
    output fault_cause_e                                                   decide_cause,
    output logic                                                           decide_verify
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned QUAD_BITS = QUAD_WORDS * WORD_W;
  localparam int unsigned RAW_SECTORS_NARROW =
      (PREFIX_W + ROWS * COLS * DEPTH_NARROW + SECTOR_BITS - 1) / SECTOR_BITS;
  localparam int unsigned RAW_SECTORS_WIDE =
      (PREFIX_W + ROWS * COLS * DEPTH_WIDE + SECTOR_BITS - 1) / SECTOR_BITS;

  // Slot state
  logic [SLOTS-1:0][WORD_INDEX_W-1:0] slot_words_q;
  logic [SLOTS-1:0][WORD_INDEX_W-1:0] slot_loaded_q;
  logic [SLOTS-1:0] slot_ecc_q;
  logic [SLOTS-1:0] slot_crc_bad_q;
  logic [SLOTS-1:0] slot_lengths_ok_q;
  logic [SLOTS-1:0] slot_prefix_zero_q;
  logic [SLOTS-1:0] slot_prefix_range_q;
  logic [SLOTS-1:0][SECTORS_W-1:0] slot_verify_sectors_q;
  logic [SLOTS-1:0][ROWS-1:1][BIT_ADDR_W-1:0] slot_start_q;
  logic [SLOTS-1:0][BIT_ADDR_W-1:0] slot_total_q;
  logic [SLOTS-1:0][RECORD_WORDS-1:0][WORD_W-1:0] record_q;
  logic [SLOTS-1:0] slot_clear;

  always_comb begin
    slot_clear = '0;
    if (load_start) slot_clear[load_start_slot] = 1'b1;
  end

  // A header with more sectors than a raw record still loads a whole slot
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_clear[s]) begin
        slot_words_q[s] <= (load_start_sectors > SECTORS_W'(RAW_SECTORS_WIDE)) ?
            WORD_INDEX_W'(RECORD_WORDS) : WORD_INDEX_W'({load_start_sectors, 1'b0});
      end
    end
  end

  // Record load
  logic                        load_active_q;
  logic                        load_slot_q;
  logic                        load_ring_q;
  logic                        word_valid;
  load_word_t                  word;
  logic                        load_fire;
  logic       [QUAD_WORDS-1:0] word_present;

  assign word_valid = load_ring_q ? rng_dcp_word_valid : fch_dcp_word_valid;
  assign word = load_ring_q ? rng_dcp_word : fch_dcp_word;
  assign load_fire = load_active_q && word_valid;

  always_comb begin
    for (int j = 0; j < QUAD_WORDS; j++) begin
      word_present[j] = (WORD_INDEX_W'({word.index, 2'(j)}) < slot_words_q[load_slot_q]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active_q     <= 1'b0;
      load_slot_q       <= 1'b0;
      load_ring_q       <= 1'b0;
      dcp_fch_load_done <= 1'b0;
    end else begin
      dcp_fch_load_done <= load_fire && word.last;
      if (load_start) begin
        load_active_q <= 1'b1;
        load_slot_q   <= load_start_slot;
        load_ring_q   <= load_start_ring;
      end else if (load_fire && word.last) begin
        load_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_fire) begin
      for (int j = 0; j < QUAD_WORDS; j++) begin
        if (32'({word.index, 2'(j)}) < RECORD_WORDS) begin
          record_q[load_slot_q][QUAD_WORDS*word.index+j] <= word.data[j];
        end
      end
    end
  end

  // Quad register for the CRC and prefix stage
  logic                 crc_valid_s1;
  logic                 crc_slot_s1;
  logic                 crc_first_s1;
  logic                 crc_last_s1;
  logic                 crc_full_s1;
  logic [QUAD_BITS-1:0] crc_quad_s1;
  logic [    CRC_W-1:0] crc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_valid_s1 <= 1'b0;
    else crc_valid_s1 <= load_fire;
  end

  always_ff @(posedge clk) begin
    if (load_fire) begin
      crc_slot_s1  <= load_slot_q;
      crc_first_s1 <= (word.index == '0);
      crc_last_s1  <= word.last;
      crc_full_s1  <= word_present[QUAD_WORDS-1];
      crc_quad_s1  <= word.data;
    end
  end

  // CRC over the loaded sectors, the CRC field read as zero
  logic [ CRC_W-1:0] crc_start;
  logic [WORD_W-1:0] crc_word0;
  logic [ CRC_W-1:0] crc_half;
  logic [ CRC_W-1:0] crc_full;
  logic [ CRC_W-1:0] crc_next;

  assign crc_start = crc_first_s1 ? crc_seed(slot_pos[crc_slot_s1], slot_tag[crc_slot_s1]) : crc_q;
  assign crc_word0 = crc_first_s1 ? {crc_quad_s1[WORD_W-1:64], 16'h0000, crc_quad_s1[47:0]} :
                     crc_quad_s1[WORD_W-1:0];
  assign crc_half = crc_word_parallel(
      crc_word_parallel(crc_start, crc_word0), crc_quad_s1[2*WORD_W-1:WORD_W]
  );
  assign crc_full = crc_word_parallel(
      crc_word_parallel(
          crc_half, crc_quad_s1[3*WORD_W-1:2*WORD_W]
      ),
      crc_quad_s1[4*WORD_W-1:3*WORD_W]
  );
  assign crc_next = crc_full_s1 ? crc_full : crc_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) crc_q <= '0;
    else if (crc_valid_s1) crc_q <= crc_next;
  end

  // Prefix: lane offsets and length ranges
  logic [ROWS-1:0][LENGTH_W-1:0] lengths;
  logic [ROWS-1:1][BIT_ADDR_W-1:0] starts;
  logic [BIT_ADDR_W-1:0] total;
  logic lengths_ok;
  logic prefix_zero;
  logic prefix_raw;
  logic prefix_range;
  tile_mode_e prefix_mode;

  assign lengths = crc_quad_s1[ROWS*LENGTH_W-1:0];
  assign prefix_mode = slot_mode[crc_slot_s1];

  always_comb begin
    logic [BIT_ADDR_W-1:0] offset;
    offset = BIT_ADDR_W'(PREFIX_W) + BIT_ADDR_W'(lengths[0]);
    for (int r = 1; r < ROWS; r++) begin
      starts[r] = offset;
      offset = offset + BIT_ADDR_W'(lengths[r]);
    end
    total = offset;
  end

  always_comb begin
    logic [LENGTH_W-1:0] raw_length;
    logic [LENGTH_W-1:0] max_length;
    raw_length = depth10 ? LENGTH_W'(COLS * DEPTH_WIDE) : LENGTH_W'(COLS * DEPTH_NARROW);
    max_length = depth10 ? LENGTH_W'(COLS * (ESCAPE + DEPTH_WIDE)) :
                           LENGTH_W'(COLS * (ESCAPE + DEPTH_NARROW));
    prefix_zero = 1'b1;
    prefix_raw = 1'b1;
    prefix_range = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      prefix_zero  = prefix_zero && lengths[r] == '0;
      prefix_raw   = prefix_raw && lengths[r] == raw_length;
      prefix_range = prefix_range && lengths[r] >= LENGTH_W'(COLS) && lengths[r] <= max_length;
    end

    // Raw lengths under a compressed header disagree, because a compressed
    // record of the raw size is never written
    unique case (prefix_mode)
      MODE_CONSTANT: lengths_ok = prefix_zero;
      MODE_RAW: lengths_ok = prefix_raw;
      MODE_COMPRESSED: lengths_ok = prefix_range && !prefix_raw;
      default: lengths_ok = 1'b0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (crc_valid_s1 && crc_first_s1) begin
      slot_start_q[crc_slot_s1]      <= starts;
      slot_total_q[crc_slot_s1]      <= total;
      slot_lengths_ok_q[crc_slot_s1] <= lengths_ok;
    end
    if (crc_valid_s1 && crc_last_s1) begin
      slot_crc_bad_q[crc_slot_s1] <= (crc_next != record_q[crc_slot_s1][0][63:48]);
    end
  end

  // Prefix on its own, for the verify request
  always_ff @(posedge clk) begin
    if (crc_valid_s1 && crc_first_s1) slot_prefix_zero_q[crc_slot_s1] <= prefix_zero;
    if (crc_valid_s1 && crc_first_s1) slot_prefix_range_q[crc_slot_s1] <= prefix_range;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ecc_q    <= '0;
      slot_loaded_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_clear[s]) slot_loaded_q[s] <= '0;
        else if (load_fire && load_slot_q == 1'(s)) begin
          slot_loaded_q[s] <= WORD_INDEX_W'({word.index, 2'b00}) + WORD_INDEX_W'(QUAD_WORDS);
        end
        if (slot_clear[s]) slot_ecc_q[s] <= 1'b0;
        else if (load_fire && load_slot_q == 1'(s) && |(word.ecc_double & word_present)) begin
          slot_ecc_q[s] <= 1'b1;
        end
      end
    end
  end

  // Check decision, one cycle after the last quad's CRC
  logic decide_valid_q;
  logic decide_slot_q;
  logic [SECTORS_W-1:0] implied_sectors;
  logic prefix_ok;
  logic prefix_legal;
  logic [SECTORS_W-1:0] prefix_sectors;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
      decide_slot_q  <= 1'b0;
    end else begin
      decide_valid_q <= crc_valid_s1 && crc_last_s1;
      if (crc_valid_s1 && crc_last_s1) decide_slot_q <= crc_slot_s1;
    end
  end

  always_comb begin
    logic [BIT_ADDR_W-9:0] rounded;
    rounded = slot_total_q[decide_slot_q][BIT_ADDR_W-1:8] +
              (BIT_ADDR_W - 8)'(slot_total_q[decide_slot_q][7:0] != '0);
    unique case (slot_mode[decide_slot_q])
      MODE_CONSTANT: implied_sectors = SECTORS_W'(1);
      MODE_RAW:
      implied_sectors = depth10 ? SECTORS_W'(RAW_SECTORS_WIDE) : SECTORS_W'(RAW_SECTORS_NARROW);
      default:
      implied_sectors = (rounded[BIT_ADDR_W-9:SECTORS_W] != '0) ? '0 : rounded[SECTORS_W-1:0];
    endcase
    prefix_ok = slot_lengths_ok_q[decide_slot_q] && implied_sectors == slot_sectors[decide_slot_q];

    // A prefix that disagrees with its header but makes a legal record on its
    // own is handed to the fetch engine for a verify read
    prefix_sectors = slot_prefix_zero_q[decide_slot_q] ? SECTORS_W'(1) : rounded[SECTORS_W-1:0];
    prefix_legal = slot_prefix_zero_q[decide_slot_q] || (slot_prefix_range_q[decide_slot_q] &&
        rounded[BIT_ADDR_W-9:SECTORS_W] == '0 &&
        rounded[SECTORS_W-1:0] <= (depth10 ? SECTORS_W'(RAW_SECTORS_WIDE) :
                                             SECTORS_W'(RAW_SECTORS_NARROW)));
    decide_verify = !slot_ecc_q[decide_slot_q] && !prefix_ok && prefix_legal;

    if (slot_ecc_q[decide_slot_q]) decide_cause = CAUSE_ECC;
    else if (!prefix_ok) decide_cause = CAUSE_LENGTH;
    else if (slot_crc_bad_q[decide_slot_q]) decide_cause = CAUSE_CRC;
    else decide_cause = CAUSE_NONE;
  end

  always_ff @(posedge clk) begin
    if (decide_valid_q && decide_verify) slot_verify_sectors_q[decide_slot_q] <= prefix_sectors;
  end

  // To the parsers, the fault logic and the ports
  assign load_active = load_active_q;
  assign load_first = load_fire && word.index == '0;
  assign load_slot = load_slot_q;
  assign prefix_valid = crc_valid_s1 && crc_first_s1;
  assign prefix_slot = crc_slot_s1;
  assign slot_record = record_q;
  assign slot_words = slot_words_q;
  assign slot_loaded = slot_loaded_q;
  assign slot_start = slot_start_q;
  assign slot_total = slot_total_q;
  assign slot_verify_sectors = slot_verify_sectors_q;
  assign decide_valid = decide_valid_q;
  assign decide_slot = decide_slot_q;

endmodule
