// Record load engine of one decompressor. It holds the record being read and
// one waiting request, and asks for the four banks of one quad per cycle. A
// quad is two sectors, and as regions are whole multiples of four sectors the
// wrap at a region end never changes the bank of a word.

module bdn_ring_load
  import bdn_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            accept,
    input  logic          [           1:0][     SECTOR_W:0] region_end,
    input  logic          [           1:0][     SECTOR_W:0] region_size,
    input  logic                                            request_valid,
    input  load_request_t                                   request,
    output logic                                            request_ready,
    output logic                                            quad_valid,
    output logic          [RING_BANKS-1:0]                  quad_banks,
    output logic          [RING_BANKS-1:0][BANK_ADDR_W-1:0] quad_rows,
    output logic          [           2:0]                  quad_first_bank,
    output logic          [QUAD_WORDS-1:0]                  quad_words,
    output logic          [           1:0]                  quad_index,
    output logic                                            quad_last,
    input  logic                                            quad_grant
);

  logic busy_q;
  logic plane_q;
  logic [SECTOR_W-1:0] first_sector_q;
  logic [SECTOR_W-1:0] second_sector_q;
  logic [WORD_INDEX_W-1:0] words_left_q;
  logic [1:0] quad_index_q;
  logic waiting_q;
  load_request_t waiting_request_q;

  logic done;
  logic start;
  logic start_waiting;
  // The target already chose this engine
  /* verilator lint_off UNUSEDSIGNAL */
  load_request_t start_request;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SECTOR_W-1:0] start_second;
  logic [SECTOR_W-1:0] step_first;
  logic [SECTOR_W-1:0] step_second;

  // Next sector inside the record's region
  function automatic logic [SECTOR_W-1:0] sector_after(
      input logic [SECTOR_W-1:0] sector, input logic [1:0] offset, input logic [SECTOR_W:0] limit,
      input logic [SECTOR_W:0] size);
    logic [SECTOR_W:0] sum;
    sum = {1'b0, sector} + (SECTOR_W + 1)'(offset);
    if (sum >= limit) sum = sum - size;
    return sum[SECTOR_W-1:0];
  endfunction

  // Quad request
  assign quad_valid = busy_q;
  assign quad_first_bank = {first_sector_q[1:0], 1'b0};
  assign quad_words = (words_left_q > WORD_INDEX_W'(2)) ? 4'b1111 : 4'b0011;
  assign quad_index = quad_index_q;
  assign quad_last = (words_left_q <= WORD_INDEX_W'(QUAD_WORDS));

  always_comb begin
    quad_banks = '0;
    quad_rows  = '0;
    for (int unsigned word = 0; word < QUAD_WORDS; word++) begin
      logic [2:0] bank;
      logic [SECTOR_W-1:0] sector;
      sector = (word < 2) ? first_sector_q : second_sector_q;
      bank   = {sector[1:0], word[0]};
      if (quad_words[word]) begin
        quad_banks[bank] = 1'b1;
        quad_rows[bank]  = sector[SECTOR_W-1:2];
      end
    end
  end

  // Sequencing
  assign done = busy_q && quad_grant && quad_last;
  assign request_ready = accept && !waiting_q;
  assign start_waiting = waiting_q && (!busy_q || done);
  assign start = start_waiting || (request_valid && request_ready && (!busy_q || done));
  assign start_request = waiting_q ? waiting_request_q : request;
  assign start_second = sector_after(
      start_request.sector, 2'd1, region_end[start_request.plane], region_size[start_request.plane]
  );
  assign step_first = sector_after(
      second_sector_q, 2'd1, region_end[plane_q], region_size[plane_q]
  );
  assign step_second = sector_after(
      second_sector_q, 2'd2, region_end[plane_q], region_size[plane_q]
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      words_left_q <= '0;
      quad_index_q <= '0;
      waiting_q    <= 1'b0;
    end else begin
      if (start) begin
        busy_q       <= 1'b1;
        words_left_q <= {start_request.sectors, 1'b0};
        quad_index_q <= '0;
      end else if (done) begin
        busy_q <= 1'b0;
      end else if (busy_q && quad_grant) begin
        words_left_q <= words_left_q - WORD_INDEX_W'(QUAD_WORDS);
        quad_index_q <= quad_index_q + 1'b1;
      end

      if (start_waiting) waiting_q <= 1'b0;
      else if (request_valid && request_ready && !start) waiting_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      plane_q         <= start_request.plane;
      first_sector_q  <= start_request.sector;
      second_sector_q <= start_second;
    end else if (busy_q && quad_grant) begin
      first_sector_q  <= step_first;
      second_sector_q <= step_second;
    end
    if (request_valid && request_ready && !start) waiting_request_q <= request;
  end

endmodule
