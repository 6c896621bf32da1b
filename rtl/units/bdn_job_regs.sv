// APB4 register file of the block. Reads are decoded in the setup phase and
// returned from flops in the access phase, and every write, pop and error
// takes effect in the access phase, so there are no wait states.

module bdn_job_regs
  import bdn_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Registers are word wide, the byte address bits are ignored
    input  logic          [  APB_ADDR_W-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic          [  APB_DATA_W-1:0] pwdata,
    input  logic          [APB_DATA_W/8-1:0] pstrb,
    output logic                             pready,
    output logic          [  APB_DATA_W-1:0] prdata,
    output logic                             pslverr,
    output logic                             irq,
    output job_desc_t                        shadow_desc,
    output logic                             shadow_parity,
    input  job_desc_t                        active_desc,
    input  logic                             active_parity,
    output logic                             ctrl_arm,
    output logic                             ctrl_abort,
    input  logic                             status_active,
    input  logic                             status_armed,
    input  logic                             status_drain,
    input  logic                             status_aborting,
    input  logic                             status_parity,
    input  logic                             event_job_done,
    input  logic                             event_abort_done,
    input  logic                             event_fault_logged,
    input  logic                             event_log_overflow,
    input  logic          [ CORRECTED_W-1:0] count_ecc_corrected,
    input  logic                             count_stale,
    input  logic                             count_illegal_read,
    input  logic                             count_refused_write,
    input  logic                             count_fault,
    input  fault_cause_e                     count_fault_cause,
    input  fetch_event_t                     fetch_event,
    /* verilator lint_off UNUSEDSIGNAL */
    // No register counts header line writes
    input  write_event_t                     write_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             log_valid,
    input  fault_record_t                    log_head,
    output logic                             log_pop
);

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'hBDF0_0001;
  localparam int unsigned INDEX_W = APB_ADDR_W - 2;
  localparam int unsigned IRQ_BITS = 4;

  // Register word index (offset / 4)
  localparam logic [INDEX_W-1:0] REG_ID = 10'h000;
  localparam logic [INDEX_W-1:0] REG_CTRL = 10'h001;
  localparam logic [INDEX_W-1:0] REG_STATUS = 10'h002;
  localparam logic [INDEX_W-1:0] REG_IRQ_STATUS = 10'h003;
  localparam logic [INDEX_W-1:0] REG_IRQ_MASK = 10'h004;
  localparam logic [INDEX_W-1:0] REG_JOB_COUNT = 10'h005;
  localparam logic [INDEX_W-1:0] REG_FAULT_LOG = 10'h006;
  localparam logic [INDEX_W-1:0] REG_FAULT_OVERFLOW = 10'h007;
  localparam logic [INDEX_W-1:0] REG_ECC_CORRECTED = 10'h008;
  localparam logic [INDEX_W-1:0] REG_STALE_COUNT = 10'h009;
  localparam logic [INDEX_W-1:0] REG_ILLEGAL_READS = 10'h00A;
  localparam logic [INDEX_W-1:0] REG_REFUSED_WRITES = 10'h00B;
  localparam logic [INDEX_W-1:0] REG_SECTORS_WRITTEN = 10'h050;
  localparam logic [INDEX_W-1:0] REG_SECTORS_READ = 10'h051;
  localparam logic [INDEX_W-1:0] REG_RECORD_READS = 10'h052;
  localparam logic [INDEX_W-1:0] REG_HEADER_READS = 10'h053;
  localparam logic [INDEX_W-1:0] REG_TILES_HIT = 10'h054;
  localparam logic [INDEX_W-1:0] REG_TILES_MERGED = 10'h055;
  localparam logic [INDEX_W-1:0] REG_TILES_MISSED = 10'h056;
  localparam logic [INDEX_W-1:0] REG_TILES_FAULTED = 10'h057;
  localparam logic [5:0] FAULT_COUNT_PAGE = 6'h04;
  localparam int unsigned CAUSES = 12;
  localparam logic [5:0] SHADOW_PAGE = 6'h01;
  localparam logic [5:0] ACTIVE_PAGE = 6'h03;
  localparam logic [3:0] DESC_HOLE = 4'h7;
  localparam logic [3:0] DESC_FORMAT = 4'h0;
  localparam int unsigned FORMAT_PARITY_BIT = 2;

  // Descriptor register word by index inside its page. The frame parity
  // belongs to FORMAT but is held outside the descriptor struct.
  function automatic logic [APB_DATA_W-1:0] desc_word(input job_desc_t desc, input logic parity,
                                                      input logic [3:0] index);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    case (index)
      4'h0: word = {29'd0, parity, desc.conceal_slverr, desc.depth10};
      4'h1: word = {6'd0, desc.height_rows, 9'd0, desc.width_tiles};
      4'h2: word = {16'd0, desc.reference_tag, desc.target_tag};
      4'h3: begin
        word = {
          1'b0,
          desc.trailing_rows[1],
          1'b0,
          desc.window_rows[1],
          1'b0,
          desc.trailing_rows[0],
          1'b0,
          desc.window_rows[0]
        };
      end
      4'h4: word = {18'd0, desc.luma_sectors};
      4'h5: word = {desc.write_timeout, desc.read_timeout};
      4'h6: word = {2'd0, desc.conceal_value[2], desc.conceal_value[1], desc.conceal_value[0]};
      4'h8: word = {4'd0, desc.target_header_base[0]};
      4'h9: word = {4'd0, desc.target_header_base[1]};
      4'hA: word = {4'd0, desc.target_data_base[0]};
      4'hB: word = {4'd0, desc.target_data_base[1]};
      4'hC: word = {4'd0, desc.reference_header_base[0]};
      4'hD: word = {4'd0, desc.reference_header_base[1]};
      4'hE: word = {4'd0, desc.reference_data_base[0]};
      4'hF: word = {4'd0, desc.reference_data_base[1]};
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic job_desc_t desc_write(input job_desc_t desc, input logic [3:0] index,
                                           input logic [APB_DATA_W-1:0] word);
    job_desc_t result;
    result = desc;
    case (index)
      4'h0: begin
        result.depth10 = word[0];
        result.conceal_slverr = word[1];
      end
      4'h1: begin
        result.width_tiles = word[6:0];
        result.height_rows = word[25:16];
      end
      4'h2: begin
        result.target_tag = word[7:0];
        result.reference_tag = word[15:8];
      end
      4'h3: begin
        result.window_rows[0]   = word[6:0];
        result.trailing_rows[0] = word[14:8];
        result.window_rows[1]   = word[22:16];
        result.trailing_rows[1] = word[30:24];
      end
      4'h4: result.luma_sectors = word[13:0];
      4'h5: begin
        result.read_timeout  = word[15:0];
        result.write_timeout = word[31:16];
      end
      4'h6: begin
        result.conceal_value[0] = word[9:0];
        result.conceal_value[1] = word[19:10];
        result.conceal_value[2] = word[29:20];
      end
      4'h8: result.target_header_base[0] = word[BASE_W-1:0];
      4'h9: result.target_header_base[1] = word[BASE_W-1:0];
      4'hA: result.target_data_base[0] = word[BASE_W-1:0];
      4'hB: result.target_data_base[1] = word[BASE_W-1:0];
      4'hC: result.reference_header_base[0] = word[BASE_W-1:0];
      4'hD: result.reference_header_base[1] = word[BASE_W-1:0];
      4'hE: result.reference_data_base[0] = word[BASE_W-1:0];
      4'hF: result.reference_data_base[1] = word[BASE_W-1:0];
      default: result = desc;
    endcase
    return result;
  endfunction

  logic [INDEX_W-1:0] index;
  logic [3:0] desc_index;
  logic shadow_hit;
  logic active_hit;
  logic setup;
  logic access;
  logic readable;
  logic writable;
  logic [APB_DATA_W-1:0] read_word;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] merged_word;

  logic [APB_DATA_W-1:0] read_data_q;
  logic ready_q;
  logic error_q;
  logic fault_read_q;
  logic ctrl_arm_q;
  logic ctrl_abort_q;
  job_desc_t shadow_q;
  logic shadow_parity_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_mask_q;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [APB_DATA_W-1:0] job_count_q;
  logic [APB_DATA_W-1:0] overflow_count_q;
  logic [APB_DATA_W-1:0] ecc_count_q;
  logic [APB_DATA_W-1:0] stale_count_q;
  logic [APB_DATA_W-1:0] illegal_count_q;
  logic [CORRECTED_W-1:0] ecc_corrected_q;
  logic stale_pulse_q;
  logic illegal_pulse_q;
  logic [APB_DATA_W-1:0] refused_count_q;
  logic refused_pulse_q;
  logic [CAUSES:1][APB_DATA_W-1:0] fault_count_q;
  logic fault_pulse_q;
  fault_cause_e fault_cause_q;
  logic fault_count_hit;
  fetch_event_t fetch_event_q;
  logic record_write_q;
  logic [SECTORS_W-1:0] written_sectors_q;
  logic [APB_DATA_W-1:0] sectors_written_q;
  logic [APB_DATA_W-1:0] sectors_read_q;
  logic [APB_DATA_W-1:0] record_reads_q;
  logic [APB_DATA_W-1:0] header_reads_q;
  logic [APB_DATA_W-1:0] tiles_hit_q;
  logic [APB_DATA_W-1:0] tiles_merged_q;
  logic [APB_DATA_W-1:0] tiles_missed_q;
  logic [APB_DATA_W-1:0] tiles_faulted_q;
  logic write_fire;

  // Decode
  assign index = paddr[APB_ADDR_W-1:2];
  assign desc_index = index[3:0];
  assign shadow_hit = (index[INDEX_W-1:4] == SHADOW_PAGE) && (desc_index != DESC_HOLE);
  assign active_hit = (index[INDEX_W-1:4] == ACTIVE_PAGE) && (desc_index != DESC_HOLE);
  assign fault_count_hit = (index[INDEX_W-1:4] == FAULT_COUNT_PAGE) && (desc_index != 4'h0) &&
      (desc_index <= 4'(CAUSES));
  // An access that started while the block was in reset is decoded again
  // once it is out, before PREADY lets it complete
  assign setup = psel && (!penable || !ready_q);
  assign access = psel && penable && ready_q;

  always_comb begin
    readable  = 1'b1;
    writable  = 1'b0;
    read_word = '0;
    case (index)
      REG_ID: read_word = BLOCK_ID;
      REG_CTRL: begin
        readable = 1'b0;
        writable = 1'b1;
      end
      REG_STATUS: begin
        read_word = {
          27'd0, status_parity, status_aborting, status_drain, status_armed, status_active
        };
      end
      REG_IRQ_STATUS: begin
        read_word = {28'd0, irq_status_q};
        writable  = 1'b1;
      end
      REG_IRQ_MASK: begin
        read_word = {28'd0, irq_mask_q};
        writable  = 1'b1;
      end
      REG_JOB_COUNT: read_word = job_count_q;
      REG_FAULT_LOG: read_word = {log_valid, 2'b00, log_valid ? log_head : '0};
      REG_FAULT_OVERFLOW: read_word = overflow_count_q;
      REG_ECC_CORRECTED: read_word = ecc_count_q;
      REG_STALE_COUNT: read_word = stale_count_q;
      REG_ILLEGAL_READS: read_word = illegal_count_q;
      REG_REFUSED_WRITES: read_word = refused_count_q;
      REG_SECTORS_WRITTEN: read_word = sectors_written_q;
      REG_SECTORS_READ: read_word = sectors_read_q;
      REG_RECORD_READS: read_word = record_reads_q;
      REG_HEADER_READS: read_word = header_reads_q;
      REG_TILES_HIT: read_word = tiles_hit_q;
      REG_TILES_MERGED: read_word = tiles_merged_q;
      REG_TILES_MISSED: read_word = tiles_missed_q;
      REG_TILES_FAULTED: read_word = tiles_faulted_q;
      default: begin
        if (shadow_hit) begin
          read_word = desc_word(shadow_q, shadow_parity_q, desc_index);
          writable  = 1'b1;
        end else if (active_hit) begin
          read_word = desc_word(active_desc, active_parity, desc_index);
        end else if (fault_count_hit) begin
          read_word = fault_count_q[desc_index];
        end else begin
          readable = 1'b0;
        end
      end
    endcase
  end

  // Setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
      error_q <= 1'b0;
      fault_read_q <= 1'b0;
      ctrl_arm_q <= 1'b0;
      ctrl_abort_q <= 1'b0;
    end else if (setup) begin
      read_data_q <= pwrite ? '0 : read_word;
      error_q <= pwrite ? !writable : !readable;
      fault_read_q <= !pwrite && (index == REG_FAULT_LOG) && log_valid;
      ctrl_arm_q <= pwrite && (index == REG_CTRL) && pstrb[0] && pwdata[0];
      ctrl_abort_q <= pwrite && (index == REG_CTRL) && pstrb[0] && pwdata[1];
    end
  end

  // Ready stays low in reset, so no access completes while the block is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign pready = ready_q;
  assign prdata = read_data_q;
  assign pslverr = access && error_q;

  // Access phase
  assign write_fire = access && pwrite && !error_q;
  assign log_pop = access && !pwrite && fault_read_q;

  always_comb begin
    for (int i = 0; i < APB_DATA_W / 8; i++) strobe_mask[8*i+:8] = {8{pstrb[i]}};
  end

  assign merged_word = (desc_word(
      shadow_q, shadow_parity_q, desc_index
  ) & ~strobe_mask) | (pwdata & strobe_mask);
  // CTRL is decoded in the setup phase. The arm and the abort reach the units
  // in the access cycle, so only PSEL and PENABLE stay on their path.
  assign ctrl_arm = access && ctrl_arm_q;
  assign ctrl_abort = access && ctrl_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= '0;
      shadow_parity_q <= 1'b0;
      irq_mask_q <= '0;
    end else if (write_fire) begin
      if (shadow_hit) shadow_q <= desc_write(shadow_q, desc_index, merged_word);
      if (shadow_hit && desc_index == DESC_FORMAT) begin
        shadow_parity_q <= merged_word[FORMAT_PARITY_BIT];
      end
      if (index == REG_IRQ_MASK && pstrb[0]) irq_mask_q <= pwdata[IRQ_BITS-1:0];
    end
  end

  assign shadow_desc = shadow_q;
  assign shadow_parity = shadow_parity_q;

  // Interrupt
  assign irq_set = {event_log_overflow, event_abort_done, event_fault_logged, event_job_done};
  assign irq_clear = (write_fire && index == REG_IRQ_STATUS && pstrb[0]) ?
      pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) irq_status_q <= '0;
    else irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
  end

  assign irq = |(irq_status_q & irq_mask_q);

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_q <= '0;
      stale_pulse_q <= 1'b0;
      illegal_pulse_q <= 1'b0;
      job_count_q <= '0;
      overflow_count_q <= '0;
      ecc_count_q <= '0;
      stale_count_q <= '0;
      illegal_count_q <= '0;
    end else begin
      ecc_corrected_q <= count_ecc_corrected;
      stale_pulse_q   <= count_stale;
      illegal_pulse_q <= count_illegal_read;
      if (event_job_done) job_count_q <= job_count_q + 1'b1;
      if (event_log_overflow) overflow_count_q <= overflow_count_q + 1'b1;
      if (ecc_corrected_q != '0) ecc_count_q <= ecc_count_q + APB_DATA_W'(ecc_corrected_q);
      if (stale_pulse_q) stale_count_q <= stale_count_q + 1'b1;
      if (illegal_pulse_q) illegal_count_q <= illegal_count_q + 1'b1;
    end
  end

  // Traffic and fault counters, fed from flopped events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_pulse_q <= 1'b0;
      fault_pulse_q <= 1'b0;
      fault_cause_q <= CAUSE_NONE;
      fetch_event_q <= '0;
      record_write_q <= 1'b0;
      written_sectors_q <= '0;
      refused_count_q <= '0;
      fault_count_q <= '0;
      sectors_written_q <= '0;
      sectors_read_q <= '0;
      record_reads_q <= '0;
      header_reads_q <= '0;
      tiles_hit_q <= '0;
      tiles_merged_q <= '0;
      tiles_missed_q <= '0;
      tiles_faulted_q <= '0;
    end else begin
      refused_pulse_q <= count_refused_write;
      fault_pulse_q   <= count_fault;
      if (count_fault) fault_cause_q <= count_fault_cause;
      fetch_event_q  <= fetch_event;
      record_write_q <= write_event.record_write;
      if (write_event.record_write) written_sectors_q <= write_event.record_sectors;
      if (refused_pulse_q) refused_count_q <= refused_count_q + 1'b1;
      for (int cause = 1; cause <= CAUSES; cause++) begin
        if (fault_pulse_q && fault_cause_q == fault_cause_e'(cause)) begin
          fault_count_q[cause] <= fault_count_q[cause] + 1'b1;
        end
      end
      if (record_write_q) sectors_written_q <= sectors_written_q + APB_DATA_W'(written_sectors_q);
      if (fetch_event_q.record_read) begin
        sectors_read_q <= sectors_read_q + APB_DATA_W'(fetch_event_q.record_sectors);
        record_reads_q <= record_reads_q + 1'b1;
      end
      if (fetch_event_q.header_read) header_reads_q <= header_reads_q + 1'b1;
      if (fetch_event_q.tile_hit) tiles_hit_q <= tiles_hit_q + 1'b1;
      if (fetch_event_q.tile_merged) tiles_merged_q <= tiles_merged_q + 1'b1;
      if (fetch_event_q.tile_missed) tiles_missed_q <= tiles_missed_q + 1'b1;
      if (fetch_event_q.tile_faulted) tiles_faulted_q <= tiles_faulted_q + 1'b1;
    end
  end

endmodule
