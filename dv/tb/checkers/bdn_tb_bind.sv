// Port checkers bound into the block

bind bdn_fbc bdn_tb_axi_check #(
    .ADDR_W(32),
    .ID_W  (6)
) u_tb_codec_port_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (s_axi_awid),
    .awaddr (s_axi_awaddr),
    .awlen  (s_axi_awlen),
    .awsize (s_axi_awsize),
    .awburst(s_axi_awburst),
    .awvalid(s_axi_awvalid),
    .awready(s_axi_awready),
    .wdata  (s_axi_wdata),
    .wstrb  (s_axi_wstrb),
    .wlast  (s_axi_wlast),
    .wvalid (s_axi_wvalid),
    .wready (s_axi_wready),
    .bid    (s_axi_bid),
    .bresp  (s_axi_bresp),
    .bvalid (s_axi_bvalid),
    .bready (s_axi_bready),
    .arid   (s_axi_arid),
    .araddr (s_axi_araddr),
    .arlen  (s_axi_arlen),
    .arsize (s_axi_arsize),
    .arburst(s_axi_arburst),
    .arvalid(s_axi_arvalid),
    .arready(s_axi_arready),
    .rid    (s_axi_rid),
    .rdata  (s_axi_rdata),
    .rresp  (s_axi_rresp),
    .rlast  (s_axi_rlast),
    .rvalid (s_axi_rvalid),
    .rready (s_axi_rready)
);

bind bdn_fbc bdn_tb_axi_check #(
    .ADDR_W(40),
    .ID_W  (6)
) u_tb_dram_port_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);

bind bdn_fbc bdn_tb_apb_check u_tb_apb_port_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .paddr  (paddr),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pready (pready),
    .pslverr(pslverr),
    .irq    (irq)
);
