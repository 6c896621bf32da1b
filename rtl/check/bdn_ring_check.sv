// Assertions on the ring tier, bound into every bdn_ring

// Assertions sample rst_n through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_ring_check
  import bdn_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              job_start,
    input logic          [       SECTOR_W:0]                 luma_sectors,
    input logic                                              fch_rng_index_rd_valid,
    input logic                                              fch_rng_index_rd_demand,
    input logic                                              fch_rng_index_rd_plane,
    input logic                                              rng_fch_index_rd_valid,
    input logic                                              index_rd_in_window,
    input entry_state_e                                      index_rd_state,
    input logic          [     SECTOR_W-1:0]                 index_rd_sector,
    input logic          [    SECTORS_W-1:0]                 index_rd_sectors,
    input logic          [              1:0][     ROW_W-1:0] rng_fch_window_first,
    input logic          [              1:0][     ROW_W-1:0] rng_fch_tail_row,
    input logic                                              fch_rng_alloc_valid,
    input logic                                              fch_rng_alloc_plane,
    input logic          [        ROW_W-1:0]                 fch_rng_alloc_row,
    input logic          [    SECTORS_W-1:0]                 fch_rng_alloc_sectors,
    input logic                                              rng_fch_alloc_ready,
    input logic          [     SECTOR_W-1:0]                 rng_fch_alloc_sector,
    input logic                                              fch_rng_free_valid,
    input logic                                              fch_rng_free_plane,
    input logic          [        ROW_W-1:0]                 fch_rng_free_upto,
    input logic                                              rng_fch_free_ready,
    input logic                                              fch_rng_fill_valid,
    input fill_word_t                                        fch_rng_fill_word,
    input logic                                              rng_fch_fill_ready,
    input logic                                              rng_fch_fill_written,
    input logic                                              fch_rng_load_valid,
    input load_request_t                                     fch_rng_load_request,
    input logic                                              rng_fch_load_ready,
    input logic          [DECOMPRESSORS-1:0]                 rng_dcp_word_valid,
    input load_word_t    [DECOMPRESSORS-1:0]                 rng_dcp_word,
    input logic          [  CORRECTED_W-1:0]                 rng_job_ecc_corrected,
    input logic          [              1:0][    SECTOR_W:0] region_end,
    input logic          [              1:0][    SECTOR_W:0] region_size,
    input logic          [              1:0][    SECTOR_W:0] free,
    input logic                                              free_fire,
    input logic          [              8:0]                 free_total,
    input logic                                              accept,
    input logic          [              1:0]                 fill_count,
    input logic                                              fill_write,
    input logic          [              2:0]                 fill_bank,
    input logic          [  BANK_ADDR_W-1:0]                 fill_row,
    input logic                                              fill_last,
    input logic                                              fill_wait,
    input logic          [DECOMPRESSORS-1:0]                 quad_grant,
    input logic          [DECOMPRESSORS-1:0][RING_BANKS-1:0] quad_banks
);

  localparam int unsigned FILL_QUEUE_DEPTH = 2;

  logic alloc_fire;
  logic [1:0][SECTOR_W-1:0] region_base;
  logic free_plane;
  logic [ROW_W:0] alloc_row_limit;

  assign alloc_fire = fch_rng_alloc_valid && rng_fch_alloc_ready;
  assign region_base[0] = SECTOR_W'(region_end[0] - region_size[0]);
  assign region_base[1] = SECTOR_W'(region_end[1] - region_size[1]);
  assign free_plane = fch_rng_free_plane;
  assign alloc_row_limit = {1'b0, rng_fch_tail_row[fch_rng_alloc_plane]}
      + (fch_rng_alloc_plane ? (ROW_W + 1)'(CHROMA_SLOTS) : (ROW_W + 1)'(LUMA_SLOTS));

  function automatic logic in_region(input logic [1:0][SECTOR_W-1:0] base,
                                     input logic [1:0][SECTOR_W:0] limit, input logic plane,
                                     input logic [SECTOR_W-1:0] sector);
    return (sector >= base[plane]) && ({1'b0, sector} < limit[plane]);
  endfunction

  // Shadow ownership of every sector
  // Each region hands out sectors from its head and takes them back from its
  // tail in the same order, so a tail pointer per region is enough to know
  // which sectors a retired row gave back.
  logic [RING_SECTORS-1:0] owned_q;
  logic [1:0][SECTOR_W-1:0] shadow_tail_offset_q;
  logic double_owner_q;
  logic free_unowned_q;
  logic fill_unowned_q;
  logic load_unowned_q;

  function automatic logic [SECTOR_W-1:0] region_step(
      input logic [SECTOR_W-1:0] sector, input logic [SECTOR_W+3:0] offset, input logic plane);
    logic [SECTOR_W+3:0] sum;
    sum = (SECTOR_W + 4)'(sector) + offset;
    while ((region_size[plane] != '0) && (sum >= (SECTOR_W + 4)'(region_end[plane]))) begin
      sum = sum - (SECTOR_W + 4)'(region_size[plane]);
    end
    return sum[SECTOR_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned_q              <= '0;
      shadow_tail_offset_q <= '0;
      double_owner_q       <= 1'b0;
      free_unowned_q       <= 1'b0;
      fill_unowned_q       <= 1'b0;
      load_unowned_q       <= 1'b0;
    end else if (job_start) begin
      owned_q              <= '0;
      shadow_tail_offset_q <= '0;
      double_owner_q       <= 1'b0;
      free_unowned_q       <= 1'b0;
      fill_unowned_q       <= 1'b0;
      load_unowned_q       <= 1'b0;
    end else begin
      logic [RING_SECTORS-1:0] owned;
      owned = owned_q;
      double_owner_q <= 1'b0;
      free_unowned_q <= 1'b0;
      fill_unowned_q <= 1'b0;
      load_unowned_q <= 1'b0;

      if (fch_rng_fill_valid && !owned[region_step(
              fch_rng_fill_word.sector,
              (SECTOR_W+4)'(fch_rng_fill_word.index[3:1]),
              fch_rng_fill_word.plane
          )]) begin
        fill_unowned_q <= 1'b1;
      end
      if (fch_rng_load_valid) begin
        for (int unsigned i = 0; i < 32'(fch_rng_load_request.sectors); i++) begin
          if (!owned[region_step(
                  fch_rng_load_request.sector, (SECTOR_W+4)'(i), fch_rng_load_request.plane
              )]) begin
            load_unowned_q <= 1'b1;
          end
        end
      end

      if (free_fire) begin
        logic [SECTOR_W-1:0] start;
        start = region_base[free_plane] + shadow_tail_offset_q[free_plane];
        for (int unsigned i = 0; i < 32'(free_total); i++) begin
          if (!owned[region_step(start, (SECTOR_W+4)'(i), free_plane)]) free_unowned_q <= 1'b1;
          owned[region_step(start, (SECTOR_W+4)'(i), free_plane)] = 1'b0;
        end
        shadow_tail_offset_q[free_plane] <= region_step(
            start, (SECTOR_W + 4)'(free_total), free_plane
        ) - region_base[free_plane];
      end

      if (alloc_fire) begin
        for (int unsigned i = 0; i < 32'(fch_rng_alloc_sectors); i++) begin
          if (owned[region_step(rng_fch_alloc_sector, (SECTOR_W+4)'(i), fch_rng_alloc_plane)]) begin
            double_owner_q <= 1'b1;
          end
          owned[region_step(rng_fch_alloc_sector, (SECTOR_W+4)'(i), fch_rng_alloc_plane)] = 1'b1;
        end
      end
      owned_q <= owned;
    end
  end

  // Sector ownership
  a_sector_single_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !double_owner_q)
  else $error("ring sector allocated while still in use");

  a_free_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !free_unowned_q)
  else $error("ring retirement freed a sector that was not allocated");

  a_fill_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_unowned_q)
  else $error("ring fill into a sector that is not allocated");

  a_load_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !load_unowned_q)
  else $error("ring load from a sector that is not allocated");

  // Region split
  // Regions must be whole bank rows, so that a record wrapping at a region end
  // keeps every word in the bank its position implies.
  a_region_split :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_start |-> (luma_sectors[1:0] == 2'b00)
                    && (luma_sectors <= (SECTOR_W + 1)'(RING_SECTORS)))
  else $error("ring luma region not a multiple of four sectors");

  // Region counts
  a_alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> ((SECTOR_W + 1)'(fch_rng_alloc_sectors) <= free[fch_rng_alloc_plane]))
  else $error("ring allocation past the region size");

  a_used_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_fire |-> ((SECTOR_W + 2)'(free_total) + (SECTOR_W + 2)'(free[free_plane])
                     <= (SECTOR_W + 2)'(region_size[free_plane])))
  else $error("ring used count underflow");

  a_alloc_sectors :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_rng_alloc_valid |-> (fch_rng_alloc_sectors != '0)
                              && (fch_rng_alloc_sectors <= SECTORS_W'(MAX_SECTORS)))
  else $error("ring allocation of an impossible sector count");

  a_alloc_sector_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) fch_rng_alloc_valid |-> in_region(
      region_base, region_end, fch_rng_alloc_plane, rng_fch_alloc_sector
  ))
  else $error("ring head outside its region");

  // Allocation only into rows the plane owns, never the one being freed
  a_alloc_row_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_fire |-> (fch_rng_alloc_row >= rng_fch_tail_row[fch_rng_alloc_plane])
                     && ({1'b0, fch_rng_alloc_row} < alloc_row_limit)
                     && !(free_fire && (free_plane == fch_rng_alloc_plane)
                          && (fch_rng_alloc_row == rng_fch_tail_row[free_plane])))
  else $error("ring allocation for a row outside the owned slots");

  // Retirement only behind the window, from the tail
  a_free_behind_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_rng_free_valid |-> (fch_rng_free_upto < rng_fch_window_first[free_plane]))
  else $error("ring retirement of a row inside the window");

  for (genvar plane = 0; plane < 2; plane++) begin : g_tail
    a_free_from_tail :
    assert property (@(posedge clk) disable iff (!rst_n || job_start)
        free_fire && (free_plane == plane[0])
        |=> (rng_fch_tail_row[plane] == $past(
        rng_fch_tail_row[plane]
    ) + 1'b1))
    else $error("ring retirement not from the tail");
  end

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_rng_free_valid && !rng_fch_free_ready |=> fch_rng_free_valid
                                                  && $stable(
      fch_rng_free_plane
  ) && $stable(
      fch_rng_free_upto
  ))
  else $error("ring free request dropped before ready");

  // Fill and load addresses
  a_fill_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) fch_rng_fill_valid |-> in_region(
      region_base, region_end, fch_rng_fill_word.plane, fch_rng_fill_word.sector
  ) && (fch_rng_fill_word.index < WORD_INDEX_W'(MAX_WORDS)))
  else $error("ring fill word outside its region");

  a_load_in_region :
  assert property (@(posedge clk) disable iff (!rst_n) fch_rng_load_valid |-> in_region(
      region_base, region_end, fch_rng_load_request.plane, fch_rng_load_request.sector
  ) && (fch_rng_load_request.sectors != '0) &&
      (fch_rng_load_request.sectors <= SECTORS_W'(MAX_SECTORS)))
  else $error("ring load outside its region");

  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_rng_fill_valid && !rng_fch_fill_ready |=> fch_rng_fill_valid
                                                  && $stable(
      fch_rng_fill_word
  ))
  else $error("ring fill dropped before ready");

  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_rng_load_valid && !rng_fch_load_ready |=> fch_rng_load_valid
                                                  && $stable(
      fch_rng_load_request
  ))
  else $error("ring load request dropped before ready");

  // Fill queue
  // The ready seen by the fetch engine is the queue's room alone
  a_fill_ready_from_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      rng_fch_fill_ready == (accept && (fill_count != 2'(FILL_QUEUE_DEPTH))))
  else $error("ring fill ready not taken from the fill queue");

  // Words reach the banks in the order they were accepted. Every last word
  // gives one written pulse, in the cycle after its bank write.
  typedef struct packed {
    logic [SECTOR_W:0] word;
    logic              last;
  } fill_shadow_t;

  fill_shadow_t fill_shadow_q[$];
  logic fill_order_q;
  logic [2:0] lasts_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_shadow_q.delete();
      fill_order_q <= 1'b0;
      lasts_open_q <= '0;
    end else begin
      fill_order_q <= 1'b0;
      if (fill_write) begin
        if (fill_shadow_q.size() == 0 || fill_shadow_q[0].word != {fill_row, fill_bank}
            || fill_shadow_q[0].last != fill_last) begin
          fill_order_q <= 1'b1;
        end
        if (fill_shadow_q.size() != 0) void'(fill_shadow_q.pop_front());
      end
      if (fch_rng_fill_valid && rng_fch_fill_ready) begin
        fill_shadow_q.push_back('{
                                {
                                  region_step
                                  (
                                      fch_rng_fill_word.sector,
                                      (
                                      SECTOR_W + 4
                                      )'(
                                      fch_rng_fill_word.index[3:1]
                                      ),
                                      fch_rng_fill_word.plane
                                  ),
                                  fch_rng_fill_word.index[0]
                                },
                                fch_rng_fill_word.last});
      end
      lasts_open_q <= lasts_open_q + 3'(fch_rng_fill_valid && rng_fch_fill_ready
          && fch_rng_fill_word.last) - 3'(rng_fch_fill_written);
    end
  end

  a_fill_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) !fill_order_q)
  else $error("ring fill word written out of order");

  a_fill_written_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_write && fill_last |=> rng_fch_fill_written)
  else $error("ring last fill word written without a written pulse");

  a_fill_written_only :
  assert property (@(posedge clk) disable iff (!rst_n) rng_fch_fill_written |-> $past(
      fill_write && fill_last
  ))
  else $error("ring written pulse without a last word written");

  a_fill_written_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lasts_open_q <= 3'(FILL_QUEUE_DEPTH + 1)) && (!rng_fch_fill_written || lasts_open_q != '0))
  else $error("ring written pulses do not match the last words accepted");

  // Words written since their sector was handed out. A load is accepted only
  // once every word of its record is in the banks, so none of its quad reads
  // comes before a fill write, and a lookup inside the window reports a
  // record present only from then on.
  logic [RING_SECTORS-1:0] written_q[2];
  logic [1:0] index_plane_q;
  logic load_unwritten;
  logic present_unwritten;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q     <= '{default: '0};
      index_plane_q <= '0;
    end else begin
      logic [RING_SECTORS-1:0] written[2];
      logic [SECTOR_W-1:0] sector;
      written = written_q;
      index_plane_q <= {index_plane_q[0], fch_rng_index_rd_plane};
      if (job_start) begin
        written = '{default: '0};
      end else if (alloc_fire) begin
        for (int unsigned i = 0; i < 32'(fch_rng_alloc_sectors); i++) begin
          sector = region_step(rng_fch_alloc_sector, (SECTOR_W + 4)'(i), fch_rng_alloc_plane);
          written[0][sector] = 1'b0;
          written[1][sector] = 1'b0;
        end
      end
      if (fill_write) written[fill_bank[0]][{fill_row, fill_bank[2:1]}] = 1'b1;
      written_q <= written;
    end
  end

  always_comb begin
    logic [SECTOR_W-1:0] sector;
    load_unwritten = 1'b0;
    sector = '0;
    if (fch_rng_load_valid && rng_fch_load_ready) begin
      for (int unsigned i = 0; i < 32'(fch_rng_load_request.sectors); i++) begin
        sector = region_step(fch_rng_load_request.sector, (SECTOR_W + 4)'(i),
                             fch_rng_load_request.plane);
        if (!written_q[0][sector] || !written_q[1][sector]) load_unwritten = 1'b1;
      end
    end
  end

  always_comb begin
    logic [SECTOR_W-1:0] sector;
    present_unwritten = 1'b0;
    sector = '0;
    if (rng_fch_index_rd_valid && index_rd_in_window && index_rd_state == ENTRY_PRESENT) begin
      for (int unsigned i = 0; i < 32'(index_rd_sectors); i++) begin
        sector = region_step(index_rd_sector, (SECTOR_W + 4)'(i), index_plane_q[1]);
        if (!written_q[0][sector] || !written_q[1][sector]) present_unwritten = 1'b1;
      end
    end
  end

  a_load_reads_written :
  assert property (@(posedge clk) disable iff (!rst_n) !load_unwritten)
  else $error("ring load accepted before every word of its record was written");

  a_present_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !present_unwritten)
  else $error("ring lookup reports a record present before its last word is written");

  // Banks
  a_fill_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) fill_wait |-> fill_write)
  else $error("ring fill refused twice in a row");

  a_quads_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      &quad_grant |-> ((quad_banks[0] & quad_banks[1]) == '0))
  else $error("two loads granted the same bank");

  for (genvar unit = 0; unit < DECOMPRESSORS; unit++) begin : g_unit
    a_fill_bank_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        fill_write && quad_grant[unit] |-> !quad_banks[unit][fill_bank])
    else $error("fill and load granted the same bank");

    a_quad_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        rng_dcp_word_valid[unit] && !rng_dcp_word[unit].last
        |=> !rng_dcp_word_valid[unit]
            || (rng_dcp_word[unit].index == $past(
        rng_dcp_word[unit].index
    ) + 1'b1))
    else $error("ring quads out of order");
  end

  // Corrected word count
  logic [CORRECTED_W-1:0] words_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) words_loaded_q <= '0;
    else words_loaded_q <= CORRECTED_W'(QUAD_WORDS * $countones(rng_dcp_word_valid));
  end

  a_corrected_words_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) rng_job_ecc_corrected <= words_loaded_q)
  else $error("ring counted more corrected words than it loaded");

  // This is the backlog of a count drained one word per cycle, held at the
  // 1,023 where a 10-bit one saturates. The cover keeps a test that loads
  // corrected words that fast for that long.
  logic [10:0] corrected_backlog_q;
  logic [10:0] corrected_backlog_next;

  assign corrected_backlog_next = corrected_backlog_q + 11'(rng_job_ecc_corrected)
      - 11'(corrected_backlog_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) corrected_backlog_q <= '0;
    else if (corrected_backlog_next > 11'd1023) corrected_backlog_q <= 11'd1023;
    else corrected_backlog_q <= corrected_backlog_next;
  end

  c_corrected_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) corrected_backlog_q == 11'd1023);

  // Index read latency
  a_index_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      fch_rng_index_rd_valid |-> ##2 rng_fch_index_rd_valid)
  else $error("ring index result late");

  // Windows move only forward and only on a demand read of their plane
  logic [1:0][ROW_W-1:0] window_first_q;
  logic [1:0] window_demand_q;
  logic job_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_first_q  <= '0;
      window_demand_q <= '0;
      job_start_q     <= 1'b0;
    end else begin
      window_first_q <= rng_fch_window_first;
      job_start_q    <= job_start;
      for (int plane = 0; plane < 2; plane++) begin
        window_demand_q[plane] <= fch_rng_index_rd_valid && fch_rng_index_rd_demand
            && (fch_rng_index_rd_plane == 1'(plane));
      end
    end
  end

  for (genvar plane = 0; plane < 2; plane++) begin : g_window
    a_window_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_start_q || (rng_fch_window_first[plane] >= window_first_q[plane]))
    else $error("ring window moved backwards");

    a_window_on_demand :
    assert property (@(posedge clk) disable iff (!rst_n)
        job_start_q || window_demand_q[plane]
        || (rng_fch_window_first[plane] == window_first_q[plane]))
    else $error("ring window moved without a demand read");
  end

  a_index_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) rng_fch_index_rd_valid |-> $past(
      fch_rng_index_rd_valid, 2
  ))
  else $error("ring index result without a request");

endmodule

bind bdn_ring bdn_ring_check u_ring_check (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .job_start              (job_start),
    .luma_sectors           (job_desc.luma_sectors),
    .fch_rng_index_rd_valid (fch_rng_index_rd_valid),
    .fch_rng_index_rd_demand(fch_rng_index_rd_demand),
    .fch_rng_index_rd_plane (fch_rng_index_rd_pos.plane),
    .rng_fch_index_rd_valid (rng_fch_index_rd_valid),
    .index_rd_in_window     (rng_fch_index_rd_result.in_window),
    .index_rd_state         (rng_fch_index_rd_result.entry.state),
    .index_rd_sector        (rng_fch_index_rd_result.entry.sector),
    .index_rd_sectors       (rng_fch_index_rd_result.entry.header.sectors),
    .rng_fch_window_first   (rng_fch_window_first),
    .rng_fch_tail_row       (rng_fch_tail_row),
    .fch_rng_alloc_valid    (fch_rng_alloc_valid),
    .fch_rng_alloc_plane    (fch_rng_alloc_plane),
    .fch_rng_alloc_row      (fch_rng_alloc_row),
    .fch_rng_alloc_sectors  (fch_rng_alloc_sectors),
    .rng_fch_alloc_ready    (rng_fch_alloc_ready),
    .rng_fch_alloc_sector   (rng_fch_alloc_sector),
    .fch_rng_free_valid     (fch_rng_free_valid),
    .fch_rng_free_plane     (fch_rng_free_plane),
    .fch_rng_free_upto      (fch_rng_free_upto),
    .rng_fch_free_ready     (rng_fch_free_ready),
    .fch_rng_fill_valid     (fch_rng_fill_valid),
    .fch_rng_fill_word      (fch_rng_fill_word),
    .rng_fch_fill_ready     (rng_fch_fill_ready),
    .rng_fch_fill_written   (rng_fch_fill_written),
    .fch_rng_load_valid     (fch_rng_load_valid),
    .fch_rng_load_request   (fch_rng_load_request),
    .rng_fch_load_ready     (rng_fch_load_ready),
    .rng_dcp_word_valid     (rng_dcp_word_valid),
    .rng_dcp_word           (rng_dcp_word),
    .rng_job_ecc_corrected  (rng_job_ecc_corrected),
    .region_end             (region_end_q),
    .region_size            (region_size_q),
    .free                   (u_alloc.free_q),
    .free_fire              (u_alloc.free_fire),
    .free_total             (u_alloc.free_total),
    .accept                 (accept_q),
    .fill_count             (u_fill_queue.count_q),
    .fill_write             (fill_write),
    .fill_bank              (fill_head.bank),
    .fill_row               (fill_head.row),
    .fill_last              (fill_head.last),
    .fill_wait              (fill_wait_q),
    .quad_grant             (quad_grant),
    .quad_banks             (quad_banks)
);
