// STATUS.armed through an abort in mid-frame: abort_armed

class bdn_tb_abort_armed extends bdn_tb_abort_takeover;
  // STATUS polled while the abort runs
  bit                    status_watch;
  bit                    arm_during;
  bit                    arm_written;
  int                    status_reads;
  int                    armed_reads;
  int                    aborting_after_arm;
  bit             [31:0] abort_irq;
  bdn_tb_job_desc        running;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    status_watch = 1'b0;
    arm_during = 1'b0;
    running = null;
  endfunction

  // abort_job calls service_irq in a loop from its CTRL.abort write until
  // abort_done, so the STATUS reads of the abort and the arm written while
  // it runs are placed here
  virtual task automatic service_irq();
    bit [31:0] status;
    bit [31:0] value;
    if (status_watch && abort_pending && !abort_done_seen) begin
      apb.read(12'h008, status);
      status_reads++;
      if (status[1]) armed_reads++;
      if (status[1] && armed_reads == 1)
        error($sformatf(
              "job %0d: STATUS %08h in read %0d after CTRL.abort, STATUS.armed set (armed clear and aborting set expected)",
              running.index,
              status,
              status_reads
              ));
      if (status_reads == 1 && !status[3])
        error($sformatf(
              "job %0d: STATUS %08h in the first read after CTRL.abort, aborting expected",
              running.index,
              status
              ));
      if (arm_written && status[3]) aborting_after_arm++;
      if (arm_during && !arm_written && status[3]) begin
        apb.write(12'h004, 32'h1);
        arm_written = 1'b1;
      end
      if (vif.irq) begin
        apb.read(12'h00C, value);
        abort_irq |= value;
      end
    end
    super.service_irq();
  endtask

  // Half the reads issued, the last write still to come, codec reads
  // outstanding and DRAM busy
  task automatic wait_mid_frame(bdn_tb_job_desc desc, output bit ok);
    bdn_tb_codec_job job;
    longint          start;
    start = cycle;
    ok = 1'b0;
    forever begin
      if (vif.irq) service_irq();
      job = codec.current();
      if (job != null && job.index == desc.index && job.writes.size() > 0 &&
          job.reads.size() > 0 && 2 * job.reads.size() <= job.planned_reads &&
          collector.reads.size() > 0 && dram.outstanding_reads + dram.b_pending.size() > 0)
        break;
      if (cycle - start > LIMIT) begin
        error($sformatf("job %0d: mid-frame not reached within %0d cycles", desc.index, LIMIT));
        return;
      end
      @(posedge vif.clk);
    end
    $display(
        "[tb] job %0d in mid-frame at cycle %0d: %0d of %0d write bursts and %0d of %0d read bursts to go, %0d codec reads outstanding",
        desc.index, cycle, job.writes.size(), job.planned_writes, job.reads.size(),
        job.planned_reads, collector.reads.size());
    ok = 1'b1;
  endtask

  // The running job is aborted in mid-frame with the next job armed behind
  // it, armed while the abort runs (during) or armed by the abort write
  // itself (with_abort). Either way the next job is dropped and only runs
  // once armed again after abort_done.
  task automatic armed_round(bdn_tb_job_desc desc, bdn_tb_job_desc next, bit during,
                             bit with_abort);
    bit    [31:0] status;
    bit    [31:0] count;
    bit    [31:0] value;
    bit           ok;
    bit           write_presented;
    string        what;
    what = $sformatf("job %0d aborted with job %0d armed behind it", desc.index, next.index);
    if (during)
      what = $sformatf(
          "job %0d aborted with job %0d armed during the abort", desc.index, next.index
      );
    if (with_abort)
      what = $sformatf(
          "job %0d aborted with job %0d armed in the abort write", desc.index, next.index
      );
    running = desc;

    // Next job in the shadow, armed only in the first round
    start_job(desc, 1'b1);
    write_descriptor(next);
    if (!during && !with_abort) apb.write(12'h004, 32'h1);
    expect_value(12'h008, 32'h1F, 32'h1 | 32'(!during && !with_abort) << 1 |
                 32'(desc.frame_parity) << 4, {what, ": STATUS before the abort"});

    wait_mid_frame(desc, ok);
    if (!ok) return;
    apb.read(12'h014, count);
    write_presented = codec.aw_busy;

    status_reads = 0;
    armed_reads = 0;
    aborting_after_arm = 0;
    abort_irq = '0;
    arm_written = 1'b0;
    arm_during = during;
    status_watch = 1'b1;
    echo_dram.keep_window = during;
    abort_ctrl = with_abort ? 32'h3 : 32'h2;
    abort_job(desc);
    abort_ctrl = 32'h2;
    status_watch = 1'b0;
    echo_dram.keep_window = 1'b0;

    // Outcome of the abort
    $display("[tb] %s: %0d STATUS reads during the abort, %0d with STATUS.armed set", what,
             status_reads, armed_reads);
    if (during && !arm_written)
      error($sformatf("%s: STATUS.aborting never read as set, CTRL.arm not written", what));
    else if (during && aborting_after_arm == 0)
      error($sformatf(
            "%s: no STATUS read after CTRL.arm showed aborting, so the arm may have come after the abort",
            what
            ));
    if (!abort_irq[2] || abort_irq[0])
      error($sformatf(
            "%s: IRQ_STATUS %08h seen, abort_done without job_done expected", what, abort_irq));
    expect_value(12'h014, 32'hFFFF_FFFF, count, {what, ": JOB_COUNT after abort_done"});
    expect_value(12'h0C8, 32'hFFFF_FFFF, tags(desc), {what, ": active TAGS after abort_done"});
    apb.read(12'h02C, value);
    if (value != 32'(refused_writes) && !(write_presented && value == 32'(refused_writes + 1)))
      error($sformatf("%s: REFUSED_WRITES %0d, %0d expected", what, value, refused_writes));
    refused_writes = int'(value);
    job_offset = desc.index + 1 - int'(count);
    collector.jobs.delete(desc.index);

    // The dropped job must not start on its own
    apb.read(12'h008, status);
    if (status[4:0] != 5'h0) begin
      error($sformatf(
            "%s: STATUS %08h after abort_done, job %0d started from the dropped arm",
            what,
            status,
            next.index
            ));
      recover(next, ok);
      if (!ok) return;
    end

    start_job(next, 1'b1);
    finish_job(next);
  endtask

  task automatic run_abort_armed();
    setup();
    irq_mask = 32'hF;
    armed_round(cfg.jobs[0], cfg.jobs[1], 1'b0, 1'b0);
    armed_round(cfg.jobs[2], cfg.jobs[3], 1'b1, 1'b0);
    armed_round(cfg.jobs[4], cfg.jobs[5], 1'b0, 1'b1);
    finish();
  endtask

  virtual task automatic run();
    case (cfg.scenario)
      "abort_armed": run_abort_armed();
      default: super.run();
    endcase
  endtask
endclass
