// One-read one-write RAM wrapper with one cycle of read latency. A read of
// the address written in the same cycle returns the old data. Synthesis
// builds that define BDN_FAKERAM tile the platform's 1R1W register file
// macros to the array's shape, and arrays of 4,096 bits or less stay in
// flops. Every other build gets the behavioral array.

module bdn_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

`ifndef BDN_FAKERAM

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) memory_q[write_addr] <= write_data;
    if (read_enable) read_data <= memory_q[read_addr];
  end

`else

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_KINDS = 3;

  // Macro shapes, area in thousandths of a square micron
  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 275188;
      1: return 229324;
      default: return 82413;
    endcase
  endfunction

  function automatic int unsigned tiling_area(int unsigned kind);
    return ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * macro_area(kind);
  endfunction

  function automatic int unsigned smallest_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (tiling_area(kind) < tiling_area(best)) best = kind;
    end
    return best;
  endfunction

  if (WIDTH * DEPTH <= FLOP_BITS_MAX) begin : g_flops

    logic [WIDTH-1:0] memory_q[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) memory_q[write_addr] <= write_data;
      if (read_enable) read_data <= memory_q[read_addr];
    end

  end else begin : g_macro

    localparam int unsigned KIND = smallest_kind();
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
    localparam int unsigned FULL_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [FULL_ADDR_W-1:0] read_addr_full;
    logic [FULL_ADDR_W-1:0] write_addr_full;
    logic [MACRO_ADDR_W-1:0] macro_read_addr;
    logic [MACRO_ADDR_W-1:0] macro_write_addr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [FULL_WIDTH-1:0] write_data_full;
    logic read_fresh_q;
    logic [ROW_W-1:0] read_row_q;
    logic [WIDTH-1:0] read_hold_q;
    logic [WIDTH-1:0] macro_read_data;

    // The padding columns of the last macro are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][FULL_WIDTH-1:0] row_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign read_addr_full = FULL_ADDR_W'(read_addr);
    assign write_addr_full = FULL_ADDR_W'(write_addr);
    assign macro_read_addr = read_addr_full[MACRO_ADDR_W-1:0];
    assign macro_write_addr = write_addr_full[MACRO_ADDR_W-1:0];
    assign read_row = read_addr_full[FULL_ADDR_W-1-:ROW_W];
    assign write_row = write_addr_full[FULL_ADDR_W-1-:ROW_W];
    assign write_data_full = FULL_WIDTH'(write_data);

    // Macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read;
      logic row_write;

      assign row_read  = read_enable && (read_row == ROW_W'(row));
      assign row_write = write_enable && (write_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (KIND == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_read_addr),
              .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (macro_write_addr),
              .wdata_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    // Read row and hold
    //
    // The macro output is only defined in the cycle after a read, so we keep
    // a copy of it to give the same hold behavior as the behavioral array.
    // These flops carry no reset because the wrapper has no reset port, and
    // before the first read the output is undefined in both builds.
    always_ff @(posedge clk) begin
      read_fresh_q <= read_enable;
      if (read_enable) read_row_q <= read_row;
      if (read_fresh_q) read_hold_q <= macro_read_data;
    end

    assign macro_read_data = row_read_data[read_row_q][WIDTH-1:0];
    assign read_data = read_fresh_q ? macro_read_data : read_hold_q;

  end

`endif

endmodule
