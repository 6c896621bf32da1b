// APB4 access rules at the register port

module bdn_tb_apb_check (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        irq
);

  // Setup is followed by access, access holds until ready
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_access_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ));
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata, pstrb}
  ));
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // Registers answer without wait states once the block's own reset has been
  // released, three cycles after the port reset
  logic [1:0] cycles_out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset_q <= '0;
    else if (cycles_out_of_reset_q != 2'd3) cycles_out_of_reset_q <= cycles_out_of_reset_q + 1'b1;
  end

  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && (cycles_out_of_reset_q == 2'd3) |-> pready);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, pready, irq}));

endmodule
