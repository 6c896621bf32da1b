// Output buffer of two tiles and the beat sequencer. Tiles leave in dispatch
// order from a small queue of entries. A decoded tile releases a beat as soon
// as the lanes have written the row segment it covers, and a tile whose fault
// is already known sends concealment without waiting for its samples.

module bdn_decompressor_output
  import bdn_pkg::*;
#(
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned ROWS = TILE_ROWS,
    parameter int unsigned SAMPLE_BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    parameter int unsigned BEAT_NARROW = BEAT_SAMPLES,
    parameter int unsigned BEAT_WIDE = BEAT_SAMPLES / 2
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                                                       depth10,
    input  logic                                                       conceal_slverr,
    input  logic       [     2:0][      SAMPLE_W-1:0]                  conceal_value,
    input  logic       [     1:0]                                      slot_checked,
    input  logic       [     1:0]                                      slot_fault,
    input  logic       [     1:0]                                      slot_status_gen,
    input  logic       [ROWS-1:0]                                      lane_write,
    input  logic       [ROWS-1:0]                                      lane_slot,
    input  logic       [ROWS-1:0][$clog2(COLS/2)-1:0]                  lane_pair_index,
    input  logic       [ROWS-1:0][               1:0][SAMPLE_BITS-1:0] lane_pair,
    input  logic                                                       entry_valid,
    input  logic                                                       entry_decode,
    input  logic                                                       entry_slot,
    input  logic                                                       entry_chroma,
    input  logic                                                       entry_slverr,
    input  logic                                                       entry_gen,
    output logic                                                       entry_ready,
    output logic                                                       entry_done,
    output logic                                                       entry_done_decode,
    output logic                                                       entry_done_slot,
    output logic                                                       busy,
    output logic                                                       dcp_apt_valid,
    output read_beat_t                                                 dcp_apt_beat,
    input  logic                                                       apt_dcp_ready
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned PAIR_W = $clog2(COLS / 2);
  localparam int unsigned DONE_W = PAIR_W + 1;
  localparam int unsigned ENTRY_W = 5;
  localparam int unsigned ROW_INDEX_W = $clog2(ROWS);
  localparam int unsigned COLUMN_W = $clog2(COLS);
  localparam int unsigned BEATS_NARROW = ROWS * COLS / BEAT_NARROW;
  localparam int unsigned BEATS_WIDE = ROWS * COLS / BEAT_WIDE;
  localparam int unsigned ROW_BEATS_NARROW = COLS / BEAT_NARROW;
  localparam int unsigned ROW_BEATS_WIDE = COLS / BEAT_WIDE;
  localparam int unsigned BEAT_W = $clog2(BEATS_WIDE);
  localparam logic [SAMPLE_BITS-1:0] MASK_NARROW = SAMPLE_BITS'((1 << DEPTH_NARROW) - 1);
  localparam logic [SAMPLE_BITS-1:0] MASK_WIDE = SAMPLE_BITS'((1 << DEPTH_WIDE) - 1);

  // Sample buffer and row progress
  logic [SLOTS-1:0][ROWS-1:0][COLS-1:0][SAMPLE_BITS-1:0] sample_q;
  logic [SLOTS-1:0][ROWS-1:0][DONE_W-1:0] pairs_done_q;
  logic [SLOTS-1:0] recon_gen_q;

  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      if (lane_write[r]) begin
        sample_q[lane_slot[r]][r][2*lane_pair_index[r]]   <= lane_pair[r][0];
        sample_q[lane_slot[r]][r][2*lane_pair_index[r]+1] <= lane_pair[r][1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_done_q <= '0;
      recon_gen_q  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (lane_write[0] && lane_slot[0] == 1'(s) && lane_pair_index[0] == '0) begin
          recon_gen_q[s] <= !recon_gen_q[s];
        end
        for (int r = 0; r < ROWS; r++) begin
          if (lane_write[0] && lane_slot[0] == 1'(s) && lane_pair_index[0] == '0) begin
            pairs_done_q[s][r] <= (r == 0) ? DONE_W'(1) : '0;
          end else if (lane_write[r] && lane_slot[r] == 1'(s)) begin
            pairs_done_q[s][r] <= pairs_done_q[s][r] + 1'b1;
          end
        end
      end
    end
  end

  // Entry queue
  logic               head_valid;
  logic [ENTRY_W-1:0] head;
  logic               head_pop;
  logic               head_decode;
  logic               head_slot;
  logic               head_chroma;
  logic               head_slverr;
  logic               head_gen;
  logic               head_status;
  logic               head_samples;

  bdn_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_entries (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(entry_valid),
      .push_data ({entry_decode, entry_slot, entry_chroma, entry_slverr, entry_gen}),
      .push_ready(entry_ready),
      .pop_valid (head_valid),
      .pop_data  (head),
      .pop_ready (head_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      // Full is all we need from the queue
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign {head_decode, head_slot, head_chroma, head_slverr, head_gen} = head;

  // The slot's status and samples may still belong to the tile before
  assign head_status = slot_checked[head_slot] && slot_status_gen[head_slot] == head_gen;
  assign head_samples = recon_gen_q[head_slot] == head_gen;

  // Beat selection
  logic [BEAT_W-1:0] beat_q;
  logic [ROW_INDEX_W-1:0] beat_row;
  logic [COLUMN_W-1:0] beat_column;
  logic [DONE_W-1:0] beat_need;
  logic last_beat;
  logic concealed;
  logic beat_ready;
  logic out_valid_q;
  read_beat_t out_beat_q;
  logic out_load;
  read_beat_t beat;

  // Beat sizes and beats per row are powers of two
  always_comb begin
    if (depth10) begin
      beat_row = ROW_INDEX_W'(beat_q >> $clog2(ROW_BEATS_WIDE));
      beat_column = COLUMN_W'(beat_q & BEAT_W'(ROW_BEATS_WIDE - 1)) << $clog2(BEAT_WIDE);
      beat_need = DONE_W'(beat_column >> 1) + DONE_W'(BEAT_WIDE / 2);
      last_beat = (beat_q == BEAT_W'(BEATS_WIDE - 1));
    end else begin
      beat_row = ROW_INDEX_W'(beat_q >> $clog2(ROW_BEATS_NARROW));
      beat_column = COLUMN_W'(beat_q & BEAT_W'(ROW_BEATS_NARROW - 1)) << $clog2(BEAT_NARROW);
      beat_need = DONE_W'(beat_column >> 1) + DONE_W'(BEAT_NARROW / 2);
      last_beat = (beat_q == BEAT_W'(BEATS_NARROW - 1));
    end
  end

  assign concealed = !head_decode || slot_fault[head_slot];
  assign beat_ready = head_valid && (!head_decode || head_status && (slot_fault[head_slot] ||
                      head_samples && pairs_done_q[head_slot][beat_row] >= beat_need));
  assign out_load = beat_ready && (!out_valid_q || apt_dcp_ready);
  assign head_pop = out_load && last_beat;

  always_comb begin
    logic [SAMPLE_BITS-1:0] mask;
    mask = depth10 ? MASK_WIDE : MASK_NARROW;
    beat = '0;
    beat.last = last_beat;
    beat.slverr = head_slverr || (concealed && conceal_slverr);
    for (int i = 0; i < BEAT_NARROW; i++) begin
      if (!depth10 || i < BEAT_WIDE) begin
        if (concealed) begin
          if (!head_chroma) beat.samples[i] = SAMPLE_W'(SAMPLE_BITS'(conceal_value[0]) & mask);
          else beat.samples[i] = SAMPLE_W'(SAMPLE_BITS'(conceal_value[1+(i%2)]) & mask);
        end else begin
          beat.samples[i] = SAMPLE_W'(sample_q[head_slot][beat_row][beat_column+COLUMN_W'(i)]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (out_load) beat_q <= last_beat ? '0 : beat_q + 1'b1;
      if (out_load) out_valid_q <= 1'b1;
      else if (apt_dcp_ready) out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) out_beat_q <= beat;
  end

  assign dcp_apt_valid = out_valid_q;
  assign dcp_apt_beat = out_beat_q;
  assign entry_done = head_pop;
  assign entry_done_decode = head_decode;
  assign entry_done_slot = head_slot;
  assign busy = head_valid || out_valid_q;

endmodule
