// Directed smoke bench for bdn_aperture and bdn_job_ctrl together

`timescale 1ns / 1ps

module tb_apt_job;
  import bdn_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Codec AXI
  logic [CODEC_ID_W-1:0] awid;
  logic [APT_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [CODEC_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [CODEC_ID_W-1:0] arid;
  logic [APT_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [CODEC_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // APB
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;

  // Unit interfaces
  job_desc_t job_desc;
  logic job_active;
  logic job_start;
  logic job_apt_accept;
  logic job_apt_hold;
  logic job_apt_parity;
  logic job_drain;
  logic job_abort;
  logic job_abort_issue;
  logic apt_cmp_valid;
  tile_xfer_t apt_cmp_xfer;
  logic cmp_apt_ready;
  logic apt_job_tile_valid;
  tile_pos_t apt_job_tile_pos;
  logic apt_fch_valid;
  tile_pos_t apt_fch_pos;
  logic fch_apt_ready;
  logic fch_apt_route_valid;
  logic fch_apt_route_dcp;
  logic [DECOMPRESSORS-1:0] dcp_apt_valid;
  read_beat_t [DECOMPRESSORS-1:0] dcp_apt_beat;
  logic [DECOMPRESSORS-1:0] apt_dcp_ready;
  logic apt_job_fault_valid;
  fault_record_t apt_job_fault;
  logic job_apt_fault_ready;
  logic apt_job_illegal_read;
  logic apt_job_idle;
  logic wre_job_fault_valid;
  fault_record_t wre_job_fault;
  logic job_wre_fault_ready;
  logic hdr_job_fault_valid;
  fault_record_t hdr_job_fault;
  logic job_hdr_fault_ready;
  logic fch_job_fault_valid;
  fault_record_t fch_job_fault;
  logic job_fch_fault_ready;
  logic [DECOMPRESSORS-1:0] dcp_job_fault_valid;
  fault_record_t [DECOMPRESSORS-1:0] dcp_job_fault;
  logic [DECOMPRESSORS-1:0] job_dcp_fault_ready;
  logic other_idle;
  logic [CORRECTED_W-1:0] ecc_count;
  logic stale_pulse;
  logic apt_job_refused_write;
  fetch_event_t fch_event;
  write_event_t wre_event;

  localparam int unsigned PARITY_BIT = 25;

  int errors = 0;

  bdn_job_ctrl u_job_ctrl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .paddr                (paddr),
      .psel                 (psel),
      .penable              (penable),
      .pwrite               (pwrite),
      .pwdata               (pwdata),
      .pstrb                (pstrb),
      .pprot                (3'b000),
      .pready               (pready),
      .prdata               (prdata),
      .pslverr              (pslverr),
      .irq                  (irq),
      .job_desc             (job_desc),
      .job_active           (job_active),
      .job_start            (job_start),
      .job_apt_accept       (job_apt_accept),
      .job_apt_hold         (job_apt_hold),
      .job_apt_parity       (job_apt_parity),
      .job_drain            (job_drain),
      .job_abort            (job_abort),
      .job_abort_issue      (job_abort_issue),
      .apt_job_tile_valid   (apt_job_tile_valid),
      .apt_job_tile_pos     (apt_job_tile_pos),
      .apt_job_idle         (apt_job_idle),
      .cmp_job_idle         (other_idle),
      .wre_job_idle         (other_idle),
      .hdr_job_idle         (other_idle),
      .fch_job_idle         (other_idle),
      .dcp_job_idle         ({DECOMPRESSORS{other_idle}}),
      .apt_job_fault_valid  (apt_job_fault_valid),
      .apt_job_fault        (apt_job_fault),
      .job_apt_fault_ready  (job_apt_fault_ready),
      .wre_job_fault_valid  (wre_job_fault_valid),
      .wre_job_fault        (wre_job_fault),
      .job_wre_fault_ready  (job_wre_fault_ready),
      .hdr_job_fault_valid  (hdr_job_fault_valid),
      .hdr_job_fault        (hdr_job_fault),
      .job_hdr_fault_ready  (job_hdr_fault_ready),
      .fch_job_fault_valid  (fch_job_fault_valid),
      .fch_job_fault        (fch_job_fault),
      .job_fch_fault_ready  (job_fch_fault_ready),
      .dcp_job_fault_valid  (dcp_job_fault_valid),
      .dcp_job_fault        (dcp_job_fault),
      .job_dcp_fault_ready  (job_dcp_fault_ready),
      .apt_job_illegal_read (apt_job_illegal_read),
      .apt_job_refused_write(apt_job_refused_write),
      .rng_job_ecc_corrected(ecc_count),
      .fch_job_stale        (stale_pulse),
      .fch_job_event        (fch_event),
      .wre_job_event        (wre_event)
  );

  bdn_aperture u_aperture (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axi_awid           (awid),
      .s_axi_awaddr         (awaddr),
      .s_axi_awlen          (awlen),
      .s_axi_awsize         (awsize),
      .s_axi_awburst        (awburst),
      .s_axi_awvalid        (awvalid),
      .s_axi_awready        (awready),
      .s_axi_wdata          (wdata),
      .s_axi_wstrb          (wstrb),
      .s_axi_wlast          (wlast),
      .s_axi_wvalid         (wvalid),
      .s_axi_wready         (wready),
      .s_axi_bid            (bid),
      .s_axi_bresp          (bresp),
      .s_axi_bvalid         (bvalid),
      .s_axi_bready         (bready),
      .s_axi_arid           (arid),
      .s_axi_araddr         (araddr),
      .s_axi_arlen          (arlen),
      .s_axi_arsize         (arsize),
      .s_axi_arburst        (arburst),
      .s_axi_arvalid        (arvalid),
      .s_axi_arready        (arready),
      .s_axi_rid            (rid),
      .s_axi_rdata          (rdata),
      .s_axi_rresp          (rresp),
      .s_axi_rlast          (rlast),
      .s_axi_rvalid         (rvalid),
      .s_axi_rready         (rready),
      .job_desc             (job_desc),
      .job_apt_accept       (job_apt_accept),
      .job_apt_hold         (job_apt_hold),
      .job_apt_parity       (job_apt_parity),
      .apt_cmp_valid        (apt_cmp_valid),
      .apt_cmp_xfer         (apt_cmp_xfer),
      .cmp_apt_ready        (cmp_apt_ready),
      .apt_job_tile_valid   (apt_job_tile_valid),
      .apt_job_tile_pos     (apt_job_tile_pos),
      .apt_fch_valid        (apt_fch_valid),
      .apt_fch_pos          (apt_fch_pos),
      .fch_apt_ready        (fch_apt_ready),
      .fch_apt_route_valid  (fch_apt_route_valid),
      .fch_apt_route_dcp    (fch_apt_route_dcp),
      .dcp_apt_valid        (dcp_apt_valid),
      .dcp_apt_beat         (dcp_apt_beat),
      .apt_dcp_ready        (apt_dcp_ready),
      .apt_job_fault_valid  (apt_job_fault_valid),
      .apt_job_fault        (apt_job_fault),
      .job_apt_fault_ready  (job_apt_fault_ready),
      .apt_job_illegal_read (apt_job_illegal_read),
      .apt_job_refused_write(apt_job_refused_write),
      .apt_job_idle         (apt_job_idle)
  );

  task automatic fail(input string message);
    errors++;
    $display("ERROR %0t: %s", $time, message);
  endtask

  // Compressor model
  tile_xfer_t cmp_seen[$];

  always @(posedge clk) begin
    if (rst_n && apt_cmp_valid && cmp_apt_ready) cmp_seen.push_back(apt_cmp_xfer);
  end

  always @(negedge clk) cmp_apt_ready <= ($urandom_range(0, 3) != 0);

  // Write responses
  logic [2:0] b_seen[$];

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) b_seen.push_back({bid[0], bresp});
  end

  // Fetch and decompressor models: tiles alternate between decompressors and
  // every sample is a hash of the tile, beat and lane
  tile_pos_t dcp_queue[DECOMPRESSORS][$];
  int dcp_beat[DECOMPRESSORS];
  logic route_next = 1'b0;
  logic route_pending = 1'b0;
  logic route_pending_dcp;

  function automatic logic [SAMPLE_W-1:0] read_sample(input tile_pos_t pos, input int beat,
                                                      input int lane);
    return SAMPLE_W'((pos * 37 + beat * 11 + lane * 5 + 3) & 10'h3ff);
  endfunction

  always @(negedge clk) fch_apt_ready <= ($urandom_range(0, 1) != 0);

  always @(posedge clk) begin
    fch_apt_route_valid <= 1'b0;
    if (rst_n && apt_fch_valid && fch_apt_ready) begin
      dcp_queue[route_next].push_back(apt_fch_pos);
      fch_apt_route_valid <= 1'b1;
      fch_apt_route_dcp <= route_next;
      route_next <= !route_next;
    end
  end

  for (genvar d = 0; d < DECOMPRESSORS; d++) begin : g_dcp
    always @(posedge clk) begin
      if (rst_n && dcp_apt_valid[d] && apt_dcp_ready[d]) begin
        if (dcp_beat[d] == (job_desc.depth10 ? 15 : 7)) begin
          dcp_beat[d] = 0;
          void'(dcp_queue[d].pop_front());
        end else begin
          dcp_beat[d]++;
        end
      end
    end

    always @(negedge clk) begin
      dcp_apt_valid[d] <= 1'b0;
      if (dcp_queue[d].size() != 0 && $urandom_range(0, 3) != 0) begin
        dcp_apt_valid[d] <= 1'b1;
        dcp_apt_beat[d].last <= (dcp_beat[d] == (job_desc.depth10 ? 15 : 7));
        dcp_apt_beat[d].slverr <= (dcp_queue[d][0].col == 6'd2);
        for (int i = 0; i < BEAT_SAMPLES; i++) begin
          dcp_apt_beat[d].samples[i] <= read_sample(dcp_queue[d][0], dcp_beat[d], i);
        end
      end
    end
  end

  // Read data
  typedef struct {
    logic [CODEC_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } r_seen_t;
  r_seen_t r_seen[$];

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) r_seen.push_back('{rid, rdata, rresp, rlast});
  end

  // APB
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strobe, output logic [31:0] read_data,
                            output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    read_data = prdata;
    error = pslverr;
    if (!pready) fail("pready low");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic error;
    apb_access(1'b1, addr, data, 4'hf, unused, error);
    if (error) fail($sformatf("write of 0x%03h got PSLVERR", addr));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    logic error;
    apb_access(1'b0, addr, 32'd0, 4'h0, data, error);
    if (error) fail($sformatf("read of 0x%03h got PSLVERR", addr));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected)
      fail($sformatf("0x%03h read 0x%08h, expected 0x%08h", addr, data, expected));
  endtask

  task automatic apb_expect_error(input logic write, input logic [11:0] addr);
    logic [31:0] data;
    logic error;
    apb_access(write, addr, 32'hffff_ffff, 4'hf, data, error);
    if (!error) fail($sformatf("%s of 0x%03h gave no PSLVERR", write ? "write" : "read", addr));
  endtask

  // Codec writes
  function automatic logic [31:0] tile_addr(input logic surface, input tile_pos_t pos,
                                            input logic depth10, input logic parity = 1'b0);
    logic [31:0] addr;
    addr = '0;
    addr[PARITY_BIT] = parity;
    addr[APT_SURFACE_BIT] = surface;
    addr[APT_PLANE_BIT] = pos.plane;
    addr[APT_PLANE_BIT-1:APT_ROW_LSB] = pos.row;
    if (depth10) addr[13:8] = pos.col;
    else addr[12:7] = pos.col;
    return addr;
  endfunction

  task automatic write_burst(input logic [31:0] addr, input logic [7:0] len,
                             input logic [AXI_DATA_W-1:0] data[], input int bad_beat,
                             input logic [CODEC_ID_W-1:0] id);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = addr;
    awlen = len;
    awsize = AXI_SIZE_16;
    awburst = AXI_BURST_INCR;
    awid = id;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    for (int beat = 0; beat <= int'(len); beat++) begin
      wvalid = 1'b1;
      wdata  = data[beat];
      wstrb  = (beat == bad_beat) ? 16'hfffe : 16'hffff;
      wlast  = (beat == int'(len));
      do @(posedge clk); while (!wready);
      @(negedge clk);
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
  endtask

  task automatic random_data(input int beats, output logic [AXI_DATA_W-1:0] data[]);
    data = new[beats];
    foreach (data[i]) data[i] = {$urandom, $urandom, $urandom, $urandom};
  endtask

  // One expected data tile from the burst data, starting at beat first
  task automatic expect_tile(input tile_pos_t pos, input logic [AXI_DATA_W-1:0] data[],
                             input int first, input logic depth10);
    for (int t = 0; t < TILE_XFERS; t++) begin
      tile_xfer_t seen;
      logic [BEAT_SAMPLES-1:0][SAMPLE_W-1:0] samples;
      if (cmp_seen.size() == 0) begin
        fail($sformatf("missing transfer %0d of tile %0h", t, pos));
        return;
      end
      seen = cmp_seen.pop_front();
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        int byte_offset;
        if (depth10) begin
          byte_offset = 32 * t + 2 * i;
          samples[i]  = data[first+byte_offset/16][8*(byte_offset%16)+6+:10];
        end else begin
          byte_offset = 16 * t + i;
          samples[i]  = {2'b00, data[first+byte_offset/16][8*(byte_offset%16)+:8]};
        end
      end
      if (seen.pos !== pos || seen.invalidate || seen.last !== (t == TILE_XFERS - 1) ||
          seen.samples !== samples) begin
        fail($sformatf(
             "tile %0h transfer %0d wrong: pos %0h inv %0b last %0b",
             pos,
             t,
             seen.pos,
             seen.invalidate,
             seen.last
             ));
      end
    end
  endtask

  task automatic expect_invalidation(input tile_pos_t pos);
    tile_xfer_t seen;
    if (cmp_seen.size() == 0) begin
      fail($sformatf("missing invalidation of tile %0h", pos));
      return;
    end
    seen = cmp_seen.pop_front();
    if (seen.pos !== pos || !seen.invalidate || !seen.last) begin
      fail($sformatf(
           "expected invalidation of %0h, got pos %0h inv %0b", pos, seen.pos, seen.invalidate));
    end
  endtask

  task automatic expect_b(input logic [1:0] resp);
    int waited = 0;
    while (b_seen.size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (b_seen.size() == 0) fail("no B response");
    else if (b_seen[0][1:0] !== resp)
      fail($sformatf("B resp %0d, expected %0d", b_seen[0][1:0], resp));
    if (b_seen.size() != 0) void'(b_seen.pop_front());
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic expect_fault(input tile_pos_t pos, input logic [7:0] tag,
                              input fault_cause_e cause, input logic recovered);
    logic [31:0] word;
    apb_read(12'h018, word);
    if (word !== {1'b1, 2'b00, recovered, cause, tag, pos}) begin
      fail($sformatf("FAULT_LOG 0x%08h, expected pos %0h tag %0h cause %0d", word, pos, tag, cause
           ));
    end
  endtask

  // Reads
  task automatic read_burst(input logic [31:0] addr, input logic [7:0] len,
                            input logic [CODEC_ID_W-1:0] id);
    @(negedge clk);
    arvalid = 1'b1;
    araddr = addr;
    arlen = len;
    arsize = AXI_SIZE_16;
    arburst = AXI_BURST_INCR;
    arid = id;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic expect_read_tiles(input tile_pos_t first, input int tiles, input logic depth10,
                                   input logic [CODEC_ID_W-1:0] id);
    int beats_per_tile = depth10 ? 16 : 8;
    int waited = 0;
    while (r_seen.size() < tiles * beats_per_tile && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    for (int tile = 0; tile < tiles; tile++) begin
      tile_pos_t pos;
      pos = first;
      pos.col = first.col + COL_W'(tile);
      for (int beat = 0; beat < beats_per_tile; beat++) begin
        r_seen_t seen;
        logic [AXI_DATA_W-1:0] expected;
        if (r_seen.size() == 0) begin
          fail("missing R beat");
          return;
        end
        seen = r_seen.pop_front();
        expected = '0;
        for (int i = 0; i < BEAT_SAMPLES; i++) begin
          if (depth10) begin
            if (i < 8) expected[16*i+:16] = {read_sample(pos, beat, i), 6'd0};
          end else begin
            expected[8*i+:8] = read_sample(pos, beat, i) [7:0];
          end
        end
        if (seen.data !== expected || seen.id !== id ||
            seen.resp !== ((pos.col == 6'd2) ? AXI_RESP_SLVERR : AXI_RESP_OKAY) ||
            seen.last !== (tile == tiles - 1 && beat == beats_per_tile - 1)) begin
          fail($sformatf("R beat %0d of tile %0h wrong", beat, pos));
        end
      end
    end
  endtask

  task automatic expect_error_read(input int beats, input logic [CODEC_ID_W-1:0] id);
    int waited = 0;
    while (r_seen.size() < beats && waited < 500) begin
      @(posedge clk);
      waited++;
    end
    for (int beat = 0; beat < beats; beat++) begin
      r_seen_t seen;
      if (r_seen.size() == 0) begin
        fail("missing SLVERR beat");
        return;
      end
      seen = r_seen.pop_front();
      if (seen.data !== '0 || seen.resp !== AXI_RESP_SLVERR || seen.id !== id ||
          seen.last !== (beat == beats - 1)) begin
        fail($sformatf("illegal read beat %0d wrong", beat));
      end
    end
  endtask

  function automatic tile_pos_t at(input logic plane, input int row, input int col);
    return '{plane: plane, row: ROW_W'(row), col: COL_W'(col)};
  endfunction

  task automatic setup_job(input logic depth10, input int width, input int height,
                           input logic [7:0] tag, input logic parity = 1'b0);
    apb_write(12'h040, {29'd0, parity, 1'b0, depth10});
    apb_write(12'h044, {6'd0, 10'(height), 9'd0, 7'(width)});
    apb_write(12'h048, {16'd0, 8'h5a, tag});
  endtask

  task automatic wait_accept();
    int waited = 0;
    while (!job_apt_accept && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!job_apt_accept) fail("job never accepted bursts");
  endtask

  // Random traffic against a scoreboard
  class write_burst_item;
    logic [31:0] addr;
    logic [7:0] len;
    logic [CODEC_ID_W-1:0] id;
    int bad_beat;
    logic [AXI_DATA_W-1:0] data[];
  endclass

  class read_burst_item;
    logic [31:0] addr;
    logic [7:0] len;
    logic [CODEC_ID_W-1:0] id;
  endclass

  logic random_phase = 1'b0;
  tile_xfer_t expected_xfers[$];
  logic [7:0] expected_b[$];
  r_seen_t expected_r[$];
  write_burst_item w_queue[$];
  logic [7:0] b_full[$];

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) b_full.push_back({bid, bresp});
  end

  // Long BREADY stalls now and then, so that many tiles complete behind a
  // waiting response
  int   b_stall = 0;
  logic b_hold = 1'b0;

  always @(negedge clk) begin
    if (b_stall != 0) b_stall <= b_stall - 1;
    else if (random_phase && $urandom_range(0, 2999) == 0) b_stall <= 2000;
  end

  always @(negedge clk) begin
    if (random_phase) begin
      bready <= ($urandom_range(0, 3) != 0) && (b_stall == 0);
      rready <= ($urandom_range(0, 3) != 0);
    end else begin
      bready <= !b_hold;
      rready <= 1'b1;
    end
  end

  function automatic void expect_data_tile(input tile_pos_t pos,
                                           input logic [AXI_DATA_W-1:0] data[], input int first,
                                           input logic depth10);
    for (int t = 0; t < TILE_XFERS; t++) begin
      tile_xfer_t xfer;
      xfer.pos = pos;
      xfer.invalidate = 1'b0;
      xfer.last = (t == TILE_XFERS - 1);
      for (int i = 0; i < BEAT_SAMPLES; i++) begin
        int byte_offset;
        if (depth10) begin
          byte_offset = 32 * t + 2 * i;
          xfer.samples[i] = data[first+byte_offset/16][8*(byte_offset%16)+6+:10];
        end else begin
          byte_offset = 16 * t + i;
          xfer.samples[i] = {2'b00, data[first+byte_offset/16][8*(byte_offset%16)+:8]};
        end
      end
      expected_xfers.push_back(xfer);
    end
  endfunction

  function automatic void expect_invalid_tile(input tile_pos_t pos);
    tile_xfer_t xfer;
    xfer = '0;
    xfer.pos = pos;
    xfer.invalidate = 1'b1;
    xfer.last = 1'b1;
    expected_xfers.push_back(xfer);
  endfunction

  // Expected compressor traffic and response of one write burst
  function automatic void predict_write(input write_burst_item item, input logic depth10,
                                        input int width, input int height);
    int shift = depth10 ? 8 : 7;
    int beats_per_tile = depth10 ? 16 : 8;
    int offset = int'(item.addr[13:0]);
    int plane = int'(item.addr[APT_PLANE_BIT]);
    int row = int'(item.addr[22:14]);
    int rows = plane ? height / 2 : height;
    int first_tile = offset >> shift;
    int beats = int'(item.len) + 1;
    int tiles = beats / beats_per_tile;
    logic aligned = (offset % (1 << shift)) == 0 && (beats % beats_per_tile) == 0;
    logic in_frame = !item.addr[APT_SURFACE_BIT] && row < rows;
    logic legal = aligned && in_frame && (first_tile + tiles <= width);
    tile_pos_t pos;
    pos.plane = plane[0];
    pos.row   = ROW_W'(row);
    if (legal && item.bad_beat < 0) begin
      for (int tile = 0; tile < tiles; tile++) begin
        pos.col = COL_W'(first_tile + tile);
        expect_data_tile(pos, item.data, tile * beats_per_tile, depth10);
      end
      expected_b.push_back({item.id, AXI_RESP_OKAY});
    end else if (legal) begin
      int bad_tile = item.bad_beat / beats_per_tile;
      for (int tile = 0; tile < bad_tile; tile++) begin
        pos.col = COL_W'(first_tile + tile);
        expect_data_tile(pos, item.data, tile * beats_per_tile, depth10);
      end
      for (int step = 0; step < tiles; step++) begin
        pos.col = COL_W'(first_tile + (bad_tile + step) % tiles);
        expect_invalid_tile(pos);
      end
      expected_b.push_back({item.id, AXI_RESP_SLVERR});
    end else begin
      int last_byte = offset + 16 * beats - 1;
      int last_tile;
      if (last_byte > 16383) last_byte = 16383;
      last_tile = last_byte >> shift;
      if (last_tile > width - 1) last_tile = width - 1;
      if (in_frame) begin
        for (int tile = first_tile; tile <= last_tile; tile++) begin
          pos.col = COL_W'(tile);
          expect_invalid_tile(pos);
        end
      end
      expected_b.push_back({item.id, AXI_RESP_SLVERR});
    end
  endfunction

  function automatic void predict_read(input read_burst_item item, input logic depth10,
                                       input int width, input int height);
    int shift = depth10 ? 8 : 7;
    int beats_per_tile = depth10 ? 16 : 8;
    int offset = int'(item.addr[13:0]);
    int plane = int'(item.addr[APT_PLANE_BIT]);
    int row = int'(item.addr[22:14]);
    int rows = plane ? height / 2 : height;
    int first_tile = offset >> shift;
    int beats = int'(item.len) + 1;
    int tiles = beats / beats_per_tile;
    logic legal = (offset % (1 << shift)) == 0 && (beats % beats_per_tile) == 0 &&
        item.addr[APT_SURFACE_BIT] && row < rows && (first_tile + tiles <= width);
    for (int beat = 0; beat < beats; beat++) begin
      r_seen_t r;
      r.id   = item.id;
      r.last = (beat == beats - 1);
      r.data = '0;
      r.resp = AXI_RESP_SLVERR;
      if (legal) begin
        tile_pos_t pos;
        pos = '{
            plane: plane[0],
            row: ROW_W'(row),
            col: COL_W'(first_tile + beat / beats_per_tile)
        };
        r.resp = (pos.col == 6'd2) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        for (int i = 0; i < BEAT_SAMPLES; i++) begin
          if (depth10) begin
            if (i < 8) r.data[16*i+:16] = {read_sample(pos, beat % beats_per_tile, i), 6'd0};
          end else begin
            r.data[8*i+:8] = read_sample(pos, beat % beats_per_tile, i) [7:0];
          end
        end
      end
      expected_r.push_back(r);
    end
  endfunction

  task automatic random_traffic(input logic depth10, input int width, input int height,
                                input int write_count, input int read_count);
    write_burst_item writes[$];
    read_burst_item reads[$];
    int beats_per_tile = depth10 ? 16 : 8;
    int max_tiles = depth10 ? 16 : 32;
    int waited;

    expected_xfers.delete();
    expected_b.delete();
    expected_r.delete();
    b_full.delete();
    r_seen.delete();
    cmp_seen.delete();

    for (int n = 0; n < write_count; n++) begin
      write_burst_item item = new;
      int plane = $urandom_range(0, 1);
      int rows = plane ? height / 2 : height;
      int col = $urandom_range(0, width - 1);
      int tiles = $urandom_range(1, (width - col < max_tiles) ? width - col : max_tiles);
      int kind = $urandom_range(0, 19);
      tile_pos_t pos;
      pos = '{plane: plane[0], row: ROW_W'($urandom_range(0, rows - 1)), col: COL_W'(col)};
      // Luma row 0 is never written, so the bitmap never fills
      if (plane == 0 && pos.row == '0) pos.row = ROW_W'(1);
      item.addr = tile_addr(1'b0, pos, depth10);
      item.len = 8'(tiles * beats_per_tile - 1);
      item.id = 6'($urandom);
      item.bad_beat = -1;
      if (kind == 0) item.addr += 32'd16;
      else if (kind == 1) item.addr[APT_SURFACE_BIT] = 1'b1;
      else if (kind <= 4) item.bad_beat = $urandom_range(0, int'(item.len));
      else if (kind == 5 && tiles > 1) item.len = item.len - 8'd1;
      random_data(int'(item.len) + 1, item.data);
      predict_write(item, depth10, width, height);
      writes.push_back(item);
    end

    for (int n = 0; n < read_count; n++) begin
      read_burst_item item = new;
      int plane = $urandom_range(0, 1);
      int rows = plane ? height / 2 : height;
      int col = $urandom_range(0, width - 1);
      int tiles = $urandom_range(1, (width - col < max_tiles) ? width - col : max_tiles);
      int kind = $urandom_range(0, 9);
      tile_pos_t pos;
      pos = '{plane: plane[0], row: ROW_W'($urandom_range(0, rows - 1)), col: COL_W'(col)};
      item.addr = tile_addr(1'b1, pos, depth10);
      item.len = 8'(tiles * beats_per_tile - 1);
      item.id = 6'($urandom);
      if (kind == 0) item.addr[APT_SURFACE_BIT] = 1'b0;
      else if (kind == 1) item.addr += 32'd32;
      predict_read(item, depth10, width, height);
      reads.push_back(item);
    end

    random_phase = 1'b1;
    fork
      begin
        foreach (writes[n]) begin
          @(negedge clk);
          awvalid = 1'b1;
          awaddr = writes[n].addr;
          awlen = writes[n].len;
          awsize = AXI_SIZE_16;
          awburst = AXI_BURST_INCR;
          awid = writes[n].id;
          do @(posedge clk); while (!awready);
          w_queue.push_back(writes[n]);
          @(negedge clk);
          awvalid = 1'b0;
        end
      end
      begin
        for (int n = 0; n < writes.size(); n++) begin
          write_burst_item item;
          while (w_queue.size() == 0) @(negedge clk);
          item = w_queue.pop_front();
          for (int beat = 0; beat <= int'(item.len); beat++) begin
            @(negedge clk);
            while ($urandom_range(
                0, 4
            ) == 0) begin
              wvalid = 1'b0;
              @(negedge clk);
            end
            wvalid = 1'b1;
            wdata  = item.data[beat];
            wstrb  = (beat == item.bad_beat) ? 16'h7fff : 16'hffff;
            wlast  = (beat == int'(item.len));
            do @(posedge clk); while (!wready);
          end
          @(negedge clk);
          wvalid = 1'b0;
          wlast  = 1'b0;
        end
      end
      begin
        foreach (reads[n]) begin
          @(negedge clk);
          arvalid = 1'b1;
          araddr = reads[n].addr;
          arlen = reads[n].len;
          arsize = AXI_SIZE_16;
          arburst = AXI_BURST_INCR;
          arid = reads[n].id;
          do @(posedge clk); while (!arready);
          @(negedge clk);
          arvalid = 1'b0;
        end
      end
    join

    waited = 0;
    while ((b_full.size() < expected_b.size() || r_seen.size() < expected_r.size() ||
            !apt_job_idle) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    random_phase = 1'b0;
    settle(4);

    if (b_full.size() != expected_b.size()) begin
      fail($sformatf("%0d B responses, expected %0d", b_full.size(), expected_b.size()));
    end
    foreach (expected_b[n]) begin
      if (n < b_full.size() && b_full[n] !== expected_b[n]) begin
        fail($sformatf("B %0d is %0h, expected %0h", n, b_full[n], expected_b[n]));
      end
    end
    if (cmp_seen.size() != expected_xfers.size()) begin
      fail($sformatf("%0d transfers, expected %0d", cmp_seen.size(), expected_xfers.size()));
    end
    foreach (expected_xfers[n]) begin
      if (n < cmp_seen.size() && cmp_seen[n] !== expected_xfers[n]) begin
        fail($sformatf(
             "transfer %0d: pos %0h inv %0b, expected pos %0h inv %0b",
             n,
             cmp_seen[n].pos,
             cmp_seen[n].invalidate,
             expected_xfers[n].pos,
             expected_xfers[n].invalidate
             ));
        break;
      end
    end
    if (r_seen.size() != expected_r.size()) begin
      fail($sformatf("%0d R beats, expected %0d", r_seen.size(), expected_r.size()));
    end
    foreach (expected_r[n]) begin
      if (n < r_seen.size() && r_seen[n] != expected_r[n]) begin
        fail($sformatf(
             "R beat %0d: id %0h resp %0d last %0b, expected id %0h resp %0d last %0b",
             n,
             r_seen[n].id,
             r_seen[n].resp,
             r_seen[n].last,
             expected_r[n].id,
             expected_r[n].resp,
             expected_r[n].last
             ));
        break;
      end
    end
    $display("random %s: %0d writes, %0d transfers, %0d reads, %0d beats",
             depth10 ? "P010" : "8-bit", writes.size(), expected_xfers.size(), reads.size(),
             expected_r.size());
    cmp_seen.delete();
    r_seen.delete();
    b_seen.delete();
  endtask

  // Tiles as the compressor took them, with the target tag active at the time
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    tile_pos_t pos;
    logic invalidate;
  } cmp_tile_t;
  cmp_tile_t cmp_tiles[$];

  always @(posedge clk) begin
    if (rst_n && apt_cmp_valid && cmp_apt_ready && apt_cmp_xfer.last) begin
      cmp_tiles.push_back('{job_desc.target_tag, apt_cmp_xfer.pos, apt_cmp_xfer.invalidate});
    end
  end

  task automatic expect_cmp_tile(input logic [TAG_W-1:0] tag, input tile_pos_t pos,
                                 input logic invalidate);
    cmp_tile_t seen;
    cmp_tile_t expected;
    int waited = 0;
    expected = '{tag: tag, pos: pos, invalidate: invalidate};
    while (cmp_tiles.size() == 0 && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (cmp_tiles.size() == 0) begin
      fail($sformatf("tile %0h of frame %0h never reached the compressor", pos, tag));
      return;
    end
    seen = cmp_tiles.pop_front();
    if (seen != expected) begin
      fail($sformatf(
           "compressor took tile %0h inv %0b in frame %0h, expected tile %0h inv %0b in frame %0h",
           seen.pos,
           seen.invalidate,
           seen.tag,
           pos,
           invalidate,
           tag
           ));
    end
  endtask

  // AW with a bounded wait, the caller decides what a held AW means
  task automatic send_aw(input logic [31:0] addr, input logic [7:0] len,
                         input logic [CODEC_ID_W-1:0] id, input int limit, output logic accepted);
    int waited = 0;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = addr;
    awlen = len;
    awsize = AXI_SIZE_16;
    awburst = AXI_BURST_INCR;
    awid = id;
    @(posedge clk);
    while (!awready && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    accepted = awready;
  endtask

  task automatic finish_aw();
    int waited = 0;
    while (!awready && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!awready) fail("AW never accepted");
    @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_w(input logic [AXI_DATA_W-1:0] data[], input int beats);
    for (int beat = 0; beat < beats; beat++) begin
      wvalid = 1'b1;
      wdata  = data[beat];
      wstrb  = '1;
      wlast  = (beat == beats - 1);
      do @(posedge clk); while (!wready);
      @(negedge clk);
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
  endtask

  task automatic wait_job(input logic [TAG_W-1:0] tag);
    int waited = 0;
    while (!(job_apt_accept && job_desc.target_tag == tag) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    if (!(job_apt_accept && job_desc.target_tag == tag)) fail($sformatf("job %0h never ran", tag));
  endtask

  // A frame of three tiles whose last write is rejected, repeated by the
  // codec once while the job drains and once after it completed. Without the
  // frame parity the repeat lands in the next frame, fills its bitmap early
  // and pushes that frame's own last tile into the frame after it.
  task automatic frame_parity_case();
    logic [AXI_DATA_W-1:0] data[];
    logic [31:0] jobs;
    logic [31:0] illegal;
    logic accepted;

    cmp_seen.delete();
    cmp_tiles.delete();
    b_seen.delete();
    r_seen.delete();
    apb_read(12'h014, jobs);
    random_data(8, data);

    // Frame N (parity 0) runs, frame N+1 (parity 1) is armed behind it
    setup_job(1'b0, 1, 2, 8'h61, 1'b0);
    apb_write(12'h004, 32'h1);
    wait_job(8'h61);
    setup_job(1'b0, 1, 2, 8'h62, 1'b1);
    apb_write(12'h004, 32'h1);

    // The units behind the aperture stay busy, as the write engine would
    other_idle = 1'b0;
    write_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0, 1'b0), 8'd7, data, -1, 6'd50);
    expect_b(AXI_RESP_OKAY);
    write_burst(tile_addr(1'b0, at(1, 0, 0), 1'b0, 1'b0), 8'd7, data, -1, 6'd51);
    expect_b(AXI_RESP_OKAY);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0, 1'b0), 8'd7, data, 3, 6'd52);
    expect_b(AXI_RESP_SLVERR);
    settle(4);
    if (!job_drain) fail("bitmap of frame N not full after its rejected last tile");
    expect_fault(at(0, 1, 0), 8'h61, CAUSE_PARTIAL_WRITE, 1'b0);

    // Repeat while frame N drains: served by frame N
    send_aw(tile_addr(1'b0, at(0, 1, 0), 1'b0, 1'b0), 8'd7, 6'd53, 100, accepted);
    if (!accepted) fail("repeat of frame N's last tile held while frame N drains");
    other_idle = 1'b1;
    finish_aw();
    send_w(data, 8);
    expect_b(AXI_RESP_OKAY);
    expect_cmp_tile(8'h61, at(0, 0, 0), 1'b0);
    expect_cmp_tile(8'h61, at(1, 0, 0), 1'b0);
    expect_cmp_tile(8'h61, at(0, 1, 0), 1'b1);
    expect_cmp_tile(8'h61, at(0, 1, 0), 1'b0);

    // Frame N+1 completes only with its own last tile
    wait_job(8'h62);
    apb_expect(12'h014, jobs + 32'd1);
    apb_expect(12'h0C0, 32'h0000_0004);
    write_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0, 1'b1), 8'd7, data, -1, 6'd54);
    expect_b(AXI_RESP_OKAY);
    write_burst(tile_addr(1'b0, at(1, 0, 0), 1'b0, 1'b1), 8'd7, data, -1, 6'd55);
    expect_b(AXI_RESP_OKAY);
    settle(20);
    apb_expect(12'h008, 32'h0000_0011);
    apb_expect(12'h014, jobs + 32'd1);
    expect_cmp_tile(8'h62, at(0, 0, 0), 1'b0);
    expect_cmp_tile(8'h62, at(1, 0, 0), 1'b0);

    // Frame N+2 (parity 0) armed, frame N+1's last write rejected, and the
    // repeat arrives once frame N+2 runs
    setup_job(1'b0, 1, 2, 8'h63, 1'b0);
    apb_write(12'h004, 32'h1);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0, 1'b1), 8'd7, data, 5, 6'd56);
    expect_b(AXI_RESP_SLVERR);
    expect_cmp_tile(8'h62, at(0, 1, 0), 1'b1);
    wait_job(8'h63);
    apb_expect(12'h014, jobs + 32'd2);
    expect_fault(at(0, 1, 0), 8'h62, CAUSE_PARTIAL_WRITE, 1'b0);
    apb_read(12'h028, illegal);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0, 1'b1), 8'd7, data, -1, 6'd57);
    expect_b(AXI_RESP_SLVERR);
    read_burst(tile_addr(1'b1, at(0, 0, 0), 1'b0, 1'b1), 8'd7, 6'd58);
    expect_error_read(8, 6'd58);
    settle(8);
    if (cmp_tiles.size() != 0) fail("repeat of a completed frame reached the compressor");
    apb_expect(12'h018, 32'h0000_0000);
    apb_expect(12'h028, illegal + 32'd1);

    // Frame N+2 is written, then a legal rewrite and a read of its own
    // parity are served while the next frame's AW waits
    other_idle = 1'b0;
    write_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0, 1'b0), 8'd7, data, -1, 6'd59);
    expect_b(AXI_RESP_OKAY);
    write_burst(tile_addr(1'b0, at(1, 0, 0), 1'b0, 1'b0), 8'd7, data, -1, 6'd60);
    expect_b(AXI_RESP_OKAY);
    settle(20);
    apb_expect(12'h008, 32'h0000_0001);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0, 1'b0), 8'd7, data, -1, 6'd61);
    expect_b(AXI_RESP_OKAY);
    settle(4);
    apb_expect(12'h008, 32'h0000_0005);
    write_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0, 1'b0), 8'd7, data, -1, 6'd62);
    expect_b(AXI_RESP_OKAY);
    read_burst(tile_addr(1'b1, at(0, 0, 0), 1'b0, 1'b0), 8'd7, 6'd63);
    expect_read_tiles(at(0, 0, 0), 1, 1'b0, 6'd63);
    for (int n = 0; n < 4; n++) begin
      tile_pos_t pos;
      pos = (n == 0) ? at(0, 0, 0) : (n == 1) ? at(1, 0, 0) : (n == 2) ? at(0, 1, 0) : at(0, 0, 0);
      expect_cmp_tile(8'h63, pos, 1'b0);
    end
    send_aw(tile_addr(1'b0, at(0, 0, 0), 1'b0, 1'b1), 8'd7, 6'd0, 100, accepted);
    if (accepted) fail("AW of the next frame accepted while frame N+2 drains");
    apb_expect(12'h014, jobs + 32'd2);

    // No job is armed, so the held AW gets SLVERR once frame N+2 completes
    other_idle = 1'b1;
    finish_aw();
    if (job_active) fail("held AW accepted while frame N+2 was active");
    send_w(data, 8);
    expect_b(AXI_RESP_SLVERR);
    apb_expect(12'h014, jobs + 32'd3);
    apb_expect(12'h008, 32'h0000_0000);
    settle(8);
    if (cmp_tiles.size() != 0) fail("held AW of a frame with no job reached the compressor");
    cmp_seen.delete();
    cmp_tiles.delete();
    $display("frame parity case done");
  endtask

  // A rewrite of the frame's own parity at every distance from the frame's
  // last response, across the job switch. It must land in its own frame or be
  // refused, never in the next one.
  task automatic frame_switch_sweep();
    logic [AXI_DATA_W-1:0] data[];
    logic [31:0] jobs;
    int served = 0;

    cmp_tiles.delete();
    b_seen.delete();
    apb_read(12'h014, jobs);
    random_data(8, data);
    setup_job(1'b0, 1, 2, 8'h80, 1'b0);
    apb_write(12'h004, 32'h1);
    wait_job(8'h80);

    for (int delay = 0; delay < 12; delay++) begin
      logic [TAG_W-1:0] tag;
      logic parity;
      int waited;
      tag = 8'(8'h80 + delay);
      parity = delay[0];
      if (delay < 11) begin
        setup_job(1'b0, 1, 2, 8'(tag + 1), !parity);
        apb_write(12'h004, 32'h1);
      end
      write_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0, parity), 8'd7, data, -1, 6'd1);
      write_burst(tile_addr(1'b0, at(1, 0, 0), 1'b0, parity), 8'd7, data, -1, 6'd2);
      write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0, parity), 8'd7, data, -1, 6'd3);
      for (int n = 0; n < 3; n++) expect_b(AXI_RESP_OKAY);
      repeat (delay) @(posedge clk);
      write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0, parity), 8'd7, data, -1, 6'd4);

      // A refused rewrite that met the next job's bitmap clear waits for it
      waited = 0;
      while (b_seen.size() == 0 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      settle(4);
      expect_cmp_tile(tag, at(0, 0, 0), 1'b0);
      expect_cmp_tile(tag, at(1, 0, 0), 1'b0);
      expect_cmp_tile(tag, at(0, 1, 0), 1'b0);
      if (b_seen.size() == 0) begin
        fail("no response to the rewrite");
      end else if (b_seen[0][1:0] == AXI_RESP_OKAY) begin
        served++;
        expect_cmp_tile(tag, at(0, 1, 0), 1'b0);
      end else if (cmp_tiles.size() != 0) begin
        fail($sformatf("refused rewrite of frame %0h reached the compressor", tag));
      end
      if (b_seen.size() != 0) void'(b_seen.pop_front());
      if (delay < 11) wait_job(8'(tag + 1));
      settle(10);
      apb_expect(12'h014, jobs + 32'(delay + 1));
    end
    if (served == 0 || served == 12) fail($sformatf("%0d of 12 rewrites served", served));
    $display("frame switch sweep: %0d of 12 rewrites served by their own frame", served);
    cmp_seen.delete();
    cmp_tiles.delete();
  endtask

  // Reference of the fault counters: the first reference fault of a tile in
  // a job passes, write-side faults always pass, in handshake order
  bit model_tile_seen[int];
  int unsigned model_fault_count[13];
  int unsigned model_refused = 0;
  int unsigned model_sectors_written = 0;
  int unsigned model_sectors_read = 0;
  int unsigned model_record_reads = 0;
  int unsigned model_header_reads = 0;
  int unsigned model_tiles[4];

  function automatic bit model_pass(input fault_record_t record);
    int key = int'(record.pos);
    bit reference = (record.cause >= CAUSE_CRC) && (record.cause <= CAUSE_HEADER_READ);
    if (reference && model_tile_seen.exists(key)) return 1'b0;
    if (reference) model_tile_seen[key] = 1'b1;
    model_fault_count[record.cause]++;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_start) model_tile_seen.delete();
      if (apt_job_fault_valid && job_apt_fault_ready) void'(model_pass(apt_job_fault));
      if (wre_job_fault_valid && job_wre_fault_ready) void'(model_pass(wre_job_fault));
      if (hdr_job_fault_valid && job_hdr_fault_ready) void'(model_pass(hdr_job_fault));
      if (fch_job_fault_valid && job_fch_fault_ready) void'(model_pass(fch_job_fault));
      for (int d = 0; d < DECOMPRESSORS; d++) begin
        if (dcp_job_fault_valid[d] && job_dcp_fault_ready[d]) void'(model_pass(dcp_job_fault[d]));
      end
      if (bvalid && bready && bresp == AXI_RESP_SLVERR) model_refused++;
    end
  end

  task automatic check_counters();
    settle(8);
    for (int cause = 1; cause <= 12; cause++) begin
      apb_expect(12'('h100 + 4 * cause), model_fault_count[cause]);
    end
    apb_expect(12'h02C, model_refused);
    apb_expect(12'h140, model_sectors_written);
    apb_expect(12'h144, model_sectors_read);
    apb_expect(12'h148, model_record_reads);
    apb_expect(12'h14C, model_header_reads);
    for (int kind = 0; kind < 4; kind++) apb_expect(12'('h150 + 4 * kind), model_tiles[kind]);
  endtask

  // Fault sources driven by the bench: 1 write engine, 2 header manager,
  // 3 fetch engine, 4 and up the decompressors
  task automatic drive_source(input int source, input logic valid, input fault_record_t record);
    case (source)
      1: begin
        wre_job_fault_valid = valid;
        wre_job_fault = record;
      end
      2: begin
        hdr_job_fault_valid = valid;
        hdr_job_fault = record;
      end
      3: begin
        fch_job_fault_valid = valid;
        fch_job_fault = record;
      end
      default: begin
        dcp_job_fault_valid[source-4] = valid;
        dcp_job_fault[source-4] = record;
      end
    endcase
  endtask

  function automatic logic source_ready(input int source);
    case (source)
      1: return job_wre_fault_ready;
      2: return job_hdr_fault_ready;
      3: return job_fch_fault_ready;
      default: return job_dcp_fault_ready[source-4];
    endcase
  endfunction

  // Records back to back on one source, each held until taken
  task automatic offer(input int source, input fault_record_t records[$]);
    @(negedge clk);
    foreach (records[n]) begin
      int waited = 0;
      drive_source(source, 1'b1, records[n]);
      do begin
        @(posedge clk);
        waited++;
      end while (!source_ready(
          source
      ) && waited < 2000);
      if (waited >= 2000) fail($sformatf("source %0d never taken", source));
      @(negedge clk);
    end
    drive_source(source, 1'b0, '0);
  endtask

  function automatic fault_record_t fault(input logic plane, input int row, input int col,
                                          input fault_cause_e cause, input logic [7:0] tag);
    return '{recovered: 1'b0, cause: cause, tag: tag, pos: at(plane, row, col)};
  endfunction

  task automatic drain_log();
    logic [31:0] word;
    do apb_read(12'h018, word); while (word[31]);
  endtask

  task automatic expect_log_empty();
    apb_expect(12'h018, 32'h0000_0000);
  endtask

  // Every register from reset, then writes that must be refused
  task automatic register_access_case();
    logic [31:0] word;
    logic [31:0] unused;
    logic error;
    int unmapped[$] = '{
        'h030,
        'h03C,
        'h05C,
        'h080,
        'h0BC,
        'h0DC,
        'h100,
        'h134,
        'h13C,
        'h160,
        'h17C,
        'h200,
        'h440,
        'h8C0,
        'hFFC
    };
    int read_only[$] = '{
        'h000,
        'h008,
        'h014,
        'h018,
        'h01C,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h0C0,
        'h0C4,
        'h0FC,
        'h104,
        'h118,
        'h130,
        'h140,
        'h148,
        'h15C
    };

    // Reset values
    apb_expect(12'h000, 32'hBDF0_0001);
    for (int offset = 'h008; offset <= 'h02C; offset += 4) apb_expect(12'(offset), 32'h0);
    for (int offset = 'h040; offset <= 'h07C; offset += 4) begin
      if (offset != 'h05C) begin
        apb_expect(12'(offset), 32'h0);
        apb_expect(12'(offset + 'h80), 32'h0);
      end
    end
    for (int offset = 'h104; offset <= 'h130; offset += 4) apb_expect(12'(offset), 32'h0);
    for (int offset = 'h140; offset <= 'h15C; offset += 4) apb_expect(12'(offset), 32'h0);

    // Write-only, read-only and unmapped
    apb_expect_error(1'b0, 12'h004);
    foreach (read_only[n]) begin
      apb_read(12'(read_only[n]), word);
      apb_expect_error(1'b1, 12'(read_only[n]));
      apb_expect(12'(read_only[n]), word);
    end
    foreach (unmapped[n]) begin
      apb_expect_error(1'b0, 12'(unmapped[n]));
      apb_expect_error(1'b1, 12'(unmapped[n]));
    end
    for (int offset = 'h040; offset <= 'h07C; offset += 4) begin
      if (offset != 'h05C) apb_expect(12'(offset), 32'h0);
    end
    apb_expect(12'h008, 32'h0);
    apb_expect(12'h010, 32'h0);

    // Strobes
    apb_access(1'b1, 12'h044, 32'hffff_ffff, 4'b0100, unused, error);
    if (error) fail("strobed FRAME write got PSLVERR");
    apb_expect(12'h044, 32'h00ff_0000);
    apb_access(1'b1, 12'h044, 32'h0000_0000, 4'b0100, unused, error);
    apb_expect(12'h044, 32'h0);
    apb_access(1'b1, 12'h010, 32'hffff_ffff, 4'b1110, unused, error);
    if (error) fail("strobed IRQ_MASK write got PSLVERR");
    apb_expect(12'h010, 32'h0);
    apb_access(1'b1, 12'h004, 32'h0000_0001, 4'b1110, unused, error);
    if (error) fail("strobed CTRL write got PSLVERR");
    apb_expect(12'h008, 32'h0);
    apb_write(12'h058, 32'h3fff_ffff);
    apb_expect(12'h058, 32'h3fff_ffff);
    apb_access(1'b1, 12'h058, 32'h0000_0000, 4'b0101, unused, error);
    apb_expect(12'h058, 32'h3f00_ff00);
    apb_write(12'h04C, 32'h8888_8888);
    apb_expect(12'h04C, 32'h0808_0808);
    apb_write(12'h07C, 32'hffff_ffff);
    apb_expect(12'h07C, 32'h0fff_ffff);
    apb_expect(12'h0FC, 32'h0);
    apb_write(12'h010, 32'h0000_000f);
    apb_expect(12'h010, 32'h0000_000f);
    apb_expect(12'h008, 32'h0000_0000);
  endtask

  // Once-per-tile filter, shadow against active copy, and the sweep at the
  // next job start
  task automatic filter_case();
    logic [31:0] word;
    fault_record_t first;

    setup_job(1'b0, 4, 4, 8'h71);
    apb_write(12'h004, 32'h1);
    wait_accept();
    drain_log();
    apb_write(12'h010, 32'h0000_0002);
    apb_write(12'h00C, 32'h0000_000f);

    // Shadow written while the job runs
    setup_job(1'b1, 7, 8, 8'h72, 1'b1);
    apb_expect(12'h048, 32'h0000_5a72);
    apb_expect(12'h0C8, 32'h0000_5a71);
    apb_expect(12'h044, 32'h0008_0007);
    apb_expect(12'h0C4, 32'h0004_0004);
    apb_expect(12'h040, 32'h0000_0005);
    apb_expect(12'h0C0, 32'h0000_0000);

    // Same tile twice, the second with another cause
    offer(3, '{fault(0, 3, 5, CAUSE_HEADER_READ, 8'h5a)});
    settle(8);
    if (!irq) fail("first fault of a tile raised no interrupt");
    apb_write(12'h00C, 32'h0000_000f);
    offer(4, '{fault(0, 3, 5, CAUSE_CRC, 8'h5a)});
    settle(8);
    if (irq) fail("filtered fault raised the interrupt");
    apb_expect(12'h00C, 32'h0);
    apb_expect_error(1'b1, 12'h018);
    expect_fault(at(0, 3, 5), 8'h5a, CAUSE_HEADER_READ, 1'b0);
    expect_log_empty();

    // One tile from three sources in one cycle, taken in consecutive cycles
    fork
      offer(3, '{fault(0, 7, 9, CAUSE_READ_TIMEOUT, 8'h5a)});
      offer(4, '{fault(0, 7, 9, CAUSE_LENGTH, 8'h5a)});
      offer(5, '{fault(0, 7, 9, CAUSE_ECC, 8'h5a)});
    join
    settle(8);
    apb_read(12'h018, word);
    if (!word[31] || word[15:0] != 16'(at(0, 7, 9)))
      fail($sformatf("tile faulted from three sources logged as 0x%08h", word));
    expect_log_empty();

    // Back to back on one source, two tiles of one row word, then a repeat
    offer(4,
          '{
              fault(1, 2, 4, CAUSE_CRC, 8'h5a),
              fault(1, 2, 5, CAUSE_HEADER, 8'h5a),
              fault(1, 2, 4, CAUSE_READ_ERROR, 8'h5a),
              fault(1, 2, 5, CAUSE_HEADER_TAG, 8'h5a),
              fault(1, 2, 6, CAUSE_HEADER_TAG, 8'h5a)
          });
    settle(8);
    expect_fault(at(1, 2, 4), 8'h5a, CAUSE_CRC, 1'b0);
    expect_fault(at(1, 2, 5), 8'h5a, CAUSE_HEADER, 1'b0);
    expect_fault(at(1, 2, 6), 8'h5a, CAUSE_HEADER_TAG, 1'b0);
    expect_log_empty();

    // Write-side causes pass, on a marked tile and twice on a fresh one,
    // and leave the fresh tile unmarked
    first = fault(0, 3, 5, CAUSE_WRITE_ERROR, 8'h71);
    offer(1, '{first, first});
    offer(2,
          '{fault(0, 9, 1, CAUSE_HEADER_WRITE, 8'h71), fault(0, 9, 1, CAUSE_HEADER_WRITE, 8'h71)});
    offer(1, '{fault(0, 9, 1, CAUSE_WRITE_TIMEOUT, 8'h71)});
    offer(3, '{fault(0, 9, 1, CAUSE_CRC, 8'h5a)});
    settle(8);
    expect_fault(at(0, 3, 5), 8'h71, CAUSE_WRITE_ERROR, 1'b0);
    expect_fault(at(0, 3, 5), 8'h71, CAUSE_WRITE_ERROR, 1'b0);
    expect_fault(at(0, 9, 1), 8'h71, CAUSE_HEADER_WRITE, 1'b0);
    expect_fault(at(0, 9, 1), 8'h71, CAUSE_HEADER_WRITE, 1'b0);
    expect_fault(at(0, 9, 1), 8'h71, CAUSE_WRITE_TIMEOUT, 1'b0);
    expect_fault(at(0, 9, 1), 8'h5a, CAUSE_CRC, 1'b0);
    expect_log_empty();
    check_counters();

    // Next job: its shadow becomes active and every tile is clear again. A
    // record offered in the sweep waits for it.
    apb_write(12'h004, 32'h2);
    settle(8);
    apb_expect(12'h008, 32'h0);
    apb_write(12'h004, 32'h1);
    fork
      offer(3, '{fault(0, 3, 5, CAUSE_ECC, 8'h5a)});
      begin
        settle(4);
        if (!job_active || job_apt_accept) fail("job 72 not sweeping");
      end
    join
    if (!job_apt_accept) fail("fault taken before the sweep ended");
    wait_accept();
    apb_expect(12'h0C8, 32'h0000_5a72);
    apb_expect(12'h0C4, 32'h0008_0007);
    apb_expect(12'h0C0, 32'h0000_0005);
    apb_expect(12'h008, 32'h0000_0011);
    offer(4, '{fault(0, 7, 9, CAUSE_CRC, 8'h5a), fault(0, 3, 5, CAUSE_CRC, 8'h5a)});
    settle(8);
    expect_fault(at(0, 3, 5), 8'h5a, CAUSE_ECC, 1'b0);
    expect_fault(at(0, 7, 9), 8'h5a, CAUSE_CRC, 1'b0);
    expect_log_empty();
    check_counters();
    apb_write(12'h004, 32'h2);
    settle(8);
    apb_write(12'h00C, 32'h0000_000f);
    apb_write(12'h010, 32'h0000_000f);
    $display("filter case done");
  endtask

  // The other five sources each hold a record in every cycle while
  // one-beat partial writes arrive. Job control then takes an aperture record
  // every sixth cycle while a rejected burst needs five, so the aperture's
  // fault queue fills and the bursts behind it wait in setup.
  localparam int PORT_WAIT_BURSTS = 64;
  bit sources_busy = 1'b0;

  function automatic fault_cause_e busy_cause(input int source);
    case (source)
      1: return CAUSE_WRITE_ERROR;
      2: return CAUSE_HEADER_READ;
      3: return CAUSE_READ_ERROR;
      default: return CAUSE_CRC;
    endcase
  endfunction

  // A new tile in every record, so that each passes the filter
  task automatic busy_source(input int source);
    int count = 0;
    @(negedge clk);
    while (sources_busy) begin
      drive_source(source, 1'b1, fault(1'b1, count, source, busy_cause(source), 8'h5a));
      do @(posedge clk); while (!source_ready(source));
      @(negedge clk);
      count++;
    end
    drive_source(source, 1'b0, '0);
  endtask

  task automatic fault_port_wait_case();
    logic [31:0] overflow_before;
    logic [31:0] overflow_after;
    fault_record_t taken[$];
    fault_record_t partial[$];
    fault_record_t expected;
    bit watching = 1'b1;
    bit waiting = 1'b0;
    int waits = 0;
    int waited;

    setup_job(1'b0, 4, 4, 8'h90);
    apb_write(12'h004, 32'h1);
    wait_accept();
    drain_log();
    apb_write(12'h00C, 32'h0000_000f);
    apb_read(12'h01C, overflow_before);
    cmp_seen.delete();
    b_seen.delete();

    fork
      // Records in grant order, and the bursts that wait in setup
      while (watching) begin
        bit setup_full;
        @(posedge clk);
        if (apt_job_fault_valid && job_apt_fault_ready) taken.push_back(apt_job_fault);
        if (wre_job_fault_valid && job_wre_fault_ready) taken.push_back(wre_job_fault);
        if (hdr_job_fault_valid && job_hdr_fault_ready) taken.push_back(hdr_job_fault);
        if (fch_job_fault_valid && job_fch_fault_ready) taken.push_back(fch_job_fault);
        for (int d = 0; d < DECOMPRESSORS; d++) begin
          if (dcp_job_fault_valid[d] && job_dcp_fault_ready[d]) taken.push_back(dcp_job_fault[d]);
        end
        setup_full = u_aperture.u_write.state_q == u_aperture.u_write.BURST_SETUP &&
            !u_aperture.u_write.fault_push_ready;
        if (setup_full && !waiting) waits++;
        waiting = setup_full;
      end

      begin
        sources_busy = 1'b1;
        fork
          busy_source(1);
          busy_source(2);
          busy_source(3);
          busy_source(4);
          busy_source(5);
          begin
            settle(20);

            // Addresses run ahead of the data, so only the aperture paces
            // the bursts
            fork
              begin
                @(negedge clk);
                for (int n = 0; n < PORT_WAIT_BURSTS; n++) begin
                  awvalid = 1'b1;
                  awaddr = tile_addr(1'b0, at(0, 0, n % 4), 1'b0) + 32'd16;
                  awlen = 8'd0;
                  awsize = AXI_SIZE_16;
                  awburst = AXI_BURST_INCR;
                  awid = 6'(n);
                  do @(posedge clk); while (!awready);
                  @(negedge clk);
                end
                awvalid = 1'b0;
              end
              begin
                @(negedge clk);
                for (int n = 0; n < PORT_WAIT_BURSTS; n++) begin
                  wvalid = 1'b1;
                  wdata  = {4{32'(n)}};
                  wstrb  = '1;
                  wlast  = 1'b1;
                  do @(posedge clk); while (!wready);
                  @(negedge clk);
                end
                wvalid = 1'b0;
                wlast  = 1'b0;
              end
            join
            waited = 0;
            while (b_seen.size() < PORT_WAIT_BURSTS && waited < 2000) begin
              @(posedge clk);
              waited++;
            end
            sources_busy = 1'b0;
          end
        join
        settle(8);
        watching = 1'b0;
      end
    join

    $display("fault port wait: %0d of %0d partial writes waited in setup, %0d records taken",
             waits, PORT_WAIT_BURSTS, taken.size());
    if (waits < PORT_WAIT_BURSTS / 2)
      fail($sformatf("only %0d partial writes waited for the fault port", waits));

    // Responses, invalidations and the aperture's records in burst order
    if (b_seen.size() != PORT_WAIT_BURSTS)
      fail($sformatf("%0d responses to %0d partial writes", b_seen.size(), PORT_WAIT_BURSTS));
    foreach (b_seen[n]) begin
      if (b_seen[n] !== {n[0], AXI_RESP_SLVERR})
        fail($sformatf("partial write %0d answered %0h", n, b_seen[n]));
    end
    b_seen.delete();
    for (int n = 0; n < PORT_WAIT_BURSTS; n++) expect_invalidation(at(0, 0, n % 4));
    if (cmp_seen.size() != 0) fail("partial writes sent more than one invalidation each");
    foreach (taken[i]) if (taken[i].cause == CAUSE_PARTIAL_WRITE) partial.push_back(taken[i]);
    if (partial.size() != PORT_WAIT_BURSTS)
      fail($sformatf("%0d partial-write records for %0d bursts", partial.size(), PORT_WAIT_BURSTS));
    foreach (partial[n]) begin
      expected = fault(1'b0, 0, n % 4, CAUSE_PARTIAL_WRITE, 8'h90);
      if (partial[n] !== expected)
        fail($sformatf("record of partial write %0d is %0h, expected %0h", n, partial[n], expected
             ));
    end

    // The log keeps the first 32 records taken and counts the rest
    apb_read(12'h01C, overflow_after);
    if (overflow_after - overflow_before != 32'(taken.size() - 32))
      fail($sformatf(
           "FAULT_OVERFLOW grew by %0d, %0d expected",
           overflow_after - overflow_before,
           taken.size() - 32
           ));
    for (int i = 0; i < 32 && i < taken.size(); i++) begin
      expect_fault(taken[i].pos, taken[i].tag, taken[i].cause, taken[i].recovered);
    end
    expect_log_empty();

    apb_write(12'h004, 32'h2);
    settle(8);
    apb_expect(12'h008, 32'h0);
    apb_write(12'h00C, 32'h0000_000f);
    $display("fault port wait case done");
  endtask

  // Traffic counters from driven events, several fields in one cycle
  task automatic event_counter_case();
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      fch_event = fetch_event_t'($bits(fetch_event_t)'($urandom));
      wre_event = write_event_t'($bits(write_event_t)'($urandom));
      if ($urandom_range(0, 3) == 0) fch_event = '0;
      if (fch_event.record_read) model_sectors_read += fch_event.record_sectors;
      if (fch_event.record_read) model_record_reads++;
      if (fch_event.header_read) model_header_reads++;
      if (fch_event.tile_hit) model_tiles[0]++;
      if (fch_event.tile_merged) model_tiles[1]++;
      if (fch_event.tile_missed) model_tiles[2]++;
      if (fch_event.tile_faulted) model_tiles[3]++;
      if (wre_event.record_write) model_sectors_written += wre_event.record_sectors;
    end
    @(negedge clk);
    fch_event = '0;
    wre_event = '0;
    check_counters();
    $display("event counters: %0d sectors written, %0d read, %0d hits", model_sectors_written,
             model_sectors_read, model_tiles[0]);
  endtask

  // A record that meets a full log in the cycle of a FAULT_LOG pop is kept.
  // We measure the record's latency to the log once through the interrupt,
  // then place the pop from two cycles before to two cycles after it. Only a
  // pop after the record's arrival loses it.
  task automatic pop_while_full_case();
    logic [31:0] word;
    logic [31:0] overflow;
    int latency;
    fault_record_t probe;

    drain_log();
    apb_write(12'h010, 32'h0000_0002);
    apb_write(12'h00C, 32'h0000_000f);
    probe = fault(1, 100, 60, CAUSE_PARTIAL_WRITE, 8'hee);
    @(negedge clk);
    drive_source(1, 1'b1, probe);
    latency = 0;
    while (!irq && latency < 50) begin
      @(negedge clk);
      drive_source(1, 1'b0, '0);
      latency++;
    end
    if (!irq) fail("no interrupt for the probe record");
    expect_fault(at(1, 100, 60), 8'hee, CAUSE_PARTIAL_WRITE, 1'b0);
    apb_write(12'h00C, 32'h0000_000f);
    apb_write(12'h010, 32'h0000_000f);

    for (int offset = -2; offset <= 2; offset++) begin
      fault_record_t fill[$];
      logic [31:0] unused;
      logic error;
      for (int n = 0; n < 32; n++)
      fill.push_back(fault(0, n, offset + 2, CAUSE_WRITE_ERROR, 8'(n)));
      offer(1, fill);
      settle(8);
      apb_read(12'h01C, overflow);

      // The interrupt shows in cycle latency, so the record reaches the log
      // in cycle latency - 1. The pop happens in the access cycle, two after
      // the call.
      fork
        begin
          repeat (4) @(negedge clk);
          drive_source(1, 1'b1, probe);
          @(negedge clk);
          drive_source(1, 1'b0, '0);
        end
        begin
          repeat (latency + 1 + offset) @(negedge clk);
          apb_access(1'b0, 12'h018, 32'd0, 4'h0, word, error);
        end
      join
      if (error || word !== {1'b1, 2'b00, 1'b0, CAUSE_WRITE_ERROR, 8'd0, at(0, 0, offset + 2)})
        fail($sformatf("pop at offset %0d read 0x%08h", offset, word));
      settle(8);
      apb_expect(12'h01C, overflow + ((offset > 0) ? 32'd1 : 32'd0));
      for (int n = 1; n < 32; n++) begin
        expect_fault(at(0, n, offset + 2), 8'(n), CAUSE_WRITE_ERROR, 1'b0);
      end
      if (offset <= 0) expect_fault(at(1, 100, 60), 8'hee, CAUSE_PARTIAL_WRITE, 1'b0);
      apb_read(12'h018, word);
      if (word[31]) fail($sformatf("pop at offset %0d: log not empty, 0x%08h", offset, word));
      if (errors != 0)
        $display("pop at offset %0d relative to the record: %0d errors so far", offset, errors);
    end
    $display("pop while full case done");
  endtask

  initial begin
    logic [AXI_DATA_W-1:0] data[];
    logic [AXI_DATA_W-1:0] last_data[];
    logic [31:0] word;
    int waited;

    void'($urandom(7));
    awvalid = 1'b0;
    wvalid = 1'b0;
    wlast = 1'b0;
    arvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    other_idle = 1'b1;
    ecc_count = '0;
    stale_pulse = 1'b0;
    fch_event = '0;
    wre_event = '0;
    wre_job_fault_valid = 1'b0;
    hdr_job_fault_valid = 1'b0;
    fch_job_fault_valid = 1'b0;
    dcp_job_fault_valid = '0;
    wre_job_fault = '0;
    hdr_job_fault = '0;
    fch_job_fault = '0;
    dcp_job_fault = '0;
    dcp_beat = '{0, 0};
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    register_access_case();
    event_counter_case();

    // Illegal read with no job
    read_burst(tile_addr(1'b1, at(0, 0, 0), 1'b0), 8'd7, 6'd3);
    expect_error_read(8, 6'd3);

    // Job 1: 8-bit, 3 tiles by 2 rows, 9 tiles with chroma
    setup_job(1'b0, 3, 2, 8'h11);
    apb_write(12'h004, 32'h1);
    wait_accept();
    apb_expect(12'h008, 32'h0000_0001);
    apb_expect(12'h0C8, 32'h0000_5a11);

    // Two legal tiles
    random_data(16, data);
    write_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0), 8'd15, data, -1, 6'd1);
    expect_b(AXI_RESP_OKAY);
    expect_tile(at(0, 0, 0), data, 0, 1'b0);
    expect_tile(at(0, 0, 1), data, 8, 1'b0);

    // Misaligned write touching two tiles
    random_data(8, data);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0) + 32'd16, 8'd7, data, -1, 6'd2);
    expect_b(AXI_RESP_SLVERR);
    settle(4);
    expect_invalidation(at(0, 1, 0));
    expect_invalidation(at(0, 1, 1));
    expect_fault(at(0, 1, 0), 8'h11, CAUSE_PARTIAL_WRITE, 1'b0);

    // Strobe failure in the second of three tiles
    random_data(24, data);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0), 8'd23, data, 10, 6'd3);
    expect_b(AXI_RESP_SLVERR);
    settle(4);
    expect_tile(at(0, 1, 0), data, 0, 1'b0);
    expect_invalidation(at(0, 1, 1));
    expect_invalidation(at(0, 1, 2));
    expect_invalidation(at(0, 1, 0));
    expect_fault(at(0, 1, 0), 8'h11, CAUSE_PARTIAL_WRITE, 1'b0);
    apb_expect(12'h018, 32'h0000_0000);

    // Out-of-frame and wrong-surface writes invalidate nothing
    random_data(8, data);
    write_burst(tile_addr(1'b0, at(0, 2, 0), 1'b0), 8'd7, data, -1, 6'd4);
    expect_b(AXI_RESP_SLVERR);
    write_burst(tile_addr(1'b1, at(0, 0, 0), 1'b0), 8'd7, data, -1, 6'd5);
    expect_b(AXI_RESP_SLVERR);
    settle(4);
    if (cmp_seen.size() != 0) fail("out-of-frame write sent transfers");
    expect_fault(at(0, 2, 0), 8'h11, CAUSE_PARTIAL_WRITE, 1'b0);
    expect_fault(at(0, 0, 0), 8'h11, CAUSE_PARTIAL_WRITE, 1'b0);

    // Reads: two tiles, the second answers SLVERR beats
    read_burst(tile_addr(1'b1, at(0, 0, 1), 1'b0), 8'd15, 6'd9);
    read_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0), 8'd7, 6'd10);
    read_burst(tile_addr(1'b1, at(1, 0, 0), 1'b0), 8'd23, 6'd11);
    expect_read_tiles(at(0, 0, 1), 2, 1'b0, 6'd9);
    expect_error_read(8, 6'd10);
    expect_read_tiles(at(1, 0, 0), 3, 1'b0, 6'd11);
    apb_expect(12'h028, 32'd2);

    // Faults from two units in one cycle
    @(negedge clk);
    wre_job_fault_valid = 1'b1;
    wre_job_fault = '{recovered: 1'b1, cause: CAUSE_WRITE_ERROR, tag: 8'h11, pos: at(0, 0, 1)};
    dcp_job_fault_valid[1] = 1'b1;
    dcp_job_fault[1] = '{recovered: 1'b0, cause: CAUSE_CRC, tag: 8'h5a, pos: at(1, 0, 2)};
    waited = 0;
    while (wre_job_fault_valid || dcp_job_fault_valid[1]) begin
      @(posedge clk);
      if (job_wre_fault_ready) wre_job_fault_valid <= 1'b0;
      if (job_dcp_fault_ready[1]) dcp_job_fault_valid[1] <= 1'b0;
      @(negedge clk);
    end
    settle(3);
    expect_fault(at(0, 0, 1), 8'h11, CAUSE_WRITE_ERROR, 1'b1);
    expect_fault(at(1, 0, 2), 8'h5a, CAUSE_CRC, 1'b0);
    apb_expect(12'h00C, 32'h0000_0002);
    apb_write(12'h00C, 32'h0000_0002);
    apb_expect(12'h00C, 32'h0000_0000);
    if (irq) fail("irq still high after clear");

    // Remaining tiles except luma (0, 2), then arm a P010 job
    random_data(24, data);
    write_burst(tile_addr(1'b0, at(1, 0, 0), 1'b0), 8'd23, data, -1, 6'd12);
    expect_b(AXI_RESP_OKAY);
    settle(4);
    for (int col = 0; col < 3; col++) expect_tile(at(1, 0, col), data, 8 * col, 1'b0);
    apb_expect(12'h008, 32'h0000_0001);
    setup_job(1'b1, 2, 2, 8'h22, 1'b1);
    apb_write(12'h004, 32'h1);
    apb_expect(12'h008, 32'h0000_0003);

    // The last tile fills the bitmap, an AW of the next frame in the next
    // cycle must wait for the next job
    random_data(8, last_data);
    random_data(16, data);
    write_burst(tile_addr(1'b0, at(0, 0, 2), 1'b0), 8'd7, last_data, -1, 6'd13);
    waited = 0;
    while (!bvalid && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    awvalid = 1'b1;
    awaddr = tile_addr(1'b0, at(0, 0, 0), 1'b1, 1'b1);
    awlen = 8'd15;
    awsize = AXI_SIZE_16;
    awburst = AXI_BURST_INCR;
    awid = 6'd14;
    @(posedge clk);
    if (awready) fail("AW accepted right after the frame's last response");
    waited = 0;
    while (!awready && waited < 2000) begin
      if (job_desc.target_tag != 8'h22 && awready) fail("AW accepted by the old job");
      @(posedge clk);
      waited++;
    end
    if (!job_apt_accept || job_desc.target_tag != 8'h22) fail("AW accepted outside job 2");
    @(negedge clk);
    awvalid = 1'b0;
    expect_b(AXI_RESP_OKAY);
    expect_tile(at(0, 0, 2), last_data, 0, 1'b0);
    apb_expect(12'h014, 32'd1);
    apb_expect(12'h00C, 32'h0000_0001);
    apb_expect(12'h008, 32'h0000_0011);
    apb_expect(12'h0C0, 32'h0000_0005);

    // P010 tile data for the held AW
    for (int beat = 0; beat < 16; beat++) begin
      wvalid = 1'b1;
      wdata  = data[beat];
      wstrb  = '1;
      wlast  = (beat == 15);
      do @(posedge clk); while (!wready);
      @(negedge clk);
    end
    wvalid = 1'b0;
    expect_b(AXI_RESP_OKAY);
    settle(4);
    expect_tile(at(0, 0, 0), data, 0, 1'b1);

    // P010 read
    read_burst(tile_addr(1'b1, at(0, 1, 0), 1'b1, 1'b1), 8'd31, 6'd20);
    expect_read_tiles(at(0, 1, 0), 2, 1'b1, 6'd20);

    // Abort, then every burst is answered with SLVERR
    other_idle = 1'b0;
    apb_write(12'h004, 32'h2);
    apb_expect(12'h008, 32'h0000_0019);
    random_data(16, data);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b1, 1'b1), 8'd15, data, -1, 6'd21);
    expect_b(AXI_RESP_SLVERR);
    other_idle = 1'b1;
    settle(4);
    apb_expect(12'h008, 32'h0000_0000);
    apb_expect(12'h00C, 32'h0000_0005);
    if (!irq) fail("irq low with job_done and abort_done set");
    if (cmp_seen.size() != 0) fail("aborted job sent transfers");
    apb_expect(12'h018, 32'h0000_0000);

    // Random traffic in a frame too large to fill, at both depths
    for (int depth = 0; depth < 2; depth++) begin
      setup_job(depth[0], 64, 512, 8'h33);
      apb_write(12'h004, 32'h1);
      wait_accept();
      if (depth == 0) begin
        // Five full-row bursts behind a response that waits for BREADY
        b_hold = 1'b1;
        b_full.delete();
        cmp_seen.delete();
        random_data(256, data);
        for (int n = 0; n < 5; n++) begin
          write_burst(tile_addr(1'b0, at(0, 10 + n, 0), 1'b0), 8'd255, data, -1, 6'(40 + n));
        end
        waited = 0;
        while (cmp_seen.size() < 5 * 32 * 8 && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        settle(10);
        b_hold = 1'b0;
        settle(20);
        if (b_full.size() != 5)
          fail($sformatf("%0d responses after the BREADY stall", b_full.size()));
        for (int n = 0; n < 5; n++) begin
          if (n < b_full.size() && b_full[n] !== {6'(40 + n), AXI_RESP_OKAY}) begin
            fail($sformatf("response %0d after the BREADY stall is %0h", n, b_full[n]));
          end
        end
        for (int n = 0; n < 5; n++) begin
          for (int col = 0; col < 32; col++) expect_tile(at(0, 10 + n, col), data, 8 * col, 1'b0);
        end
        b_seen.delete();
      end
      random_traffic(depth[0], 64, 512, 150, 150);
      apb_write(12'h004, 32'h2);
      settle(8);
      apb_expect(12'h008, 32'h0000_0000);
    end
    setup_job(1'b0, 5, 6, 8'h44);
    apb_write(12'h004, 32'h1);
    wait_accept();
    random_traffic(1'b0, 5, 6, 100, 100);
    apb_write(12'h004, 32'h2);
    settle(8);
    while (1) begin
      apb_read(12'h018, word);
      if (!word[31]) break;
    end

    // Job of three tiles with no shadow armed behind it
    apb_read(12'h014, word);
    setup_job(1'b0, 1, 2, 8'h55);
    apb_write(12'h004, 32'h1);
    wait_accept();
    begin
      int latency;
      @(negedge clk);
      arvalid = 1'b1;
      araddr  = tile_addr(1'b1, at(0, 1, 0), 1'b0);
      arlen   = 8'd7;
      arsize  = AXI_SIZE_16;
      arburst = AXI_BURST_INCR;
      arid    = 6'd30;
      do @(posedge clk); while (!arready);
      @(negedge clk);
      arvalid = 1'b0;
      latency = 0;
      while (!apt_fch_valid) begin
        @(posedge clk);
        latency++;
      end
      if (latency > 1) fail($sformatf("first tile request %0d cycles after AR", latency));
      expect_read_tiles(at(0, 1, 0), 1, 1'b0, 6'd30);
    end
    random_data(8, data);
    write_burst(tile_addr(1'b0, at(0, 0, 0), 1'b0), 8'd7, data, -1, 6'd31);
    write_burst(tile_addr(1'b0, at(1, 0, 0), 1'b0), 8'd7, data, -1, 6'd32);
    write_burst(tile_addr(1'b0, at(0, 1, 0), 1'b0), 8'd7, data, -1, 6'd33);
    for (int n = 0; n < 3; n++) expect_b(AXI_RESP_OKAY);
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = tile_addr(1'b0, at(0, 0, 0), 1'b0, 1'b1);
    awlen   = 8'd7;
    awsize  = AXI_SIZE_16;
    awburst = AXI_BURST_INCR;
    awid    = 6'd34;
    @(posedge clk);
    if (awready) fail("AW accepted right after the last response of a full frame");
    while (!awready) @(posedge clk);
    if (job_active) fail("AW after a full frame accepted while the job was active");
    @(negedge clk);
    awvalid = 1'b0;
    for (int beat = 0; beat < 8; beat++) begin
      wvalid = 1'b1;
      wdata  = data[beat];
      wstrb  = '1;
      wlast  = (beat == 7);
      do @(posedge clk); while (!wready);
      @(negedge clk);
    end
    wvalid = 1'b0;
    expect_b(AXI_RESP_SLVERR);
    apb_expect(12'h014, word + 32'd1);
    apb_expect(12'h008, 32'h0000_0000);
    settle(4);
    cmp_seen.delete();

    frame_parity_case();
    frame_switch_sweep();
    filter_case();
    fault_port_wait_case();

    // A full log drops and counts
    apb_write(12'h00C, 32'hf);
    apb_read(12'h01C, word);
    @(negedge clk);
    wre_job_fault_valid = 1'b1;
    for (int n = 0; n < 40; n++) begin
      wre_job_fault = '{
          recovered: 1'b0,
          cause: CAUSE_WRITE_TIMEOUT,
          tag: 8'(n),
          pos: at(0, n, 0)
      };
      do @(posedge clk); while (!job_wre_fault_ready);
      @(negedge clk);
    end
    wre_job_fault_valid = 1'b0;
    ecc_count = CORRECTED_W'(5);
    stale_pulse = 1'b1;
    @(negedge clk);
    ecc_count = '0;
    @(negedge clk);
    stale_pulse = 1'b0;
    settle(4);
    apb_expect(12'h01C, word + 32'd8);
    apb_expect(12'h00C, 32'h0000_000a);
    apb_expect(12'h020, 32'd5);
    apb_expect(12'h024, 32'd2);
    for (int n = 0; n < 32; n++) expect_fault(at(0, n, 0), 8'(n), CAUSE_WRITE_TIMEOUT, 1'b0);
    apb_expect(12'h018, 32'h0000_0000);

    pop_while_full_case();
    event_counter_case();
    check_counters();

    settle(20);
    if (!apt_job_idle) fail("aperture not idle at the end");
    if (errors == 0) $display("PASS tb_apt_job");
    else $display("FAIL tb_apt_job: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL tb_apt_job: timeout");
    $finish;
  end

endmodule
