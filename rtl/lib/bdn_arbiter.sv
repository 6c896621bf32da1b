// Round-robin arbiter, priority moves past the winner on advance

module bdn_arbiter #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [INDEX_W-1:0] first_q;
  logic [INDEX_W-1:0] winner;
  logic found;

  always_comb begin
    grant  = '0;
    winner = first_q;
    found  = 1'b0;
    for (int unsigned offset = 0; offset < N; offset++) begin
      logic [INDEX_W:0] candidate;
      candidate = {1'b0, first_q} + (INDEX_W + 1)'(offset);
      if (candidate >= (INDEX_W + 1)'(N)) candidate = candidate - (INDEX_W + 1)'(N);
      if (!found && request[candidate[INDEX_W-1:0]]) begin
        found  = 1'b1;
        winner = candidate[INDEX_W-1:0];
      end
    end
    if (found) grant[winner] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_q <= '0;
    else if (advance && found) first_q <= (winner == INDEX_W'(N - 1)) ? '0 : winner + 1'b1;
  end

endmodule
