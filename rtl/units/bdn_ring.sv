// Ring tier. Prefetched records sit in eight SECDED banks split into a luma
// and a chroma region, with the tile index and windows beside them. Fill
// words wait in a two-entry queue, and its head shares the banks with the
// quad loads of the two decompressors, where loads go first unless the head
// was turned away in the cycle before. Loaded quads leave three cycles after
// the request: accept, bank read, then correction and routing.

module bdn_ring
  import bdn_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // The ring reads the region split and the window sizes only
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_desc_t                                    job_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                         job_start,
    input  logic                                         fch_rng_index_rd_valid,
    input  tile_pos_t                                    fch_rng_index_rd_pos,
    input  logic                                         fch_rng_index_rd_demand,
    output logic                                         rng_fch_index_rd_valid,
    output index_result_t                                rng_fch_index_rd_result,
    input  logic                                         fch_rng_index_wr_valid,
    input  tile_pos_t                                    fch_rng_index_wr_pos,
    input  index_entry_t                                 fch_rng_index_wr_entry,
    input  logic                                         fch_rng_index_wr_walk,
    output logic          [              1:0][ROW_W-1:0] rng_fch_window_first,
    output logic          [              1:0][ROW_W-1:0] rng_fch_tail_row,
    input  logic                                         fch_rng_alloc_valid,
    input  logic                                         fch_rng_alloc_plane,
    input  logic          [        ROW_W-1:0]            fch_rng_alloc_row,
    input  logic          [    SECTORS_W-1:0]            fch_rng_alloc_sectors,
    output logic                                         rng_fch_alloc_ready,
    output logic          [     SECTOR_W-1:0]            rng_fch_alloc_sector,
    input  logic                                         fch_rng_free_valid,
    input  logic                                         fch_rng_free_plane,
    input  logic          [        ROW_W-1:0]            fch_rng_free_upto,
    output logic                                         rng_fch_free_ready,
    input  logic                                         fch_rng_fill_valid,
    input  fill_word_t                                   fch_rng_fill_word,
    output logic                                         rng_fch_fill_ready,
    output logic                                         rng_fch_fill_written,
    input  logic                                         fch_rng_load_valid,
    input  load_request_t                                fch_rng_load_request,
    output logic                                         rng_fch_load_ready,
    output logic          [DECOMPRESSORS-1:0]            rng_dcp_word_valid,
    output load_word_t    [DECOMPRESSORS-1:0]            rng_dcp_word,
    output logic          [  CORRECTED_W-1:0]            rng_job_ecc_corrected
);

  localparam int unsigned FILL_QUEUE_DEPTH = 2;

  typedef struct packed {
    logic [2:0]             bank;
    logic [BANK_ADDR_W-1:0] row;
    logic [CODE_W-1:0]      code;
    logic                   last;
  } fill_entry_t;

  logic [1:0][SECTOR_W:0] region_end_q;
  logic [1:0][SECTOR_W:0] region_size_q;

  logic alc_idx_free_valid;
  logic [SLOT_W-1:0] alc_idx_free_slot;

  logic fill_plane;
  logic [SECTOR_W:0] fill_sum;
  // Only the bank row bits of the wrapped sector are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SECTOR_W:0] fill_sector;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] fill_sector_low;
  fill_entry_t fill_push;
  logic fill_room;
  logic fill_fire;
  logic fill_head_valid;
  fill_entry_t fill_head;
  logic fill_write;
  logic fill_wait_q;
  logic fill_written_q;
  logic accept_q;

  logic [DECOMPRESSORS-1:0] load_request_valid;
  logic [DECOMPRESSORS-1:0] load_request_ready;
  logic [DECOMPRESSORS-1:0] quad_valid;
  logic [DECOMPRESSORS-1:0][RING_BANKS-1:0] quad_banks;
  logic [DECOMPRESSORS-1:0][RING_BANKS-1:0][BANK_ADDR_W-1:0] quad_rows;
  logic [DECOMPRESSORS-1:0][2:0] quad_first_bank;
  logic [DECOMPRESSORS-1:0][QUAD_WORDS-1:0] quad_words;
  logic [DECOMPRESSORS-1:0][1:0] quad_index;
  logic [DECOMPRESSORS-1:0] quad_last;
  logic [DECOMPRESSORS-1:0] quad_grant;
  logic load_first_q;
  logic [RING_BANKS-1:0] banks_taken;

  logic [RING_BANKS-1:0] bank_enable;
  logic [RING_BANKS-1:0] bank_write;
  logic [RING_BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [RING_BANKS-1:0][WORD_W-1:0] bank_read_data;
  logic [RING_BANKS-1:0] bank_read_single;
  logic [RING_BANKS-1:0] bank_read_double;

  logic [DECOMPRESSORS-1:0] read_valid_s2;
  logic [DECOMPRESSORS-1:0][2:0] read_first_bank_s2;
  logic [DECOMPRESSORS-1:0][QUAD_WORDS-1:0] read_words_s2;
  logic [DECOMPRESSORS-1:0][1:0] read_index_s2;
  logic [DECOMPRESSORS-1:0] read_last_s2;
  load_word_t [DECOMPRESSORS-1:0] read_quad_s2;
  logic [DECOMPRESSORS-1:0][QUAD_WORDS-1:0] read_single_s2;
  logic [DECOMPRESSORS-1:0][QUAD_WORDS-1:0] word_single_q;
  logic [CORRECTED_W-1:0] word_corrected;

  logic [DECOMPRESSORS-1:0] word_valid_q;
  load_word_t [DECOMPRESSORS-1:0] word_q;
  logic [CORRECTED_W-1:0] corrected_count_q;

  // Ports accept from the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) accept_q <= 1'b0;
    else accept_q <= 1'b1;
  end

  // Region geometry
  // The geometry is registered off the descriptor to keep the subtract out of
  // the wrap compares. It follows the descriptor one cycle late, so the
  // allocator takes its starting head and free count from the descriptor
  // itself at job_start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_end_q  <= '0;
      region_size_q <= '0;
    end else begin
      region_end_q[PLANE_LUMA]    <= job_desc.luma_sectors;
      region_size_q[PLANE_LUMA]   <= job_desc.luma_sectors;
      region_end_q[PLANE_CHROMA]  <= (SECTOR_W + 1)'(RING_SECTORS);
      region_size_q[PLANE_CHROMA] <= (SECTOR_W + 1)'(RING_SECTORS) - job_desc.luma_sectors;
    end
  end

  // Allocation and retirement
  bdn_ring_alloc u_alloc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .accept               (accept_q),
      .job_start            (job_start),
      .luma_sectors         (job_desc.luma_sectors),
      .region_end           (region_end_q),
      .region_size          (region_size_q),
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

  // Tile index and windows
  bdn_ring_index u_index (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .window_rows            (job_desc.window_rows),
      .trailing_rows          (job_desc.trailing_rows),
      .job_start              (job_start),
      .fch_rng_index_rd_valid (fch_rng_index_rd_valid),
      .fch_rng_index_rd_pos   (fch_rng_index_rd_pos),
      .fch_rng_index_rd_demand(fch_rng_index_rd_demand),
      .rng_fch_index_rd_valid (rng_fch_index_rd_valid),
      .rng_fch_index_rd_result(rng_fch_index_rd_result),
      .fch_rng_index_wr_valid (fch_rng_index_wr_valid),
      .fch_rng_index_wr_pos   (fch_rng_index_wr_pos),
      .fch_rng_index_wr_entry (fch_rng_index_wr_entry),
      .fch_rng_index_wr_walk  (fch_rng_index_wr_walk),
      .rng_fch_window_first   (rng_fch_window_first),
      .alc_idx_free_valid     (alc_idx_free_valid),
      .alc_idx_free_slot      (alc_idx_free_slot)
  );

  // Fill address and code
  // The wrap takes away a whole number of bank rows, so the bank comes from
  // the low bits alone.
  assign fill_plane = fch_rng_fill_word.plane;
  assign fill_sum = {1'b0, fch_rng_fill_word.sector}
      + (SECTOR_W + 1)'(fch_rng_fill_word.index[3:1]);
  assign fill_sector = (fill_sum >= region_end_q[fill_plane]) ? fill_sum - region_size_q[fill_plane]
      : fill_sum;
  assign fill_sector_low = fch_rng_fill_word.sector[1:0] + fch_rng_fill_word.index[2:1];
  assign fill_push.bank = {fill_sector_low, fch_rng_fill_word.index[0]};
  assign fill_push.row = fill_sector[SECTOR_W-1:2];
  assign fill_push.code = secded_encode(fch_rng_fill_word.data);
  assign fill_push.last = fch_rng_fill_word.last;

  // Fill queue
  // The ready the fetch engine sees is the queue's room, taken from its count
  // flops, so the bank arbitration stays off the fetch engine's event path.
  assign rng_fch_fill_ready = accept_q && fill_room;
  assign fill_fire = fch_rng_fill_valid && rng_fch_fill_ready;

  bdn_fifo #(
      .WIDTH($bits(fill_entry_t)),
      .DEPTH(FILL_QUEUE_DEPTH)
  ) u_fill_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fill_fire),
      .push_data (fill_push),
      .push_ready(fill_room),
      .pop_valid (fill_head_valid),
      .pop_data  (fill_head),
      .pop_ready (fill_write),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Load engines
  for (genvar unit = 0; unit < DECOMPRESSORS; unit++) begin : g_load
    assign load_request_valid[unit] = fch_rng_load_valid
        && (fch_rng_load_request.target == unit[0]);

    bdn_ring_load u_load (
        .clk            (clk),
        .rst_n          (rst_n),
        .accept         (accept_q),
        .region_end     (region_end_q),
        .region_size    (region_size_q),
        .request_valid  (load_request_valid[unit]),
        .request        (fch_rng_load_request),
        .request_ready  (load_request_ready[unit]),
        .quad_valid     (quad_valid[unit]),
        .quad_banks     (quad_banks[unit]),
        .quad_rows      (quad_rows[unit]),
        .quad_first_bank(quad_first_bank[unit]),
        .quad_words     (quad_words[unit]),
        .quad_index     (quad_index[unit]),
        .quad_last      (quad_last[unit]),
        .quad_grant     (quad_grant[unit])
    );
  end

  assign rng_fch_load_ready = load_request_ready[fch_rng_load_request.target];

  // Bank arbitration
  always_comb begin
    banks_taken = '0;
    quad_grant  = '0;
    if (fill_wait_q) banks_taken[fill_head.bank] = 1'b1;
    for (int unsigned rank = 0; rank < DECOMPRESSORS; rank++) begin
      logic unit;
      unit = (rank == 0) ? load_first_q : !load_first_q;
      if (quad_valid[unit] && ((quad_banks[unit] & banks_taken) == '0)) begin
        quad_grant[unit] = 1'b1;
        banks_taken = banks_taken | quad_banks[unit];
      end
    end
    fill_write = fill_head_valid && (fill_wait_q || !banks_taken[fill_head.bank]);
  end

  // One written pulse per record, in the cycle after its last word reaches the bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait_q    <= 1'b0;
      fill_written_q <= 1'b0;
      load_first_q   <= 1'b0;
    end else begin
      fill_wait_q    <= fill_head_valid && !fill_write;
      fill_written_q <= fill_write && fill_head.last;
      if (quad_valid[0] && quad_valid[1] && !(quad_grant[0] && quad_grant[1])) begin
        load_first_q <= !load_first_q;
      end
    end
  end

  assign rng_fch_fill_written = fill_written_q;

  // Banks
  for (genvar bank = 0; bank < RING_BANKS; bank++) begin : g_bank
    logic fill_hit;
    logic load0_hit;
    logic load1_hit;

    assign fill_hit = fill_write && (fill_head.bank == 3'(bank));
    assign load0_hit = quad_grant[0] && quad_banks[0][bank];
    assign load1_hit = quad_grant[1] && quad_banks[1][bank];
    assign bank_enable[bank] = fill_hit || load0_hit || load1_hit;
    assign bank_write[bank] = fill_hit;
    assign bank_addr[bank] = fill_hit ? fill_head.row : load0_hit ? quad_rows[0][bank]
        : quad_rows[1][bank];

    bdn_ring_bank u_bank (
        .clk        (clk),
        .enable     (bank_enable[bank]),
        .write      (bank_write[bank]),
        .addr       (bank_addr[bank]),
        .write_code (fill_head.code),
        .read_data  (bank_read_data[bank]),
        .read_single(bank_read_single[bank]),
        .read_double(bank_read_double[bank])
    );
  end

  // Bank read stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_s2 <= '0;
    else read_valid_s2 <= quad_grant;
  end

  for (genvar unit = 0; unit < DECOMPRESSORS; unit++) begin : g_read
    always_ff @(posedge clk) begin
      if (quad_grant[unit]) begin
        read_first_bank_s2[unit] <= quad_first_bank[unit];
        read_words_s2[unit]      <= quad_words[unit];
        read_index_s2[unit]      <= quad_index[unit];
        read_last_s2[unit]       <= quad_last[unit];
      end
    end
  end

  // Quad assembly
  // Words past the end of the record were never read, so they go out as zero
  // and their stale bank outputs are kept out of the ECC flags and counts.
  always_comb begin
    read_single_s2 = '0;
    for (int unsigned unit = 0; unit < DECOMPRESSORS; unit++) begin
      read_quad_s2[unit] = '0;
      read_quad_s2[unit].last = read_last_s2[unit];
      read_quad_s2[unit].index = read_index_s2[unit];
      for (int unsigned word = 0; word < QUAD_WORDS; word++) begin
        logic [2:0] bank;
        bank = read_first_bank_s2[unit] + 3'(word);
        if (read_words_s2[unit][word]) begin
          read_quad_s2[unit].data[word] = bank_read_data[bank];
          read_quad_s2[unit].ecc_double[word] = bank_read_double[bank];
          read_single_s2[unit][word] = read_valid_s2[unit] && bank_read_single[bank];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q  <= '0;
      word_single_q <= '0;
    end else begin
      word_valid_q  <= read_valid_s2;
      word_single_q <= read_single_s2;
    end
  end

  for (genvar unit = 0; unit < DECOMPRESSORS; unit++) begin : g_word
    always_ff @(posedge clk) begin
      if (read_valid_s2[unit]) word_q[unit] <= read_quad_s2[unit];
    end
  end

  assign rng_dcp_word_valid = word_valid_q;
  assign rng_dcp_word = word_q;

  // Corrected word count
  // The whole count goes to job control every cycle. Paced single-tile reads
  // at 8 bits load 1.25 words per cycle for as long as the codec keeps them
  // up, which no backlog drained one word per cycle can hold. The flags are
  // counted a cycle after the decode to keep the adder off the RAM path.
  always_comb begin
    word_corrected = '0;
    for (int unsigned unit = 0; unit < DECOMPRESSORS; unit++) begin
      for (int unsigned word = 0; word < QUAD_WORDS; word++) begin
        word_corrected = word_corrected + CORRECTED_W'(word_single_q[unit][word]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) corrected_count_q <= '0;
    else corrected_count_q <= word_corrected;
  end

  assign rng_job_ecc_corrected = corrected_count_q;

endmodule
