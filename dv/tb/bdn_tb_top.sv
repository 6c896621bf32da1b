// Top-level testbench of bdn_fbc

module bdn_tb_top;
  import bdn_tb_pkg::*;

  logic clk;
  logic rst_n;

  bdn_tb_reset_if reset_if (.clk(clk));
  assign rst_n = reset_if.rst_n;

  bdn_tb_axi_if #(
      .ADDR_W(32),
      .ID_W  (6)
  ) codec_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bdn_tb_axi_if #(
      .ADDR_W(40),
      .ID_W  (6)
  ) dram_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  bdn_tb_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  bdn_fbc u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (codec_if.awid),
      .s_axi_awaddr (codec_if.awaddr),
      .s_axi_awlen  (codec_if.awlen),
      .s_axi_awsize (codec_if.awsize),
      .s_axi_awburst(codec_if.awburst),
      .s_axi_awvalid(codec_if.awvalid),
      .s_axi_awready(codec_if.awready),
      .s_axi_wdata  (codec_if.wdata),
      .s_axi_wstrb  (codec_if.wstrb),
      .s_axi_wlast  (codec_if.wlast),
      .s_axi_wvalid (codec_if.wvalid),
      .s_axi_wready (codec_if.wready),
      .s_axi_bid    (codec_if.bid),
      .s_axi_bresp  (codec_if.bresp),
      .s_axi_bvalid (codec_if.bvalid),
      .s_axi_bready (codec_if.bready),
      .s_axi_arid   (codec_if.arid),
      .s_axi_araddr (codec_if.araddr),
      .s_axi_arlen  (codec_if.arlen),
      .s_axi_arsize (codec_if.arsize),
      .s_axi_arburst(codec_if.arburst),
      .s_axi_arvalid(codec_if.arvalid),
      .s_axi_arready(codec_if.arready),
      .s_axi_rid    (codec_if.rid),
      .s_axi_rdata  (codec_if.rdata),
      .s_axi_rresp  (codec_if.rresp),
      .s_axi_rlast  (codec_if.rlast),
      .s_axi_rvalid (codec_if.rvalid),
      .s_axi_rready (codec_if.rready),
      .m_axi_awid   (dram_if.awid),
      .m_axi_awaddr (dram_if.awaddr),
      .m_axi_awlen  (dram_if.awlen),
      .m_axi_awsize (dram_if.awsize),
      .m_axi_awburst(dram_if.awburst),
      .m_axi_awvalid(dram_if.awvalid),
      .m_axi_awready(dram_if.awready),
      .m_axi_wdata  (dram_if.wdata),
      .m_axi_wstrb  (dram_if.wstrb),
      .m_axi_wlast  (dram_if.wlast),
      .m_axi_wvalid (dram_if.wvalid),
      .m_axi_wready (dram_if.wready),
      .m_axi_bid    (dram_if.bid),
      .m_axi_bresp  (dram_if.bresp),
      .m_axi_bvalid (dram_if.bvalid),
      .m_axi_bready (dram_if.bready),
      .m_axi_arid   (dram_if.arid),
      .m_axi_araddr (dram_if.araddr),
      .m_axi_arlen  (dram_if.arlen),
      .m_axi_arsize (dram_if.arsize),
      .m_axi_arburst(dram_if.arburst),
      .m_axi_arvalid(dram_if.arvalid),
      .m_axi_arready(dram_if.arready),
      .m_axi_rid    (dram_if.rid),
      .m_axi_rdata  (dram_if.rdata),
      .m_axi_rresp  (dram_if.rresp),
      .m_axi_rlast  (dram_if.rlast),
      .m_axi_rvalid (dram_if.rvalid),
      .m_axi_rready (dram_if.rready),
      .paddr        (apb_if.paddr),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .pready       (apb_if.pready),
      .prdata       (apb_if.prdata),
      .pslverr      (apb_if.pslverr),
      .irq          (apb_if.irq)
  );

  // The ring fault hooks reach into the ring's RAM model, which a netlist
  // does not have
`ifndef BDN_TB_NETLIST
  bdn_tb_ring_flip u_ring_flip (
      .clk         (clk),
      .ar_handshake(dram_if.arvalid && dram_if.arready),
      .araddr      (dram_if.araddr)
  );

  bdn_tb_ring_sweep u_ring_sweep (.clk(clk));
`endif

  bdn_tb_env  env;
  bdn_tb_case cfg;
  string      test;
  string      case_dir;
  longint     seed;

  // 400 MHz
  initial clk = 1'b0;
  always #1250 clk = ~clk;

  always @(posedge clk) if (env != null) env.tick(rst_n);

  // Watchdog
  always @(posedge clk) begin
    if (env != null && env.cycle > cfg.timeout_cycles) begin
      $display("[tb] ERROR watchdog: no end after %0d cycles", env.cycle);
      env.collector.report_lost();
      $display("FAIL %s seed %0d: hung", test, seed);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int errors;
    // Reset is asserted with an edge after time zero, so that the block's
    // asynchronous reset acts on flops that start from random values
    reset_if.rst_n = 1'b1;
    #100;
    reset_if.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "smoke_nv12";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = {"build/tb/", test};
    cfg = new();
    if (!cfg.load(case_dir)) begin
      $display("FAIL %s seed %0d: case %s unreadable", test, seed, case_dir);
      $fatal(1, "case");
    end
    if (cfg.scenario != "") begin
      bdn_tb_abort_armed directed;
      directed = new(apb_if, codec_if, dram_if, reset_if, test, seed, cfg);
      env = directed;
    end else if (cfg.campaign) begin
      bdn_tb_campaign campaign;
      campaign = new(apb_if, codec_if, dram_if, reset_if, test, seed, cfg);
      env = campaign;
    end else begin
      env = new(apb_if, codec_if, dram_if, reset_if, test, seed, cfg);
    end

    repeat (20) @(posedge clk);
    @(negedge clk);
    reset_if.rst_n = 1'b1;
    repeat (10) @(posedge clk);

    env.run();

    errors = env.total_errors();
    $display("[tb] %0d jobs, %0d cycles, %0d errors, %0d faults logged", env.jobs_done, env.cycle,
             errors, env.faults);
    if (errors == 0) begin
      $display("PASS %s seed %0d", test, seed);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d errors", test, seed, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
