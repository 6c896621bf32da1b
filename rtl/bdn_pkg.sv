// Shared widths, types and functions of the Bandon-FBC block

package bdn_pkg;

  // Tile geometry
  localparam int unsigned SAMPLE_W = 10;
  localparam int unsigned TILE_COLS = 32;
  localparam int unsigned TILE_ROWS = 4;
  localparam int unsigned TILE_SAMPLES = TILE_COLS * TILE_ROWS;
  localparam int unsigned BEAT_SAMPLES = 16;
  localparam int unsigned TILE_XFERS = TILE_SAMPLES / BEAT_SAMPLES;
  localparam int unsigned COL_W = 6;
  localparam int unsigned ROW_W = 9;
  localparam int unsigned FRAME_COLS = 64;
  localparam int unsigned LUMA_ROWS_MAX = 512;
  localparam int unsigned TAG_W = 8;

  // Record format
  localparam int unsigned LENGTH_W = 12;
  localparam int unsigned PREFIX_W = 64;
  localparam int unsigned CRC_W = 16;
  localparam int unsigned SECTOR_BITS = 256;
  localparam int unsigned SECTORS_W = 3;
  localparam int unsigned MAX_SECTORS = 6;
  localparam int unsigned WORD_W = 128;
  localparam int unsigned MAX_WORDS = 12;
  localparam int unsigned WORD_INDEX_W = 4;
  localparam int unsigned UNARY_MAX = 16;
  localparam int unsigned K_W = 4;
  localparam int unsigned K_START_8 = 2;
  localparam int unsigned K_START_10 = 4;
  localparam int unsigned K_MAX_8 = 7;
  localparam int unsigned K_MAX_10 = 9;
  localparam int unsigned K_UP_SUM = 3;
  localparam int unsigned RAW_BITS_8 = 1088;
  localparam int unsigned RAW_BITS_10 = 1344;

  // Bus widths
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned APT_ADDR_W = 32;
  localparam int unsigned DRAM_ADDR_W = 40;
  localparam int unsigned CODEC_ID_W = 6;
  localparam int unsigned DRAM_ID_W = 6;
  localparam int unsigned BASE_W = DRAM_ADDR_W - 12;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TIMEOUT_W = 16;

  // Aperture address fields
  localparam int unsigned APT_SURFACE_BIT = 24;
  localparam int unsigned APT_PLANE_BIT = 23;
  localparam int unsigned APT_ROW_LSB = 14;

  // Ring and tiering
  localparam int unsigned RING_BANKS = 8;
  localparam int unsigned BANK_DEPTH = 2048;
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned ECC_W = 9;
  localparam int unsigned CODE_W = WORD_W + ECC_W;
  localparam int unsigned RING_WORDS = RING_BANKS * BANK_DEPTH;
  localparam int unsigned RING_SECTORS = RING_WORDS / 2;
  localparam int unsigned SECTOR_W = 13;
  localparam int unsigned LUMA_SLOTS = 64;
  localparam int unsigned CHROMA_SLOTS = 32;
  localparam int unsigned ROW_SLOTS = LUMA_SLOTS + CHROMA_SLOTS;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned INDEX_ENTRIES = ROW_SLOTS * FRAME_COLS;
  localparam int unsigned INDEX_ADDR_W = 13;
  localparam int unsigned WINDOW_W = 7;
  localparam int unsigned TRACKERS = 32;
  localparam int unsigned TRACKER_W = 5;
  localparam int unsigned MISS_ENTRIES = 16;
  localparam int unsigned MISS_W = 4;
  localparam int unsigned RECORD_ENTRIES = 16;
  localparam int unsigned RECORD_W = 4;
  localparam int unsigned READS_OUTSTANDING = 32;
  localparam int unsigned DECOMPRESSORS = 2;

  typedef enum logic [1:0] {
    MODE_INVALID    = 2'd0,
    MODE_COMPRESSED = 2'd1,
    MODE_RAW        = 2'd2,
    MODE_CONSTANT   = 2'd3
  } tile_mode_e;

  typedef enum logic {
    PLANE_LUMA   = 1'b0,
    PLANE_CHROMA = 1'b1
  } plane_e;

  typedef enum logic [3:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_CRC           = 4'd1,
    CAUSE_LENGTH        = 4'd2,
    CAUSE_HEADER        = 4'd3,
    CAUSE_HEADER_TAG    = 4'd4,
    CAUSE_ECC           = 4'd5,
    CAUSE_READ_TIMEOUT  = 4'd6,
    CAUSE_READ_ERROR    = 4'd7,
    CAUSE_HEADER_READ   = 4'd8,
    CAUSE_WRITE_ERROR   = 4'd9,
    CAUSE_WRITE_TIMEOUT = 4'd10,
    CAUSE_HEADER_WRITE  = 4'd11,
    CAUSE_PARTIAL_WRITE = 4'd12
  } fault_cause_e;

  typedef enum logic [1:0] {
    ENTRY_EMPTY    = 2'd0,
    ENTRY_INFLIGHT = 2'd1,
    ENTRY_PRESENT  = 2'd2,
    ENTRY_FAULTED  = 2'd3
  } entry_state_e;

  typedef enum logic [1:0] {
    SOURCE_RING    = 2'd0,
    SOURCE_MISS    = 2'd1,
    SOURCE_CONCEAL = 2'd2
  } load_source_e;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;

  typedef struct packed {
    logic             plane;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
  } tile_pos_t;

  typedef struct packed {
    logic                 parity;
    logic [1:0]           reserved;
    logic [TAG_W-1:0]     tag;
    logic [SECTORS_W-1:0] sectors;
    tile_mode_e           mode;
  } tile_header_t;

  typedef struct packed {
    logic [CRC_W-1:0]                   crc;
    logic [TILE_ROWS-1:0][LENGTH_W-1:0] length;
  } tile_prefix_t;

  // Active job descriptor
  typedef struct packed {
    logic                     depth10;
    logic                     conceal_slverr;
    logic [WINDOW_W-1:0]      width_tiles;
    logic [ROW_W:0]           height_rows;
    logic [TAG_W-1:0]         target_tag;
    logic [TAG_W-1:0]         reference_tag;
    logic [1:0][BASE_W-1:0]   target_header_base;
    logic [1:0][BASE_W-1:0]   target_data_base;
    logic [1:0][BASE_W-1:0]   reference_header_base;
    logic [1:0][BASE_W-1:0]   reference_data_base;
    logic [1:0][WINDOW_W-1:0] window_rows;
    logic [1:0][WINDOW_W-1:0] trailing_rows;
    logic [SECTOR_W:0]        luma_sectors;
    logic [TIMEOUT_W-1:0]     read_timeout;
    logic [TIMEOUT_W-1:0]     write_timeout;
    logic [2:0][SAMPLE_W-1:0] conceal_value;
  } job_desc_t;

  typedef struct packed {
    logic             recovered;
    fault_cause_e     cause;
    logic [TAG_W-1:0] tag;
    tile_pos_t        pos;
  } fault_record_t;

  // Aperture to compressor, one half tile row per transfer
  typedef struct packed {
    tile_pos_t                             pos;
    logic                                  invalidate;
    logic                                  last;
    logic [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] samples;
  } tile_xfer_t;

  // Compressor to write engine, one record word per transfer
  typedef struct packed {
    tile_pos_t         pos;
    tile_header_t      header;
    logic              last;
    logic [WORD_W-1:0] data;
  } record_word_t;

  // Write engine to header manager, the outcome of a tile's data write
  typedef struct packed {
    tile_pos_t    pos;
    tile_header_t header;
  } data_ack_t;

  // Header manager to write engine, one combined header line
  typedef struct packed {
    logic [DRAM_ADDR_W-1:0] addr;
    logic [AXI_STRB_W-1:0]  strb;
    logic [WORD_W-1:0]      data;
  } header_line_t;

  // Fetch engine to header manager, one header beat from DRAM
  typedef struct packed {
    logic              plane;
    logic [ROW_W-1:0]  row;
    logic [2:0]        beat;
    logic              miss;
    logic              error;
    fault_cause_e      cause;
    logic [WORD_W-1:0] data;
  } header_beat_t;

  // Header lookup result
  typedef enum logic [1:0] {
    LOOKUP_ABSENT  = 2'd0,
    LOOKUP_VALID   = 2'd1,
    LOOKUP_FAULTED = 2'd2
  } lookup_status_e;

  typedef struct packed {
    lookup_status_e status;
    fault_cause_e   cause;
    tile_header_t   header;
  } header_lookup_t;

  // Tile index entry
  typedef struct packed {
    entry_state_e        state;
    fault_cause_e        cause;
    logic [SECTOR_W-1:0] sector;
    tile_header_t        header;
  } index_entry_t;

  // Ring index read result
  typedef struct packed {
    logic             in_window;
    logic             advance;
    logic [ROW_W-1:0] retire_upto;
    index_entry_t     entry;
  } index_result_t;

  // Ring fill write, one record word from DRAM
  typedef struct packed {
    logic                    plane;
    logic [SECTOR_W-1:0]     sector;
    logic [WORD_INDEX_W-1:0] index;
    logic [WORD_W-1:0]       data;
    logic                    last;
  } fill_word_t;

  // Record load request into a decompressor
  typedef struct packed {
    logic                 target;
    logic                 plane;
    logic [SECTOR_W-1:0]  sector;
    logic [SECTORS_W-1:0] sectors;
  } load_request_t;

  // Four record words into a decompressor, from the ring or the miss buffer
  localparam int unsigned QUAD_WORDS = 4;
  localparam int unsigned QUADS = MAX_WORDS / QUAD_WORDS;

  // Ring words corrected in one cycle, both decompressors' quads together
  localparam int unsigned CORRECTED_W = $clog2(DECOMPRESSORS * QUAD_WORDS + 1);

  typedef struct packed {
    logic                              last;
    logic [1:0]                        index;
    logic [QUAD_WORDS-1:0]             ecc_double;
    logic [QUAD_WORDS-1:0][WORD_W-1:0] data;
  } load_word_t;

  // Dispatch of one tile read to a decompressor
  typedef struct packed {
    tile_pos_t    pos;
    tile_header_t header;
    load_source_e source;
    fault_cause_e cause;
    logic         slverr;
    logic         shared;
  } dispatch_t;

  // Decompressor to aperture, one output beat in raster order
  typedef struct packed {
    logic                                  last;
    logic                                  slverr;
    logic [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] samples;
  } read_beat_t;

  // Decompressor to fetch engine, a record whose prefix disagrees with its
  // header, to be read again from its slot with the prefix's sector count
  typedef struct packed {
    tile_pos_t            pos;
    logic [SECTORS_W-1:0] sectors;
  } verify_request_t;

  // Fetch engine to job control, one-cycle events for the bandwidth counters
  typedef struct packed {
    logic                 tile_hit;
    logic                 tile_merged;
    logic                 tile_missed;
    logic                 tile_faulted;
    logic                 record_read;
    logic [SECTORS_W-1:0] record_sectors;
    logic                 header_read;
  } fetch_event_t;

  // Write engine to job control, one-cycle events for the bandwidth counters
  typedef struct packed {
    logic                 record_write;
    logic [SECTORS_W-1:0] record_sectors;
    logic                 header_write;
  } write_event_t;

  // Helpers

  function automatic logic [SAMPLE_W-1:0] depth_mask(input logic depth10);
    return depth10 ? 10'h3ff : 10'h0ff;
  endfunction

  function automatic logic [CRC_W-1:0] crc_seed(input tile_pos_t pos, input logic [TAG_W-1:0] tag);
    return 16'hffff ^ pos ^ {tag, 8'h00};
  endfunction

  // CRC-16 CCITT over one word, bit 0 first, MSB-first register
  function automatic logic [CRC_W-1:0] crc_word(input logic [CRC_W-1:0] crc_in,
                                                input logic [WORD_W-1:0] data);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = crc_in;
    for (int i = 0; i < WORD_W; i++) begin
      feedback = crc[15] ^ data[i];
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  // The same CRC step as an XOR matrix over {crc, word}, so that synthesis
  // builds a balanced tree per bit instead of a 128-deep chain
  localparam int unsigned CRC_IN_W = CRC_W + WORD_W;

  function automatic logic [CRC_W-1:0][CRC_IN_W-1:0] crc_matrix();
    logic [CRC_W-1:0][CRC_IN_W-1:0] matrix;
    logic [CRC_IN_W-1:0] unit;
    logic [CRC_W-1:0] column;
    for (int b = 0; b < CRC_IN_W; b++) begin
      unit   = CRC_IN_W'(1) << b;
      column = crc_word(unit[CRC_IN_W-1:WORD_W], unit[WORD_W-1:0]);
      for (int o = 0; o < CRC_W; o++) matrix[o][b] = column[o];
    end
    return matrix;
  endfunction

  localparam logic [CRC_W-1:0][CRC_IN_W-1:0] CRC_MATRIX = crc_matrix();

  function automatic logic [CRC_W-1:0] crc_word_parallel(input logic [CRC_W-1:0] crc_in,
                                                         input logic [WORD_W-1:0] data);
    logic [CRC_W-1:0] crc;
    for (int o = 0; o < CRC_W; o++) crc[o] = ^(CRC_MATRIX[o] &{crc_in, data});
    return crc;
  endfunction

  function automatic logic header_parity(input tile_header_t header);
    return ^(header & 16'h7fff);
  endfunction

  // Header checks of the tile format, in the order the model applies them.
  // The header cache keeps its own copy of these rules.
  typedef struct packed {
    logic         faulted;
    fault_cause_e cause;
  } header_check_t;

  function automatic header_check_t header_check(input tile_header_t header,
                                                 input logic [TAG_W-1:0] tag, input logic depth10);
    header_check_t result;
    logic [SECTORS_W-1:0] raw_sectors;
    logic sectors_ok;
    raw_sectors = depth10 ? SECTORS_W'(6) : SECTORS_W'(5);
    unique case (header.mode)
      MODE_COMPRESSED: sectors_ok = (header.sectors != '0) && (header.sectors <= raw_sectors);
      MODE_RAW: sectors_ok = (header.sectors == raw_sectors);
      MODE_CONSTANT: sectors_ok = (header.sectors == SECTORS_W'(1));
      default: sectors_ok = 1'b0;
    endcase
    if ((^header) || (header.reserved != '0)) begin
      result = '{faulted: 1'b1, cause: CAUSE_HEADER};
    end else if (header.mode == MODE_INVALID) begin
      result = '{faulted: 1'b1, cause: CAUSE_HEADER};
    end else if (header.tag != tag) begin
      result = '{faulted: 1'b1, cause: CAUSE_HEADER_TAG};
    end else if (!sectors_ok) begin
      result = '{faulted: 1'b1, cause: CAUSE_HEADER};
    end else begin
      result = '{faulted: 1'b0, cause: CAUSE_NONE};
    end
    return result;
  endfunction

  // Sector count of a record of the given mode and bit length
  function automatic logic [SECTORS_W-1:0] record_sectors(input logic [10:0] bits);
    return SECTORS_W'((bits + 11'd255) >> 8);
  endfunction

  // SECDED 137/128: Hamming over 136 positions plus overall parity
  function automatic logic [CODE_W-1:0] secded_encode(input logic [WORD_W-1:0] data);
    logic [135:0] code;
    logic [7:0] check;
    int d;
    code = '0;
    d = 0;
    for (int p = 1; p <= 136; p++) begin
      if ((p & (p - 1)) != 0) begin
        code[p-1] = data[d];
        d++;
      end
    end
    check = '0;
    for (int p = 1; p <= 136; p++) begin
      if (code[p-1]) check = check ^ 8'(p);
    end
    for (int b = 0; b < 8; b++) begin
      code[(1<<b)-1] = check[b];
    end
    return {^code, code};
  endfunction

  typedef struct packed {
    logic              corrected;
    logic              uncorrectable;
    logic [WORD_W-1:0] data;
  } secded_result_t;

  function automatic secded_result_t secded_decode(input logic [CODE_W-1:0] code_in);
    logic [135:0] code;
    logic [7:0] syndrome;
    logic overall;
    secded_result_t result;
    int d;
    code = code_in[135:0];
    syndrome = '0;
    for (int p = 1; p <= 136; p++) begin
      if (code[p-1]) syndrome = syndrome ^ 8'(p);
    end
    overall = ^code_in;
    result.corrected = 1'b0;
    result.uncorrectable = 1'b0;
    if (syndrome != 8'd0 && overall) begin
      if (syndrome <= 8'd136) begin
        result.corrected = 1'b1;
        code[syndrome-1] = ~code[syndrome-1];
      end else begin
        result.uncorrectable = 1'b1;
      end
    end else if (syndrome == 8'd0 && overall) begin
      result.corrected = 1'b1;
    end else if (syndrome != 8'd0) begin
      result.uncorrectable = 1'b1;
    end
    d = 0;
    result.data = '0;
    for (int p = 1; p <= 136; p++) begin
      if ((p & (p - 1)) != 0) begin
        result.data[d] = code[p-1];
        d++;
      end
    end
    return result;
  endfunction

endpackage
