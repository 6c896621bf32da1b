// Tile time bound of the decompressor's parsers and reconstruction wavefront.
// Lane parsers read free record bits into residual queues and the wavefront
// drains them as in bdn_decompressor, tiles arrive at any time, and the
// record load and the output can hold the unit at will. One tile, chosen
// freely, is timed from the take of its row 0, or from the last cycle in
// which the load or the output held the unit, to the last pair of its last
// row. The queue steering and the wavefront control are written here after
// bdn_decompressor. Holds may last any number of cycles, because the count
// restarts at each of them.

module bdn_decompressor_bound_formal
  import bdn_pkg::*;
#(
    parameter int unsigned ROWS = TILE_ROWS,
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned BOUND = 40,
    parameter bit HOLDS = 1'b1
) (
    input logic                                   clk,
    input logic                                   depth10,
    input logic                                   issue,
    input logic                                   track,
    input logic                                   loading,
    input logic       [ROWS-1:0]                  start_ready_in,
    input logic       [ROWS-1:0]                  record_ready_in,
    input logic                                   output_free,
    input tile_mode_e                             tile_mode,
    input logic                                   tile_chroma,
    input logic       [ROWS-1:0][2:0][WORD_W-1:0] fetch_words
);

  localparam int unsigned PAIRS = COLS / 2;
  localparam int unsigned PAIR_W = $clog2(PAIRS);
  localparam int unsigned BIT_ADDR_W = LENGTH_W + 3;
  localparam int unsigned RESIDUAL_DEPTH = 8;
  localparam int unsigned RESIDUAL_W = 2 + 2 * SAMPLE_W;
  localparam int unsigned RESIDUAL_COUNT_W = $clog2(RESIDUAL_DEPTH + 1);
  localparam int unsigned COUNT_W = $clog2(BOUND + 2);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  assign rst_n = !init_q;

  always_ff @(posedge clk) init_q <= 1'b0;

  // Without holds the record is always in and the output always free
  always_comb begin
    if (!HOLDS) assume (!loading && output_free);
  end

  // Tiles waiting per row, at most two as in the two record slots. Row 0
  // gets a tile with its first record quad and the other rows a cycle later,
  // once the prefix has given their offsets.
  logic [ROWS-1:0][1:0] waiting_q;
  logic issue_late_q;
  logic [ROWS-1:0] tile_take;
  logic issue_fire;

  always_comb begin
    issue_fire = issue && waiting_q[0] != 2'd2;
    for (int r = 1; r < ROWS; r++) begin
      if (waiting_q[r] + 2'(issue_late_q) == 2'd2) issue_fire = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q    <= '0;
      issue_late_q <= 1'b0;
    end else begin
      issue_late_q <= issue_fire;
      waiting_q[0] <= waiting_q[0] + 2'(issue_fire) - 2'(tile_take[0]);
      for (int r = 1; r < ROWS; r++) begin
        waiting_q[r] <= waiting_q[r] + 2'(issue_late_q) - 2'(tile_take[r]);
      end
    end
  end

  // Load holds: with no load running, every word is in
  logic [ROWS-1:0] start_ready;
  logic [ROWS-1:0] record_ready;

  assign start_ready  = loading ? start_ready_in : '1;
  assign record_ready = loading ? record_ready_in : '1;

  // Parsers and residual queues
  logic [ROWS-1:0] pair_ready;
  logic [ROWS-1:0] pair_valid;
  logic [ROWS-1:0][RESIDUAL_W-1:0] pair_data;
  logic [ROWS-1:0] residual_valid;
  logic [ROWS-1:0][RESIDUAL_W-1:0] residual;
  logic [ROWS-1:0] residual_pop;
  logic [ROWS-1:0][RESIDUAL_COUNT_W-1:0] residual_count;

  for (genvar r = 0; r < ROWS; r++) begin : g_parse
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BIT_ADDR_W-1:0] fetch_addr;
    logic fetch_next;
    logic [BIT_ADDR_W-8:0] parse_word;
    logic row_done;
    logic [BIT_ADDR_W-1:0] row_end;
    /* verilator lint_on UNUSEDSIGNAL */

    assign pair_ready[r] = (residual_count[r] <= RESIDUAL_COUNT_W'(RESIDUAL_DEPTH - 2));

    bdn_decompressor_parser #(
        .BIT_ADDR_W(BIT_ADDR_W),
        .COLS      (COLS)
    ) u_parser (
        .clk           (clk),
        .rst_n         (rst_n),
        .depth10       (depth10),
        .tile_valid    (waiting_q[r] != '0 && start_ready[r]),
        .tile_start    (BIT_ADDR_W'(PREFIX_W)),
        .tile_mode     (tile_mode),
        .tile_duplicate(1'b0),
        .tile_chroma   (tile_chroma),
        .tile_take     (tile_take[r]),
        .fetch_addr    (fetch_addr),
        .fetch_next    (fetch_next),
        .fetch_words   (fetch_words[r]),
        .parse_word    (parse_word),
        .record_ready  (record_ready[r]),
        .pair_ready    (pair_ready[r]),
        .pair_valid    (pair_valid[r]),
        .pair_literal  (pair_data[r][RESIDUAL_W-1]),
        .pair_chroma   (pair_data[r][RESIDUAL_W-2]),
        .pair_value0   (pair_data[r][SAMPLE_W-1:0]),
        .pair_value1   (pair_data[r][2*SAMPLE_W-1:SAMPLE_W]),
        .row_done      (row_done),
        .row_end       (row_end)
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

  // Wavefront. Lane 0 starts a tile only when the output lets it.
  logic [ROWS-1:1] wave_q;
  logic [ROWS-1:0] lane_active;
  logic step;
  logic [ROWS-1:0][PAIR_W-1:0] lane_pair_index;
  logic [ROWS-1:0][1:0][SAMPLE_W-1:0] lane_pair;
  logic [ROWS-1:0][1:0][SAMPLE_W-1:0] lane_left;
  logic [ROWS-1:0][1:0][SAMPLE_W-1:0] above_q;
  logic [ROWS-1:0][1:0][SAMPLE_W-1:0] above_left_q;
  logic output_hold;

  assign output_hold = residual_valid[0] && lane_pair_index[0] == '0 && !output_free;
  assign lane_active = {wave_q, residual_valid[0] && !output_hold};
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

  for (genvar r = 0; r < ROWS; r++) begin : g_lane
    bdn_decompressor_lane #(
        .FIRST_ROW(r == 0),
        .COLS     (COLS)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .depth10        (depth10),
        .chroma         (residual[r][RESIDUAL_W-2]),
        .step           (step),
        .active         (lane_active[r]),
        .pair_literal   (residual[r][RESIDUAL_W-1]),
        .pair_value0    (residual[r][SAMPLE_W-1:0]),
        .pair_value1    (residual[r][2*SAMPLE_W-1:SAMPLE_W]),
        .above_pair     (above_q[r]),
        .above_left_pair(above_left_q[r]),
        .pair_index     (lane_pair_index[r]),
        .sample_pair    (lane_pair[r]),
        .left_pair      (lane_left[r])
    );
  end

  // Tiles between the take of row 0 and the last pair of the last row
  logic [ROWS-1:0] lane_finish;
  logic finish;
  logic [3:0] open_q;
  logic tracking_q;
  logic [3:0] ahead_q;
  logic [COUNT_W-1:0] count_q;
  logic held;

  for (genvar r = 0; r < ROWS; r++) begin : g_finish
    assign lane_finish[r] = residual_pop[r] && lane_pair_index[r] == PAIR_W'(PAIRS - 1);
  end

  assign finish = lane_finish[ROWS-1];
  assign held   = loading || output_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q     <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
      count_q    <= '0;
    end else begin
      open_q <= open_q + 4'(tile_take[0]) - 4'(finish);
      if (tracking_q) begin
        if (finish && ahead_q == '0) tracking_q <= 1'b0;
        if (finish) ahead_q <= ahead_q - 1'b1;
        count_q <= held ? '0 : count_q + 1'b1;
      end else if (tile_take[0] && track) begin
        tracking_q <= 1'b1;
        ahead_q    <= open_q - 4'(finish);
        count_q    <= '0;
      end
    end
  end

  // Tiles taken by each row and not yet finished by its lane
  logic [ROWS-1:0][3:0] row_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_open_q <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        row_open_q[r] <= row_open_q[r] + 4'(tile_take[r]) - 4'(lane_finish[r]);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      assert (!tracking_q || count_q <= COUNT_W'(BOUND));
      assert (open_q <= 4'd12);
    end
  end

  // Induction strengthening. Every pair of a row's open tiles is unparsed,
  // in the parser's second stage, queued or reconstructed. Lane r is one pair
  // behind lane r-1 while wave_q[r] is set, and it is one tile behind when
  // that pair is the last of a tile. A row has as many open and waiting
  // tiles as the row above, less the tiles that the lanes between have
  // finished ahead of it.
  //
  // Nothing ties the count to the work left. The proofs run k-induction at a
  // depth of BOUND + 2 instead, so a failing window always reaches back to
  // the take or hold that restarted the count.
  logic [ROWS-1:0] lane_behind;
  logic [7:0] lanes_behind;

  assign lane_behind[0] = 1'b0;
  for (genvar r = 1; r < ROWS; r++) begin : g_behind
    assign lane_behind[r] = wave_q[r] && lane_pair_index[r] == PAIR_W'(PAIRS - 1);
  end

  always_comb begin
    lanes_behind = '0;
    for (int r = 1; r < ROWS; r++) lanes_behind = lanes_behind + 8'(lane_behind[r]);
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_invariant
    logic [9:0] unparsed;
    logic [9:0] placed;

    assign unparsed = g_parse[r].u_parser.active_q ?
        10'(PAIRS) - 10'(g_parse[r].u_parser.pair_q) : '0;
    assign placed = unparsed + 10'(g_parse[r].u_parser.pair_valid_s2) +
        10'(residual_count[r]) + 10'(lane_pair_index[r]);

    always_comb begin
      if (rst_n) begin
        if (!g_parse[r].u_parser.active_q) assert (g_parse[r].u_parser.pair_q == '0);
        assert (residual_count[r] < RESIDUAL_COUNT_W'(RESIDUAL_DEPTH));
        assert (10'(row_open_q[r]) * 10'(PAIRS) == placed);
        if (r == 0) begin
          assert (waiting_q[r] <= 2'd2);
        end else begin
          assert (3'(waiting_q[r]) + 3'(issue_late_q) <= 3'd2);
          assert (lane_pair_index[r-1] == lane_pair_index[r] + PAIR_W'(wave_q[r]));
          assert (5'(row_open_q[r-1]) + 5'(waiting_q[r-1]) + 5'(lane_behind[r]) ==
                  5'(row_open_q[r]) + 5'(waiting_q[r]) + 5'(r == 1 && issue_late_q));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (8'(open_q) == 8'(row_open_q[0]) + lanes_behind);
      if (tracking_q) assert (ahead_q < open_q);
    end
  end

  // Without holds the rows run in step. Row r parses what row 0 parsed a
  // cycle before, and lane r takes a pair r + 2 cycles after row 0 parsed it.
  if (!HOLDS) begin : g_free
    logic [ROWS+1:0] parsed_q;
    logic active_q;
    logic [PAIR_W-1:0] pair_q;
    logic [1:0] waiting_first_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        parsed_q        <= '0;
        active_q        <= 1'b0;
        pair_q          <= '0;
        waiting_first_q <= '0;
      end else begin
        parsed_q        <= {parsed_q[ROWS:0], g_parse[0].u_parser.active_q};
        active_q        <= g_parse[0].u_parser.active_q;
        pair_q          <= g_parse[0].u_parser.pair_q;
        waiting_first_q <= waiting_q[0];
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic [RESIDUAL_COUNT_W-1:0] queued;

      always_comb begin
        queued = '0;
        for (int j = 2; j <= r + 1; j++) queued = queued + RESIDUAL_COUNT_W'(parsed_q[j]);
      end

      always_comb begin
        if (rst_n) begin
          if (r == 0) begin
            assert (g_parse[r].u_parser.pair_valid_s2 == parsed_q[0]);
            assert (residual_count[r] == RESIDUAL_COUNT_W'(parsed_q[1]));
            assert (lane_pair_index[r] ==
                    g_parse[r].u_parser.pair_q - PAIR_W'(parsed_q[0]) - PAIR_W'(parsed_q[1]));
          end else begin
            assert (g_parse[r].u_parser.active_q == active_q);
            assert (g_parse[r].u_parser.pair_q == pair_q);
            assert (g_parse[r].u_parser.pair_valid_s2 == parsed_q[1]);
            assert (residual_count[r] == queued);
            assert (waiting_q[r] == waiting_first_q);
            assert (wave_q[r] == parsed_q[r+1]);
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) cover (tracking_q && finish && ahead_q == '0 && count_q == COUNT_W'(BOUND));
  end

endmodule
