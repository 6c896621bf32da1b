// Once-per-tile filter in front of the fault log. We keep one bit per
// reference tile, a 64-bit RAM word per tile row, and a reference fault
// (causes 1 to 8) passes only while its tile's bit is clear, which sets it.
// Write-side faults pass untouched. The RAM is swept clear at job start, in
// step with the written-tile bitmap, and once after reset.

module bdn_fault_filter
  import bdn_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          filter_clear,
    input  logic          record_valid,
    input  fault_record_t record,
    output logic          filter_sweeping,
    output logic          pass_valid,
    output fault_record_t pass_record
);

  localparam int unsigned WORDS = LUMA_ROWS_MAX + LUMA_ROWS_MAX / 2;
  localparam int unsigned ADDR_W = $clog2(WORDS);

  // Chroma rows follow the 512 luma rows
  function automatic logic [ADDR_W-1:0] word_addr(input logic plane, input logic [ROW_W-1:0] row);
    return plane ? {2'b10, row[7:0]} : {1'b0, row};
  endfunction

  function automatic logic reference_cause(input fault_cause_e cause);
    return (cause != CAUSE_NONE) && (cause <= CAUSE_HEADER_READ);
  endfunction

  // Sweep
  logic sweeping_q;
  logic [ADDR_W-1:0] sweep_addr_q;

  // Lookup
  logic valid_s2;
  logic check_s2;
  fault_record_t record_s2;
  logic [ADDR_W-1:0] addr_s2;
  logic [FRAME_COLS-1:0] read_word_s2;
  logic [FRAME_COLS-1:0] current_word_s2;
  logic seen_s2;
  logic pass_s2;

  // Update
  logic write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [FRAME_COLS-1:0] write_word;
  logic last_write_valid_q;
  logic [ADDR_W-1:0] last_write_addr_q;
  logic [FRAME_COLS-1:0] last_write_word_q;

  // Output
  logic pass_valid_q;
  fault_record_t pass_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q   <= 1'b1;
      sweep_addr_q <= '0;
    end else if (filter_clear) begin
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
      valid_s2 <= 1'b0;
      check_s2 <= 1'b0;
      addr_s2  <= '0;
    end else begin
      valid_s2 <= record_valid;
      check_s2 <= record_valid && reference_cause(record.cause);
      if (record_valid) addr_s2 <= word_addr(record.pos.plane, record.pos.row);
    end
  end

  always_ff @(posedge clk) begin
    if (record_valid) record_s2 <= record;
  end

  bdn_ram_1r1w #(
      .WIDTH(FRAME_COLS),
      .DEPTH(WORDS)
  ) u_ram (
      .clk         (clk),
      .read_enable (record_valid),
      .read_addr   (word_addr(record.pos.plane, record.pos.row)),
      .read_data   (read_word_s2),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_word)
  );

  // The RAM returns old data for a word written in the read cycle, so the
  // previous write is forwarded. Two records of one tile in consecutive
  // cycles see each other this way.
  assign current_word_s2 = (last_write_valid_q && last_write_addr_q == addr_s2) ?
      last_write_word_q : read_word_s2;
  assign seen_s2 = current_word_s2[record_s2.pos.col];
  assign pass_s2 = valid_s2 && !(check_s2 && seen_s2);

  // Records still in flight at job start are decided against the old words,
  // and the sweep owns the write port until it ends
  always_comb begin
    write_enable = sweeping_q || (check_s2 && !seen_s2);
    write_addr   = sweeping_q ? sweep_addr_q : addr_s2;
    write_word   = '0;
    if (!sweeping_q) begin
      write_word = current_word_s2;
      write_word[record_s2.pos.col] = 1'b1;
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

  // Output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_valid_q <= 1'b0;
    else pass_valid_q <= pass_s2;
  end

  always_ff @(posedge clk) begin
    if (pass_s2) pass_record_q <= record_s2;
  end

  assign filter_sweeping = sweeping_q;
  assign pass_valid = pass_valid_q;
  assign pass_record = pass_record_q;

endmodule
