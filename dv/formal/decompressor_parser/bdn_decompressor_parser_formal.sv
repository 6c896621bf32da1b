// Formal harness of one decompressor lane parser

module bdn_decompressor_parser_formal
  import bdn_pkg::*;
#(
    parameter int unsigned BIT_ADDR_W = LENGTH_W + 3
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    depth10,
    input logic                                    tile_valid,
    input logic       [BIT_ADDR_W-1:0]             tile_start,
    input tile_mode_e                              tile_mode,
    input logic                                    tile_duplicate,
    input logic                                    tile_chroma,
    input logic       [           2:0][WORD_W-1:0] fetch_words,
    input logic                                    record_ready,
    input logic                                    pair_ready
);

  localparam int unsigned PAIRS = TILE_COLS / 2;
  localparam int unsigned COUNT_W = 5;

  logic tile_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BIT_ADDR_W-1:0] fetch_addr;
  logic fetch_next;
  logic pair_literal;
  logic pair_chroma;
  logic [SAMPLE_W-1:0] pair_value0;
  logic [SAMPLE_W-1:0] pair_value1;
  logic [BIT_ADDR_W-1:0] row_end;
  logic [BIT_ADDR_W-8:0] parse_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pair_valid;
  logic row_done;

  bdn_decompressor_parser u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .depth10       (depth10),
      .tile_valid    (tile_valid),
      .tile_start    (tile_start),
      .tile_mode     (tile_mode),
      .tile_duplicate(tile_duplicate),
      .tile_chroma   (tile_chroma),
      .tile_take     (tile_take),
      .fetch_addr    (fetch_addr),
      .fetch_next    (fetch_next),
      .fetch_words   (fetch_words),
      .parse_word    (parse_word),
      .record_ready  (record_ready),
      .pair_ready    (pair_ready),
      .pair_valid    (pair_valid),
      .pair_literal  (pair_literal),
      .pair_chroma   (pair_chroma),
      .pair_value0   (pair_value0),
      .pair_value1   (pair_value1),
      .row_done      (row_done),
      .row_end       (row_end)
  );

  // Reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    assume (rst_n == !init_q);
  end

  // Tile in the parser and its ready cycles since the take. A cycle counts
  // when both the residual FIFO and the record load let the parser go.
  logic go;

  assign go = pair_ready && record_ready;

  logic busy_q;
  logic [COUNT_W-1:0] ready_count_q;
  logic done_due_q;
  logic [COUNT_W-1:0] emitted_q;
  logic pending_q;
  logic last_ready;

  assign last_ready = busy_q && go && ready_count_q == COUNT_W'(PAIRS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      ready_count_q <= '0;
      done_due_q    <= 1'b0;
      emitted_q     <= '0;
      pending_q     <= 1'b0;
    end else begin
      done_due_q <= last_ready;
      if (tile_take) begin
        busy_q        <= 1'b1;
        ready_count_q <= '0;
      end else if (last_ready) begin
        busy_q <= 1'b0;
      end else if (busy_q && go) begin
        ready_count_q <= ready_count_q + 1'b1;
      end
      if (pair_ready) pending_q <= busy_q && record_ready;
      if (tile_take) emitted_q <= '0;
      else if (pair_valid) emitted_q <= emitted_q + 1'b1;
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      // A tile ends after exactly sixteen go cycles, whatever its bits
      assert (row_done == done_due_q);
      assert (ready_count_q < COUNT_W'(PAIRS));
      if (tile_take) assert (!busy_q || last_ready);

      // Every parsed pair leaves on the next ready cycle, and nothing else does
      assert (pair_valid == (pending_q && pair_ready));

      // Induction strengthening
      assert (u_dut.active_q == busy_q);
      if (busy_q) assert (u_dut.pair_q == 4'(ready_count_q));
      assert (u_dut.pair_valid_s2 == pending_q);
      assert (u_dut.done_pending_q == done_due_q);
    end
  end

  // Reachability of a finished tile and of a tile taken back to back
  always_comb begin
    if (rst_n) begin
      cover (row_done);
      cover (tile_take && last_ready);
    end
  end

endmodule
