// Handshake, beat count, fault-record and tile time properties of bdn_decompressor

/* verilator lint_off UNUSEDSIGNAL */
// Bound to every port, only some fields matter here
/* verilator lint_off SYNCASYNCNET */
// The assertions sample the reset that the design uses asynchronously
module bdn_decompressor_check
  import bdn_pkg::*;
(
    input logic                                                     clk,
    input logic                                                     rst_n,
    input job_desc_t                                                job_desc,
    input logic                                                     fch_dcp_valid,
    input dispatch_t                                                fch_dcp_dispatch,
    input logic                                                     dcp_fch_ready,
    input logic                                                     rng_dcp_word_valid,
    input load_word_t                                               rng_dcp_word,
    input logic                                                     fch_dcp_word_valid,
    input load_word_t                                               fch_dcp_word,
    input logic                                                     dcp_fch_load_done,
    input logic                                                     dcp_fch_mark_valid,
    input logic                                                     dcp_fch_verify_valid,
    input verify_request_t                                          dcp_fch_verify,
    input logic                                                     fch_dcp_verify_ready,
    input logic                                                     dcp_job_fault_valid,
    input fault_record_t                                            dcp_job_fault,
    input logic                                                     job_dcp_fault_ready,
    input logic                                                     dcp_apt_valid,
    input read_beat_t                                               dcp_apt_beat,
    input logic                                                     apt_dcp_ready,
    input logic                                                     dcp_job_idle,
    // Parsers, residual queues and wavefront
    input logic                                                     load_active_q,
    input logic            [TILE_ROWS-1:0]                          tile_take,
    input logic            [TILE_ROWS-1:0]                          residual_valid,
    input logic            [TILE_ROWS-1:0]                          residual_pop,
    input logic            [TILE_ROWS-1:0][$clog2(TILE_COLS/2)-1:0] lane_pair_index,
    input logic            [TILE_ROWS-1:0]                          recon_slot_q,
    input logic            [          1:0][                    2:0] slot_old_users_q
);

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset checks start from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  // Beats of the tile at the head of the output
  logic [4:0] beat_count_q;
  logic [4:0] tile_beats;
  logic [3:0] loads_open_q;

  assign tile_beats = job_desc.depth10 ? 5'd16 : 5'd8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
    end else if (dcp_apt_valid && apt_dcp_ready) begin
      beat_count_q <= dcp_apt_beat.last ? '0 : beat_count_q + 1'b1;
    end
  end

  // Loads dispatched and not yet finished
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loads_open_q <= '0;
    end else begin
      loads_open_q <= loads_open_q
          + 4'(fch_dcp_valid && dcp_fch_ready && !fch_dcp_dispatch.shared &&
               fch_dcp_dispatch.source != SOURCE_CONCEAL)
          - 4'(dcp_fch_load_done);
    end
  end

  // Handshakes hold
  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_apt_valid && !apt_dcp_ready |=> dcp_apt_valid && $stable(
      dcp_apt_beat
  ))
  else $error("output beat dropped or changed under backpressure");

  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_job_fault_valid && !job_dcp_fault_ready |=> dcp_job_fault_valid && $stable(
      dcp_job_fault
  ))
  else $error("fault record dropped or changed before it was taken");

  assume property (@(posedge clk) disable iff (!rst_n)
      fch_dcp_valid && !dcp_fch_ready |=> fch_dcp_valid && $stable(
      fch_dcp_dispatch
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_fch_verify_valid && !fch_dcp_verify_ready |=> dcp_fch_verify_valid && $stable(
      dcp_fch_verify
  ))
  else $error("verify request dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_fch_verify_valid |-> dcp_fch_verify.sectors >= SECTORS_W'(1) &&
      dcp_fch_verify.sectors <= SECTORS_W'(MAX_SECTORS))
  else $error("verify request of %0d sectors", dcp_fch_verify.sectors);

  // Beat count per tile
  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_apt_valid && apt_dcp_ready |-> dcp_apt_beat.last == (beat_count_q == tile_beats - 1'b1))
  else $error("tile ended after %0d beats", beat_count_q + 1);

  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_apt_valid && job_desc.depth10 |-> dcp_apt_beat.samples[BEAT_SAMPLES-1:BEAT_SAMPLES/2] == '0)
  else $error("10-bit beat carries samples in its upper half");

  // Record words only inside a load, on one port at a time
  assert property (@(posedge clk) disable iff (!rst_n) !(rng_dcp_word_valid && fch_dcp_word_valid))
  else $error("record words on both ports");

  assert property (@(posedge clk) disable iff (!rst_n)
      rng_dcp_word_valid || fch_dcp_word_valid |-> loads_open_q != '0)
  else $error("record word with no load open");

  assert property (@(posedge clk) disable iff (!rst_n)
      rng_dcp_word_valid && rng_dcp_word.last |-> rng_dcp_word.index < 2'(QUADS))
  else $error("quad index out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      fch_dcp_word_valid && fch_dcp_word.last |-> fch_dcp_word.index < 2'(QUADS))
  else $error("quad index out of range");

  // Fault records are never recovered here, and the idle flag is honest
  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_job_fault_valid |-> !dcp_job_fault.recovered && dcp_job_fault.cause != CAUSE_NONE)
  else $error("malformed fault record");

  assert property (@(posedge clk) disable iff (!rst_n)
      dcp_job_idle |-> !dcp_apt_valid && !dcp_job_fault_valid && !dcp_fch_mark_valid &&
      !dcp_fch_verify_valid && loads_open_q == '0)
  else $error("idle with work outstanding");

  // Tile time. From the take of a tile's row 0, or from the last cycle in
  // which a record load or the output held the unit, to the last pair of its
  // last row, at most TILE_CYCLES_MAX cycles pass. One tile is timed at a
  // time, and the tiles still ahead of it in the wavefront are counted down
  // first. The property is the one of dv/formal/decompressor_bound.
  localparam int unsigned TILE_CYCLES_MAX = 28;
  localparam int unsigned PAIRS = TILE_COLS / 2;

  logic       tile_finish;
  logic       output_hold;
  logic       tile_held;
  logic [3:0] tiles_open_q;
  logic       timing_q;
  logic [3:0] timing_ahead_q;
  logic [7:0] timing_count_q;

  assign tile_finish = residual_pop[TILE_ROWS-1] && lane_pair_index[TILE_ROWS-1] == $clog2(
      PAIRS
  )'(PAIRS - 1);
  assign output_hold = residual_valid[0] && lane_pair_index[0] == '0 &&
                       slot_old_users_q[recon_slot_q[0]] != '0;
  assign tile_held = load_active_q || output_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles_open_q   <= '0;
      timing_q       <= 1'b0;
      timing_ahead_q <= '0;
      timing_count_q <= '0;
    end else begin
      tiles_open_q <= tiles_open_q + 4'(tile_take[0]) - 4'(tile_finish);
      if (timing_q) begin
        if (tile_finish && timing_ahead_q == '0) timing_q <= 1'b0;
        if (tile_finish) timing_ahead_q <= timing_ahead_q - 1'b1;
        if (tile_held) timing_count_q <= '0;
        else if (timing_count_q != '1) timing_count_q <= timing_count_q + 1'b1;
      end else if (tile_take[0]) begin
        timing_q       <= 1'b1;
        timing_ahead_q <= tiles_open_q - 4'(tile_finish);
        timing_count_q <= '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      timing_q |-> timing_count_q <= 8'(TILE_CYCLES_MAX))
  else
    $error(
        "tile not reconstructed within %0d cycles of its take or the last hold", TILE_CYCLES_MAX
    );

  // Dispatch to last beat. A dispatch is timed from its handshake to the last
  // beat of its tile, and every cycle in which a load waited for a quad, or
  // the output held a beat, raises the limit by one. One dispatch is timed at
  // a time, and the tiles ahead of it in the output are counted down first.
  // The property is the one of dv/formal/decompressor_unit, which bounds it at
  // 4x2. The 32x4 limit is not proved, and sits well above the 65 cycles seen
  // in the unit bench.
  localparam int unsigned DISPATCH_CYCLES_MAX = 96;

  logic       dispatch_fire;
  logic       dispatch_load;
  logic       record_word_valid;
  logic       record_word_last;
  logic       last_beat;
  logic       unit_held;
  logic       load_open_q;
  logic [3:0] dispatches_open_q;
  logic       dispatch_timing_q;
  logic [3:0] dispatch_ahead_q;
  logic [7:0] dispatch_count_q;

  assign dispatch_fire = fch_dcp_valid && dcp_fch_ready;
  assign dispatch_load = dispatch_fire && !fch_dcp_dispatch.shared &&
                         fch_dcp_dispatch.source != SOURCE_CONCEAL;
  assign record_word_valid = rng_dcp_word_valid || fch_dcp_word_valid;
  assign record_word_last = rng_dcp_word_valid ? rng_dcp_word.last : fch_dcp_word.last;
  assign last_beat = dcp_apt_valid && apt_dcp_ready && dcp_apt_beat.last;
  assign unit_held = (load_open_q && !record_word_valid) || (dcp_apt_valid && !apt_dcp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open_q       <= 1'b0;
      dispatches_open_q <= '0;
      dispatch_timing_q <= 1'b0;
      dispatch_ahead_q  <= '0;
      dispatch_count_q  <= '0;
    end else begin
      if (dispatch_load) load_open_q <= 1'b1;
      else if (record_word_valid && record_word_last) load_open_q <= 1'b0;
      dispatches_open_q <= dispatches_open_q + 4'(dispatch_fire) - 4'(last_beat);
      if (dispatch_timing_q) begin
        if (last_beat && dispatch_ahead_q == '0) dispatch_timing_q <= 1'b0;
        if (last_beat) dispatch_ahead_q <= dispatch_ahead_q - 1'b1;
        if (!unit_held && dispatch_count_q != '1) dispatch_count_q <= dispatch_count_q + 1'b1;
      end else if (dispatch_fire) begin
        dispatch_timing_q <= 1'b1;
        dispatch_ahead_q  <= dispatches_open_q - 4'(last_beat);
        dispatch_count_q  <= 8'd1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      dispatch_timing_q |-> dispatch_count_q <= 8'(DISPATCH_CYCLES_MAX))
  else
    $error(
        "last beat not out within %0d cycles of the dispatch and the holds since",
        DISPATCH_CYCLES_MAX
    );

  // Record checks redone here from the format rules, on the record as the
  // load delivered it. A CRC fault or a verify request is only raised for a
  // record that fails them, so an intact record raises none of the two.
  localparam int unsigned RECORD_BITS = MAX_WORDS * WORD_W;

  function automatic int unsigned record_field(input logic [RECORD_BITS-1:0] bits,
                                               input int unsigned start, input int unsigned width);
    int unsigned value = 0;
    for (int unsigned b = 0; b < width; b++) begin
      if (start + b < RECORD_BITS && bits[start+b]) value = value | (1 << b);
    end
    return value;
  endfunction

  function automatic logic prefix_agrees(input logic [RECORD_BITS-1:0] bits,
                                         input tile_header_t header, input logic wide);
    int unsigned depth;
    int unsigned size;
    int unsigned length;
    logic raw_lengths;
    depth = wide ? 10 : 8;
    size = PREFIX_W;
    raw_lengths = 1'b1;
    for (int unsigned r = 0; r < TILE_ROWS; r++) begin
      length = record_field(bits, r * LENGTH_W, LENGTH_W);
      unique case (header.mode)
        MODE_CONSTANT: if (length != 0) return 1'b0;
        MODE_RAW: if (length != TILE_COLS * depth) return 1'b0;
        MODE_COMPRESSED:
        if (length < TILE_COLS || length > TILE_COLS * (UNARY_MAX + depth)) return 1'b0;
        default: return 1'b0;
      endcase
      if (length != TILE_COLS * depth) raw_lengths = 1'b0;
      size = size + length;
    end

    // A compressed record is shorter than the raw size, so raw lengths disagree
    if (header.mode == MODE_COMPRESSED) begin
      return !raw_lengths && (size + SECTOR_BITS - 1) / SECTOR_BITS == 32'(header.sectors);
    end
    if (header.mode == MODE_RAW) return 32'(header.sectors) == (wide ? 6 : 5);
    return header.sectors == SECTORS_W'(1);
  endfunction

  function automatic logic crc_agrees(input logic [RECORD_BITS-1:0] bits,
                                      input tile_header_t header, input tile_pos_t pos,
                                      input logic [TAG_W-1:0] tag);
    logic [15:0] crc;
    logic feedback;
    crc = 16'hffff ^ {pos.plane, pos.row, pos.col} ^ {tag, 8'h00};
    for (int unsigned b = 0; b < 32'(header.sectors) * SECTOR_BITS && b < RECORD_BITS; b++) begin
      feedback = crc[15] ^ (bits[b] && (b < 48 || b > 63));
      crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return crc == 16'(record_field(bits, 48, 16));
  endfunction

  tile_pos_t load_pos_q;
  tile_header_t load_header_q;
  logic [TAG_W-1:0] load_tag_q;
  logic [MAX_WORDS-1:0][WORD_W-1:0] load_record_q;
  logic load_ring_q;
  logic record_prefix_ok[tile_pos_t];
  logic record_crc_ok[tile_pos_t];
  load_word_t load_word;
  logic load_word_valid;

  assign load_word_valid = load_ring_q ? rng_dcp_word_valid : fch_dcp_word_valid;
  assign load_word = load_ring_q ? rng_dcp_word : fch_dcp_word;

  // Each flag is set one cycle after a fault record or a verify request that
  // the checker's own record checks do not explain
  logic crc_fault_unexplained_q;
  logic verify_unexplained_q;

  always @(posedge clk) begin
    logic [MAX_WORDS-1:0][WORD_W-1:0] record;
    crc_fault_unexplained_q <= 1'b0;
    verify_unexplained_q <= 1'b0;
    if (!rst_n) begin
      record_prefix_ok.delete();
      record_crc_ok.delete();
    end else begin
      if (dcp_job_fault_valid && dcp_job_fault.cause == CAUSE_CRC) begin
        crc_fault_unexplained_q <= !(record_prefix_ok.exists(dcp_job_fault.pos) && record_prefix_ok[
                                     dcp_job_fault.pos] && !record_crc_ok[dcp_job_fault.pos]);
      end
      if (dcp_fch_verify_valid) begin
        verify_unexplained_q <=
            !(record_prefix_ok.exists(dcp_fch_verify.pos) && !record_prefix_ok[dcp_fch_verify.pos]);
      end
      if (fch_dcp_valid && dcp_fch_ready && !fch_dcp_dispatch.shared &&
          fch_dcp_dispatch.source != SOURCE_CONCEAL) begin
        load_pos_q <= fch_dcp_dispatch.pos;
        load_header_q <= fch_dcp_dispatch.header;
        load_tag_q <= job_desc.reference_tag;
        load_ring_q <= fch_dcp_dispatch.source == SOURCE_RING;
        load_record_q <= '0;
      end
      if (load_active_q && load_word_valid) begin
        record = load_record_q;
        for (int j = 0; j < QUAD_WORDS; j++) begin
          if (QUAD_WORDS * load_word.index + j < 2 * load_header_q.sectors &&
              QUAD_WORDS * load_word.index + j < MAX_WORDS) begin
            record[QUAD_WORDS*load_word.index+j] = load_word.data[j];
          end
        end
        load_record_q <= record;
        /* verilator lint_off BLKSEQ */
        // An associative array takes no nonblocking write, and it is read
        // above before this point in the same cycle
        if (load_word.last) begin
          record_prefix_ok[load_pos_q] = prefix_agrees(record, load_header_q, job_desc.depth10);
          record_crc_ok[load_pos_q] = crc_agrees(record, load_header_q, load_pos_q, load_tag_q);
        end
        /* verilator lint_on BLKSEQ */
      end
    end
  end

  assert_crc_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !crc_fault_unexplained_q)
  else $error("CRC fault raised for a record whose CRC agrees");

  assert_verify_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !verify_unexplained_q)
  else $error("verify request for a record whose prefix agrees with its header");

  // Reset
  assert property (@(posedge clk)
      !rst_n && reset_held_q |-> !dcp_fch_ready && !dcp_apt_valid && !dcp_job_fault_valid && !dcp_fch_mark_valid
      && !dcp_fch_verify_valid)
  else $error("valid output during reset");

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */

bind bdn_decompressor bdn_decompressor_check u_check (.*);
