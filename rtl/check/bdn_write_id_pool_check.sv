// Assertions bound to bdn_write_id_pool

// Assertions sample rst_n through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_write_id_pool_check
  import bdn_pkg::*;
#(
    parameter int unsigned IDS           = 1 << DRAM_ID_W,
    parameter int unsigned REUSE_PERIODS = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [TIMEOUT_W-1:0]      write_timeout,
    input logic                      issue_taken,
    input logic [      IDS-1:0]      id_staged,
    input logic [      IDS-1:0]      id_expired,
    input logic [      IDS-1:0][1:0] id_owed_q,
    input logic [DRAM_ID_W-1:0]      free_id_q,
    input logic                      free_any_q,
    input logic [DRAM_ID_W-1:0]      spare_id_q
);

  logic [IDS-1:0] id_issued;

  always_comb begin
    for (int id = 0; id < IDS; id++) id_issued[id] = issue_taken && (32'(free_id_q) == id);
  end

  // IDs stay in the pool
  assert_free_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_id_q) < IDS);

  assert_spare_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(spare_id_q) < IDS);

  // A free ID owes nothing, and with none free the spare is taken in turn
  assert_free_owes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) free_any_q |-> id_owed_q[free_id_q] == '0);

  assert_spare_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !free_any_q |-> free_id_q == $past(
      spare_id_q
  ));

  // Latest deadline of the writes owed on each ID: REUSE_PERIODS write
  // timeouts of the job that issued a write, from its last cycle in an issue
  // stage. It is forgotten once the ID owes nothing.
  longint cycle_q;
  longint deadline_q[IDS];
  longint staged_deadline;

  assign staged_deadline = cycle_q + longint'(REUSE_PERIODS) * longint'(write_timeout);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= 0;
      for (int id = 0; id < IDS; id++) deadline_q[id] <= -1;
    end else begin
      cycle_q <= cycle_q + 1;
      for (int id = 0; id < IDS; id++) begin
        if (id_staged[id]) begin
          if (staged_deadline > deadline_q[id]) deadline_q[id] <= staged_deadline;
        end else if (id_owed_q[id] == '0) begin
          deadline_q[id] <= -1;
        end
      end
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_id
    // Counts rise only by an issue on their own ID, and three holds
    assert_owed_no_rise :
    assert property (@(posedge clk) disable iff (!rst_n) !id_issued[id] |=> id_owed_q[id] <= $past(
        id_owed_q[id]
    ));

    assert_owed_saturated :
    assert property (@(posedge clk) disable iff (!rst_n)
                     id_owed_q[id] == 2'd3 && !id_expired[id] |=> id_owed_q[id] == 2'd3);

    // Expiry clears the count, and comes no earlier than the contract allows
    assert_expiry_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
                     id_expired[id] && !id_issued[id] |=> id_owed_q[id] == '0);

    assert_expiry_late :
    assert property (@(posedge clk) disable iff (!rst_n)
                     id_expired[id] && id_owed_q[id] != '0 |-> cycle_q > deadline_q[id]);
  end

endmodule

bind bdn_write_id_pool bdn_write_id_pool_check #(
    .IDS          (IDS),
    .REUSE_PERIODS(REUSE_PERIODS)
) u_write_id_pool_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_timeout(write_timeout),
    .issue_taken  (issue_taken),
    .id_staged    (id_staged),
    .id_expired   (id_expired),
    .id_owed_q    (id_owed_q),
    .free_id_q    (free_id_q),
    .free_any_q   (free_any_q),
    .spare_id_q   (spare_id_q)
);
