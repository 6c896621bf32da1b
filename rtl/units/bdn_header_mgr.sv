// Header manager. On the write side it collects the headers of acknowledged
// tiles into 16-byte lines of eight and hands each line to the write engine,
// holding back a line while an earlier write of the same line is unanswered.
// The read side is the header cache.

module bdn_header_mgr
  import bdn_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  job_desc_t      job_desc,
    input  logic           job_start,
    input  logic           job_drain,
    input  logic           job_abort,
    input  logic           wre_hdr_valid,
    input  data_ack_t      wre_hdr_ack,
    output logic           hdr_wre_ready,
    output logic           hdr_wre_valid,
    output header_line_t   hdr_wre_line,
    input  logic           wre_hdr_ready,
    input  logic           wre_hdr_done_valid,
    // A failed line has been logged by the write engine already
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           wre_hdr_done_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           fch_hdr_beat_valid,
    input  header_beat_t   fch_hdr_beat,
    input  logic           fch_hdr_lookup_valid,
    input  tile_pos_t      fch_hdr_lookup_pos,
    output logic           hdr_fch_lookup_valid,
    output header_lookup_t hdr_fch_lookup,
    output logic           hdr_job_fault_valid,
    output fault_record_t  hdr_job_fault,
    input  logic           job_hdr_fault_ready,
    output logic           hdr_job_idle
);

  localparam int unsigned HEADERS = 8;
  localparam int unsigned HEADER_W = $bits(tile_header_t);
  localparam int unsigned LINES = 4;
  localparam int unsigned LINE_PTR_W = 2;

  typedef struct packed {
    logic             plane;
    logic [ROW_W-1:0] row;
    logic [2:0]       group;
  } line_key_t;

  // Acknowledged headers
  logic ack_valid;
  data_ack_t ack;
  logic ack_take;
  logic ack_buffer_empty;
  line_key_t ack_key;
  logic ack_key_match;

  // Open line
  logic open_valid_q;
  line_key_t open_key_q;
  logic [HEADERS-1:0] open_mask_q;
  logic [HEADERS-1:0][HEADER_W-1:0] open_headers_q;
  logic flush_want;
  logic flush_fire;
  header_line_t flush_line;
  logic [BASE_W-1:0] flush_page;

  // Line to the write engine
  logic line_valid_q;
  header_line_t line_q;
  logic line_free;

  // Lines sent and not yet answered
  logic [LINES-1:0] sent_valid_q;
  line_key_t [LINES-1:0] sent_key_q;
  logic [LINE_PTR_W-1:0] sent_write_q;
  logic [LINE_PTR_W-1:0] sent_read_q;
  logic sent_full;
  logic sent_match;

  logic cache_idle;
  logic running_q;
  logic ack_buffer_ready;

  // Ports stay closed until the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // Acknowledged headers from the write engine
  bdn_skid #(
      .WIDTH($bits(data_ack_t))
  ) u_ack_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wre_hdr_valid && running_q),
      .in_data  (wre_hdr_ack),
      .in_ready (ack_buffer_ready),
      .out_valid(ack_valid),
      .out_data (ack),
      .out_ready(ack_take)
  );

  assign hdr_wre_ready = running_q && ack_buffer_ready;
  assign ack_buffer_empty = !ack_valid && ack_buffer_ready;
  assign ack_key = '{plane: ack.pos.plane, row: ack.pos.row, group: ack.pos.col[5:3]};
  assign ack_key_match = open_valid_q && (open_key_q == ack_key);

  // Flush rules
  always_comb begin
    sent_match = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      if (sent_valid_q[line] && (sent_key_q[line] == open_key_q)) sent_match = 1'b1;
    end
  end

  assign sent_full = (sent_valid_q == '1);
  assign line_free = !line_valid_q || wre_hdr_ready;
  assign flush_want = open_valid_q && ((open_mask_q == '1) || (ack_valid && !ack_key_match) ||
      ((job_drain || job_abort) && !ack_valid && !wre_hdr_valid));
  assign flush_fire = flush_want && line_free && !sent_full && !sent_match;
  assign ack_take = ack_valid && (flush_fire || !open_valid_q || ack_key_match);

  // Line address and strobes
  assign flush_page = job_desc.target_header_base[open_key_q.plane] +
      BASE_W'(open_key_q.row[ROW_W-1:5]);

  always_comb begin
    flush_line.addr = {flush_page, open_key_q.row[4:0], open_key_q.group, 4'h0};
    for (int header = 0; header < HEADERS; header++) begin
      flush_line.strb[2*header+:2] = {2{open_mask_q[header]}};
      flush_line.data[HEADER_W*header+:HEADER_W] =
          open_mask_q[header] ? open_headers_q[header] : '0;
    end
  end

  // Open line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q   <= 1'b0;
      open_key_q     <= '0;
      open_mask_q    <= '0;
      open_headers_q <= '0;
    end else begin
      if (flush_fire || ack_take) begin
        open_valid_q <= ack_take || (open_valid_q && !flush_fire);
      end
      if (ack_take && (flush_fire || !open_valid_q)) begin
        open_key_q                       <= ack_key;
        open_mask_q                      <= HEADERS'(1) << ack.pos.col[2:0];
        open_headers_q[ack.pos.col[2:0]] <= ack.header;
      end else if (ack_take) begin
        open_mask_q[ack.pos.col[2:0]]    <= 1'b1;
        open_headers_q[ack.pos.col[2:0]] <= ack.header;
      end else if (flush_fire) begin
        open_mask_q <= '0;
      end
    end
  end

  // Line register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
      line_q       <= '0;
    end else begin
      if (flush_fire || wre_hdr_ready) line_valid_q <= flush_fire;
      if (flush_fire) line_q <= flush_line;
    end
  end

  assign hdr_wre_valid = line_valid_q;
  assign hdr_wre_line  = line_q;

  // Sent lines, answered in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_valid_q <= '0;
      sent_key_q   <= '0;
      sent_write_q <= '0;
      sent_read_q  <= '0;
    end else begin
      if (wre_hdr_done_valid) begin
        sent_valid_q[sent_read_q] <= 1'b0;
        sent_read_q               <= sent_read_q + 1'b1;
      end
      if (flush_fire) begin
        sent_valid_q[sent_write_q] <= 1'b1;
        sent_key_q[sent_write_q]   <= open_key_q;
        sent_write_q               <= sent_write_q + 1'b1;
      end
    end
  end

  // Read side
  bdn_header_cache u_cache (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .fch_hdr_beat_valid  (fch_hdr_beat_valid),
      .fch_hdr_beat        (fch_hdr_beat),
      .fch_hdr_lookup_valid(fch_hdr_lookup_valid),
      .fch_hdr_lookup_pos  (fch_hdr_lookup_pos),
      .hdr_fch_lookup_valid(hdr_fch_lookup_valid),
      .hdr_fch_lookup      (hdr_fch_lookup),
      .hdr_job_fault_valid (hdr_job_fault_valid),
      .hdr_job_fault       (hdr_job_fault),
      .job_hdr_fault_ready (job_hdr_fault_ready),
      .cache_idle          (cache_idle)
  );

  assign hdr_job_idle = ack_buffer_empty && !open_valid_q && !line_valid_q &&
      (sent_valid_q == '0) && cache_idle;

endmodule
