// Abort while a failed record write waits for its retry

// The aborted job writes whole tile rows, and DRAM takes write addresses
// slowly, so record writes queue in the block. The first record write of
// one tile is answered with SLVERR, and CTRL.abort is written so that its
// access completes two cycles after that response. The
// retry still waits behind the queued writes then, so it must never be
// issued: the tile gets a second write error record, not recovered, and an
// invalid header. The next job runs with DRAM at full speed.
class bdn_tb_port_defects extends bdn_tb_verify_ahead;
  longint failed_slot;
  longint failed_header;
  int     failed_id;
  longint failed_response;
  longint abort_access;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    failed_id = -1;
    failed_response = -1;
    abort_access = -1;
  endfunction

  // Whole tile rows, in the codec's row order
  function void row_plan(bdn_tb_job_desc desc);
    int planes[$];
    int rows  [$];
    desc.write_plan.delete();
    raster_order(desc.height_rows, planes, rows);
    foreach (planes[i])
    desc.write_plan.push_back(single(planes[i], rows[i], 0, desc.width_tiles, 0, 1'b0));
  endfunction

  // Record writes of the failed tile: the first one's ID, and any address
  // presented after it
  task automatic watch_failed_slot();
    bit was_valid;
    was_valid = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (dram.vif.awvalid && !was_valid && longint'(dram.vif.awaddr) == failed_slot) begin
        if (abort_access >= 0) begin
          error($sformatf(
                "record write of the failed tile at %010h presented at cycle %0d, %0d cycles after the abort access",
                failed_slot,
                cycle,
                cycle - abort_access
                ));
        end else if (failed_id >= 0) begin
          error($sformatf(
                "retry of the failed tile presented at cycle %0d, before the abort, so the case missed its timing",
                cycle
                ));
        end
      end
      if (dram.vif.awvalid && dram.vif.awready && longint'(dram.vif.awaddr) == failed_slot &&
          failed_id < 0)
        failed_id = int'(dram.vif.awid);
      was_valid = dram.vif.awvalid && !dram.vif.awready;
    end
  endtask

  task automatic run_abort_retry_wait();
    bdn_tb_job_desc        desc;
    bdn_tb_fault_t         fault;
    bit             [31:0] value;
    bit             [15:0] header;
    int                    plane;
    int                    row;
    int                    col;
    desc = cfg.jobs[0];
    plane = cfg.scenario_args.size() > 0 ? cfg.scenario_args[0] : 0;
    row = cfg.scenario_args.size() > 1 ? cfg.scenario_args[1] : 0;
    col = cfg.scenario_args.size() > 2 ? cfg.scenario_args[2] : 4;
    failed_slot = cfg.set_bases[desc.target_set][2+plane] + longint'(row) * 16384 +
        longint'(col) * 256;
    failed_header = cfg.set_bases[desc.target_set][plane] + longint'(row) * 128 + longint'(col) * 2;
    row_plan(desc);
    setup();
    fork
      watch_failed_slot();
    join_none
    start_job(desc, 1'b1);

    // The fault log is left alone until the abort, so that no APB access is
    // in flight when CTRL has to be written. Started in the cycle of the
    // SLVERR, the access completes two cycles later.
    forever begin
      @(posedge vif.clk);
      if (dram.vif.bvalid && dram.vif.bready && failed_id >= 0 && int'(dram.vif.bid) == failed_id)
        break;
    end
    failed_response = cycle;
    if (dram.vif.bresp != 2'b10)
      error(
          $sformatf(
          "first record write of the failed tile answered with %0d, SLVERR planned", dram.vif.bresp
          ));
    $display("[tb] first record write of tile %0d/%0d/%0d on id %0d answered at cycle %0d", plane,
             row, col, failed_id, failed_response);

    // Abort with nothing tolerated: the failed tile's two records are the
    // only faults of the job
    codec.paused = 1'b1;
    if (codec.aw_busy) codec.aw_txn.resp_any = 1'b1;
    foreach (codec.jobs[i]) begin
      if (codec.jobs[i].index != desc.index) continue;
      codec.jobs[i].writes.delete();
      codec.jobs[i].reads.delete();
    end
    foreach (collector.writes[i]) collector.writes[i].resp_any = 1'b1;
    fault.plane = plane;
    fault.row = row;
    fault.col_low = col;
    fault.col_high = col;
    fault.tag = desc.target_tag;
    fault.cause = 9;
    fault.recovered = 1;
    expected_faults.push_back(fault);
    fault.recovered = 0;
    expected_faults.push_back(fault);
    abort_pending   = 1'b1;
    abort_done_seen = 1'b0;
    apb.write(12'h004, 32'h2);
    abort_access = cycle;
    echo_dram.abort_cycle = cycle;
    $display("[tb] CTRL.abort access at cycle %0d, %0d cycles after the SLVERR", abort_access,
             abort_access - failed_response);
    while (!abort_done_seen) begin
      service_irq();
      if (!abort_done_seen) clocks(4);
    end
    $display("[tb] abort_done seen at cycle %0d, %0d cycles after the abort", cycle,
             cycle - abort_access);
    void'(echo_dram.open_accesses(desc.read_timeout, desc.write_timeout));
    echo_dram.quiet = 1'b1;
    apb.read(12'h008, value);
    if (value[4:0] != 5'h0) error($sformatf("STATUS %08h after abort_done, idle expected", value));
    while (!codec.idle()) @(posedge vif.clk);
    abort_pending = 1'b0;
    while (!echo_dram.drained()) @(posedge vif.clk);
    clocks(50);
    echo_dram.quiet = 1'b0;
    echo_dram.abort_cycle = -1;
    codec.paused = 1'b0;
    service_irq();
    apb.read(12'h014, value);
    job_offset = 1 - int'(value);
    collector.jobs.delete(desc.index);

    // One record write of the tile and an invalid header
    if (dram.write_bursts_at[failed_slot] != 1)
      error($sformatf(
            "%0d record writes of the failed tile, only the first attempt expected",
            dram.write_bursts_at[failed_slot]
            ));
    header = {dram.read_byte(failed_header + 1), dram.read_byte(failed_header)};
    if (header[1:0] != 2'b00 || ^header)
      error($sformatf("header %04h of the failed tile, invalid expected", header));
    foreach (expected_faults[i])
      if (expected_faults[i].tag == desc.target_tag)
        error($sformatf(
              "no record with cause 9 and recovered %0d for the failed tile by abort_done",
              expected_faults[i].recovered
              ));
    for (int i = expected_faults.size() - 1; i >= 0; i--)
      if (expected_faults[i].tag == desc.target_tag) expected_faults.delete(i);

    echo_dram.awready_pct = 100;
    for (int k = 1; k < cfg.jobs.size(); k++) begin
      start_job(cfg.jobs[k], 1'b1);
      finish_job(cfg.jobs[k]);
    end
    finish();
  endtask

  virtual task automatic run();
    if (cfg.scenario == "abort_retry_wait") run_abort_retry_wait();
    else super.run();
  endtask
endclass
