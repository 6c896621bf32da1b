// Tile index and reference windows of the ring. Entries live in a 1R1W RAM
// addressed by plane, row slot and column, while each slot's row tag and walk
// progress sit in flops, so an entry past the progress or of another row reads
// as empty and nothing ever clears the RAM. Reads answer two cycles after the
// request, with index writes of the two cycles in between forwarded.

module bdn_ring_index
  import bdn_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic          [       1:0][WINDOW_W-1:0] window_rows,
    input  logic          [       1:0][WINDOW_W-1:0] trailing_rows,
    input  logic                                     job_start,
    input  logic                                     fch_rng_index_rd_valid,
    input  tile_pos_t                                fch_rng_index_rd_pos,
    input  logic                                     fch_rng_index_rd_demand,
    output logic                                     rng_fch_index_rd_valid,
    output index_result_t                            rng_fch_index_rd_result,
    input  logic                                     fch_rng_index_wr_valid,
    input  tile_pos_t                                fch_rng_index_wr_pos,
    input  index_entry_t                             fch_rng_index_wr_entry,
    input  logic                                     fch_rng_index_wr_walk,
    output logic          [       1:0][   ROW_W-1:0] rng_fch_window_first,
    input  logic                                     alc_idx_free_valid,
    input  logic          [SLOT_W-1:0]               alc_idx_free_slot
);

  localparam int unsigned ENTRY_W = $bits(index_entry_t);
  localparam int unsigned BELOW_RUN = 4;
  localparam int unsigned RUN_W = $clog2(BELOW_RUN);

  function automatic logic [SLOT_W-1:0] row_slot(input logic plane, input logic [5:0] row_low);
    return plane ? {2'b10, row_low[4:0]} : {1'b0, row_low};
  endfunction

  logic [ROW_SLOTS-1:0][ROW_W-1:0] slot_row_q;
  logic [ROW_SLOTS-1:0][COL_W:0] slot_progress_q;
  logic [1:0][ROW_W-1:0] window_first_q;
  logic [1:0][RUN_W-1:0] below_run_q;

  logic [SLOT_W-1:0] read_slot;
  logic [INDEX_ADDR_W-1:0] read_addr;
  logic [SLOT_W-1:0] write_slot;
  logic [INDEX_ADDR_W-1:0] write_addr;
  logic [ENTRY_W-1:0] ram_read_data;

  logic read_plane;
  logic [ROW_W:0] read_row;
  logic [ROW_W:0] window_first;
  logic [ROW_W:0] window_limit;
  logic [ROW_W:0] window_keep;
  logic [ROW_W-1:0] window_first_next;
  logic read_in_window;
  logic read_below;
  logic read_skip;
  logic read_advance;

  logic walk_valid_q;
  logic [SLOT_W-1:0] walk_slot_q;
  logic [ROW_W-1:0] walk_row_q;
  logic [COL_W-1:0] walk_col_q;

  logic lookup_valid_s1;
  logic [ROW_W-1:0] lookup_row_s1;
  logic [COL_W-1:0] lookup_col_s1;
  logic [SLOT_W-1:0] lookup_slot_s1;
  logic [INDEX_ADDR_W-1:0] lookup_addr_s1;
  logic lookup_in_window_s1;
  logic lookup_advance_s1;
  logic [ROW_W-1:0] lookup_retire_s1;
  logic write_valid_s1;
  logic [INDEX_ADDR_W-1:0] write_addr_s1;
  index_entry_t write_entry_s1;

  logic live_slot_hit;
  logic [ROW_W-1:0] lookup_row_tag;
  logic [COL_W:0] lookup_progress;
  index_entry_t lookup_entry;
  logic lookup_empty;
  index_result_t lookup_result;

  logic result_valid_q;
  index_result_t result_q;

  // Addresses
  assign read_slot  = row_slot(fch_rng_index_rd_pos.plane, fch_rng_index_rd_pos.row[5:0]);
  assign read_addr  = {read_slot, fch_rng_index_rd_pos.col};
  assign write_slot = row_slot(fch_rng_index_wr_pos.plane, fch_rng_index_wr_pos.row[5:0]);
  assign write_addr = {write_slot, fch_rng_index_wr_pos.col};

  bdn_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(INDEX_ENTRIES)
  ) u_index_ram (
      .clk         (clk),
      .read_enable (fch_rng_index_rd_valid),
      .read_addr   (read_addr),
      .read_data   (ram_read_data),
      .write_enable(fch_rng_index_wr_valid),
      .write_addr  (write_addr),
      .write_data  (fch_rng_index_wr_entry)
  );

  // Window test and advance
  assign read_plane = fch_rng_index_rd_pos.plane;
  assign read_row = {1'b0, fch_rng_index_rd_pos.row};
  assign window_first = {1'b0, window_first_q[read_plane]};
  assign window_limit = window_first + (ROW_W + 1)'(window_rows[read_plane]);
  assign window_keep = window_first + (ROW_W + 1)'(trailing_rows[read_plane]);
  assign read_in_window = (read_row >= window_first) && (read_row < window_limit);
  assign read_below = read_row >= window_limit;
  assign read_skip = read_below && (below_run_q[read_plane] == RUN_W'(BELOW_RUN - 1));
  assign read_advance = fch_rng_index_rd_valid && fch_rng_index_rd_demand
      && (read_in_window || read_skip) && (read_row > window_keep);
  assign window_first_next = fch_rng_index_rd_pos.row - ROW_W'(trailing_rows[read_plane]);

  // A read at or above the kept rows leaves the window where it is, so advance
  // is only reported when the first row really moves. This keeps retire_upto
  // from wrapping below row 0.
  //
  // A codec that stops reading for a run of intra rows comes back below the
  // window, and since only a read inside moves it, every later read of the
  // frame would miss. So we also count demand reads below the window, clear
  // the count on a read inside it, and let the fourth move the window as if
  // it had been inside. The count wraps to zero on that read. Reads above the
  // window leave it alone.
  for (genvar plane = 0; plane < 2; plane++) begin : g_window
    logic demand_hit;

    assign demand_hit = fch_rng_index_rd_valid && fch_rng_index_rd_demand
        && (read_plane == plane[0]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_first_q[plane] <= '0;
      end else if (job_start) begin
        window_first_q[plane] <= '0;
      end else if (read_advance && (read_plane == plane[0])) begin
        window_first_q[plane] <= window_first_next;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        below_run_q[plane] <= '0;
      end else if (job_start) begin
        below_run_q[plane] <= '0;
      end else if (demand_hit && (read_in_window || read_below)) begin
        below_run_q[plane] <= read_below ? below_run_q[plane] + 1'b1 : '0;
      end
    end
  end

  assign rng_fch_window_first = window_first_q;

  // Walk register
  //
  // The walk reaches the row slots one cycle after its index write, so that
  // the write port, which reaches the RAM, the forwarding compares and every
  // slot, drives one register here. Lookups forward the registered walk. A
  // free of the slot in the cycle the registered walk lands is the newer of
  // the two, so it wins.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
    end else begin
      walk_valid_q <= fch_rng_index_wr_valid && fch_rng_index_wr_walk && !job_start;
    end
  end

  always_ff @(posedge clk) begin
    if (fch_rng_index_wr_valid && fch_rng_index_wr_walk) begin
      walk_slot_q <= write_slot;
      walk_row_q  <= fch_rng_index_wr_pos.row;
      walk_col_q  <= fch_rng_index_wr_pos.col;
    end
  end

  // Row slots
  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_slot
    logic walk_hit;
    logic free_hit;

    assign walk_hit = walk_valid_q && (walk_slot_q == SLOT_W'(slot));
    assign free_hit = alc_idx_free_valid && (alc_idx_free_slot == SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_progress_q[slot] <= '0;
      end else if (job_start || walk_hit || free_hit) begin
        slot_progress_q[slot] <= (walk_hit && !free_hit && !job_start)
            ? {1'b0, walk_col_q} + 1'b1 : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_row_q[slot] <= '0;
      end else if (walk_hit && (walk_col_q == '0)) begin
        slot_row_q[slot] <= walk_row_q;
      end
    end
  end

  // Lookup stage 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
      write_valid_s1  <= 1'b0;
    end else begin
      lookup_valid_s1 <= fch_rng_index_rd_valid;
      write_valid_s1  <= fch_rng_index_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fch_rng_index_rd_valid) begin
      lookup_row_s1       <= fch_rng_index_rd_pos.row;
      lookup_col_s1       <= fch_rng_index_rd_pos.col;
      lookup_slot_s1      <= read_slot;
      lookup_addr_s1      <= read_addr;
      lookup_in_window_s1 <= read_in_window;
      lookup_advance_s1   <= read_advance;
      lookup_retire_s1    <= window_first_next - 1'b1;
    end
    if (fch_rng_index_wr_valid) begin
      write_addr_s1  <= write_addr;
      write_entry_s1 <= fch_rng_index_wr_entry;
    end
  end

  // Write forwarding, newest first. The RAM returns the old entry for a write
  // in the read cycle, and the write one cycle later has not reached it yet.
  // The write port comes straight from the fetch engine's write register, so
  // both compares start from flops.
  assign live_slot_hit = fch_rng_index_wr_valid && fch_rng_index_wr_walk
      && (write_slot == lookup_slot_s1);

  always_comb begin
    lookup_row_tag  = slot_row_q[lookup_slot_s1];
    lookup_progress = slot_progress_q[lookup_slot_s1];
    if (walk_valid_q && (walk_slot_q == lookup_slot_s1)) begin
      lookup_progress = {1'b0, walk_col_q} + 1'b1;
      if (walk_col_q == '0) lookup_row_tag = walk_row_q;
    end
    if (live_slot_hit) begin
      lookup_progress = {1'b0, fch_rng_index_wr_pos.col} + 1'b1;
      if (fch_rng_index_wr_pos.col == '0) lookup_row_tag = fch_rng_index_wr_pos.row;
    end

    lookup_entry = index_entry_t'(ram_read_data);
    if (fch_rng_index_wr_valid && (write_addr == lookup_addr_s1)) begin
      lookup_entry = fch_rng_index_wr_entry;
    end else if (write_valid_s1 && (write_addr_s1 == lookup_addr_s1)) begin
      lookup_entry = write_entry_s1;
    end

    lookup_empty = (lookup_row_tag != lookup_row_s1) || ({1'b0, lookup_col_s1} >= lookup_progress);

    lookup_result.in_window = lookup_in_window_s1;
    lookup_result.advance = lookup_advance_s1;
    lookup_result.retire_upto = lookup_advance_s1 ? lookup_retire_s1 : '0;
    lookup_result.entry = lookup_empty ? '0 : lookup_entry;
  end

  // Result stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_valid_q <= 1'b0;
    else result_valid_q <= lookup_valid_s1;
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) result_q <= lookup_result;
  end

  assign rng_fch_index_rd_valid  = result_valid_q;
  assign rng_fch_index_rd_result = result_q;

endmodule
