// Written-tile bitmap of the target frame. Each tile the aperture writes or
// rejects sets its bit through a read-modify-write of one 64-bit row word,
// and the first setting of a bit adds one to the count, so the bitmap is full
// when the count reaches the tiles of both planes. The RAM is swept clear at
// every job start.

module bdn_job_bitmap
  import bdn_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     bitmap_clear,
    input  logic      [WINDOW_W-1:0] width_tiles,
    input  logic      [     ROW_W:0] height_rows,
    input  logic                     apt_job_tile_valid,
    input  tile_pos_t                apt_job_tile_pos,
    output logic                     bitmap_sweeping,
    output logic                     bitmap_full
);

  localparam int unsigned WORDS = LUMA_ROWS_MAX + LUMA_ROWS_MAX / 2;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned TOTAL_W = WINDOW_W + ROW_W + 2;

  // Chroma rows follow the 512 luma rows
  function automatic logic [ADDR_W-1:0] word_addr(input logic plane, input logic [ROW_W-1:0] row);
    return plane ? {2'b10, row[7:0]} : {1'b0, row};
  endfunction

  // Sweep and total
  logic sweeping_q;
  logic [ADDR_W-1:0] sweep_addr_q;
  logic [2:0] multiply_step_q;
  logic multiply_busy_q;
  logic [WINDOW_W-1:0] multiplier_q;
  logic [TOTAL_W-1:0] multiplicand_q;
  logic [TOTAL_W-1:0] total_q;

  // Read-modify-write
  logic lookup_valid_s1;
  logic [ADDR_W-1:0] lookup_addr_s1;
  logic [COL_W-1:0] lookup_col_s1;
  logic [FRAME_COLS-1:0] read_word_s1;
  logic [FRAME_COLS-1:0] current_word_s1;
  logic first_set_s1;
  logic write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [FRAME_COLS-1:0] write_word;
  logic last_write_valid_q;
  logic [ADDR_W-1:0] last_write_addr_q;
  logic [FRAME_COLS-1:0] last_write_word_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic full_q;

  // Tile total, width times one and a half luma heights, by shift and add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_busy_q <= 1'b0;
      multiply_step_q <= '0;
      multiplier_q <= '0;
      multiplicand_q <= '0;
      total_q <= '0;
    end else if (bitmap_clear) begin
      multiply_busy_q <= 1'b1;
      multiply_step_q <= '0;
      multiplier_q <= width_tiles;
      multiplicand_q <= TOTAL_W'(height_rows) + TOTAL_W'(height_rows[ROW_W:1]);
      total_q <= '0;
    end else if (multiply_busy_q) begin
      if (multiplier_q[0]) total_q <= total_q + multiplicand_q;
      multiplier_q <= multiplier_q >> 1;
      multiplicand_q <= multiplicand_q << 1;
      multiply_step_q <= multiply_step_q + 1'b1;
      if (multiply_step_q == 3'(WINDOW_W - 1)) multiply_busy_q <= 1'b0;
    end
  end

  // Sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q   <= 1'b0;
      sweep_addr_q <= '0;
    end else if (bitmap_clear) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweeping_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == ADDR_W'(WORDS - 1)) sweeping_q <= 1'b0;
    end
  end

  // Lookup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
      lookup_addr_s1  <= '0;
      lookup_col_s1   <= '0;
    end else begin
      lookup_valid_s1 <= apt_job_tile_valid && !sweeping_q && !bitmap_clear;
      if (apt_job_tile_valid) begin
        lookup_addr_s1 <= word_addr(apt_job_tile_pos.plane, apt_job_tile_pos.row);
        lookup_col_s1  <= apt_job_tile_pos.col;
      end
    end
  end

  bdn_ram_1r1w #(
      .WIDTH(FRAME_COLS),
      .DEPTH(WORDS)
  ) u_ram (
      .clk         (clk),
      .read_enable (apt_job_tile_valid),
      .read_addr   (word_addr(apt_job_tile_pos.plane, apt_job_tile_pos.row)),
      .read_data   (read_word_s1),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_word)
  );

  // The RAM returns old data for a word written in the read cycle, so the
  // previous write is forwarded
  assign current_word_s1 = (last_write_valid_q && last_write_addr_q == lookup_addr_s1) ?
      last_write_word_q : read_word_s1;
  assign first_set_s1 = lookup_valid_s1 && !current_word_s1[lookup_col_s1];

  always_comb begin
    write_enable = sweeping_q || first_set_s1;
    write_addr   = sweeping_q ? sweep_addr_q : lookup_addr_s1;
    write_word   = '0;
    if (!sweeping_q) begin
      write_word = current_word_s1;
      write_word[lookup_col_s1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_valid_q <= 1'b0;
      last_write_addr_q  <= '0;
      last_write_word_q  <= '0;
    end else begin
      last_write_valid_q <= write_enable;
      if (write_enable) begin
        last_write_addr_q <= write_addr;
        last_write_word_q <= write_word;
      end
    end
  end

  // Distinct tile count
  assign count_next = count_q + COUNT_W'(first_set_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else if (bitmap_clear) begin
      count_q <= '0;
      full_q  <= 1'b0;
    end else begin
      count_q <= count_next;
      full_q  <= !sweeping_q && !multiply_busy_q && (TOTAL_W'(count_next) >= total_q);
    end
  end

  assign bitmap_sweeping = sweeping_q;
  assign bitmap_full = full_q;

endmodule
