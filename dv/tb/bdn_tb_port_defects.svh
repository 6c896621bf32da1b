// Abort around the retry of a failed record write

// One tile's first record write is answered with SLVERR. In abort_retry_wait
// the abort access comes two cycles later, while the retry still waits behind
// queued writes in the block, so the retry must never be issued. In
// abort_retry_presented DRAM holds AWREADY low for the retry and the abort
// comes while it waits. AXI does not let a presented address be withdrawn, so
// the retry goes out once AWREADY rises and its answer is taken as usual.
class bdn_tb_port_defects extends bdn_tb_verify_ahead;
  // Record writes of the watched slot, the DRAM accesses still open when
  // its retry ends and the CTRL.abort access, in the cycles of the DRAM
  // model's tick
  longint       failed_slot;
  longint       failed_header;
  longint       slot_cycle;
  int           slot_presents;
  int           first_id;
  longint       first_issued;
  longint       first_answered;
  bit     [1:0] first_resp;
  longint       retry_presented;
  int           retry_id;
  longint       retry_issued;
  longint       retry_answered;
  bit     [1:0] retry_resp;
  longint       abort_access;
  bit           retry_up_at_abort;
  bit           retry_held_at_abort;
  longint       abort_irq;
  int           retry_timeout;
  int           others_open;
  longint       last_end;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    watch_slot(-1, -1);
  endfunction

  function void watch_slot(longint slot, longint header);
    failed_slot = slot;
    failed_header = header;
    slot_presents = 0;
    first_id = -1;
    first_issued = -1;
    first_answered = -1;
    first_resp = 2'b00;
    retry_presented = -1;
    retry_id = -1;
    retry_issued = -1;
    retry_answered = -1;
    retry_resp = 2'b00;
    abort_access = -1;
    retry_up_at_abort = 1'b0;
    retry_held_at_abort = 1'b0;
    abort_irq = -1;
    retry_timeout = 0;
    others_open = -1;
    last_end = -1;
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

  // DRAM accesses issued and not yet ended, apart from a response on the
  // bus when the retry's is
  function int open_others(bit retry_on_b);
    return dram.b_pending.size() + dram.aw_queue.size() + dram.r_pending.size() +
        (dram.b_busy && !retry_on_b ? 1 : 0);
  endfunction

  // The rows before the failed tile in the codec's order, then its own row
  // up to the tile. Writes queued behind the retry would wait for its answer
  // in the block and end after it, which would hide whether abort_done waits
  // for the retry itself.
  function void plan_until(bdn_tb_job_desc desc, int plane, int row, int col);
    int planes[$];
    int rows  [$];
    desc.write_plan.delete();
    raster_order(desc.height_rows, planes, rows);
    foreach (planes[i]) begin
      if (planes[i] == plane && rows[i] == row) begin
        desc.write_plan.push_back(single(plane, row, 0, col + 1, 0, 1'b0));
        break;
      end
      desc.write_plan.push_back(single(planes[i], rows[i], 0, desc.width_tiles, 0, 1'b0));
    end
  endfunction

  // Sampled just after each edge, like the abort sweep's port monitor, so
  // that a cycle here is the one the DRAM model's tick names
  task automatic monitor_slot();
    bit     aw_waiting;
    longint addr;
    aw_waiting = 1'b0;
    forever begin
      @(posedge vif.clk);
      #2;
      slot_cycle = cycle + 1;
      addr = longint'(dram.vif.awaddr);

      // Addresses and responses of the slot
      if (failed_slot >= 0) begin
        if ((dram.vif.bvalid && dram.vif.bready) || (dram.vif.rvalid && dram.vif.rready && dram.vif.rlast))
          last_end = slot_cycle;
        if (dram.vif.awvalid && !aw_waiting && addr == failed_slot) begin
          slot_presents++;
          if (slot_presents == 2) retry_presented = slot_cycle;
        end
        if (dram.vif.bvalid && dram.vif.bready) begin
          if (first_id >= 0 && first_answered < 0 && int'(dram.vif.bid) == first_id) begin
            first_answered = slot_cycle;
            first_resp = dram.vif.bresp;
          end else if (retry_id >= 0 && retry_answered < 0 && int'(dram.vif.bid) == retry_id) begin
            retry_answered = slot_cycle;
            retry_resp = dram.vif.bresp;
            others_open = open_others(1'b1);
          end
        end
        if (retry_timeout > 0 && retry_issued >= 0 && retry_answered < 0 &&
            slot_cycle == retry_issued + longint'(retry_timeout))
          others_open = open_others(1'b0);
        if (dram.vif.awvalid && dram.vif.awready && addr == failed_slot) begin
          if (first_id < 0) begin
            first_id = int'(dram.vif.awid);
            first_issued = slot_cycle;
          end else if (retry_id < 0) begin
            retry_id = int'(dram.vif.awid);
            retry_issued = slot_cycle;
          end
        end
      end

      // The abort access, and the first interrupt after it
      if (abort_access < 0 && vif.psel && vif.penable && vif.pready && vif.pwrite &&
          vif.paddr == 12'h004 && vif.pwdata[1]) begin
        abort_access = slot_cycle;
        retry_up_at_abort = failed_slot >= 0 && dram.vif.awvalid && addr == failed_slot &&
            slot_presents == 2;
        retry_held_at_abort = retry_up_at_abort && !dram.vif.awready;
      end
      if (abort_access >= 0 && abort_irq < 0 && vif.irq) abort_irq = slot_cycle;

      aw_waiting = dram.vif.awvalid && !dram.vif.awready;
    end
  endtask

  function void expect_fault(bdn_tb_job_desc desc, int plane, int row, int col, int cause,
                             int recovered);
    bdn_tb_fault_t fault;
    fault.plane = plane;
    fault.row = row;
    fault.col_low = col;
    fault.col_high = col;
    fault.tag = desc.target_tag;
    fault.cause = cause;
    fault.recovered = recovered;
    expected_faults.push_back(fault);
  endfunction

  // Abort with nothing tolerated: the failed tile's records are the only
  // faults of the job
  task automatic stop_codec(bdn_tb_job_desc desc);
    codec.paused = 1'b1;
    if (codec.aw_busy) codec.aw_txn.resp_any = 1'b1;
    foreach (codec.jobs[i]) begin
      if (codec.jobs[i].index != desc.index) continue;
      codec.jobs[i].writes.delete();
      codec.jobs[i].reads.delete();
    end
    foreach (collector.writes[i]) collector.writes[i].resp_any = 1'b1;
  endtask

  task automatic wait_abort_done();
    abort_done_seen = 1'b0;
    while (!abort_done_seen) begin
      service_irq();
      if (!abort_done_seen) clocks(4);
    end
    $display("[tb] abort_done seen at cycle %0d", cycle);
  endtask

  // Every access ended, the block idle, and every held response taken
  task automatic after_abort(bdn_tb_job_desc desc, int index);
    bit [31:0] value;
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
    job_offset = index + 1 - int'(value);
    collector.jobs.delete(desc.index);
  endtask

  function void faults_by_abort_done(bdn_tb_job_desc desc);
    foreach (expected_faults[i])
    if (expected_faults[i].tag == desc.target_tag)
      error($sformatf(
            "no record with cause %0d and recovered %0d for the failed tile by abort_done",
            expected_faults[i].cause,
            expected_faults[i].recovered
            ));
    for (int i = expected_faults.size() - 1; i >= 0; i--)
    if (expected_faults[i].tag == desc.target_tag) expected_faults.delete(i);
  endfunction

  function bit [15:0] header_at(longint addr);
    return {dram.read_byte(addr + 1), dram.read_byte(addr)};
  endfunction

  function bit header_invalid(longint addr);
    bit [15:0] header;
    header = header_at(addr);
    return header[1:0] == 2'b00 && !(^header);
  endfunction

  task automatic run_abort_retry_wait();
    bdn_tb_job_desc desc;
    int             plane;
    int             row;
    int             col;
    longint         limit;
    desc  = cfg.jobs[0];
    plane = cfg.scenario_args.size() > 0 ? cfg.scenario_args[0] : 0;
    row   = cfg.scenario_args.size() > 1 ? cfg.scenario_args[1] : 0;
    col   = cfg.scenario_args.size() > 2 ? cfg.scenario_args[2] : 4;
    row_plan(desc);
    setup();
    watch_slot(
        cfg.set_bases[desc.target_set][2+plane] + longint'(row) * 16384 + longint'(col) * 256,
        cfg.set_bases[desc.target_set][plane] + longint'(row) * 128 + longint'(col) * 2);
    fork
      monitor_slot();
    join_none
    start_job(desc, 1'b1);

    // The fault log is left alone until the abort, so that no APB access is
    // in flight when CTRL has to be written. Started in the cycle of the
    // SLVERR, the access completes two cycles later.
    limit = cycle + 100000;
    forever begin
      @(posedge vif.clk);
      if (dram.vif.bvalid && dram.vif.bready && first_id >= 0 && int'(dram.vif.bid) == first_id)
        break;
      if (cycle > limit) break;
    end
    if (first_id < 0 || cycle > limit)
      error($sformatf(
            "no answer to a record write of the failed tile at %010h within 100000 cycles, so the case missed its setup",
            failed_slot
            ));
    else if (dram.vif.bresp != 2'b10)
      error(
          $sformatf(
          "first record write of the failed tile answered with %0d, SLVERR planned", dram.vif.bresp
          ));
    $display("[tb] first record write of tile %0d/%0d/%0d on id %0d answered at cycle %0d", plane,
             row, col, first_id, cycle);

    stop_codec(desc);
    expect_fault(desc, plane, row, col, 9, 1);
    expect_fault(desc, plane, row, col, 9, 0);
    abort_pending = 1'b1;
    apb.write(12'h004, 32'h2);
    echo_dram.abort_cycle = cycle;
    wait_abort_done();
    $display("[tb] CTRL.abort access at cycle %0d, %0d cycles after the SLVERR", abort_access,
             abort_access - first_answered);
    after_abort(desc, 0);

    // A retry up by the abort access is the case of abort_retry_presented,
    // and the checks below do not hold for it
    if (retry_presented >= 0 && retry_presented <= abort_access) begin
      error($sformatf(
            "retry of the failed tile presented at cycle %0d, up at the CTRL.abort access at cycle %0d, so the case missed its timing (a retry still waiting in the block is wanted, abort_retry_presented covers a presented one)",
            retry_presented,
            abort_access
            ));
      for (int i = expected_faults.size() - 1; i >= 0; i--)
      if (expected_faults[i].tag == desc.target_tag) expected_faults.delete(i);
    end else begin
      if (retry_presented >= 0)
        error($sformatf(
              "record write of the failed tile at %010h presented at cycle %0d, %0d cycles after the abort access",
              failed_slot,
              retry_presented,
              retry_presented - abort_access
              ));
      if (dram.write_bursts_at[failed_slot] != 1)
        error($sformatf(
              "%0d record writes of the failed tile, only the first attempt expected",
              dram.write_bursts_at[failed_slot]
              ));
      if (!header_invalid(failed_header))
        error($sformatf("header %04h of the failed tile, invalid expected", header_at(failed_header)
              ));
      faults_by_abort_done(desc);
    end

    echo_dram.awready_pct = 100;
    for (int k = 1; k < cfg.jobs.size(); k++) begin
      start_job(cfg.jobs[k], 1'b1);
      finish_job(cfg.jobs[k]);
    end
    finish();
  endtask

  // The failed tile of a job is the slot whose first record write gets an
  // error response by one of the job's rules. The rule for the second write
  // gives the retry's answer (OKAY when there is none, negative when it is
  // dropped).
  function bit failed_tile(bdn_tb_job_desc desc, output longint slot, output int plane,
                           output int row, output int col, output int retry_resp);
    slot = -1;
    retry_resp = 0;
    foreach (cfg.dram_rules[i]) begin
      if (cfg.dram_rules[i].job != desc.index || cfg.dram_rules[i].kind != "W" ||
          cfg.dram_rules[i].nth != 1 || cfg.dram_rules[i].resp == 0 || slot >= 0)
        continue;
      for (int p = 0; p < 2; p++) begin
        longint offset;
        offset = cfg.dram_rules[i].addr - cfg.set_bases[desc.target_set][2+p];
        if (offset < 0 || offset >= 512 * 16384) continue;
        slot  = cfg.dram_rules[i].addr;
        plane = p;
        row   = int'(offset / 16384);
        col   = int'((offset % 16384) / 256);
      end
    end
    if (slot < 0) return 1'b0;
    foreach (cfg.dram_rules[i])
    if (cfg.dram_rules[i].job == desc.index && cfg.dram_rules[i].kind == "W" &&
          cfg.dram_rules[i].nth == 2 && cfg.dram_rules[i].addr == slot)
      retry_resp = cfg.dram_rules[i].resp;
    return 1'b1;
  endfunction

  // Record and header of one tile in the model's image of the whole frame
  function void model_tile(bdn_tb_job_desc desc, longint slot, longint header,
                           ref bit [7:0] record[int], output bit [15:0] header_value);
    string  path;
    string  tag;
    longint addr;
    int     value;
    int     fd;
    int     cut;
    cut = 0;
    for (int i = 0; i < desc.expect_path.len(); i++) if (desc.expect_path.getc(i) == "/") cut = i;
    path = {desc.expect_path.substr(0, cut), "dram_expect.txt"};
    header_value = '0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%s %h %h", tag, addr, value
    ) == 3) begin
      if (tag != "A") continue;
      if (addr >= slot && addr < slot + 256) record[int'(addr-slot)] = 8'(value);
      if (addr == header) header_value[7:0] = 8'(value);
      if (addr == header + 1) header_value[15:8] = 8'(value);
    end
    $fclose(fd);
  endfunction

  // The retry went out once, with the model's record
  function void check_retry_data(bdn_tb_job_desc desc, ref bit [7:0] record[int]);
    bdn_tb_dram_write write;
    int               mismatches;
    if (!dram.write_bursts_at.exists(failed_slot) || dram.write_bursts_at[failed_slot] != 2) begin
      error($sformatf(
            "%0d record writes of the failed tile, the first attempt and the presented retry expected",
            dram.write_bursts_at.exists(
                failed_slot
            ) ? dram.write_bursts_at[failed_slot] : 0
            ));
      return;
    end
    write = echo_dram.newest_write[failed_slot];
    if (record.size() == 0 || write.data.size() * 16 != record.size()) begin
      error($sformatf(
            "retry of the failed tile carries %0d bytes, the model's record has %0d",
            write.data.size() * 16,
            record.size()
            ));
      return;
    end
    mismatches = 0;
    foreach (write.data[beat]) begin
      if (write.strb[beat] != 16'hFFFF) mismatches++;
      for (int b = 0; b < 16; b++) if (write.data[beat][8*b+:8] != record[16*beat+b]) mismatches++;
    end
    if (mismatches > 0)
      error($sformatf(
            "retry of the failed tile differs from the model's record in %0d bytes or beat strobes",
            mismatches
            ));
    else
      $display(
          "[tb] retry of the failed tile carries the model's record (%0d beats)", write.data.size()
      );
  endfunction

  task automatic abort_presented(bdn_tb_job_desc desc, int index, int release_delay);
    bit     [ 7:0] record       [int];
    bit     [15:0] model_header;
    bit     [15:0] header;
    longint        slot;
    longint        limit;
    int            plane;
    int            row;
    int            col;
    int            retry_rule;
    string         outcome;
    void'(failed_tile(desc, slot, plane, row, col, retry_rule));
    outcome = retry_rule < 0 ? "timeout" : retry_rule == 0 ? "OKAY" : "error";
    watch_slot(slot,
               cfg.set_bases[desc.target_set][plane] + longint'(row) * 128 + longint'(col) * 2);
    model_tile(desc, failed_slot, failed_header, record, model_header);

    // The rules count the writes of a slot from the start of the test
    if (dram.write_bursts_at.exists(failed_slot))
      error($sformatf(
            "slot %010h of the failed tile was written before job %0d, so its rules do not apply",
            failed_slot,
            desc.index
            ));
    retry_timeout = desc.write_timeout;
    dram.aw_hold_addr = failed_slot;
    dram.aw_hold_pass = 1;
    start_job(desc, 1'b1);
    $display("[tb] job %0d: tile %0d/%0d/%0d fails once, its retry is held at AW and gets %s",
             desc.index, plane, row, col, outcome);

    // The retry's address, held by DRAM
    limit = cycle + 100000;
    while (retry_presented < 0 && cycle < limit) @(posedge vif.clk);
    if (retry_presented < 0)
      error($sformatf(
            "no retry of the failed tile at %010h presented within 100000 cycles", failed_slot));
    if (first_resp != 2'b10)
      error($sformatf(
            "first record write of the failed tile answered with %0d, SLVERR planned", first_resp));
    $display("[tb] first record write answered at cycle %0d, retry presented at cycle %0d",
             first_answered, retry_presented);

    stop_codec(desc);
    expect_fault(desc, plane, row, col, 9, 1);
    if (retry_rule < 0) expect_fault(desc, plane, row, col, 10, 0);
    else if (retry_rule > 0) expect_fault(desc, plane, row, col, 9, 0);
    abort_pending = 1'b1;
    apb.write(12'h004, 32'h2);
    echo_dram.abort_cycle = cycle;
    clocks(release_delay);
    dram.aw_hold_addr = -1;
    if (!retry_held_at_abort)
      error($sformatf(
            "retry of the failed tile not waiting at AW in the CTRL.abort access at cycle %0d, so the case missed its timing",
            abort_access
            ));
    else
      $display(
          "[tb] CTRL.abort access at cycle %0d with the retry waiting at AW, AWREADY given %0d cycles later",
          abort_access,
          release_delay
      );
    wait_abort_done();
    after_abort(desc, index);

    // The retry, its answer and abort_done
    if (retry_issued < 0) begin
      error("retry presented at the abort never completed its handshake");
    end else begin
      check_retry_data(desc, record);
      if (retry_rule >= 0 && (retry_answered < 0 || int'(retry_resp) != retry_rule))
        error($sformatf(
              "retry answered with %0d at cycle %0d, %0d planned",
              retry_resp,
              retry_answered,
              retry_rule
              ));
      if (abort_irq < 0) error("no interrupt seen for abort_done");
      else if (retry_rule >= 0 && abort_irq <= retry_answered)
        error($sformatf(
              "abort_done interrupt at cycle %0d, before the retry's answer at cycle %0d",
              abort_irq,
              retry_answered
              ));
      else if (retry_rule < 0 && abort_irq - retry_issued < longint'(desc.write_timeout))
        error($sformatf(
              "abort_done interrupt at cycle %0d, %0d cycles after the dropped retry's address, within its write timeout of %0d",
              abort_irq,
              abort_irq - retry_issued,
              desc.write_timeout
              ));
      else
        $display(
            "[tb] retry taken at cycle %0d, answered at cycle %0d, abort_done interrupt at cycle %0d, %0d cycles after the last DRAM response",
            retry_issued,
            retry_answered,
            abort_irq,
            abort_irq - last_end
        );

      // The wait for the retry only shows when nothing else is open then
      if (others_open != 0)
        error($sformatf(
              "%0d other DRAM accesses open when the retry ended, so the case missed its timing",
              others_open
              ));
    end
    if (slot_presents > 2)
      error($sformatf("%0d record writes of the failed tile presented, 2 expected", slot_presents));

    // Header valid after an OKAY, invalid otherwise
    header = header_at(failed_header);
    if (retry_rule == 0 && header != model_header)
      error($sformatf(
            "header %04h of the failed tile, the model's %04h expected", header, model_header));
    if (retry_rule != 0 && !header_invalid(failed_header))
      error($sformatf("header %04h of the failed tile, invalid expected", header));
    faults_by_abort_done(desc);
    watch_slot(-1, -1);
  endtask

  task automatic run_abort_retry_presented();
    bdn_tb_job_desc desc;
    longint         slot;
    int             plane;
    int             row;
    int             col;
    int             retry_rule;
    int             release_delay;
    release_delay = cfg.scenario_args.size() > 0 ? cfg.scenario_args[0] : 20;
    foreach (cfg.jobs[k])
      if (failed_tile(cfg.jobs[k], slot, plane, row, col, retry_rule))
        plan_until(cfg.jobs[k], plane, row, col);
    setup();

    // Only abort_done raises the interrupt, so that its first cycle is seen
    apb.write(12'h010, 32'h4);
    fork
      monitor_slot();
    join_none
    foreach (cfg.jobs[k]) begin
      desc = cfg.jobs[k];
      if (failed_tile(desc, slot, plane, row, col, retry_rule)) begin
        abort_presented(desc, k, release_delay);
        continue;
      end
      apb.write(12'h010, 32'hF);
      start_job(desc, 1'b1);
      finish_job(desc);
    end
    finish();
  endtask

  virtual task automatic run();
    case (cfg.scenario)
      "abort_retry_wait": run_abort_retry_wait();
      "abort_retry_presented": run_abort_retry_presented();
      default: super.run();
    endcase
  endtask
endclass
