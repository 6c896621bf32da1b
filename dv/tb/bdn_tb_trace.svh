// DRAM and codec read trace for the tiering check

class bdn_tb_trace;
  virtual bdn_tb_axi_if #(40, 6, 128) dram_vif;
  virtual bdn_tb_axi_if #(32, 6, 128) codec_vif;
  bdn_tb_codec                        codec;
  int                                 fd;
  bit                                 counters;
  bit                                 in_burst;
  int                                 errors;

  function new(string dir, virtual bdn_tb_axi_if #(40, 6, 128) dram_vif,
               virtual bdn_tb_axi_if #(32, 6, 128) codec_vif, bdn_tb_codec codec);
    int    settings;
    string key;
    int    value;
    this.dram_vif = dram_vif;
    this.codec_vif = codec_vif;
    this.codec = codec;
    errors = 0;
    in_burst = 1'b0;
    counters = 1'b1;
    settings = $fopen({dir, "/tiering.txt"}, "r");
    if (settings != 0) begin
      while ($fscanf(
          settings, "%s %d", key, value
      ) == 2)
      if (key == "counters") counters = value != 0;
      $fclose(settings);
    end
    fd = $fopen({dir, "/trace.txt"}, "w");
    if (fd == 0) begin
      $display("[tb] ERROR cannot write %s/trace.txt", dir);
      errors++;
    end
  endfunction

  // Sampled ahead of the codec model, which replaces its AR transaction
  // in the cycle of the handshake
  function void tick(longint cycle);
    bdn_tb_txn txn;
    if (fd == 0) return;
    if (codec_vif.arvalid && codec_vif.arready) begin
      txn = codec.ar_txn;
      $fdisplay(fd, "C %0d %0d %0d %0d %0d %0d", txn.job, cycle, txn.plane, txn.row, txn.col,
                txn.tiles);
    end
    if (codec_vif.rvalid && codec_vif.rready) begin
      if (!in_burst) $fdisplay(fd, "B %0d", cycle);
      in_burst = !codec_vif.rlast;
    end
    if (dram_vif.arvalid && dram_vif.arready)
      $fdisplay(fd, "R %0d %010h %0d %0d", cycle, dram_vif.araddr, dram_vif.arlen, dram_vif.arid);
    if (dram_vif.awvalid && dram_vif.awready)
      $fdisplay(fd, "W %0d %010h %0d %0d", cycle, dram_vif.awaddr, dram_vif.awlen, dram_vif.awid);
  endfunction

  function void mark(string what, int job, longint cycle);
    if (fd == 0) return;
    if (what == "reset") begin
      in_burst = 1'b0;
      $fdisplay(fd, "reset %0d", cycle);
    end else if (what == "restart") begin
      $fdisplay(fd, "restart %0d", cycle);
    end else $fdisplay(fd, "%s %0d %0d", what, job, cycle);
  endfunction

  function void counter(int job, longint cycle, bit [11:0] offset, bit [31:0] value);
    if (fd != 0) $fdisplay(fd, "K %0d %0d %03h %08h", job, cycle, offset, value);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
