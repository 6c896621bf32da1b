// Fault campaign and detection runs

class bdn_tb_campaign extends bdn_tb_env;
  int    injected;
  int    trial_jobs   [$];
  string trial_tiles  [$];
  int    late_wait;

  function new(virtual bdn_tb_apb_if apb_vif, virtual bdn_tb_axi_if #(32, 6, 128) codec_vif,
               virtual bdn_tb_axi_if #(40, 6, 128) dram_vif, virtual bdn_tb_reset_if reset_vif,
               string test, longint seed, bdn_tb_case cfg);
    super.new(apb_vif, codec_vif, dram_vif, reset_vif, test, seed, cfg);
    injected = 0;
    late_wait = 0;
    collector.first_per_tile = 1'b1;
    collector.max_errors_shown = 1_000_000;
  endfunction

  // Text after the first count fields of a line
  function string rest(string line, int count);
    int fields;
    int i;
    fields = 0;
    i = 0;
    while (i < line.len() && fields < count) begin
      while (i < line.len() && line[i] == " ") i++;
      while (i < line.len() && line[i] != " ") i++;
      fields++;
    end
    while (i < line.len() && line[i] == " ") i++;
    return line.substr(i, line.len() - 2);
  endfunction

  // Empty a reference set, so that bytes outside the records read as zero
  // as they do in the model
  function void clear_set(int set);
    longint low;
    longint high;
    longint key;
    longint doomed[$];
    low  = cfg.set_bases[set][0];
    high = low;
    foreach (cfg.set_bases[set][i]) begin
      if (cfg.set_bases[set][i] < low) low = cfg.set_bases[set][i];
      if (cfg.set_bases[set][i] > high) high = cfg.set_bases[set][i];
    end
    high += 512 * 16384;
    key = (low >> 4) - 1;
    while (dram.mem.next(key) != 0 && key < (high >> 4)) doomed.push_back(key);
    foreach (doomed[i]) dram.mem.delete(doomed[i]);
  endfunction

  // Preload, DRAM rules, ring flips, trials and notes of one job
  function bit prepare(bdn_tb_job_desc desc);
    int                fd;
    string             line;
    string             key;
    string             text;
    bdn_tb_dram_rule_t rule;
    bdn_tb_flip_t      flip;
    int                tag;
    int                plane;
    int                row;
    int                col;
    int                count;
    fd = $fopen(desc.campaign_path, "r");
    if (fd == 0) begin
      error($sformatf("job %0d: cannot open %s", desc.index, desc.campaign_path));
      return 1'b0;
    end
    clear_set(desc.reference_set);
    dram.rules.delete();
    dram.read_bursts_at.delete();
    dram.write_bursts_at.delete();
    while ($fgets(
        line, fd
    ) > 0) begin
      key = "";
      if ($sscanf(line, "%s", key) != 1) continue;
      case (key)
        "preload": begin
          void'($sscanf(line, "%s %s", key, text));
          if (!dram.preload(text)) error($sformatf("job %0d: preload failed", desc.index));
        end
        "faults": begin
          void'($sscanf(line, "%s %d", key, count));
          injected += count;
        end
        "rule": begin
          void'($sscanf(
              line,
              "%s %s %h %d %d %d",
              key,
              rule.kind,
              rule.addr,
              rule.nth,
              rule.resp,
              rule.latency
          ));
          dram.rules.push_back(rule);
        end
        "flip": begin
          void'($sscanf(
              line,
              "%s %d %d %d %h %h %d %d",
              key,
              plane,
              row,
              col,
              flip.slot,
              flip.word,
              flip.bits[0],
              flip.bits[1]
          ));
          flip.tile = (plane * 512 + row) * 64 + col;
          flip.posted = 0;
          flip.armed = 0;
          flip.next_scan = 0;
          flip_requests.push_back(flip);
          read_gate[flip.tile] = 1'b1;
        end
        "trial": begin
          void'($sscanf(line, "%s %d %d %d %d", key, tag, plane, row, col));
          trial_jobs.push_back(desc.index);
          trial_tiles.push_back($sformatf("%0d/%0d/%0d/%0d", tag, plane, row, col));
        end
        "note": begin
          void'($sscanf(line, "%s %d %d %d %d", key, tag, plane, row, col));
          text = rest(line, 5);
          collector.notes[$sformatf("t%0d/%0d/%0d/%0d", tag, plane, row, col)] = text;
          if (tag == desc.reference_tag)
            collector.notes[$sformatf("j%0d/%0d/%0d/%0d", desc.index, plane, row, col)] = text;
        end
        default: error($sformatf("job %0d: unknown campaign line %s", desc.index, key));
      endcase
    end
    $fclose(fd);
    if (desc.read_timeout > late_wait) late_wait = desc.read_timeout;
    return 1'b1;
  endfunction

  // Every ring flip of the job must have found its record
  function void check_flips(bdn_tb_job_desc desc);
    foreach (flip_requests[i])
    error($sformatf(
          "job %0d: ring flip for the slot at %010h not made", desc.index, flip_requests[i].slot));
    flip_requests.delete();
    read_gate.delete();
  endfunction

  task automatic campaign_checks();
    bit [31:0] value;
    int        per_cause[13];
    apb.read(12'h014, value);
    if (value != cfg.jobs.size())
      error($sformatf("JOB_COUNT %0d, %0d expected", value, cfg.jobs.size()));
    apb.read(12'h008, value);
    if (value[3:0] != 4'h0)
      error($sformatf("STATUS %08h after the last job, idle expected", value));
    service_irq();
    apb.read(12'h018, value);
    if (value[31]) error($sformatf("FAULT_LOG not empty: %08h", value));
    apb.read(12'h01C, value);
    if (value != 0) error($sformatf("FAULT_OVERFLOW %0d", value));
    apb.read(12'h020, value);
    if (value != 0)
      error($sformatf("ECC_CORRECTED %0d, only double-bit errors were injected", value));
    apb.read(12'h024, value);
    if (value != cfg.expect_stale)
      error($sformatf("STALE_COUNT %0d, %0d late responses injected", value, cfg.expect_stale));
    apb.read(12'h028, value);
    if (value != 0) error($sformatf("ILLEGAL_READS %0d", value));
    foreach (logged[key])
      foreach (logged[key][i]) if (logged[key][i] <= 12) per_cause[logged[key][i]]++;
    for (int cause = 1; cause <= 12; cause++) begin
      apb.read(12'(12'h100 + 4 * cause), value);
      if (value != per_cause[cause])
        error(
            $sformatf(
            "FAULT_COUNT of cause %0d reads %0d, %0d records logged", cause, value, per_cause[cause]
            ));
    end
    foreach (expected_faults[i])
      error($sformatf(
            "expected fault not logged: plane %0d row %0d col %0d tag %0d cause %0d recovered %0d%s",
            expected_faults[i].plane,
            expected_faults[i].row,
            expected_faults[i].col_low,
            expected_faults[i].tag,
            expected_faults[i].cause,
            expected_faults[i].recovered,
            fault_note(
                expected_faults[i].tag,
                expected_faults[i].plane,
                expected_faults[i].row,
                expected_faults[i].col_low
            )
            ));
    if (!codec.idle()) error("codec model still has traffic");
    collector.report_lost();
    errors += flip_errors;

    // Write ID check
    if (dram.id_unchecked > 0)
      error($sformatf(
            "%0d DRAM writes fall in no target buffer with a write timeout, so their IDs went unchecked",
            dram.id_unchecked
            ));
    if (dram.id_checked == 0) error("no DRAM write had its ID checked");
    $display(
        "[tb] dram: %0d read bursts, %0d write bursts, %0d responses dropped, %0d reads outstanding at most (late responses included)",
        dram.read_bursts, dram.write_bursts, dram.dropped, dram.max_outstanding_reads);
    $display("[tb] dram: %0d writes checked for an ID that owes nothing, %0d on an owing ID",
             dram.id_checked, dram.id_errors);
  endtask

  // A trial is detected when its tile logged a record-side cause (CRC or
  // length) and read back as the concealment values
  function void report_detection();
    int detected;
    detected = 0;
    foreach (trial_tiles[i]) begin
      string key;
      bit    record_side;
      key = {"t", trial_tiles[i]};
      record_side = 1'b0;
      if (logged.exists(key))
        foreach (logged[key][k]) if (logged[key][k] == 1 || logged[key][k] == 2) record_side = 1'b1;
      if (record_side && !wrong_tile(trial_jobs[i], trial_tiles[i])) detected++;
      else
        $display(
            "[tb] detection miss: job %0d tile %s (%s)",
            trial_jobs[i],
            trial_tiles[i],
            collector.notes.exists(
                key
            ) ? collector.notes[key] : "no note"
        );
    end
    $display("RESULT detection: %0d of %0d trials detected (%0.3f%%)", detected, trial_tiles.size(),
             trial_tiles.size() > 0 ? 100.0 * detected / trial_tiles.size() : 0.0);
    if (trial_tiles.size() == 0) error("detection run without trials");
  endfunction

  // tile is "tag/plane/row/col"
  function bit wrong_tile(int job, string tile);
    int first;
    first = 0;
    while (first < tile.len() && tile[first] != "/") first++;
    return collector.wrong_tiles.exists(
        $sformatf("j%0d%s", job, tile.substr(first, tile.len() - 1))
    );
  endfunction

  virtual task automatic run();
    bit [31:0] value;
    apb.read(12'h000, value);
    if (value != 32'hBDF0_0001) error($sformatf("ID reads %08h", value));
    apb.write(12'h010, 32'hF);
    foreach (cfg.jobs[k]) begin
      void'(prepare(cfg.jobs[k]));
      start_job(cfg.jobs[k], 1'b1);
      finish_job(cfg.jobs[k]);
      check_flips(cfg.jobs[k]);
    end
    while (!codec.idle()) @(posedge vif.clk);

    // Late responses of the last job arrive at most three timeout periods
    // after their reads
    repeat (3 * late_wait + 1000) @(posedge vif.clk);
    campaign_checks();
    if (trial_tiles.size() > 0) report_detection();
    else
      $display(
          "RESULT campaign: %0d of %0d faults reported and concealed as expected over %0d jobs, %0d errors on unaffected tiles, %0d errors in all",
          injected - collector.failed_faults.size(),
          injected,
          cfg.jobs.size(),
          collector.unaffected_errors,
          total_errors()
      );
  endtask
endclass
