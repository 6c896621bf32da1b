// Codec bus-functional model on the aperture port

typedef struct {
  int plane;
  int row;
  int col;
  int tiles;
  int wait_before;
  bit wait_idle;
  int strobe_tile;
  bit alternate;
  bit wait_writes;
  bit repair;
} bdn_tb_burst_t;

class bdn_tb_codec_job;
  int            index;
  bit            depth10;
  bit            parity;
  bdn_tb_frame   target;
  bdn_tb_frame   alternate;
  bdn_tb_frame   reference;
  bdn_tb_burst_t writes         [$];
  bdn_tb_burst_t reads          [$];
  bit            reads_first;
  int            planned_reads;
  int            planned_writes;
endclass

class bdn_tb_codec;
  virtual bdn_tb_axi_if #(32, 6, 128) vif;
  bdn_tb_rng                          rng;
  bdn_tb_onoff                        write_source;
  bdn_tb_onoff                        read_source;
  bdn_tb_collector                    collector;
  bdn_tb_codec_job                    jobs             [$];
  int                                 released;
  longint                             now;

  int                                 bready_pct;
  int                                 rready_pct;
  int                                 wvalid_pct;

  // Channel state
  bit                                 aw_busy;
  int                                 aw_gap;
  int                                 aw_wait;
  bit                                 last_parity;
  bdn_tb_txn                          aw_txn;
  bdn_tb_txn                          w_queue          [$];
  int                                 w_beat;
  bit                                 w_busy;
  bit                                 ar_busy;
  int                                 ar_gap;
  int                                 ar_wait;
  bdn_tb_txn                          ar_txn;
  bit                                 job_started;
  bit                                 probe_after_last;
  int                                 probe_after_job;
  bit                                 paused;
  bit                                 switch_at_once;
  bdn_tb_fill_end                     fill_end;

  function new(virtual bdn_tb_axi_if #(32, 6, 128) vif, longint seed, bdn_tb_collector collector);
    this.vif = vif;
    this.collector = collector;
    rng = new(seed);
    write_source = new();
    read_source = new();
    bready_pct = 100;
    rready_pct = 100;
    wvalid_pct = 100;
    released = -1;
    probe_after_last = 1'b0;
    probe_after_job = -1;
    paused = 1'b0;
    switch_at_once = 1'b0;
    fill_end = null;
    reset();
  endfunction

  function void reset();
    aw_busy = 1'b0;
    aw_gap  = 0;
    aw_wait = 0;
    w_queue.delete();
    w_beat = 0;
    w_busy = 1'b0;
    ar_busy = 1'b0;
    ar_gap = 0;
    ar_wait = 0;
    job_started = 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.rready <= 1'b0;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= '0;
    vif.awburst <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= 1'b0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= '0;
    vif.arburst <= '0;
  endfunction

  // Reset ends every transfer and drops the rest of the plan
  function void flush();
    jobs.delete();
    reset();
  endfunction

  // One single-tile write and one single-tile read presented at once, for
  // the first cycle after a reset. No job is active then, so both must be
  // answered with SLVERR, the read with zeros.
  function void probe(bit depth10, bit parity);
    int per_tile;
    per_tile = depth10 ? 16 : 8;
    aw_txn = new();
    aw_txn.id = 5;
    aw_txn.job = -1;
    aw_txn.tiles = 1;
    aw_txn.beats = per_tile;
    aw_txn.expect_resp = 2'b10;
    repeat (per_tile) aw_txn.expected.push_back({8{16'h5A5A}});
    vif.awid <= 6'd5;
    vif.awaddr <= aperture(1'b0, depth10, parity, 0, 0, 0);
    vif.awlen <= 8'(per_tile - 1);
    vif.awsize <= 3'd4;
    vif.awburst <= 2'b01;
    vif.awvalid <= 1'b1;
    aw_busy = 1'b1;
    w_queue.push_back(aw_txn);

    ar_txn = new();
    ar_txn.id = 9;
    ar_txn.job = -1;
    ar_txn.tiles = 1;
    ar_txn.beats = per_tile;
    ar_txn.expect_resp = 2'b10;
    repeat (per_tile) ar_txn.expected.push_back('0);
    vif.arid <= 6'd9;
    vif.araddr <= aperture(1'b1, depth10, parity, 0, 0, 0);
    vif.arlen <= 8'(per_tile - 1);
    vif.arsize <= 3'd4;
    vif.arburst <= 2'b01;
    vif.arvalid <= 1'b1;
    ar_busy = 1'b1;
    vif.bready <= 1'b1;
    vif.rready <= 1'b1;
  endfunction

  function void add_job(bdn_tb_codec_job job);
    job.planned_reads  = job.reads.size();
    job.planned_writes = job.writes.size();
    jobs.push_back(job);
  endfunction

  function bit [31:0] aperture(bit surface, bit depth10, bit parity, int plane, int row, int col);
    bit [31:0] addr;
    addr = 32'(parity) << 25 | 32'(surface) << 24 | 32'(plane) << 23 | 32'(row) << 14;
    addr |= depth10 ? 32'(col) << 8 : 32'(col) << 7;
    return addr;
  endfunction

  function bdn_tb_txn make_txn(bdn_tb_codec_job job, bdn_tb_burst_t burst, bit is_read);
    bdn_tb_txn   txn;
    bdn_tb_frame frame;
    int          per_tile;
    txn = new();
    frame = is_read ? job.reference : burst.alternate ? job.alternate : job.target;
    per_tile = job.depth10 ? 16 : 8;
    txn.id = rng.range(0, 63);
    txn.job = job.index;
    txn.plane = burst.plane;
    txn.row = burst.row;
    txn.col = burst.col;
    txn.tiles = burst.tiles;
    txn.beats = burst.tiles * per_tile;
    txn.expect_resp = 2'b00;
    txn.strobe_beat = -1;
    txn.resp_any = burst.repair;
    if (!is_read && burst.strobe_tile >= 0) begin
      // The strobe goes missing in the last beat of the tile, so that the
      // aperture finds it as late as possible
      txn.expect_resp = 2'b10;
      txn.strobe_beat = (burst.strobe_tile + 1) * per_tile - 1;
    end
    for (int t = 0; t < burst.tiles; t++) begin
      if (is_read && !frame.known(burst.plane, burst.row, burst.col + t))
        collector.error(
            $sformatf(
            "no expected data for reference tile %0d/%0d/%0d", burst.plane, burst.row, burst.col + t
            ));
      for (int b = 0; b < per_tile; b++) begin
        txn.expected.push_back(frame.beat(burst.plane, burst.row, burst.col + t, b));
        if (is_read)
          txn.beat_resp.push_back(frame.tile_slverr[frame.tile_key(
                                  burst.plane, burst.row, burst.col+t)] ? 2'b10 : 2'b00);
      end
    end
    return txn;
  endfunction

  function bit job_finished(bdn_tb_codec_job job);
    return job.writes.size() == 0 && job.reads.size() == 0 && !aw_busy && !ar_busy &&
        w_queue.size() == 0 && collector.outstanding() == 0;
  endfunction

  // The current job hands over once its writes are answered and its reads
  // issued, which is what a codec does at a frame boundary
  function bdn_tb_codec_job current();
    if (jobs.size() == 0) return null;
    if (jobs[0].index > released) return null;
    return jobs[0];
  endfunction

  function bit idle();
    return jobs.size() == 0 && !aw_busy && !ar_busy && w_queue.size() == 0 &&
        collector.outstanding() == 0;
  endfunction

  // Reads that a case times against a fill's end
  function bit timed_done(int index);
    return fill_end == null || fill_end.finished(index);
  endfunction

  function bit timed_hold(int index);
    return fill_end != null && fill_end.quiet(index);
  endfunction

  function void tick(longint cycle);
    bdn_tb_codec_job job;
    bit              timed;
    now = cycle;

    // Handshakes of the cycle that ends now
    if (vif.awvalid && vif.awready) begin
      collector.depart_write(aw_txn, now);
      aw_busy = 1'b0;
    end
    if (vif.wvalid && vif.wready) begin
      w_beat++;
      w_busy = 1'b0;
      if (w_beat == w_queue[0].beats) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end
    if (vif.arvalid && vif.arready) begin
      collector.depart_read(ar_txn, now);
      ar_busy = 1'b0;
    end
    if (vif.bvalid && vif.bready) collector.arrive_write(int'(vif.bid), vif.bresp, now);
    if (vif.rvalid && vif.rready)
      collector.arrive_read_beat(int'(vif.rid), vif.rdata, vif.rresp, vif.rlast, now);

    job   = current();
    timed = job != null && !timed_done(job.index);
    if (job != null && job.writes.size() == 0 && job.reads.size() == 0 && !aw_busy && !ar_busy &&
        w_queue.size() == 0 && collector.writes.size() == 0 && !timed) begin
      void'(jobs.pop_front());
      job_started = 1'b0;
      last_parity = job.parity;
      if (jobs.size() == 0 && probe_after_last) begin
        // The probe belongs to the next frame, so it carries the other parity
        probe_after_last = 1'b0;
        probe(job.depth10, !job.parity);
      end else if (probe_after_job == job.index) begin
        // The next frame's first accesses, ahead of the next job's own
        probe_after_job = -1;
        probe(job.depth10, !job.parity);
      end
      job = current();
      // The next frame's first write and read go out in the first cycle
      // after the last write response
      if (switch_at_once && job != null) begin
        aw_gap = 0;
        ar_gap = 0;
        $display("[tb] codec: job %0d starts at cycle %0d, right after the last write response",
                 job.index, now);
      end
    end
    if (job != null && !job_started) begin
      job_started = 1'b1;
      void'(collector.job(job.index));
    end

    // Write address
    if (aw_gap > 0) aw_gap--;
    if (!aw_busy && !paused && aw_gap == 0 && job != null && job.writes.size() > 0) begin
      bit hold;
      hold = job.reads_first && (job.reads.size() > 0 || ar_busy || collector.reads.size() > 0);
      if (job.writes.size() == 1 && (job.reads.size() > 0 || ar_busy)) hold = 1'b1;
      if (job.writes[0].wait_writes && (w_queue.size() > 0 || collector.writes.size() > 0))
        hold = 1'b1;
      else if (!hold && aw_wait < job.writes[0].wait_before) begin
        aw_wait++;
        hold = 1'b1;
      end
      if (!hold) begin
        bdn_tb_burst_t burst;
        aw_wait = 0;
        burst   = job.writes.pop_front();
        aw_txn  = make_txn(job, burst, 1'b0);
        vif.awid <= 6'(aw_txn.id);
        vif.awaddr <= aperture(1'b0, job.depth10, job.parity, burst.plane, burst.row, burst.col);
        vif.awlen <= 8'(aw_txn.beats - 1);
        vif.awsize <= 3'd4;
        vif.awburst <= 2'b01;
        aw_busy = 1'b1;
        w_queue.push_back(aw_txn);
        aw_gap = write_source.next_gap(rng);
      end
    end
    vif.awvalid <= aw_busy;

    // Write data, released as soon as its address is presented
    if (!w_busy && w_queue.size() > 0 && rng.percent(wvalid_pct)) begin
      vif.wdata <= w_queue[0].expected[w_beat];
      vif.wstrb <= w_beat == w_queue[0].strobe_beat ? 16'hFFFE : 16'hFFFF;
      vif.wlast <= w_beat == w_queue[0].beats - 1;
      w_busy = 1'b1;
    end
    vif.wvalid <= w_busy;

    // Read address, a read timed against a fill end first
    if (ar_gap > 0) ar_gap--;
    if (!ar_busy && job != null && fill_end != null) begin
      bdn_tb_burst_t burst;
      if (fill_end.due(job.index, burst)) begin
        ar_txn = make_txn(job, burst, 1'b1);
        vif.arid <= 6'(ar_txn.id);
        vif.araddr <= aperture(1'b1, job.depth10, job.parity, burst.plane, burst.row, burst.col);
        vif.arlen <= 8'(ar_txn.beats - 1);
        vif.arsize <= 3'd4;
        vif.arburst <= 2'b01;
        ar_busy = 1'b1;
        fill_end.presented(ar_txn);
      end
    end
    timed = job != null && timed_hold(job.index);
    if (!ar_busy && !paused && ar_gap == 0 && job != null && job.reads.size() > 0 && !timed) begin
      bdn_tb_burst_t burst;
      bit            hold;
      burst = job.reads[0];
      hold  = 1'b0;
      if (burst.wait_idle && collector.reads.size() > 0) hold = 1'b1;
      else if (ar_wait < burst.wait_before) begin
        ar_wait++;
        hold = 1'b1;
      end
      for (int t = 0; t < burst.tiles; t++)
      if (read_gate.exists((burst.plane * 512 + burst.row) * 64 + burst.col + t)) hold = 1'b1;
      if (!hold) begin
        void'(job.reads.pop_front());
        ar_wait = 0;
        ar_txn  = make_txn(job, burst, 1'b1);
        vif.arid <= 6'(ar_txn.id);
        vif.araddr <= aperture(1'b1, job.depth10, job.parity, burst.plane, burst.row, burst.col);
        vif.arlen <= 8'(ar_txn.beats - 1);
        vif.arsize <= 3'd4;
        vif.arburst <= 2'b01;
        ar_busy = 1'b1;
        ar_gap  = read_source.next_gap(rng);
      end
    end
    vif.arvalid <= ar_busy;

    // Response backpressure
    vif.bready  <= rng.percent(bready_pct);
    vif.rready  <= rng.percent(rready_pct);
  endfunction
endclass
