// Assertions bound to bdn_compressor

// Assertions sample rst_n through disable iff, which is not a flop
/* verilator lint_off SYNCASYNCNET */

module bdn_compressor_check
  import bdn_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apt_cmp_valid,
    input tile_xfer_t                   apt_cmp_xfer,
    input logic                         cmp_apt_ready,
    input logic                         cmp_wre_valid,
    input record_word_t                 cmp_wre_word,
    input logic                         wre_cmp_ready,
    input logic                         cmp_job_idle,
    input logic         [TILE_ROWS-1:0] lane_done
);

  // A reset that is already low at time zero gives the simulator no edge to
  // act on, so the reset checks start from the second edge in reset
  /* verilator lint_off PROCASSINIT */
  logic reset_held_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) reset_held_q <= !rst_n;

  // Input handshake
  property valid_held(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  assert_input_held :
  assert property (valid_held(apt_cmp_valid, cmp_apt_ready));

  assert_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apt_cmp_valid && !cmp_apt_ready |=> $stable(
      apt_cmp_xfer
  ));

  // Output handshake
  assert_output_held :
  assert property (valid_held(cmp_wre_valid, wre_cmp_ready));

  assert_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_wre_valid && !wre_cmp_ready |=> $stable(
      cmp_wre_word
  ));

  // No transfer in reset
  assert_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held_q |-> !cmp_apt_ready && !cmp_wre_valid);

  // Tile framing on the input
  logic [$clog2(TILE_XFERS)-1:0] input_xfer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) input_xfer_q <= '0;
    else if (apt_cmp_valid && cmp_apt_ready) begin
      input_xfer_q <= apt_cmp_xfer.last ? '0 : input_xfer_q + 1'b1;
    end
  end

  assert_input_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apt_cmp_valid && !apt_cmp_xfer.invalidate
                   |-> apt_cmp_xfer.last == (input_xfer_q == '1));

  assert_invalidate_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apt_cmp_valid && apt_cmp_xfer.invalidate
                   |-> apt_cmp_xfer.last && input_xfer_q == '0);

  // Lanes in lockstep
  assert_lanes_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) lane_done == '0 || lane_done == '1);

  // Record length and header
  logic [WORD_INDEX_W-1:0] output_word_q;
  tile_header_t output_header_q;
  tile_pos_t output_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_word_q <= '0;
      output_header_q <= '0;
      output_pos_q <= '0;
    end else if (cmp_wre_valid && wre_cmp_ready) begin
      output_word_q <= cmp_wre_word.last ? '0 : output_word_q + 1'b1;
      output_header_q <= cmp_wre_word.header;
      output_pos_q <= cmp_wre_word.pos;
    end
  end

  logic [WORD_INDEX_W-1:0] output_last_index;

  assign output_last_index = (cmp_wre_word.header.mode == MODE_INVALID) ? '0
                           : WORD_INDEX_W'({cmp_wre_word.header.sectors - 1'b1, 1'b1});

  assert_record_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid |-> cmp_wre_word.last == (output_word_q == output_last_index));

  assert_record_header_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid && output_word_q != '0
                   |-> cmp_wre_word.header == output_header_q && cmp_wre_word.pos == output_pos_q);

  assert_header_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid |-> ^cmp_wre_word.header == 1'b0
                                     && cmp_wre_word.header.reserved == '0);

  assert_sectors_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid && cmp_wre_word.header.mode != MODE_INVALID
                   |-> cmp_wre_word.header.sectors != '0
                       && cmp_wre_word.header.sectors <= SECTORS_W'(MAX_SECTORS));

  assert_invalid_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cmp_wre_valid && cmp_wre_word.header.mode == MODE_INVALID
                   |-> cmp_wre_word.header.sectors == '0 && cmp_wre_word.data == '0);

  assert_busy_after_input :
  assert property (@(posedge clk) disable iff (!rst_n) apt_cmp_valid && cmp_apt_ready |=> !cmp_job_idle);

  assert_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) cmp_job_idle |-> !cmp_wre_valid);

endmodule

bind bdn_compressor bdn_compressor_check u_bdn_compressor_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .apt_cmp_valid(apt_cmp_valid),
    .apt_cmp_xfer (apt_cmp_xfer),
    .cmp_apt_ready(cmp_apt_ready),
    .cmp_wre_valid(cmp_wre_valid),
    .cmp_wre_word (cmp_wre_word),
    .wre_cmp_ready(wre_cmp_ready),
    .cmp_job_idle (cmp_job_idle),
    .lane_done    (lane_done)
);
