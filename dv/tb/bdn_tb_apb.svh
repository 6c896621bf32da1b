// APB register driver

class bdn_tb_apb;
  virtual bdn_tb_apb_if vif;
  int errors;
  // PREADY stays low until the internal reset is released, three cycles
  // after rst_n rises, so an access started then may wait that long
  int wait_allowance;

  function new(virtual bdn_tb_apb_if vif);
    this.vif = vif;
    errors = 0;
    wait_allowance = 0;
    reset();
  endfunction

  function void reset();
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
    vif.pstrb <= '0;
    vif.pprot <= '0;
  endfunction

  task automatic access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                         output bit [31:0] rdata, output bit slverr);
    int waits;
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= write ? wdata : '0;
    vif.pstrb <= write ? strb : '0;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    @(posedge vif.clk);
    waits = 0;
    while (!vif.pready) begin
      waits++;
      @(posedge vif.clk);
    end
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    if (waits > wait_allowance) begin
      errors++;
      $display("[tb] ERROR apb %s %03h took %0d wait states", write ? "write" : "read", addr,
               waits);
    end
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0);
    bit [31:0] unused;
    bit        slverr;
    access (1'b1, addr, data, 4'hF, unused, slverr);
    if (slverr != expect_error) begin
      errors++;
      $display("[tb] ERROR apb write %03h = %08h PSLVERR=%0d", addr, data, slverr);
    end
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 1'b0);
    bit slverr;
    access (1'b0, addr, '0, 4'h0, data, slverr);
    if (slverr != expect_error) begin
      errors++;
      $display("[tb] ERROR apb read %03h PSLVERR=%0d", addr, slverr);
    end
  endtask
endclass
