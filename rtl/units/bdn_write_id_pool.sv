// Write ID pool of the write engine. We count per ID the writes still owed a
// response, so that a response is known to be the newest write's only when
// nothing older is owed on its ID. An ID whose newest write has been out for
// REUSE_PERIODS periods owes nothing more and returns to the pool. The period
// is the running job's write timeout, but it does not shrink while any ID
// owes a write, so every write ages in periods at least as long as the
// timeout of its own job. The next free ID is found a cycle ahead of the
// issue that takes it.

module bdn_write_id_pool
  import bdn_pkg::*;
#(
    parameter int unsigned IDS           = 1 << DRAM_ID_W,
    // DRAM answers a write within this many write timeouts of its job or never
    parameter int unsigned REUSE_PERIODS = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [TIMEOUT_W-1:0] write_timeout,
    input  logic                 issue_taken,
    input  logic                 pick_valid,
    input  logic [DRAM_ID_W-1:0] pick_id,
    input  logic                 cancel_valid,
    input  logic [DRAM_ID_W-1:0] cancel_id,
    input  logic                 aw_valid,
    input  logic [DRAM_ID_W-1:0] aw_id,
    input  logic                 response_valid,
    input  logic [DRAM_ID_W-1:0] response_id,
    output logic [DRAM_ID_W-1:0] free_id,
    output logic                 response_single
);

  localparam int unsigned AGE_W = $clog2(REUSE_PERIODS + 2);
  localparam logic [AGE_W-1:0] AgeExpired = AGE_W'(REUSE_PERIODS + 1);

  // Owed count of one ID in the next cycle. A count of three stays until the
  // ID expires, because the true count above it is not known. A cancelled
  // write never left its issue stage, so it cannot have expired.
  function automatic logic [1:0] owed_update(input logic [1:0] owed, input logic expired,
                                             input logic issue, input logic response,
                                             input logic cancel);
    logic [2:0] count;
    count = expired ? 3'd0 : {1'b0, owed};
    if (count != 3'd3) begin
      if (issue) count = count + 1'b1;
      if (response && !expired && (owed != 2'd0)) count = count - 1'b1;
      if (cancel && (count != 3'd0)) count = count - 1'b1;
    end
    return count[1:0];
  endfunction

  // Writes owed a response per ID, their age, and a free ID for the next issue
  logic [IDS-1:0][1:0] id_owed_q;
  logic [IDS-1:0][1:0] id_owed_next;
  logic [IDS-1:0] id_owed_enable;
  logic [IDS-1:0][AGE_W-1:0] id_age_q;
  logic [IDS-1:0] id_staged;
  logic [IDS-1:0] id_expired;
  logic id_owed_any;
  logic [TIMEOUT_W-1:0] period_length_q;
  logic [TIMEOUT_W-1:0] period_length;
  logic [TIMEOUT_W-1:0] period_q;
  logic period_tick;
  logic [DRAM_ID_W-1:0] free_id_q;
  logic [DRAM_ID_W-1:0] free_candidate;
  logic free_found;
  logic free_update;
  logic free_any_q;
  logic [DRAM_ID_W-1:0] spare_id_q;

  // With no ID free, the issue takes a spare in turn, and the write can then
  // only time out or wait for the writes owed ahead of it on that ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_id_q <= '0;
    end else if (issue_taken && !free_any_q) begin
      spare_id_q <= (32'(spare_id_q) == IDS - 1) ? '0 : spare_id_q + 1'b1;
    end
  end

  // Responses against the owed counts
  assign response_single = (32'(response_id) < IDS) && (id_owed_q[response_id] == 2'd1);

  // Age of each ID in periods since its newest write left the issue stages.
  // The age counts whole periods of a shared timer, so an ID expires between
  // REUSE_PERIODS and REUSE_PERIODS + 1 periods after that write.
  assign period_tick = (period_q == '0);

  // Period length. The owed counts lag an issue by one cycle, which is safe
  // because the write's AW handshake comes later still.
  assign id_owed_any = (id_owed_q != '0);
  assign period_length = (id_owed_any && (period_length_q > write_timeout)) ?
      period_length_q : write_timeout;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_length_q <= '0;
      period_q        <= '0;
    end else begin
      period_length_q <= period_length;
      period_q        <= period_tick ? period_length : period_q - 1'b1;
    end
  end

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      id_staged[id]  = (pick_valid && (32'(pick_id) == id)) || (aw_valid && (32'(aw_id) == id));
      id_expired[id] = (id_age_q[id] == AgeExpired) && !id_staged[id];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_age_q <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (id_staged[id]) id_age_q[id] <= '0;
        else if (period_tick && (id_age_q[id] != AgeExpired)) id_age_q[id] <= id_age_q[id] + 1'b1;
      end
    end
  end

  // Owed writes per ID
  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      id_owed_next[id] = owed_update(
        id_owed_q[id],
        id_expired[id],
        issue_taken && (32'(free_id_q) == id),
        response_valid && (32'(response_id) == id),
        cancel_valid && (32'(cancel_id) == id)
      );
      id_owed_enable[id] = (id_owed_next[id] != id_owed_q[id]);
    end
  end

  // The next free ID is searched in the registered counts, and the candidate
  // being issued is left out of the search because its count rises only at
  // the end of the cycle. A candidate not issued stays free.
  always_comb begin
    free_found     = 1'b0;
    free_candidate = spare_id_q;
    for (int id = IDS - 1; id >= 0; id--) begin
      if ((id_owed_q[id] == '0) && (32'(free_id_q) != id)) begin
        free_found     = 1'b1;
        free_candidate = DRAM_ID_W'(id);
      end
    end
  end

  assign free_update = issue_taken || !free_any_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_owed_q  <= '0;
      free_id_q  <= '0;
      free_any_q <= 1'b1;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (id_owed_enable[id]) id_owed_q[id] <= id_owed_next[id];
      end
      if (free_update) begin
        free_id_q  <= free_candidate;
        free_any_q <= free_found;
      end
    end
  end

  assign free_id = free_id_q;

endmodule
