// Formal harness of the ring sector allocator

module bdn_ring_alloc_formal
  import bdn_pkg::*;
#(
    parameter logic        PLANE      = PLANE_LUMA,
    parameter int unsigned REGION     = 7,
    parameter bit          INVARIANTS = 1'b0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 accept,
    input logic                 job_start,
    input logic                 fch_rng_alloc_valid,
    input logic                 fch_rng_alloc_plane,
    input logic [    ROW_W-1:0] fch_rng_alloc_row,
    input logic [SECTORS_W-1:0] fch_rng_alloc_sectors,
    input logic                 fch_rng_free_valid,
    input logic                 fch_rng_free_plane,
    input logic [    ROW_W-1:0] fch_rng_free_upto
);

  // The luma region sits below the chroma region and the chroma region ends
  // at the top of the ring, so only one of them can be small. We shadow the
  // small one and let the other plane run alongside it.
  localparam int unsigned LUMA_SECTORS = (PLANE == PLANE_LUMA) ? REGION : RING_SECTORS - REGION;
  localparam int unsigned BASE = (PLANE == PLANE_LUMA) ? 0 : LUMA_SECTORS;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned ENTRY_W = 3;

  logic [1:0][SECTOR_W:0] region_end;
  logic [1:0][SECTOR_W:0] region_size;
  logic rng_fch_alloc_ready;
  logic [SECTOR_W-1:0] rng_fch_alloc_sector;
  /* verilator lint_off UNUSEDSIGNAL */
  logic rng_fch_free_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][ROW_W-1:0] rng_fch_tail_row;
  logic alc_idx_free_valid;
  logic [SLOT_W-1:0] alc_idx_free_slot;

  assign region_end[PLANE_LUMA] = (SECTOR_W + 1)'(LUMA_SECTORS);
  assign region_size[PLANE_LUMA] = (SECTOR_W + 1)'(LUMA_SECTORS);
  assign region_end[PLANE_CHROMA] = (SECTOR_W + 1)'(RING_SECTORS);
  assign region_size[PLANE_CHROMA] = (SECTOR_W + 1)'(RING_SECTORS - LUMA_SECTORS);

  bdn_ring_alloc u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accept               (accept),
      .job_start            (job_start),
      .luma_sectors         ((SECTOR_W + 1)'(LUMA_SECTORS)),
      .region_end           (region_end),
      .region_size          (region_size),
      .fch_rng_alloc_valid  (fch_rng_alloc_valid),
      .fch_rng_alloc_plane  (fch_rng_alloc_plane),
      .fch_rng_alloc_row    (fch_rng_alloc_row),
      .fch_rng_alloc_sectors(fch_rng_alloc_sectors),
      .rng_fch_alloc_ready  (rng_fch_alloc_ready),
      .rng_fch_alloc_sector (rng_fch_alloc_sector),
      .fch_rng_free_valid   (fch_rng_free_valid),
      .fch_rng_free_plane   (fch_rng_free_plane),
      .fch_rng_free_upto    (fch_rng_free_upto),
      .rng_fch_free_ready   (rng_fch_free_ready),
      .rng_fch_tail_row     (rng_fch_tail_row),
      .alc_idx_free_valid   (alc_idx_free_valid),
      .alc_idx_free_slot    (alc_idx_free_slot)
  );

  // Reset in the first cycle, then a job start before any request
  logic init_q = 1'b1;
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (!rst_n) started_q <= 1'b0;
    else if (job_start) started_q <= 1'b1;
  end

  function automatic logic [SLOT_W-1:0] slot_of(input logic plane, input logic [ROW_W-1:0] row);
    return plane ? {2'b10, row[4:0]} : {1'b0, row[5:0]};
  endfunction

  // Shadow region as a queue of allocations in order. The owned sectors are
  // the run of length used_q behind head_q, and retiring a row pops every
  // allocation of that row from the front of the queue.
  logic [COUNT_W-1:0] head_q;
  logic [COUNT_W-1:0] used_q;
  logic [ENTRY_W:0] entries_q;
  logic [REGION-1:0][ROW_W-1:0] entry_row_q;
  logic [REGION-1:0][SECTORS_W-1:0] entry_sectors_q;
  logic [1:0][ROW_W-1:0] tail_q;
  logic [1:0][ROW_W:0] floor_q;
  logic [1:0][ROW_W-1:0] last_row_q;
  logic [1:0] allocated_q;

  logic alloc_fire;
  logic alloc_plane;
  logic alloc_here;
  logic free_plane;
  logic free_here;
  logic [ROW_W:0] row_limit;
  logic [COUNT_W:0] head_sum;
  logic [COUNT_W-1:0] head_next;
  logic [ENTRY_W:0] popped;
  logic [COUNT_W-1:0] freed;

  assign alloc_plane = fch_rng_alloc_plane;
  assign alloc_fire = fch_rng_alloc_valid && rng_fch_alloc_ready;
  assign alloc_here = alloc_fire && (alloc_plane == PLANE);
  assign free_plane = fch_rng_free_plane;
  assign free_here = alc_idx_free_valid && (free_plane == PLANE);

  assign head_sum = (COUNT_W + 1)'(head_q) + (COUNT_W + 1)'(fch_rng_alloc_sectors);
  assign head_next = (head_sum >= (COUNT_W + 1)'(REGION)) ? COUNT_W'(head_sum - REGION)
      : COUNT_W'(head_sum);

  // Allocations of the tail row at the front of the queue
  always_comb begin
    logic front;
    popped = '0;
    freed  = '0;
    front  = 1'b1;
    for (int e = 0; e < REGION; e++) begin
      if (front && (ENTRY_W + 1)'(e) < entries_q && entry_row_q[e] == tail_q[PLANE]) begin
        popped = popped + 1'b1;
        freed  = freed + COUNT_W'(entry_sectors_q[e]);
      end else begin
        front = 1'b0;
      end
    end
  end

  // Requests as the fetch engine makes them
  assign row_limit = {1'b0, rng_fch_tail_row[alloc_plane]}
      + (alloc_plane ? (ROW_W + 1)'(CHROMA_SLOTS) : (ROW_W + 1)'(LUMA_SLOTS));

  always_comb begin
    assume (rst_n == !init_q);
    if (!started_q || job_start) begin
      assume (!fch_rng_alloc_valid);
      assume (!fch_rng_free_valid);
    end
    if (fch_rng_alloc_valid) begin
      assume (fch_rng_alloc_sectors >= SECTORS_W'(1));
      assume (fch_rng_alloc_sectors <= SECTORS_W'(MAX_SECTORS));
      assume ({1'b0, fch_rng_alloc_row} >= floor_q[alloc_plane]);
      assume ({1'b0, fch_rng_alloc_row} < row_limit);
      if (allocated_q[alloc_plane]) assume (fch_rng_alloc_row >= last_row_q[alloc_plane]);
      if (fch_rng_free_valid && free_plane == alloc_plane) begin
        assume (fch_rng_alloc_row > fch_rng_free_upto);
      end
    end

    // The lookup never sends a retire up to row 511, its code for row -1. Such
    // a retire would wrap the 9-bit tail and free rows a second time.
    if (fch_rng_free_valid) begin
      assume ({1'b0, fch_rng_free_upto} + 1'b1 >= floor_q[free_plane]);
      assume (fch_rng_free_upto < ROW_W'(LUMA_ROWS_MAX - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      head_q      <= '0;
      used_q      <= '0;
      entries_q   <= '0;
      tail_q      <= '0;
      floor_q     <= '0;
      allocated_q <= '0;
    end else begin
      if (fch_rng_free_valid) floor_q[free_plane] <= {1'b0, fch_rng_free_upto} + 1'b1;
      if (alloc_fire) begin
        allocated_q[alloc_plane] <= 1'b1;
        last_row_q[alloc_plane]  <= fch_rng_alloc_row;
      end
      if (alc_idx_free_valid) tail_q[free_plane] <= tail_q[free_plane] + 1'b1;

      // Pop the retired row's allocations, then push the new one
      begin
        logic [ENTRY_W:0] count;
        count = entries_q;
        if (free_here) begin
          for (int e = 0; e < REGION; e++) begin
            if (e + int'(popped) < REGION) begin
              entry_row_q[e]     <= entry_row_q[e+int'(popped)];
              entry_sectors_q[e] <= entry_sectors_q[e+int'(popped)];
            end
          end
          count = count - popped;
        end
        if (alloc_here) begin
          entry_row_q[count]     <= fch_rng_alloc_row;
          entry_sectors_q[count] <= fch_rng_alloc_sectors;
          count = count + 1'b1;
        end
        entries_q <= count;
      end
      used_q <= used_q - (free_here ? freed : '0)
          + (alloc_here ? COUNT_W'(fch_rng_alloc_sectors) : '0);
      if (alloc_here) head_q <= head_next;
    end
  end

  // Properties
  always_comb begin
    if (rst_n && started_q && !job_start) begin
      // The allocator retires exactly the rows we expect, in order
      assert (rng_fch_tail_row == tail_q);
      if (alc_idx_free_valid) begin
        assert (alc_idx_free_slot == slot_of(free_plane, tail_q[free_plane]));
      end

      // Allocation starts at the head, and only when the run of owned sectors
      // leaves room, so no sector is handed out twice and every retired
      // sector is given back exactly once
      if (alloc_here) begin
        assert (rng_fch_alloc_sector == SECTOR_W'(BASE) + SECTOR_W'(head_q));
      end
      if (fch_rng_alloc_valid && alloc_plane == PLANE) begin
        assert (rng_fch_alloc_ready
            == (accept && (COUNT_W + 1)'(used_q) + (COUNT_W + 1)'(fch_rng_alloc_sectors)
                <= (COUNT_W + 1)'(REGION)));
      end
    end
  end

  // Invariants that make the properties above inductive: the allocator's
  // head, free count and row totals follow the shadow queue, whose rows are
  // in order and inside the owned slots. The cover run leaves them out to
  // stay fast.
  localparam int unsigned SLOTS = (PLANE == PLANE_LUMA) ? LUMA_SLOTS : CHROMA_SLOTS;

  always_comb begin
    if (INVARIANTS && rst_n && started_q && !job_start) begin
      logic [7:0] sum;
      assert (u_dut.head_q[PLANE] == SECTOR_W'(BASE) + SECTOR_W'(head_q));
      assert (u_dut.free_q[PLANE] == (SECTOR_W + 1)'(REGION) - (SECTOR_W + 1)'(used_q));
      assert (head_q < COUNT_W'(REGION));
      assert (used_q <= COUNT_W'(REGION));
      assert (entries_q <= (ENTRY_W + 1)'(REGION));
      for (int p = 0; p < 2; p++) assert ({1'b0, u_dut.tail_q[p]} <= floor_q[p]);
      sum = '0;
      for (int e = 0; e < REGION; e++) begin
        if ((ENTRY_W + 1)'(e) < entries_q) begin
          sum = sum + 8'(entry_sectors_q[e]);
          assert (entry_sectors_q[e] >= SECTORS_W'(1));
          assert (entry_sectors_q[e] <= SECTORS_W'(MAX_SECTORS));
          assert (entry_row_q[e] >= tail_q[PLANE]);
          assert ({1'b0, entry_row_q[e]} < {1'b0, tail_q[PLANE]} + (ROW_W + 1)'(SLOTS));
          assert (allocated_q[PLANE] && entry_row_q[e] <= last_row_q[PLANE]);
          if (e > 0) assert (entry_row_q[e] >= entry_row_q[e-1]);
        end
      end
      assert (sum == 8'(used_q));
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [8:0] total;
        total = '0;
        for (int e = 0; e < REGION; e++) begin
          if ((ENTRY_W + 1)'(e) < entries_q && slot_of(
                  PLANE, entry_row_q[e]
              ) == slot_of(
                  PLANE, ROW_W'(slot)
              )) begin
            total = total + 9'(entry_sectors_q[e]);
          end
        end
        assert (u_dut.row_total_q[slot_of(PLANE, ROW_W'(slot))] == total);
      end
    end
  end

  // Reachability of a record across the wrap point and of a retired row
  always_comb begin
    if (rst_n && started_q) begin
      cover (alloc_here && head_sum > (COUNT_W + 1)'(REGION));
      cover (free_here && freed != '0);
    end
  end

endmodule
