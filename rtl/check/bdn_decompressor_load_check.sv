// Quad order, record bounds and check decision properties of bdn_decompressor_load

/* verilator lint_off UNUSEDSIGNAL */
// Bound to the load's internal signals, only some fields matter here
/* verilator lint_off SYNCASYNCNET */
// The assertions sample the reset that the design uses asynchronously
module bdn_decompressor_load_check
  import bdn_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           depth10,
    input logic                                           load_start,
    input logic                                           load_start_slot,
    input logic                                           rng_dcp_word_valid,
    input logic                                           fch_dcp_word_valid,
    input logic                                           dcp_fch_load_done,
    input logic                                           load_active_q,
    input logic                                           load_slot_q,
    input logic                                           load_fire,
    input load_word_t                                     word,
    input logic         [          1:0][WORD_INDEX_W-1:0] slot_words_q,
    input logic                                           decide_valid_q,
    input logic                                           decide_slot_q,
    input fault_cause_e                                   decide_cause,
    input logic                                           decide_verify,
    input logic         [SECTORS_W-1:0]                   prefix_sectors
);

  localparam int unsigned RAW_NARROW = (PREFIX_W + TILE_SAMPLES * 8 + SECTOR_BITS - 1) / SECTOR_BITS;
  localparam int unsigned RAW_WIDE = (PREFIX_W + TILE_SAMPLES * 10 + SECTOR_BITS - 1) / SECTOR_BITS;

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset check starts from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  // Quad the load expects next, and slots whose decision is still owed
  logic [1:0] quad_next_q;
  logic [1:0] decision_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quad_next_q     <= '0;
      decision_owed_q <= '0;
    end else begin
      if (load_start) quad_next_q <= '0;
      else if (load_fire) quad_next_q <= word.last ? 2'd0 : word.index + 1'b1;
      if (decide_valid_q) decision_owed_q[decide_slot_q] <= 1'b0;
      if (load_start) decision_owed_q[load_start_slot] <= 1'b1;
    end
  end

  // One load at a time, and no word outside it
  assert property (@(posedge clk) disable iff (!rst_n) load_start |-> !load_active_q)
  else $error("load started while another is open");

  assert property (@(posedge clk) disable iff (!rst_n)
      rng_dcp_word_valid || fch_dcp_word_valid |-> load_active_q)
  else $error("record word with no load active");

  assert property (@(posedge clk) disable iff (!rst_n) dcp_fch_load_done |-> !load_active_q)
  else $error("load done while the load is still active");

  // Quads in order, inside the record, and the last one ends the header's words
  assert property (@(posedge clk) disable iff (!rst_n) load_fire |-> word.index == quad_next_q)
  else $error("quad %0d arrived, quad %0d expected", word.index, quad_next_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      load_fire |-> QUAD_WORDS * (32'(word.index) + 1) <= MAX_WORDS)
  else $error("quad %0d lies past the record slot", word.index);

  assert property (@(posedge clk) disable iff (!rst_n)
      load_fire |-> word.last == (QUAD_WORDS * (32'(word.index) + 1) >=
                                  32'(slot_words_q[load_slot_q])))
  else $error("load of %0d words ended at quad %0d", slot_words_q[load_slot_q], word.index);

  // A slot is not loaded again before its decision
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start |-> !decision_owed_q[load_start_slot])
  else $error("slot %0d reloaded before its check decision", load_start_slot);

  // A verify read is asked for a length fault only, of a legal sector count
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid_q && decide_verify |-> decide_cause == CAUSE_LENGTH)
  else $error("verify request with cause %0d", decide_cause);

  assert property (@(posedge clk) disable iff (!rst_n)
      decide_valid_q && decide_verify |-> prefix_sectors >= SECTORS_W'(1) &&
      prefix_sectors <= (depth10 ? SECTORS_W'(RAW_WIDE) : SECTORS_W'(RAW_NARROW)))
  else $error("verify request of %0d sectors", prefix_sectors);

  // Reset
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !load_active_q && !dcp_fch_load_done)
  else $error("load active during reset");

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind bdn_decompressor_load bdn_decompressor_load_check u_load_check (.*);
