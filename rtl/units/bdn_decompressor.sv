// Tile decompressor. Each dispatched record is loaded a quad per clock into
// one of two record slots and checked on the way in, and four lane parsers
// then read their substreams into residual FIFOs. Reconstruction runs as a
// wavefront with lane r one step behind lane r-1, and the output buffer
// returns tiles in dispatch order, with concealed and shared dispatches going
// straight to the output queue.

module bdn_decompressor
  import bdn_pkg::*;
#(
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned ROWS = TILE_ROWS,
    parameter int unsigned SAMPLE_BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    parameter int unsigned K_START_NARROW = K_START_8,
    parameter int unsigned K_START_WIDE = K_START_10,
    parameter int unsigned K_MAX_NARROW = K_MAX_8,
    parameter int unsigned K_MAX_WIDE = K_MAX_10,
    parameter int unsigned ESCAPE = UNARY_MAX,
    // Samples per output beat at each depth
    parameter int unsigned BEAT_NARROW = BEAT_SAMPLES,
    parameter int unsigned BEAT_WIDE = BEAT_SAMPLES / 2
) (
    input  logic            clk,
    input  logic            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only some job fields apply here, and the dispatch cause belongs to the fetch engine
    input  job_desc_t       job_desc,
    input  logic            fch_dcp_valid,
    input  dispatch_t       fch_dcp_dispatch,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            dcp_fch_ready,
    input  logic            rng_dcp_word_valid,
    input  load_word_t      rng_dcp_word,
    input  logic            fch_dcp_word_valid,
    input  load_word_t      fch_dcp_word,
    output logic            dcp_fch_load_done,
    output logic            dcp_fch_mark_valid,
    output tile_pos_t       dcp_fch_mark_pos,
    output fault_cause_e    dcp_fch_mark_cause,
    output logic            dcp_fch_verify_valid,
    output verify_request_t dcp_fch_verify,
    input  logic            fch_dcp_verify_ready,
    output logic            dcp_job_fault_valid,
    output fault_record_t   dcp_job_fault,
    input  logic            job_dcp_fault_ready,
    output logic            dcp_apt_valid,
    output read_beat_t      dcp_apt_beat,
    input  logic            apt_dcp_ready,
    output logic            dcp_job_idle
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned BIT_ADDR_W = LENGTH_W + 3;
  localparam int unsigned WORD_ADDR_W = BIT_ADDR_W - 7;
  localparam int unsigned PAIR_W = $clog2(COLS / 2);
  localparam int unsigned RESIDUAL_DEPTH = 8;
  localparam int unsigned RESIDUAL_W = 2 + 2 * SAMPLE_BITS;
  localparam int unsigned RESIDUAL_COUNT_W = $clog2(RESIDUAL_DEPTH + 1);
  localparam int unsigned USERS_W = 3;
  localparam int unsigned RAW_SECTORS_WIDE =
      (PREFIX_W + ROWS * COLS * DEPTH_WIDE + SECTOR_BITS - 1) / SECTOR_BITS;
  localparam int unsigned RECORD_WORDS = 2 * RAW_SECTORS_WIDE;

  logic depth10;

  assign depth10 = job_desc.depth10;

  // Slot state
  tile_pos_t    [SLOTS-1:0]              slot_pos_q;
  tile_header_t [SLOTS-1:0]              slot_header_q;
  logic         [SLOTS-1:0]              slot_ring_q;
  logic         [SLOTS-1:0][  TAG_W-1:0] slot_tag_q;
  logic         [SLOTS-1:0]              slot_live_q;
  logic         [SLOTS-1:0][USERS_W-1:0] slot_users_q;
  logic         [SLOTS-1:0]              slot_verify_q;
  logic         [SLOTS-1:0]              slot_checked_q;
  logic         [SLOTS-1:0]              slot_fault_q;
  fault_cause_e [SLOTS-1:0]              slot_cause_q;
  logic         [SLOTS-1:0]              slot_report_q;
  logic         [SLOTS-1:0]              slot_mark_q;
  logic         [SLOTS-1:0][   ROWS-1:0] slot_parsed_q;
  logic         [SLOTS-1:0][USERS_W-1:0] slot_old_users_q;
  logic         [SLOTS-1:0]              out_checked_q;
  logic         [SLOTS-1:0]              out_fault_q;
  logic         [SLOTS-1:0]              slot_gen_q;
  logic         [SLOTS-1:0]              out_gen_q;

  // Dispatch
  logic                                  decode_slot_q;
  logic                                  previous_valid_q;
  logic                                  previous_decode_q;
  logic                                  previous_slot_q;
  logic                                  previous_gen_q;
  logic                                  entry_gen;
  logic                                  load_active_q;
  logic                                  dispatch_fire;
  logic                                  dispatch_new;
  logic                                  dispatch_replay;
  logic                                  entry_ready;
  logic                                  entry_decode;
  logic                                  entry_slot;
  logic         [SLOTS-1:0]              slot_clear;

  // Ready rises a cycle after reset, so no dispatch is taken while in reset
  logic                                  running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  assign dcp_fch_ready = running_q && !load_active_q && entry_ready && !slot_live_q[decode_slot_q];
  assign dispatch_fire = fch_dcp_valid && dcp_fch_ready;
  assign dispatch_new = !fch_dcp_dispatch.shared && fch_dcp_dispatch.source != SOURCE_CONCEAL;
  assign dispatch_replay = fch_dcp_dispatch.shared && previous_valid_q && previous_decode_q;
  assign entry_decode = dispatch_new || dispatch_replay;
  assign entry_slot = dispatch_new ? decode_slot_q : previous_slot_q;
  assign entry_gen = dispatch_new ? !slot_gen_q[decode_slot_q] : previous_gen_q;

  always_comb begin
    slot_clear = '0;
    if (dispatch_fire && dispatch_new) slot_clear[decode_slot_q] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_slot_q     <= 1'b0;
      previous_valid_q  <= 1'b0;
      previous_decode_q <= 1'b0;
      previous_slot_q   <= 1'b0;
      previous_gen_q    <= 1'b0;
      slot_gen_q        <= '0;
    end else if (dispatch_fire) begin
      if (dispatch_new) begin
        decode_slot_q <= !decode_slot_q;
        slot_gen_q[decode_slot_q] <= !slot_gen_q[decode_slot_q];
      end
      previous_valid_q  <= 1'b1;
      previous_decode_q <= entry_decode;
      previous_slot_q   <= entry_slot;
      previous_gen_q    <= entry_gen;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_clear[s]) begin
        slot_pos_q[s] <= fch_dcp_dispatch.pos;
        slot_header_q[s] <= fch_dcp_dispatch.header;
        slot_ring_q[s] <= (fch_dcp_dispatch.source == SOURCE_RING);
        slot_tag_q[s] <= job_desc.reference_tag;
      end
    end
  end

  // Record load and checks
  logic                                                       load_first;
  logic                                                       load_slot;
  logic                                                       prefix_valid;
  logic                                                       prefix_slot;
  logic         [SLOTS-1:0][RECORD_WORDS-1:0][    WORD_W-1:0] slot_record;
  logic         [SLOTS-1:0][WORD_INDEX_W-1:0]                 slot_words;
  logic         [SLOTS-1:0][WORD_INDEX_W-1:0]                 slot_loaded;
  logic         [SLOTS-1:0][        ROWS-1:1][BIT_ADDR_W-1:0] slot_start;
  logic         [SLOTS-1:0][  BIT_ADDR_W-1:0]                 slot_total;
  logic         [SLOTS-1:0][   SECTORS_W-1:0]                 slot_verify_sectors;
  tile_mode_e   [SLOTS-1:0]                                   slot_mode;
  logic         [SLOTS-1:0][   SECTORS_W-1:0]                 slot_sectors;
  logic                                                       decide_valid;
  logic                                                       decide_slot;
  fault_cause_e                                               decide_cause;
  logic                                                       decide_verify;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_mode[s]    = slot_header_q[s].mode;
      slot_sectors[s] = slot_header_q[s].sectors;
    end
  end

  bdn_decompressor_load #(
      .COLS        (COLS),
      .ROWS        (ROWS),
      .DEPTH_NARROW(DEPTH_NARROW),
      .DEPTH_WIDE  (DEPTH_WIDE),
      .ESCAPE      (ESCAPE),
      .BIT_ADDR_W  (BIT_ADDR_W),
      .RECORD_WORDS(RECORD_WORDS)
  ) u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .depth10            (depth10),
      .load_start         (dispatch_fire && dispatch_new),
      .load_start_slot    (decode_slot_q),
      .load_start_ring    (fch_dcp_dispatch.source == SOURCE_RING),
      .load_start_sectors (fch_dcp_dispatch.header.sectors),
      .slot_pos           (slot_pos_q),
      .slot_mode          (slot_mode),
      .slot_sectors       (slot_sectors),
      .slot_tag           (slot_tag_q),
      .rng_dcp_word_valid (rng_dcp_word_valid),
      .rng_dcp_word       (rng_dcp_word),
      .fch_dcp_word_valid (fch_dcp_word_valid),
      .fch_dcp_word       (fch_dcp_word),
      .dcp_fch_load_done  (dcp_fch_load_done),
      .load_active        (load_active_q),
      .load_first         (load_first),
      .load_slot          (load_slot),
      .prefix_valid       (prefix_valid),
      .prefix_slot        (prefix_slot),
      .slot_record        (slot_record),
      .slot_words         (slot_words),
      .slot_loaded        (slot_loaded),
      .slot_start         (slot_start),
      .slot_total         (slot_total),
      .slot_verify_sectors(slot_verify_sectors),
      .decide_valid       (decide_valid),
      .decide_slot        (decide_slot),
      .decide_cause       (decide_cause),
      .decide_verify      (decide_verify)
  );

  // Parsers
  logic [ ROWS-1:0]                                   parse_slot_q;
  logic [ ROWS-1:0]                                   done_slot_q;
  logic [SLOTS-1:0][            ROWS-1:0]             parse_pending_q;
  logic [ ROWS-1:0]                                   tile_take;
  logic [ ROWS-1:0][      BIT_ADDR_W-1:0]             fetch_addr;
  logic [ ROWS-1:0]                                   fetch_next;
  logic [ ROWS-1:0][                 2:0][WORD_W-1:0] fetch_words;
  logic [ ROWS-1:0]                                   pair_ready;
  logic [ ROWS-1:0]                                   pair_valid;
  logic [ ROWS-1:0][      RESIDUAL_W-1:0]             pair_data;
  logic [ ROWS-1:0]                                   row_done;
  logic [ ROWS-1:0]                                   row_length_ok;
  logic [ ROWS-1:0][      BIT_ADDR_W-1:0]             row_end;
  logic [ ROWS-1:0]                                   residual_valid;
  logic [ ROWS-1:0][      RESIDUAL_W-1:0]             residual;
  logic [ ROWS-1:0]                                   residual_pop;
  logic [ ROWS-1:0][RESIDUAL_COUNT_W-1:0]             residual_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_slot_q    <= '0;
      done_slot_q     <= '0;
      parse_pending_q <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (tile_take[r]) begin
          parse_slot_q[r] <= !parse_slot_q[r];
          parse_pending_q[parse_slot_q[r]][r] <= 1'b0;
        end
        if (row_done[r]) done_slot_q[r] <= !done_slot_q[r];
      end
      // Parsing starts before the load ends. Lane 0 starts at the prefix end,
      // and the other lanes once the first quad has given their offsets.
      if (load_first) parse_pending_q[load_slot][0] <= 1'b1;
      if (prefix_valid) parse_pending_q[prefix_slot][ROWS-1:1] <= '1;
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_parse
    logic                   slot;
    logic                   fetch_slot;
    logic [WORD_ADDR_W-1:0] word_index;
    logic [ BIT_ADDR_W-1:0] start;
    logic [ BIT_ADDR_W-1:0] finish;

    assign slot = parse_slot_q[r];
    assign fetch_slot = fetch_next[r] ? slot : !slot;
    assign word_index = fetch_addr[r][BIT_ADDR_W-1:7];

    // Words past the loaded record read as zero
    always_comb begin
      for (int j = 0; j < 3; j++) begin
        logic [WORD_ADDR_W-1:0] index;
        index = word_index + WORD_ADDR_W'(j);
        fetch_words[r][j] = '0;
        for (int w = 0; w < RECORD_WORDS; w++) begin
          if (index == WORD_ADDR_W'(w) && WORD_INDEX_W'(w) < slot_words[fetch_slot]) begin
            fetch_words[r][j] = slot_record[fetch_slot][w];
          end
        end
      end
    end

    if (r == 0) begin : g_first
      assign start = BIT_ADDR_W'(PREFIX_W);
    end else begin : g_rest
      assign start = slot_start[slot][r];
    end
    if (r == ROWS - 1) begin : g_last
      assign finish = slot_total[done_slot_q[r]];
    end else begin : g_inner
      assign finish = slot_start[done_slot_q[r]][r+1];
    end
    assign row_length_ok[r] = (row_end[r] == finish);

    assign pair_ready[r] = (residual_count[r] <= RESIDUAL_COUNT_W'(RESIDUAL_DEPTH - 2));

    // A lane waits for the three words it fetches, at its start and as it goes
    logic [WORD_ADDR_W-1:0] parse_word;
    logic [WORD_ADDR_W-1:0] words_needed;
    logic [WORD_ADDR_W-1:0] start_words_needed;
    logic                   record_ready;
    logic                   start_ready;

    assign words_needed = parse_word + WORD_ADDR_W'(3);
    assign record_ready = (WORD_ADDR_W'(slot_loaded[!slot]) >= words_needed) ||
                          (slot_loaded[!slot] >= slot_words[!slot]);
    assign start_words_needed = start[BIT_ADDR_W-1:7] + WORD_ADDR_W'(3);
    assign start_ready = (WORD_ADDR_W'(slot_loaded[slot]) >= start_words_needed) ||
                         (slot_loaded[slot] >= slot_words[slot]);

    bdn_decompressor_parser #(
        .BIT_ADDR_W    (BIT_ADDR_W),
        .COLS          (COLS),
        .SAMPLE_BITS   (SAMPLE_BITS),
        .DEPTH_NARROW  (DEPTH_NARROW),
        .DEPTH_WIDE    (DEPTH_WIDE),
        .K_START_NARROW(K_START_NARROW),
        .K_START_WIDE  (K_START_WIDE),
        .K_MAX_NARROW  (K_MAX_NARROW),
        .K_MAX_WIDE    (K_MAX_WIDE),
        .ESCAPE        (ESCAPE)
    ) u_parser (
        .clk(clk),
        .rst_n(rst_n),
        .depth10(depth10),
        .tile_valid(parse_pending_q[slot][r] && start_ready),
        .tile_start(start),
        .tile_mode(slot_header_q[slot].mode),
        .tile_duplicate(slot_header_q[slot].mode == MODE_CONSTANT &&
                        slot_pos_q[slot].plane == PLANE_LUMA),
        .tile_chroma(slot_pos_q[slot].plane == PLANE_CHROMA),
        .tile_take(tile_take[r]),
        .fetch_addr(fetch_addr[r]),
        .fetch_next(fetch_next[r]),
        .fetch_words(fetch_words[r]),
        .parse_word(parse_word),
        .record_ready(record_ready),
        .pair_ready(pair_ready[r]),
        .pair_valid(pair_valid[r]),
        .pair_literal(pair_data[r][RESIDUAL_W-1]),
        .pair_chroma(pair_data[r][RESIDUAL_W-2]),
        .pair_value0(pair_data[r][SAMPLE_BITS-1:0]),
        .pair_value1(pair_data[r][2*SAMPLE_BITS-1:SAMPLE_BITS]),
        .row_done(row_done[r]),
        .row_end(row_end[r])
    );

    bdn_fifo #(
        .WIDTH(RESIDUAL_W),
        .DEPTH(RESIDUAL_DEPTH)
    ) u_residuals (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(pair_valid[r]),
        .push_data (pair_data[r]),
        /* verilator lint_off PINCONNECTEMPTY */
        // The parser stalls on the count, so the FIFO never refuses a pair
        .push_ready(),
        /* verilator lint_on PINCONNECTEMPTY */
        .pop_valid (residual_valid[r]),
        .pop_data  (residual[r]),
        .pop_ready (residual_pop[r]),
        .count     (residual_count[r])
    );
  end

  // Faults: decision, then consumed lengths at row end
  logic [SLOTS-1:0] fault_raise;
  fault_cause_e [SLOTS-1:0] fault_raise_cause;
  logic [SLOTS-1:0] fault_raise_verify;
  logic report_order_q;
  logic report_slot;
  logic mark_slot;
  logic verify_slot;
  logic verify_wait_q;
  logic verify_slot_q;

  always_comb begin
    fault_raise = '0;
    fault_raise_cause = {SLOTS{CAUSE_LENGTH}};
    fault_raise_verify = '0;
    for (int r = 0; r < ROWS; r++) begin
      if (row_done[r] && !row_length_ok[r]) fault_raise[done_slot_q[r]] = 1'b1;
    end
    if (decide_valid && decide_cause != CAUSE_NONE) begin
      fault_raise[decide_slot] = 1'b1;
      fault_raise_cause[decide_slot] = decide_cause;
      fault_raise_verify[decide_slot] = decide_verify;
    end
  end

  assign report_slot = slot_report_q[report_order_q] ? report_order_q : !report_order_q;
  assign mark_slot   = slot_mark_q[0] ? 1'b0 : 1'b1;

  // A verify request waiting for ready keeps the port, even when the other
  // slot raises one meanwhile
  assign verify_slot = verify_wait_q ? verify_slot_q : !slot_verify_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verify_wait_q <= 1'b0;
      verify_slot_q <= 1'b0;
    end else begin
      verify_wait_q <= dcp_fch_verify_valid && !fch_dcp_verify_ready;
      verify_slot_q <= verify_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_checked_q <= '0;
      slot_fault_q   <= '0;
      slot_cause_q   <= {SLOTS{CAUSE_NONE}};
      slot_report_q  <= '0;
      slot_mark_q    <= '0;
      slot_verify_q  <= '0;
      report_order_q <= 1'b0;
    end else begin
      if (|fault_raise && !(|slot_report_q)) report_order_q <= fault_raise[0] ? 1'b0 : 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_clear[s]) begin
          slot_checked_q[s] <= 1'b0;
          slot_fault_q[s]   <= 1'b0;
          slot_cause_q[s]   <= CAUSE_NONE;
        end else begin
          if (decide_valid && decide_slot == 1'(s)) slot_checked_q[s] <= 1'b1;
          if (fault_raise[s] && !slot_fault_q[s]) begin
            slot_fault_q[s]  <= 1'b1;
            slot_cause_q[s]  <= fault_raise_cause[s];
            slot_report_q[s] <= !fault_raise_verify[s];
            slot_verify_q[s] <= fault_raise_verify[s];
            slot_mark_q[s]   <= slot_ring_q[s];
          end
        end
        if (dcp_job_fault_valid && job_dcp_fault_ready && report_slot == 1'(s)) begin
          slot_report_q[s] <= 1'b0;
        end
        if (dcp_fch_mark_valid && mark_slot == 1'(s)) slot_mark_q[s] <= 1'b0;
        if (dcp_fch_verify_valid && fch_dcp_verify_ready && verify_slot == 1'(s)) begin
          slot_verify_q[s] <= 1'b0;
        end
      end
    end
  end

  assign dcp_job_fault_valid = |slot_report_q;
  assign dcp_job_fault.recovered = 1'b0;
  assign dcp_job_fault.cause = slot_cause_q[report_slot];
  assign dcp_job_fault.tag = slot_tag_q[report_slot];
  assign dcp_job_fault.pos = slot_pos_q[report_slot];
  assign dcp_fch_mark_valid = |slot_mark_q;
  assign dcp_fch_mark_pos = slot_pos_q[mark_slot];
  assign dcp_fch_mark_cause = slot_cause_q[mark_slot];
  assign dcp_fch_verify_valid = |slot_verify_q;
  assign dcp_fch_verify.pos = slot_pos_q[verify_slot];
  assign dcp_fch_verify.sectors = slot_verify_sectors[verify_slot];

  // Reconstruction wavefront
  logic [ROWS-1:1] wave_q;
  logic [ROWS-1:0] lane_active;
  logic step;
  logic [ROWS-1:0] recon_slot_q;
  logic [ROWS-1:0][PAIR_W-1:0] lane_pair_index;
  logic [ROWS-1:0][1:0][SAMPLE_BITS-1:0] lane_pair;
  logic [ROWS-1:0][1:0][SAMPLE_BITS-1:0] lane_left;
  logic [ROWS-1:0][1:0][SAMPLE_BITS-1:0] above_q;
  logic [ROWS-1:0][1:0][SAMPLE_BITS-1:0] above_left_q;

  // Lane 0 starts a tile only once the output has let go of the slot's last tile
  assign lane_active = {
    wave_q,
    residual_valid[0] && (lane_pair_index[0] != '0 || slot_old_users_q[recon_slot_q[0]] == '0)
  };
  assign step = &(~wave_q | residual_valid[ROWS-1:1]);
  assign residual_pop = step ? lane_active : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wave_q       <= '0;
      recon_slot_q <= '0;
      above_q      <= '0;
      above_left_q <= '0;
    end else begin
      if (step) wave_q <= lane_active[ROWS-2:0];
      for (int r = 0; r < ROWS; r++) begin
        if (residual_pop[r] && lane_pair_index[r] == PAIR_W'(COLS / 2 - 1)) begin
          recon_slot_q[r] <= !recon_slot_q[r];
        end
        if (step && r > 0) begin
          above_q[r]      <= lane_pair[r-1];
          above_left_q[r] <= lane_left[r-1];
        end
      end
    end
  end

  for (genvar r = 0; r < ROWS; r++) begin : g_lane
    bdn_decompressor_lane #(
        .FIRST_ROW   (r == 0),
        .COLS        (COLS),
        .SAMPLE_BITS (SAMPLE_BITS),
        .DEPTH_NARROW(DEPTH_NARROW),
        .DEPTH_WIDE  (DEPTH_WIDE)
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .depth10        (depth10),
        .chroma         (residual[r][RESIDUAL_W-2]),
        .step           (step),
        .active         (lane_active[r]),
        .pair_literal   (residual[r][RESIDUAL_W-1]),
        .pair_value0    (residual[r][SAMPLE_BITS-1:0]),
        .pair_value1    (residual[r][2*SAMPLE_BITS-1:SAMPLE_BITS]),
        .above_pair     (above_q[r]),
        .above_left_pair(above_left_q[r]),
        .pair_index     (lane_pair_index[r]),
        .sample_pair    (lane_pair[r]),
        .left_pair      (lane_left[r])
    );
  end

  // Output
  logic entry_done;
  logic entry_done_decode;
  logic entry_done_slot;
  logic output_busy;

  bdn_decompressor_output #(
      .COLS        (COLS),
      .ROWS        (ROWS),
      .SAMPLE_BITS (SAMPLE_BITS),
      .DEPTH_NARROW(DEPTH_NARROW),
      .DEPTH_WIDE  (DEPTH_WIDE),
      .BEAT_NARROW (BEAT_NARROW),
      .BEAT_WIDE   (BEAT_WIDE)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .depth10          (depth10),
      .conceal_slverr   (job_desc.conceal_slverr),
      .conceal_value    (job_desc.conceal_value),
      .slot_checked     (out_checked_q),
      .slot_fault       (out_fault_q),
      .slot_status_gen  (out_gen_q),
      .lane_write       (residual_pop),
      .lane_slot        (recon_slot_q),
      .lane_pair_index  (lane_pair_index),
      .lane_pair        (lane_pair),
      .entry_valid      (dispatch_fire),
      .entry_decode     (entry_decode),
      .entry_slot       (entry_slot),
      .entry_chroma     (fch_dcp_dispatch.pos.plane == PLANE_CHROMA),
      .entry_slverr     (fch_dcp_dispatch.slverr),
      .entry_gen        (entry_gen),
      .entry_ready      (entry_ready),
      .entry_done       (entry_done),
      .entry_done_decode(entry_done_decode),
      .entry_done_slot  (entry_done_slot),
      .busy             (output_busy),
      .dcp_apt_valid    (dcp_apt_valid),
      .dcp_apt_beat     (dcp_apt_beat),
      .apt_dcp_ready    (apt_dcp_ready)
  );

  // Slot lifetime. A record slot is reused once its rows are parsed and its
  // faults are out, while the output slot of the same index may still hold
  // the tile before it, counted apart in slot_old_users_q.
  logic [SLOTS-1:0] users_add;
  logic [SLOTS-1:0] users_remove;
  logic [SLOTS-1:0] users_remove_old;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      users_add[s] = dispatch_fire && entry_decode && entry_slot == 1'(s);
      users_remove[s] = entry_done && entry_done_decode && entry_done_slot == 1'(s);
      users_remove_old[s] = users_remove[s] && slot_old_users_q[s] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_live_q      <= '0;
      slot_users_q     <= '0;
      slot_old_users_q <= '0;
      slot_parsed_q    <= '0;
      out_checked_q    <= '0;
      out_fault_q      <= '0;
      out_gen_q        <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_clear[s]) begin
          slot_old_users_q[s] <= slot_users_q[s] - USERS_W'(users_remove[s]);
          slot_users_q[s]     <= USERS_W'(1);
        end else begin
          if (users_remove_old[s]) slot_old_users_q[s] <= slot_old_users_q[s] - 1'b1;
          if (users_add[s] && !(users_remove[s] && !users_remove_old[s])) begin
            slot_users_q[s] <= slot_users_q[s] + 1'b1;
          end else if (users_remove[s] && !users_remove_old[s] && !users_add[s]) begin
            slot_users_q[s] <= slot_users_q[s] - 1'b1;
          end
        end

        for (int r = 0; r < ROWS; r++) begin
          if (slot_clear[s]) slot_parsed_q[s][r] <= 1'b0;
          else if (row_done[r] && done_slot_q[r] == 1'(s)) slot_parsed_q[s][r] <= 1'b1;
        end

        if (slot_clear[s]) slot_live_q[s] <= 1'b1;
        else if (&slot_parsed_q[s] && slot_checked_q[s] && !slot_report_q[s] && !slot_mark_q[s] &&
                 !slot_verify_q[s] && slot_old_users_q[s] == '0) begin
          slot_live_q[s] <= 1'b0;
        end

        // The output follows the record slot's status once the older tile is gone
        if (slot_old_users_q[s] == '0 && slot_live_q[s]) begin
          out_checked_q[s] <= slot_checked_q[s];
          out_fault_q[s]   <= slot_fault_q[s];
          out_gen_q[s]     <= slot_gen_q[s];
        end
      end
    end
  end

  assign dcp_job_idle = !(|slot_live_q) && !output_busy && !load_active_q;

endmodule
