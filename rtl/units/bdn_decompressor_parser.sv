// One lane's substream parser, one codeword pair per clock. The loop keeps a
// window of record bits aligned to the bit pointer, finds both unary terminators of
// the pair in one scan, and picks the next window among copies already
// shifted by the remainder lengths. Record bits above the window come from a
// fetch made the cycle before, so the record shifter stays off the loop. Raw
// and constant records pass through as literal pairs of length 2d or 0. The
// sizes and Rice constants are parameters so that the round-trip proof can
// run a small tile, and the defaults give the block's parser.

module bdn_decompressor_parser
  import bdn_pkg::*;
#(
    parameter int unsigned BIT_ADDR_W = LENGTH_W + 3,
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned SAMPLE_BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    parameter int unsigned K_START_NARROW = K_START_8,
    parameter int unsigned K_START_WIDE = K_START_10,
    parameter int unsigned K_MAX_NARROW = K_MAX_8,
    parameter int unsigned K_MAX_WIDE = K_MAX_10,
    parameter int unsigned ESCAPE = UNARY_MAX,
    parameter int unsigned WORD_BITS = WORD_W,
    // The window must hold the longest pair, and three fetched words must
    // cover three windows from any bit of the first word
    parameter int unsigned WINDOW_BITS = 64,
    localparam int unsigned OFFSET_W = $clog2(WORD_BITS)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                depth10,
    input  logic                                                tile_valid,
    input  logic       [         BIT_ADDR_W-1:0]                tile_start,
    input  tile_mode_e                                          tile_mode,
    input  logic                                                tile_duplicate,
    input  logic                                                tile_chroma,
    output logic                                                tile_take,
    output logic       [         BIT_ADDR_W-1:0]                fetch_addr,
    output logic                                                fetch_next,
    input  logic       [                    2:0][WORD_BITS-1:0] fetch_words,
    output logic       [BIT_ADDR_W-OFFSET_W-1:0]                parse_word,
    input  logic                                                record_ready,
    input  logic                                                pair_ready,
    output logic                                                pair_valid,
    output logic                                                pair_literal,
    output logic                                                pair_chroma,
    output logic       [        SAMPLE_BITS-1:0]                pair_value0,
    output logic       [        SAMPLE_BITS-1:0]                pair_value1,
    output logic                                                row_done,
    output logic       [         BIT_ADDR_W-1:0]                row_end
);

  localparam int unsigned SCAN_WINDOW_W = WINDOW_BITS;
  localparam int unsigned EXTENDED_W = 2 * SCAN_WINDOW_W;
  localparam int unsigned FETCH_W = 3 * SCAN_WINDOW_W;
  localparam int unsigned PAIR_LENGTH_W = $clog2(2 * (ESCAPE + SAMPLE_BITS) + 1);
  localparam int unsigned SCAN_W = 2 * ESCAPE;
  localparam int unsigned PAIR_W = $clog2(COLS / 2);
  localparam int unsigned UNARY_W = $clog2(SCAN_W + 1);
  localparam int unsigned QUOTIENT_W = $clog2(ESCAPE + 1);

  logic                           active_q;
  logic       [       PAIR_W-1:0] pair_q;
  logic       [   BIT_ADDR_W-1:0] pointer_q;
  logic       [SCAN_WINDOW_W-1:0] window_q;
  logic       [          K_W-1:0] k_q;
  tile_mode_e                     mode_q;
  logic                           duplicate_q;
  logic                           chroma_q;

  logic       [          K_W-1:0] depth_bits;
  logic       [          K_W-1:0] k_start;
  logic       [          K_W-1:0] k_limit;
  logic                           last_pair;
  logic                           parse_fire;
  logic                           switch_tile;
  logic       [  3*WORD_BITS-1:0] fetch_source;
  logic       [      FETCH_W-1:0] fetched;
  logic       [      FETCH_W-1:0] fetch_q;
  logic       [PAIR_LENGTH_W-1:0] fetch_length_q;
  logic       [SCAN_WINDOW_W-1:0] upper;
  logic       [   EXTENDED_W-1:0] extended;

  assign depth_bits = depth10 ? K_W'(DEPTH_WIDE) : K_W'(DEPTH_NARROW);
  assign k_start = depth10 ? K_W'(K_START_WIDE) : K_W'(K_START_NARROW);
  assign k_limit = depth10 ? K_W'(K_MAX_WIDE) : K_W'(K_MAX_NARROW);
  assign last_pair = (pair_q == PAIR_W'(COLS / 2 - 1));
  assign parse_fire = active_q && pair_ready && record_ready;
  assign switch_tile = tile_valid && (!active_q || (parse_fire && last_pair));
  assign tile_take = switch_tile;

  // Record window
  assign fetch_next = switch_tile;
  assign fetch_addr = switch_tile ? tile_start : pointer_q;
  assign parse_word = pointer_q[BIT_ADDR_W-1:OFFSET_W];
  assign fetch_source = {fetch_words[2], fetch_words[1], fetch_words[0]};
  assign fetched = FETCH_W'(fetch_source >> fetch_addr[OFFSET_W-1:0]);

  // The bits above the window come from last cycle's fetch, moved on by
  // last cycle's pair length, so the record shifter is off the loop
  assign upper = SCAN_WINDOW_W'(fetch_q >> (SCAN_WINDOW_W + 32'(fetch_length_q)));
  assign extended = {upper, window_q};

  // Terminator scan
  logic [SCAN_W:0] ones_below;
  logic [SCAN_W-1:0] first_zero;
  logic [SCAN_W-1:0] second_zero;
  logic [SCAN_W:ESCAPE] run_below;
  logic first_escape;

  // Two prefix ANDs instead of a running count keep the scan log-deep. The
  // second zero is the first one left once the first zero is filled in.
  logic [SCAN_W-2:0] filled;
  logic [SCAN_W-1:0] filled_below;

  assign ones_below[0] = 1'b1;
  assign filled_below[0] = 1'b1;
  assign first_zero = ~window_q[SCAN_W-1:0] & ones_below[SCAN_W-1:0];
  assign filled = window_q[SCAN_W-2:0] | first_zero[SCAN_W-2:0];
  assign second_zero = ~window_q[SCAN_W-1:0] & ~ones_below[SCAN_W-1:0] & filled_below;

  for (genvar j = 1; j <= SCAN_W; j++) begin : g_prefix
    assign ones_below[j] = &window_q[j-1:0];
    if (j < SCAN_W) begin : g_filled
      assign filled_below[j] = &filled[j-1:0];
    end
  end

  for (genvar j = ESCAPE; j <= SCAN_W; j++) begin : g_run
    assign run_below[j] = &window_q[j-1-:ESCAPE];
  end

  assign first_escape = ones_below[ESCAPE];

  // Pair length as one-hot unary length per remainder case
  logic [SCAN_W:0] step_short;
  logic [SCAN_W:0] step_second_escape;
  logic [SCAN_W:0] step_first_escape;
  logic            step_long;

  always_comb begin
    step_short         = '0;
    step_second_escape = '0;
    step_first_escape  = '0;
    for (int j = 2; j <= SCAN_W; j++) begin
      step_short[j] = !first_escape && second_zero[j-1];
      if (j - 1 >= ESCAPE) step_short[j] = step_short[j] && !run_below[j-1];
    end
    for (int j = ESCAPE + 1; j <= SCAN_W; j++) begin
      step_second_escape[j] = first_zero[j-ESCAPE-1] && run_below[j];
      step_first_escape[j]  = first_zero[j-1];
    end
    step_long = ones_below[SCAN_W];
  end

  // Next window: remainder shift first, then unary select
  logic [K_W:0] shift_short;
  logic [K_W:0] shift_mixed;
  logic [K_W:0] shift_long;
  logic [EXTENDED_W-1:0] extended_short;
  logic [EXTENDED_W-1:0] extended_mixed;
  logic [SCAN_W+SCAN_WINDOW_W-1:0] extended_long;
  logic [SCAN_WINDOW_W-1:0] rice_window;
  logic [UNARY_W-1:0] unary_length;
  logic second_escape;

  assign shift_short = {k_q, 1'b0};
  assign shift_mixed = {1'b0, k_q} + {1'b0, depth_bits};
  assign shift_long = {depth_bits, 1'b0};
  assign extended_short = extended >> shift_short;
  assign extended_mixed = extended >> shift_mixed;
  assign extended_long = (SCAN_W + SCAN_WINDOW_W)'(extended >> shift_long);
  assign second_escape = (|step_second_escape) || step_long;

  always_comb begin
    rice_window  = '0;
    unary_length = '0;
    for (int j = 2; j <= SCAN_W; j++) begin
      rice_window = rice_window
          | ({SCAN_WINDOW_W{step_short[j]}} & extended_short[j+:SCAN_WINDOW_W])
          | ({SCAN_WINDOW_W{step_second_escape[j] || step_first_escape[j]}} & extended_mixed[j+:SCAN_WINDOW_W]);
      if (step_short[j] || step_second_escape[j] || step_first_escape[j]) begin
        unary_length = unary_length | UNARY_W'(j);
      end
    end
    rice_window = rice_window | ({SCAN_WINDOW_W{step_long}} & extended_long[SCAN_W+:SCAN_WINDOW_W]);
    if (step_long) unary_length = unary_length | UNARY_W'(SCAN_W);
  end

  // Pointer: the remainder part is added ahead of the scan
  logic [BIT_ADDR_W-1:0] pointer_short;
  logic [BIT_ADDR_W-1:0] pointer_mixed;
  logic [BIT_ADDR_W-1:0] pointer_long;
  logic [BIT_ADDR_W-1:0] pointer_base;
  logic [BIT_ADDR_W-1:0] rice_pointer;

  assign pointer_short = pointer_q + BIT_ADDR_W'(shift_short);
  assign pointer_mixed = pointer_q + BIT_ADDR_W'(shift_mixed);
  assign pointer_long  = pointer_q + BIT_ADDR_W'(shift_long);
  assign pointer_base  = (|step_short) ? pointer_short : step_long ? pointer_long : pointer_mixed;
  assign rice_pointer  = pointer_base + BIT_ADDR_W'(unary_length);

  logic [PAIR_LENGTH_W-1:0] rice_length;

  assign rice_length = ((|step_short) ? PAIR_LENGTH_W'(shift_short) :
                        step_long ? PAIR_LENGTH_W'(shift_long) : PAIR_LENGTH_W'(shift_mixed)) +
                       PAIR_LENGTH_W'(unary_length);

  // Rice parameter from the low window bits. A quotient sum of 3 or more
  // shows as fewer than two zeros in the first four bits, which needs an
  // escape length of at least 3.
  logic [2:0] low_zeros;
  logic [K_W-1:0] k_next;

  assign low_zeros = 3'(!window_q[0]) + 3'(!window_q[1]) + 3'(!window_q[2]) + 3'(!window_q[3]);

  always_comb begin
    if (window_q[1:0] == 2'b00) k_next = (k_q == '0) ? k_q : k_q - 1'b1;
    else if (low_zeros >= 3'd2) k_next = k_q;
    else k_next = (k_q >= k_limit) ? k_limit : k_q + 1'b1;
  end

  // Per-mode next state
  logic [SCAN_WINDOW_W-1:0] window_next;
  logic [BIT_ADDR_W-1:0] pointer_next;
  logic [PAIR_LENGTH_W-1:0] length_next;

  always_comb begin
    unique case (mode_q)
      MODE_RAW: begin
        window_next  = extended_long[SCAN_WINDOW_W-1:0];
        pointer_next = pointer_long;
        length_next  = PAIR_LENGTH_W'(shift_long);
      end
      MODE_CONSTANT: begin
        window_next  = window_q;
        pointer_next = pointer_q;
        length_next  = '0;
      end
      default: begin
        window_next  = rice_window;
        pointer_next = rice_pointer;
        length_next  = rice_length;
      end
    endcase
  end

  // Record fetch at the current pointer, used next cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q        <= '0;
      fetch_length_q <= '0;
    end else begin
      fetch_q        <= fetched;
      fetch_length_q <= (parse_fire && !switch_tile) ? length_next : '0;
    end
  end

  // Loop registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      pair_q      <= '0;
      pointer_q   <= '0;
      window_q    <= '0;
      k_q         <= '0;
      mode_q      <= MODE_INVALID;
      duplicate_q <= 1'b0;
      chroma_q    <= 1'b0;
    end else if (switch_tile) begin
      active_q    <= 1'b1;
      pair_q      <= '0;
      pointer_q   <= tile_start;
      window_q    <= fetched[SCAN_WINDOW_W-1:0];
      k_q         <= k_start;
      mode_q      <= tile_mode;
      duplicate_q <= tile_duplicate;
      chroma_q    <= tile_chroma;
    end else if (parse_fire) begin
      if (last_pair) active_q <= 1'b0;
      pair_q    <= pair_q + 1'b1;
      pointer_q <= pointer_next;
      window_q  <= window_next;
      k_q       <= k_next;
    end
  end

  // Row end
  logic                  done_pending_q;
  logic [BIT_ADDR_W-1:0] done_pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending_q <= 1'b0;
      done_pointer_q <= '0;
    end else begin
      done_pending_q <= parse_fire && last_pair;
      if (parse_fire && last_pair) done_pointer_q <= pointer_next;
    end
  end

  assign row_done = done_pending_q;
  assign row_end  = done_pointer_q;

  // Stage 2 registers
  logic                     pair_valid_s2;
  logic [SCAN_WINDOW_W-1:0] window_s2;
  logic [      UNARY_W-1:0] unary_s2;
  logic                     first_escape_s2;
  logic                     second_escape_s2;
  logic [   QUOTIENT_W-1:0] quotient0_s2;
  logic [   QUOTIENT_W-1:0] quotient1_s2;
  logic [          K_W-1:0] k_s2;
  logic                     literal_s2;
  logic                     duplicate_s2;
  logic                     chroma_s2;
  logic [   QUOTIENT_W-1:0] quotient0;
  logic [   QUOTIENT_W-1:0] quotient1;
  logic [      UNARY_W-1:0] unary0_length;

  always_comb begin
    quotient0 = QUOTIENT_W'(ESCAPE);
    for (int j = ESCAPE - 1; j >= 0; j--) begin
      if (first_zero[j]) quotient0 = QUOTIENT_W'(j);
    end
  end

  assign unary0_length = first_escape ? UNARY_W'(ESCAPE) : UNARY_W'(quotient0) + 1'b1;
  assign quotient1 = second_escape ? QUOTIENT_W'(ESCAPE) :
                     QUOTIENT_W'(unary_length - unary0_length - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_valid_s2 <= 1'b0;
    else if (pair_ready) pair_valid_s2 <= parse_fire;
  end

  always_ff @(posedge clk) begin
    if (parse_fire) begin
      window_s2        <= window_q;
      unary_s2         <= (mode_q == MODE_RAW || mode_q == MODE_CONSTANT) ? '0 : unary_length;
      first_escape_s2  <= (mode_q == MODE_RAW || mode_q == MODE_CONSTANT) || first_escape;
      second_escape_s2 <= (mode_q == MODE_RAW || mode_q == MODE_CONSTANT) || second_escape;
      quotient0_s2     <= quotient0;
      quotient1_s2     <= quotient1;
      k_s2             <= k_q;
      literal_s2       <= (mode_q == MODE_RAW || mode_q == MODE_CONSTANT);
      duplicate_s2     <= duplicate_q;
      chroma_s2        <= chroma_q;
    end
  end

  // Remainders and residual unmapping
  logic [  SAMPLE_BITS-1:0] sample_mask;
  logic [SCAN_WINDOW_W-1:0] after_unary;
  logic [  SAMPLE_BITS-1:0] after_first;
  logic [          K_W-1:0] width0;
  logic [          K_W-1:0] width1;
  logic [  SAMPLE_BITS-1:0] remainder0;
  logic [  SAMPLE_BITS-1:0] remainder1;
  logic [  SAMPLE_BITS-1:0] mapped0;
  logic [  SAMPLE_BITS-1:0] mapped1;

  function automatic logic [SAMPLE_BITS-1:0] low_mask(input logic [K_W-1:0] width);
    return SAMPLE_BITS'((1 << width) - 1);
  endfunction

  function automatic logic [SAMPLE_BITS-1:0] unmap(input logic [SAMPLE_BITS-1:0] mapped,
                                                   input logic [SAMPLE_BITS-1:0] mask);
    return ((mapped >> 1) ^ {SAMPLE_BITS{mapped[0]}}) & mask;
  endfunction

  assign sample_mask = depth10 ? SAMPLE_BITS'((1 << DEPTH_WIDE) - 1)
                              : SAMPLE_BITS'((1 << DEPTH_NARROW) - 1);
  assign width0 = first_escape_s2 ? depth_bits : k_s2;
  assign width1 = second_escape_s2 ? depth_bits : k_s2;
  assign after_unary = window_s2 >> unary_s2;
  assign after_first = SAMPLE_BITS'(after_unary >> width0);
  assign remainder0 = after_unary[SAMPLE_BITS-1:0] & low_mask(width0);
  assign remainder1 = after_first & low_mask(width1);
  assign mapped0 = first_escape_s2 ? remainder0 :
                   (SAMPLE_BITS'(quotient0_s2) << k_s2 | remainder0) & sample_mask;
  assign mapped1 = second_escape_s2 ? remainder1 :
                   (SAMPLE_BITS'(quotient1_s2) << k_s2 | remainder1) & sample_mask;

  assign pair_valid = pair_valid_s2 && pair_ready;
  assign pair_literal = literal_s2;
  assign pair_chroma = chroma_s2;
  assign pair_value0 = literal_s2 ? remainder0 : unmap(mapped0, sample_mask);
  assign pair_value1 = literal_s2 ? (duplicate_s2 ? remainder0 : remainder1) : unmap(
      mapped1, sample_mask
  );

endmodule
