// Single-port RAM wrapper with one cycle of read latency. Synthesis builds
// that define BDN_FAKERAM tile the platform's single-port macros to the
// array's shape, and arrays of 4,096 bits or less stay in flops. Every other
// build gets the behavioral array.

module bdn_ram_sp #(
    parameter  int unsigned WIDTH  = 128,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifndef BDN_FAKERAM

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) memory_q[addr] <= write_data;
      else read_data <= memory_q[addr];
    end
  end

  // Fault injection hook for the testbench. It is hidden from Yosys, which
  // would otherwise turn the array into flops.
`ifdef VERILATOR
  function automatic void test_flip(input logic [ADDR_W-1:0] address,
                                    input logic [$clog2(WIDTH)-1:0] bit_index);
    memory_q[address][bit_index] = ~memory_q[address][bit_index];
  endfunction
`endif

`else

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_KINDS = 3;

  // Macro shapes, area in thousandths of a square micron
  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 2048;
      1: return 256;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 39;
      1: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 3353857;
      1: return 1375941;
      default: return 687971;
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
      if (enable) begin
        if (write) memory_q[addr] <= write_data;
        else read_data <= memory_q[addr];
      end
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

    logic [FULL_ADDR_W-1:0] addr_full;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] addr_row;
    logic [FULL_WIDTH-1:0] write_data_full;
    logic read_start;
    logic read_fresh_q;
    logic [ROW_W-1:0] read_row_q;
    logic [WIDTH-1:0] read_hold_q;
    logic [WIDTH-1:0] macro_read_data;

    // The padding columns of the last macro are written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROWS-1:0][FULL_WIDTH-1:0] row_read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign addr_full = FULL_ADDR_W'(addr);
    assign macro_addr = addr_full[MACRO_ADDR_W-1:0];
    assign addr_row = addr_full[FULL_ADDR_W-1-:ROW_W];
    assign write_data_full = FULL_WIDTH'(write_data);
    assign read_start = enable && !write;

    // Macro array
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable && (addr_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (KIND == 0) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write),
              .addr_in(macro_addr),
              .wd_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write),
              .addr_in(macro_addr),
              .wd_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256x64
          fakeram_256x64 u_macro (
              .clk   (clk),
              .ce_in (row_enable),
              .we_in (write),
              .addr_in(macro_addr),
              .wd_in (write_data_full[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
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
      read_fresh_q <= read_start;
      if (read_start) read_row_q <= addr_row;
      if (read_fresh_q) read_hold_q <= macro_read_data;
    end

    assign macro_read_data = row_read_data[read_row_q][WIDTH-1:0];
    assign read_data = read_fresh_q ? macro_read_data : read_hold_q;

  end

`endif

endmodule
