// Demand lookup. Every codec tile request reads the tile index with demand
// set, which also moves the window, and enters the dispatch queue as a hit,
// a merge with an in-flight fill, a known fault or a miss.

module bdn_fetch_lookup
  import bdn_pkg::*;
  import bdn_fetch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      apt_fch_valid,
    input  tile_pos_t apt_fch_pos,
    output logic      fch_apt_ready,

    output logic          fch_rng_index_rd_valid,
    output tile_pos_t     fch_rng_index_rd_pos,
    output logic          fch_rng_index_rd_demand,
    /* verilator lint_off UNUSEDSIGNAL */  // the ring answers exactly two cycles later
    input  logic          rng_fch_index_rd_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  index_result_t rng_fch_index_rd_result,

    input  logic         [QUEUE_W:0] queue_count,
    output logic                     lookup_queue_valid,
    output queue_entry_t             lookup_queue_entry,
    output logic                     lookup_retire,
    output logic         [ROW_W-1:0] lookup_retire_upto,

    output logic lookup_idle
);

  logic running_q;
  logic [1:0] pipe_valid_q;
  tile_pos_t [1:0] pipe_pos_q;
  logic [QUEUE_W+1:0] occupancy;
  index_entry_t entry;

  // Requests in the pipe count against the queue
  assign occupancy = (QUEUE_W + 2)'(queue_count) + (QUEUE_W + 2)'(pipe_valid_q[0])
      + (QUEUE_W + 2)'(pipe_valid_q[1]);
  assign fch_apt_ready = running_q && (occupancy < (QUEUE_W + 2)'(QUEUE_DEPTH));

  // No request is taken while reset is asserted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  assign fch_rng_index_rd_valid = apt_fch_valid && fch_apt_ready;
  assign fch_rng_index_rd_pos = apt_fch_pos;
  assign fch_rng_index_rd_demand = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
      pipe_pos_q   <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], fch_rng_index_rd_valid};
      pipe_pos_q   <= {pipe_pos_q[0], apt_fch_pos};
    end
  end

  // Classify the index result. An advance that leaves the window at row 0
  // reports row -1 as the last retired row, which frees nothing.
  assign entry = rng_fch_index_rd_result.entry;
  assign lookup_queue_valid = pipe_valid_q[1];
  assign lookup_retire = pipe_valid_q[1] && rng_fch_index_rd_result.advance
      && (rng_fch_index_rd_result.retire_upto != '1);
  assign lookup_retire_upto = rng_fch_index_rd_result.retire_upto;

  always_comb begin
    lookup_queue_entry = '{
        pos: pipe_pos_q[1],
        header: entry.header,
        sector: entry.sector,
        source: SOURCE_MISS,
        cause: CAUSE_NONE,
        wait_fill: 1'b0
    };
    if (entry.state == ENTRY_PRESENT && rng_fch_index_rd_result.in_window) begin
      lookup_queue_entry.source = SOURCE_RING;
    end else if (entry.state == ENTRY_INFLIGHT && rng_fch_index_rd_result.in_window) begin
      lookup_queue_entry.source = SOURCE_RING;
      lookup_queue_entry.wait_fill = 1'b1;
    end else if (entry.state == ENTRY_FAULTED) begin
      lookup_queue_entry.source = SOURCE_CONCEAL;
      lookup_queue_entry.cause  = entry.cause;
    end
  end

  assign lookup_idle = (pipe_valid_q == '0);

endmodule
