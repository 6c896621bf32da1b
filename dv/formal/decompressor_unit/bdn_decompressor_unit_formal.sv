// Tile time of bdn_decompressor itself. Dispatches, record words, the fault
// and verify ports and the output are free under the interface's handshake
// rules, so records may be corrupt and the load and the output may hold the
// unit at will. One dispatch, chosen freely, is timed from its handshake to
// the last beat of its tile, and every cycle in which the load or the output
// held the unit adds one cycle to the bound.

module bdn_decompressor_unit_formal
  import bdn_pkg::*;
#(
    parameter int unsigned ROWS = TILE_ROWS,
    parameter int unsigned COLS = TILE_COLS,
    parameter int unsigned BITS = SAMPLE_W,
    parameter int unsigned DEPTH_NARROW = 8,
    parameter int unsigned DEPTH_WIDE = 10,
    parameter int unsigned K_START_NARROW = K_START_8,
    parameter int unsigned K_START_WIDE = K_START_10,
    parameter int unsigned K_MAX_NARROW = K_MAX_8,
    parameter int unsigned K_MAX_WIDE = K_MAX_10,
    parameter int unsigned ESCAPE = UNARY_MAX,
    parameter int unsigned BEAT_NARROW = BEAT_SAMPLES,
    parameter int unsigned BEAT_WIDE = BEAT_SAMPLES / 2,
    parameter int unsigned BOUND = 80
) (
    input logic                                   clk,
    input job_desc_t                              job_in,
    input logic                                   dispatch_valid,
    input dispatch_t                              dispatch_in,
    input logic                                   word_valid_in,
    input logic      [QUAD_WORDS-1:0]             ecc_in,
    input logic      [QUAD_WORDS-1:0][WORD_W-1:0] data_in,
    input logic                                   verify_ready,
    input logic                                   fault_ready,
    input logic                                   output_ready,
    input logic                                   track
);

  localparam int unsigned COUNT_W = 8;

  // Reset in the first cycle only, and one job throughout
  logic init_q = 1'b1;
  logic rst_n;
  job_desc_t job_q;

  assign rst_n = !init_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    if (init_q) job_q <= job_in;
  end

  // Dispatch handshake. A waiting dispatch stays as it is, and a decoded one
  // carries a sector count that the header check lets through.
  logic dispatch_ready;
  logic dispatch_fire;
  logic dispatch_new;
  logic dispatch_wait_q = 1'b0;
  dispatch_t dispatch_q;

  assign dispatch_fire = rst_n && dispatch_valid && dispatch_ready;
  assign dispatch_new  = !dispatch_in.shared && dispatch_in.source != SOURCE_CONCEAL;

  always_ff @(posedge clk) begin
    dispatch_wait_q <= rst_n && dispatch_valid && !dispatch_ready;
    dispatch_q <= dispatch_in;
  end

  always_comb begin
    if (dispatch_wait_q) assume (dispatch_valid && dispatch_in == dispatch_q);
    if (dispatch_valid && dispatch_new) begin
      assume (dispatch_in.header.sectors != '0);
      assume (dispatch_in.header.sectors <= SECTORS_W'(MAX_SECTORS));
    end
  end

  // Record load. The quads of a decoded dispatch come in order on the port
  // of its source, as many as its sectors fill, each whenever the source
  // likes.
  logic load_open_q = 1'b0;
  logic load_ring_q;
  logic [1:0] load_quad_q;
  logic [1:0] load_last_q;
  logic word_valid;
  load_word_t word;

  assign word_valid = load_open_q && word_valid_in;

  always_comb begin
    word.last = (load_quad_q == load_last_q);
    word.index = load_quad_q;
    word.ecc_double = ecc_in;
    word.data = data_in;
  end

  always_ff @(posedge clk) begin
    if (dispatch_fire && dispatch_new) begin
      load_open_q <= 1'b1;
      load_ring_q <= (dispatch_in.source == SOURCE_RING);
      load_quad_q <= '0;
      load_last_q <= 2'((dispatch_in.header.sectors - 1'b1) >> 1);
    end else if (word_valid) begin
      load_quad_q <= load_quad_q + 1'b1;
      if (word.last) load_open_q <= 1'b0;
    end
  end

  // Decompressor
  logic load_done;
  logic beat_valid;
  read_beat_t beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic mark_valid;
  tile_pos_t mark_pos;
  fault_cause_e mark_cause;
  logic verify_valid;
  verify_request_t verify;
  logic fault_valid;
  fault_record_t fault;
  logic idle;
  /* verilator lint_on UNUSEDSIGNAL */

  bdn_decompressor #(
      .COLS          (COLS),
      .ROWS          (ROWS),
      .SAMPLE_BITS   (BITS),
      .DEPTH_NARROW  (DEPTH_NARROW),
      .DEPTH_WIDE    (DEPTH_WIDE),
      .K_START_NARROW(K_START_NARROW),
      .K_START_WIDE  (K_START_WIDE),
      .K_MAX_NARROW  (K_MAX_NARROW),
      .K_MAX_WIDE    (K_MAX_WIDE),
      .ESCAPE        (ESCAPE),
      .BEAT_NARROW   (BEAT_NARROW),
      .BEAT_WIDE     (BEAT_WIDE)
  ) u_dcp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_q),
      .fch_dcp_valid       (rst_n && dispatch_valid),
      .fch_dcp_dispatch    (dispatch_in),
      .dcp_fch_ready       (dispatch_ready),
      .rng_dcp_word_valid  (word_valid && load_ring_q),
      .rng_dcp_word        (word),
      .fch_dcp_word_valid  (word_valid && !load_ring_q),
      .fch_dcp_word        (word),
      .dcp_fch_load_done   (load_done),
      .dcp_fch_mark_valid  (mark_valid),
      .dcp_fch_mark_pos    (mark_pos),
      .dcp_fch_mark_cause  (mark_cause),
      .dcp_fch_verify_valid(verify_valid),
      .dcp_fch_verify      (verify),
      .fch_dcp_verify_ready(verify_ready),
      .dcp_job_fault_valid (fault_valid),
      .dcp_job_fault       (fault),
      .job_dcp_fault_ready (fault_ready),
      .dcp_apt_valid       (beat_valid),
      .dcp_apt_beat        (beat),
      .apt_dcp_ready       (output_ready),
      .dcp_job_idle        (idle)
  );

  // Holds: a load that waits for its next quad, an output beat not taken
  logic held;
  logic last_beat;

  assign held = (load_open_q && !word_valid_in) || (beat_valid && !output_ready);
  assign last_beat = beat_valid && output_ready && beat.last;

  // Tiles dispatched and not yet out, and the one timed with those ahead of it
  logic [3:0] open_q = '0;
  logic timing_q = 1'b0;
  logic [3:0] ahead_q;
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      open_q <= open_q + 4'(dispatch_fire) - 4'(last_beat);
      if (timing_q) begin
        if (last_beat && ahead_q == '0) timing_q <= 1'b0;
        if (last_beat) ahead_q <= ahead_q - 1'b1;
        if (!held && count_q != '1) count_q <= count_q + 1'b1;
      end else if (dispatch_fire && track) begin
        timing_q <= 1'b1;
        ahead_q  <= open_q - 4'(last_beat);
        count_q  <= COUNT_W'(1);
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      assert (!timing_q || count_q <= COUNT_W'(BOUND));
      assert (!last_beat || open_q != '0);
    end
  end

  always_comb begin
    if (rst_n) cover (timing_q && last_beat && ahead_q == '0 && count_q == COUNT_W'(BOUND));
  end

endmodule
