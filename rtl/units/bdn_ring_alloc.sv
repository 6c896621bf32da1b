// Sector allocator of the two ring regions. Each region hands out sectors at
// its head and wraps at its end, and every allocation is added to the total of
// its tile row. Retirement walks a plane's rows from the tail one per cycle and
// gives each row's total back to the region's free count.

module bdn_ring_alloc
  import bdn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             accept,
    input  logic                             job_start,
    input  logic [   SECTOR_W:0]             luma_sectors,
    input  logic [          1:0][SECTOR_W:0] region_end,
    input  logic [          1:0][SECTOR_W:0] region_size,
    input  logic                             fch_rng_alloc_valid,
    input  logic                             fch_rng_alloc_plane,
    // Only the slot bits of the row are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    ROW_W-1:0]             fch_rng_alloc_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [SECTORS_W-1:0]             fch_rng_alloc_sectors,
    output logic                             rng_fch_alloc_ready,
    output logic [ SECTOR_W-1:0]             rng_fch_alloc_sector,
    input  logic                             fch_rng_free_valid,
    input  logic                             fch_rng_free_plane,
    input  logic [    ROW_W-1:0]             fch_rng_free_upto,
    output logic                             rng_fch_free_ready,
    output logic [          1:0][ ROW_W-1:0] rng_fch_tail_row,
    output logic                             alc_idx_free_valid,
    output logic [   SLOT_W-1:0]             alc_idx_free_slot
);

  // A row holds at most 64 tiles of 6 sectors
  localparam int unsigned TOTAL_W = 9;

  function automatic logic [SLOT_W-1:0] row_slot(input logic plane, input logic [5:0] row_low);
    return plane ? {2'b10, row_low[4:0]} : {1'b0, row_low};
  endfunction

  logic [1:0][SECTOR_W-1:0] head_q;
  logic [1:0][SECTOR_W:0] free_q;
  logic [1:0][ROW_W-1:0] tail_q;
  logic [ROW_SLOTS-1:0][TOTAL_W-1:0] row_total_q;

  logic alloc_plane;
  logic alloc_fire;
  logic [SLOT_W-1:0] alloc_slot;
  logic [1:0][SECTOR_W+1:0] head_to_end;
  logic [1:0][SECTOR_W+1:0] head_to_base;
  logic [SECTOR_W-1:0] head_step;
  // Only the sign of one and the low bits of the other are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SECTOR_W+1:0] head_past_end;
  logic [SECTOR_W+1:0] head_wrapped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SECTOR_W-1:0] head_next;

  logic free_plane;
  logic free_fire;
  logic [SLOT_W-1:0] free_slot;
  logic [TOTAL_W-1:0] free_total;

  // Allocation at the head
  assign alloc_plane = fch_rng_alloc_plane;
  assign rng_fch_alloc_ready = accept
      && (free_q[alloc_plane] >= (SECTOR_W + 1)'(fch_rng_alloc_sectors));
  assign rng_fch_alloc_sector = head_q[alloc_plane];
  assign alloc_fire = fch_rng_alloc_valid && rng_fch_alloc_ready;
  assign alloc_slot = row_slot(alloc_plane, fch_rng_alloc_row[5:0]);

  // The wrap test and both candidates of the next head are one add away from
  // the request, with the head's distances to the region end and size
  // prepared from flops.
  assign head_step = head_q[alloc_plane] + SECTOR_W'(fch_rng_alloc_sectors);
  assign head_past_end = head_to_end[alloc_plane] + (SECTOR_W + 2)'(fch_rng_alloc_sectors);
  assign head_wrapped = head_to_base[alloc_plane] + (SECTOR_W + 2)'(fch_rng_alloc_sectors);
  assign head_next = head_past_end[SECTOR_W+1] ? head_step : head_wrapped[SECTOR_W-1:0];

  // Retirement from the tail
  assign free_plane = fch_rng_free_plane;
  assign free_fire = accept && fch_rng_free_valid && (tail_q[free_plane] <= fch_rng_free_upto);
  assign free_slot = row_slot(free_plane, tail_q[free_plane][5:0]);
  assign free_total = row_total_q[free_slot];
  assign rng_fch_free_ready = accept && (tail_q[free_plane] >= fch_rng_free_upto);

  assign alc_idx_free_valid = free_fire;
  assign alc_idx_free_slot = free_slot;
  assign rng_fch_tail_row = tail_q;

  // Head, free count and tail per region
  // The head and free count start from the descriptor itself in the
  // job_start cycle, because the registered region geometry is one cycle
  // behind it.
  for (genvar plane = 0; plane < 2; plane++) begin : g_region
    logic alloc_hit;
    logic free_hit;
    logic [SECTOR_W:0] free_add;
    logic [SECTOR_W:0] free_sub;
    logic [SECTOR_W:0] free_start;
    logic [SECTOR_W-1:0] head_start;

    assign alloc_hit = alloc_fire && (alloc_plane == plane[0]);
    assign free_hit = free_fire && (free_plane == plane[0]);
    assign free_sub = alloc_hit ? (SECTOR_W + 1)'(fch_rng_alloc_sectors) : '0;
    assign free_add = free_hit ? (SECTOR_W + 1)'(free_total) : '0;
    assign free_start = (plane == PLANE_LUMA) ? luma_sectors
        : (SECTOR_W + 1)'(RING_SECTORS) - luma_sectors;
    assign head_to_end[plane] = (SECTOR_W + 2)'(head_q[plane]) - (SECTOR_W + 2)'(region_end[plane]);
    assign head_to_base[plane] = (SECTOR_W + 2)'(head_q[plane])
        - (SECTOR_W + 2)'(region_size[plane]);
    assign head_start = (plane == PLANE_LUMA) ? '0 : luma_sectors[SECTOR_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[plane] <= '0;
        free_q[plane] <= '0;
        tail_q[plane] <= '0;
      end else if (job_start) begin
        head_q[plane] <= head_start;
        free_q[plane] <= free_start;
        tail_q[plane] <= '0;
      end else begin
        if (alloc_hit) head_q[plane] <= head_next;
        if (alloc_hit || free_hit) free_q[plane] <= free_q[plane] + free_add - free_sub;
        if (free_hit) tail_q[plane] <= tail_q[plane] + 1'b1;
      end
    end
  end

  // Row totals
  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_total
    logic alloc_hit;
    logic free_hit;

    assign alloc_hit = alloc_fire && (alloc_slot == SLOT_W'(slot));
    assign free_hit  = free_fire && (free_slot == SLOT_W'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_total_q[slot] <= '0;
      end else if (job_start || free_hit) begin
        row_total_q[slot] <= '0;
      end else if (alloc_hit) begin
        row_total_q[slot] <= row_total_q[slot] + TOTAL_W'(fch_rng_alloc_sectors);
      end
    end
  end

endmodule
