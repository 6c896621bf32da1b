// DRAM model on the memory port

// A DRAM transaction that gets a chosen response and latency, picked by
// kind (W or R), address and the how-many-th access of that address it is
// (0 for every access). A negative response drops the transaction, so it is
// never answered. The latency of a W rule counts from the write's last data
// beat, that of a WA rule from its address handshake. job is the index of
// the job that lists the rule in the case.
typedef struct {
  string  kind;
  longint addr;
  int     nth;
  int     resp;
  int     latency;
  int     job;
} bdn_tb_dram_rule_t;

class bdn_tb_dram_txn;
  int             id;
  longint         addr;
  int             len;
  int             beats_done;
  int             seq;
  longint         ready;
  longint         issued;
  bit     [  1:0] resp;
  bit             drop;
  bit             late_taken;
  int             write_timeout;
  longint         answered;

  // Header line writes only
  int             first_header;
  bit     [127:0] line_data;
  bit     [ 15:0] line_strb;
  bit             retry;
  bit             claimed;
endclass

typedef struct {
  bit [127:0] data;
  bit [15:0]  strb;
  bit         last;
} bdn_tb_wbeat_t;

class bdn_tb_dram;
  virtual bdn_tb_axi_if #(40, 6, 128)         vif;
  bdn_tb_rng                                  rng;
  bit                                 [127:0] mem[longint];
  int                                         read_bursts_at[longint];
  int                                         write_bursts_at[longint];
  bdn_tb_dram_rule_t                          rules                          [$];

  // Headers after their data: the record slots of the target frames, the
  // newest write to each slot, whether that write has had its OKAY, and the
  // record lengths in beats that have had an OKAY at each slot
  longint                                     header_bases                   [$];
  longint                                     data_bases                     [$];
  int                                         slot_newest[longint];
  bit                                         slot_acked[longint];
  bit                                         slot_acked_beats[longint][int];
  int                                         early_headers;
  int                                         write_seq;

  // Write timeouts: the shortest of the jobs so far, and the slots whose
  // writes were answered past it (each may be logged as a timeout once)
  int                                         write_timeout;
  int                                         late_writes[longint];
  int                                         late_responses;
  int                                         overlap_errors;

  // Write IDs: the write timeout of the job last armed on each target
  // buffer and of the one before, and the writes that were never answered
  int                                         buffer_timeouts[longint]           [$];
  bdn_tb_dram_txn                             dropped_writes                 [$];
  int                                         id_errors;
  int                                         id_checked;
  int                                         id_unchecked;

  // Header line writes by line address, in issue order
  bdn_tb_dram_txn                             line_writes[longint]               [$];

  // Write ID traps (rule kind WT, see trap_write), one state per rule, and
  // the write timeouts within which DRAM answers a write or never does
  int                                         write_reuse_periods                     = 8;
  int                                         trap_state[int];
  bdn_tb_dram_txn                             trap_held[int];
  longint                                     required_late                  [$];
  int                                         order_errors;
  bdn_tb_dram_txn                             b_current;
  bdn_tb_fill_end                             fill_end;

  // Timing and fault settings
  int                                         latency_min;
  int                                         latency_max;
  int                                         awready_pct;
  int                                         wready_pct;
  int                                         arready_pct;
  int                                         continue_pct;
  int                                         read_error_pct;
  int                                         read_drop_pct;
  int                                         write_error_pct;
  int                                         write_drop_pct;
  int                                         delay_pct;
  int                                         delay_cycles;

  // Write address hold: once aw_hold_pass addresses of aw_hold_addr have
  // been taken, the next one is kept waiting until aw_hold_addr is cleared.
  // Every other address is taken one cycle after it is presented.
  longint                                     aw_hold_addr;
  int                                         aw_hold_pass;

  // Channel state
  bdn_tb_dram_txn                             aw_queue                       [$];
  bdn_tb_wbeat_t                              w_beats                        [$];
  bdn_tb_dram_txn                             b_pending                      [$];
  bdn_tb_dram_txn                             r_pending                      [$];
  bdn_tb_dram_txn                             r_current;
  bit                                         b_busy;
  bit                                         r_busy;
  longint                                     now;

  // Figures
  int                                         errors;
  int                                         read_bursts;
  int                                         write_bursts;
  int                                         read_beats;
  int                                         write_beats;
  int                                         outstanding_reads;
  int                                         max_outstanding_reads;
  int                                         dropped;
  int                                         read_stall_cycles;
  int                                         read_stall_run;
  int                                         read_stall_longest;

  function new(virtual bdn_tb_axi_if #(40, 6, 128) vif, longint seed);
    this.vif = vif;
    rng = new(seed);
    latency_min = 100;
    latency_max = 250;
    awready_pct = 100;
    wready_pct = 100;
    arready_pct = 100;
    continue_pct = 50;
    read_error_pct = 0;
    read_drop_pct = 0;
    write_error_pct = 0;
    write_drop_pct = 0;
    delay_pct = 0;
    delay_cycles = 0;
    aw_hold_addr = -1;
    aw_hold_pass = 0;
    errors = 0;
    read_bursts = 0;
    write_bursts = 0;
    read_beats = 0;
    write_beats = 0;
    max_outstanding_reads = 0;
    dropped = 0;
    read_stall_cycles = 0;
    read_stall_run = 0;
    read_stall_longest = 0;
    write_seq = 0;
    order_errors = 0;
    early_headers = 0;
    write_timeout = 0;
    late_responses = 0;
    overlap_errors = 0;
    id_errors = 0;
    id_checked = 0;
    id_unchecked = 0;
    fill_end = null;
    reset();
  endfunction

  // Reset ends every transaction in flight, as the interconnect would
  function void reset();
    aw_queue.delete();
    w_beats.delete();
    b_pending.delete();
    r_pending.delete();
    dropped_writes.delete();
    b_busy = 1'b0;
    b_current = null;
    r_busy = 1'b0;
    outstanding_reads = 0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= 20) $display("[tb] ERROR dram: %s", text);
  endfunction

  function void check_burst(string kind, int id, longint addr, int len, int size, int burst);
    if (burst != 1) error($sformatf("%s id %0d addr %010h burst type %0d", kind, id, addr, burst));
    if (size != 4) error($sformatf("%s id %0d addr %010h size %0d", kind, id, addr, size));
    if (addr % 16 != 0) error($sformatf("%s id %0d addr %010h unaligned", kind, id, addr));
    if (addr % 4096 + 16 * (longint'(len) + 1) > 4096)
      error($sformatf("%s id %0d addr %010h len %0d crosses 4 KiB", kind, id, addr, len));
  endfunction

  // Fault hooks: per transaction, an error response, a dropped response or
  // extra latency
  function int latency();
    int cycles;
    cycles = rng.range(latency_min, latency_max);
    if (delay_pct > 0 && rng.percent(delay_pct)) cycles += delay_cycles;
    return cycles;
  endfunction

  // Latency and response of one transaction from a matching rule
  function void apply_rules(string kind, bdn_tb_dram_txn txn, int count);
    foreach (rules[i]) begin
      if (rules[i].kind == kind && rules[i].addr == txn.addr &&
          (rules[i].nth == count || rules[i].nth == 0)) begin
        txn.ready = (kind == "WA" ? txn.issued : now) + longint'(rules[i].latency);
        txn.resp  = 2'(rules[i].resp);
        txn.drop  = rules[i].resp < 0;
        $display("[tb] dram: %s %010h access %0d gets resp %0d after %0d cycles (cycle %0d)", kind,
                 txn.addr, count, rules[i].resp, rules[i].latency, now);
      end
    end
  endfunction

  // A job's headers may only rely on OKAYs of its own writes, so the slots
  // of its target buffer forget older OKAYs when it is armed. A buffer that
  // still has a write in flight keeps them, to avoid a false order error.
  function void watch(longint header_base, longint data_base, int timeout = 0);
    bit     busy;
    longint slots[$];
    header_bases.push_back(header_base);
    data_bases.push_back(data_base);
    if (timeout > 0 && (write_timeout == 0 || timeout < write_timeout)) write_timeout = timeout;
    if (timeout > 0) begin
      buffer_timeouts[header_base].push_back(timeout);
      buffer_timeouts[data_base].push_back(timeout);
    end
    busy = b_busy && b_current != null && in_span(b_current.addr, data_base);
    foreach (b_pending[i]) if (in_span(b_pending[i].addr, data_base)) busy = 1'b1;
    foreach (aw_queue[i]) if (in_span(aw_queue[i].addr, data_base)) busy = 1'b1;
    if (busy) begin
      $display("[tb] dram: buffer at %010h armed with writes in flight, its earlier OKAYs are kept",
               data_base);
      return;
    end
    foreach (slot_acked_beats[slot]) if (in_span(slot, data_base)) slots.push_back(slot);
    foreach (slots[i]) slot_acked_beats.delete(slots[i]);
  endfunction

  function bit in_span(longint addr, longint data_base);
    return addr >= data_base && addr < data_base + 512 * 16384;
  endfunction

  // Write timeout of the job that issues a write to addr. Two jobs armed in
  // a row on one buffer can both write it, so the shorter of their timeouts
  // is taken.
  function int issuer_timeout(longint addr);
    int timeout;
    timeout = 0;
    foreach (buffer_timeouts[base]) begin
      int count;
      if (addr < base || addr >= base + (is_record_slot(base) ? 512 * 16384 : 512 * 128)) continue;
      count   = buffer_timeouts[base].size();
      timeout = buffer_timeouts[base][count-1];
      if (count > 1 && buffer_timeouts[base][count-2] < timeout)
        timeout = buffer_timeouts[base][count-2];
    end
    return timeout;
  endfunction

  // A write may only go out on an ID that is owed nothing, unless every ID
  // is owed a write. A write is owed until its response or until eight write
  // timeouts of the job that issued it have passed since its address. The
  // block may hold an ID for one more timeout, so every ID counts as owed
  // for the exemption until then.
  function void check_id(bdn_tb_dram_txn txn);
    bdn_tb_dram_txn open    [$];
    bit             held_ids[int];
    if (txn.write_timeout > 0) id_checked++;
    else id_unchecked++;
    for (int i = dropped_writes.size() - 1; i >= 0; i--)
    if (now - dropped_writes[i].issued > (longint'(write_reuse_periods) + 1) * longint'(dropped_writes[i].write_timeout) + 16)
      dropped_writes.delete(i);
    open = dropped_writes;
    foreach (aw_queue[i]) if (aw_queue[i] != txn) open.push_back(aw_queue[i]);
    foreach (b_pending[i]) open.push_back(b_pending[i]);
    if (b_busy && b_current != null) open.push_back(b_current);
    foreach (open[i])
    if (open[i].write_timeout > 0 &&
        now - open[i].issued <= (longint'(write_reuse_periods) + 1) * longint'(open[i].write_timeout) + 16)
      held_ids[open[i].id] = 1'b1;
    if (held_ids.size() == 64) return;
    foreach (open[i]) begin
      if (open[i].id != txn.id || open[i].write_timeout == 0) continue;
      if (now - open[i].issued >= longint'(write_reuse_periods) * longint'(open[i].write_timeout))
        continue;
      id_errors++;
      error($sformatf(
            "write at %010h issued on id %0d at cycle %0d, which still owes the write at %010h issued at cycle %0d (write timeout %0d, %0s)",
            txn.addr,
            txn.id,
            now,
            open[i].addr,
            open[i].issued,
            open[i].write_timeout,
            open[i].drop ? "never answered" : "unanswered"
            ));
    end
  endfunction

  // A second write of a slot must wait for the first one's response, unless
  // the first has timed out
  function void check_overlap(bdn_tb_dram_txn txn);
    bdn_tb_dram_txn open[$];
    foreach (b_pending[i]) if (b_pending[i].addr == txn.addr) open.push_back(b_pending[i]);
    foreach (aw_queue[i])
    if (aw_queue[i] != txn && aw_queue[i].addr == txn.addr) open.push_back(aw_queue[i]);
    if (b_busy && b_current != null && b_current.addr == txn.addr && !(vif.bvalid && vif.bready))
      open.push_back(b_current);
    foreach (open[i]) begin
      if (write_timeout > 0 && now - open[i].issued >= longint'(write_timeout)) continue;
      overlap_errors++;
      error($sformatf(
            "record write id %0d at %010h issued at cycle %0d while the write of id %0d issued at cycle %0d is unanswered and inside the write timeout",
            txn.id,
            txn.addr,
            now,
            open[i].id,
            open[i].issued
            ));
    end
  endfunction

  // A trap holds the nth record write of the rule's slot with the rule's
  // response and sends it the rule's latency after the write's address. DRAM
  // answers a write within write_reuse_periods write timeouts or never, so the
  // latency must lie above two write timeouts, when the block has timed the
  // write out and retried it on another ID, and at least one timeout below
  // that bound. Should the held write's ID be issued again first, the held
  // response goes out 40 cycles after that write's data instead, ahead of the
  // new write's own response as AXI orders them. The trapped slot must log a
  // recovered write timeout.
  function void trap_write(bdn_tb_dram_txn txn, int count);
    foreach (rules[i]) begin
      bdn_tb_dram_txn held;
      if (rules[i].kind != "WT") continue;
      if (!trap_state.exists(i)) trap_state[i] = 0;
      held = trap_held.exists(i) ? trap_held[i] : null;
      if (trap_state[i] == 0 && txn.addr == rules[i].addr && count == rules[i].nth) begin
        if (write_timeout == 0 || rules[i].latency <= 2 * write_timeout ||
            rules[i].latency > (write_reuse_periods - 1) * write_timeout)
          error($sformatf(
                "WT rule latency %0d is outside 2 to %0d write timeouts of %0d cycles",
                rules[i].latency,
                write_reuse_periods - 1,
                write_timeout
                ));
        txn.ready = txn.issued + longint'(rules[i].latency);
        txn.resp = 2'(rules[i].resp);
        trap_held[i] = txn;
        trap_state[i] = 1;
        required_late.push_back(txn.addr);
        $display("[tb] dram: trap holds id %0d at %010h with resp %0d until cycle %0d (cycle %0d)",
                 txn.id, txn.addr, rules[i].resp, txn.ready, now);
      end else if (trap_state[i] == 1 && txn.id == held.id && txn != held &&
                   held.ready > now + 40) begin
        held.ready = now + 40;
        trap_state[i] = 2;
        $display(
            "[tb] dram: trap sees id %0d again at %010h (cycle %0d), the held response of %010h issued at cycle %0d goes out at cycle %0d",
            txn.id, txn.addr, now, held.addr, held.issued, held.ready);
      end
    end
  endfunction

  // A write answered this late may have timed out in the block
  function void note_response(bdn_tb_dram_txn txn, bit dropped);
    longint age;
    string  waiting;
    age = now - txn.issued;
    if (!is_record_slot(txn.addr) || write_timeout == 0) return;
    if (!dropped && age < longint'(write_timeout) - 8) return;
    if (!txn.late_taken) begin
      if (late_writes.exists(txn.addr)) late_writes[txn.addr]++;
      else late_writes[txn.addr] = 1;
    end
    if (dropped) return;
    late_responses++;
    waiting = "";
    foreach (b_pending[i])
    if (b_pending[i].id == txn.id)
      waiting = {
        waiting, $sformatf(" %010h (issued at cycle %0d)", b_pending[i].addr, b_pending[i].issued)
      };
    $display(
        "[tb] dram: response %0d of id %0d for %010h sent at cycle %0d, %0d cycles after its address; same id waiting:%s",
        txn.resp, txn.id, txn.addr, now, age, waiting == "" ? " none" : waiting);
  endfunction

  function bit is_header_line(longint addr);
    foreach (header_bases[i])
    if (addr >= header_bases[i] && addr < header_bases[i] + 512 * 128) return 1'b1;
    return 1'b0;
  endfunction

  // A header line write that got an error response, none, or one past its
  // write timeout has failed in the block
  function bit line_write_failed(bdn_tb_dram_txn txn);
    int limit;
    limit = (txn.write_timeout > 0 ? txn.write_timeout : write_timeout) - 8;
    if (txn.drop || txn.resp != 2'b00) return 1'b1;
    if (limit <= 0) return 1'b0;
    return (txn.answered >= 0 ? txn.answered : now) - txn.issued >= longint'(limit);
  endfunction

  // Complete header line write: the first tile it carries and whether it
  // repeats a failed write of its line
  function void add_line_write(bdn_tb_dram_txn txn);
    int count;
    txn.first_header = -1;
    for (int h = 7; h >= 0; h--)
    if (txn.line_strb[2*h+:2] != 2'b00) txn.first_header = int'((txn.addr % 128) / 2) + h;
    count = line_writes.exists(txn.addr) ? line_writes[txn.addr].size() : 0;
    if (count > 0) begin
      bdn_tb_dram_txn newest;
      newest = line_writes[txn.addr][count-1];
      txn.retry = newest.line_data == txn.line_data && newest.line_strb == txn.line_strb &&
          line_write_failed(newest);
    end
    line_writes[txn.addr].push_back(txn);
  endfunction

  // A cause 11 record names the first tile that its failed line write
  // carries, recovered for a first attempt and not for a retry. Each failed
  // write of the line issued since since accounts for one record.
  function bit claim_line_fault(longint line, int col, bit recovered, longint since);
    if (!line_writes.exists(line)) return 1'b0;
    foreach (line_writes[line][i]) begin
      bdn_tb_dram_txn txn;
      txn = line_writes[line][i];
      if (txn.claimed || txn.issued < since || !line_write_failed(txn)) continue;
      if (txn.first_header != col || txn.retry == recovered) continue;
      txn.claimed = 1'b1;
      if (col % 8 != 0)
        $display(
            "[tb] dram: failed header line write at %010h issued at cycle %0d carries tile %0d first",
            line,
            txn.issued,
            col
        );
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Failed line writes of a line since a cycle, for an error message
  function string failed_line_writes(longint line, longint since);
    string text;
    text = "";
    if (line_writes.exists(line))
      foreach (line_writes[line][i]) begin
        bdn_tb_dram_txn txn;
        txn = line_writes[line][i];
        if (txn.issued < since || !line_write_failed(txn)) continue;
        text = {text, $sformatf(" cycle %0d first tile %0d", txn.issued, txn.first_header)};
        if (txn.retry) text = {text, " retry"};
        if (txn.claimed) text = {text, " logged"};
      end
    if (text == "") text = " none";
    return text;
  endfunction

  // Takes one allowance of a timeout record for a slot: a write of the slot
  // answered late or dropped, or one still unanswered past the timeout
  function bit take_late(longint slot);
    bdn_tb_dram_txn open[$];
    if (late_writes.exists(slot) && late_writes[slot] > 0) begin
      late_writes[slot]--;
      return 1'b1;
    end
    open = b_pending;
    if (b_busy && b_current != null) open.push_back(b_current);
    foreach (open[i]) begin
      if (open[i].addr != slot || open[i].late_taken || write_timeout == 0) continue;
      if (now - open[i].issued < longint'(write_timeout) - 8) continue;
      open[i].late_taken = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit is_record_slot(longint addr);
    foreach (data_bases[i])
    if (addr >= data_bases[i] && addr < data_bases[i] + 512 * 16384) return 1'b1;
    return 1'b0;
  endfunction

  // A valid header may only land once a record write of its own tile with
  // the sector count it gives has been answered with OKAY. A header that
  // lands while a newer record write of the tile is still unanswered is
  // legal (the first of two writes of one tile) and is only counted.
  function void check_header_line(longint addr, bit [127:0] data, bit [15:0] strb);
    foreach (header_bases[i]) begin
      longint offset;
      offset = addr - header_bases[i];
      if (offset < 0 || offset >= 512 * 128) continue;
      for (int h = 0; h < 8; h++) begin
        bit     [15:0] header;
        longint        slot;
        int            row;
        int            col;
        if (strb[2*h+:2] != 2'b11) continue;
        header = data[16*h+:16];
        if (header[1:0] == 2'b00) continue;
        row  = int'(offset / 128);
        col  = int'((offset % 128) / 2) + h;
        slot = data_bases[i] + longint'(row) * 16384 + longint'(col) * 256;
        if (!slot_acked_beats.exists(
                slot
            ) || !slot_acked_beats[slot].exists(
                2 * int'(header[4:2])
            )) begin
          order_errors++;
          error($sformatf(
                "valid header %04h (%0d sectors) for the slot at %010h written at cycle %0d before a record write of that length got OKAY",
                header,
                header[4:2],
                slot,
                now
                ));
        end else if (!slot_acked[slot]) begin
          early_headers++;
          $display(
              "[tb] dram: header %04h for the slot at %010h written at cycle %0d while a newer record write is unanswered",
              header, slot, now);
        end
      end
    end
  endfunction

  function bit [127:0] read_word(longint addr);
    longint key;
    key = addr >> 4;
    return mem.exists(key) ? mem[key] : '0;
  endfunction

  function void write_word(longint addr, bit [127:0] data, bit [15:0] strb);
    bit     [127:0] word;
    longint         key;
    key  = addr >> 4;
    word = mem.exists(key) ? mem[key] : '0;
    for (int i = 0; i < 16; i++) if (strb[i]) word[8*i+:8] = data[8*i+:8];
    mem[key] = word;
  endfunction

  function void write_byte(longint addr, bit [7:0] value);
    write_word(addr & ~longint'(15), 128'(value) << (8 * (addr % 16)), 16'(1) << (addr % 16));
  endfunction

  function bit [7:0] read_byte(longint addr);
    bit [127:0] word;
    word = read_word(addr & ~longint'(15));
    return word[8*int'(addr%16)+:8];
  endfunction

  // Last beat of a fill that a case times a codec read against
  function bit held(bdn_tb_dram_txn txn);
    return fill_end != null && fill_end.holds(txn);
  endfunction

  // Oldest pending transaction of each ID that is due, one of them at random
  function int pick(ref bdn_tb_dram_txn pending[$], input int prefer);
    int candidates[$];
    bit seen[64];
    foreach (pending[i]) begin
      if (!seen[pending[i].id] && pending[i].ready <= now && !held(pending[i]))
        candidates.push_back(i);
      seen[pending[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    if (fill_end != null)
      foreach (candidates[i]) if (fill_end.released(pending[candidates[i]])) return candidates[i];
    foreach (candidates[i]) if (candidates[i] == prefer && rng.percent(continue_pct)) return prefer;
    return candidates[rng.range(0, candidates.size()-1)];
  endfunction

  virtual function void tick(longint cycle);
    bit aw_ready;
    now = cycle;

    // Write address and data
    if (vif.awvalid && vif.awready) begin
      bdn_tb_dram_txn txn;
      txn = new();
      txn.id = int'(vif.awid);
      txn.addr = longint'(vif.awaddr);
      txn.len = int'(vif.awlen);
      txn.beats_done = 0;
      txn.issued = now;
      txn.answered = -1;
      txn.write_timeout = issuer_timeout(txn.addr);
      check_burst("AW", txn.id, txn.addr, txn.len, int'(vif.awsize), int'(vif.awburst));
      if (is_record_slot(txn.addr)) check_overlap(txn);
      check_id(txn);
      aw_queue.push_back(txn);
      write_bursts++;
      if (txn.addr == aw_hold_addr && aw_hold_pass > 0) aw_hold_pass--;
    end
    if (vif.wvalid && vif.wready) begin
      bdn_tb_wbeat_t beat;
      beat.data = vif.wdata;
      beat.strb = vif.wstrb;
      beat.last = vif.wlast;
      w_beats.push_back(beat);
      write_beats++;
    end
    while (aw_queue.size() > 0 && w_beats.size() > 0) begin
      bdn_tb_dram_txn txn;
      bdn_tb_wbeat_t  beat;
      txn  = aw_queue[0];
      beat = w_beats.pop_front();
      write_word(txn.addr + 16 * txn.beats_done, beat.data, beat.strb);
      check_header_line(txn.addr + 16 * txn.beats_done, beat.data, beat.strb);
      if (txn.beats_done == 0) begin
        txn.line_data = beat.data;
        txn.line_strb = beat.strb;
      end
      if (beat.last != (txn.beats_done == txn.len))
        error($sformatf(
              "W id %0d addr %010h WLAST=%0d on beat %0d of %0d",
              txn.id,
              txn.addr,
              beat.last,
              txn.beats_done,
              txn.len + 1
              ));
      txn.beats_done++;
      if (txn.beats_done == txn.len + 1) begin
        void'(aw_queue.pop_front());
        txn.ready = now + longint'(latency());
        txn.resp  = write_error_pct > 0 && rng.percent(write_error_pct) ? 2'b10 : 2'b00;
        txn.seq   = ++write_seq;
        if (is_record_slot(txn.addr)) begin
          slot_newest[txn.addr] = txn.seq;
          slot_acked[txn.addr]  = 1'b0;
        end
        if (write_bursts_at.exists(txn.addr)) write_bursts_at[txn.addr]++;
        else write_bursts_at[txn.addr] = 1;
        apply_rules("W", txn, write_bursts_at[txn.addr]);
        apply_rules("WA", txn, write_bursts_at[txn.addr]);
        trap_write(txn, write_bursts_at[txn.addr]);
        if (txn.drop || (write_drop_pct > 0 && rng.percent(write_drop_pct))) begin
          txn.drop = 1'b1;
          dropped_writes.push_back(txn);
          dropped++;
          note_response(txn, 1'b1);
        end else b_pending.push_back(txn);
        if (txn.len == 0 && is_header_line(txn.addr)) add_line_write(txn);
      end
    end

    // Write response
    if (vif.bvalid && vif.bready) begin
      b_busy = 1'b0;
      if (b_current != null) b_current.answered = now;
      if (b_current != null && b_current.resp == 2'b00 && slot_newest.exists(
              b_current.addr
          ) && slot_newest[b_current.addr] == b_current.seq)
        slot_acked[b_current.addr] = 1'b1;
      if (b_current != null && b_current.resp == 2'b00 && slot_newest.exists(b_current.addr))
        slot_acked_beats[b_current.addr][b_current.len+1] = 1'b1;
    end
    if (!b_busy) begin
      int index;
      index = pick(b_pending, -1);
      if (index >= 0) begin
        b_current = b_pending[index];
        vif.bid   <= 6'(b_pending[index].id);
        vif.bresp <= b_pending[index].resp;
        b_pending.delete(index);
        b_busy = 1'b1;
        note_response(b_current, 1'b0);
      end
    end
    vif.bvalid <= b_busy;

    // Read address
    if (vif.arvalid && vif.arready) begin
      bdn_tb_dram_txn txn;
      txn = new();
      txn.id = int'(vif.arid);
      txn.addr = longint'(vif.araddr);
      txn.len = int'(vif.arlen);
      txn.beats_done = 0;
      txn.issued = now;
      txn.ready = now + longint'(latency());
      txn.resp = read_error_pct > 0 && rng.percent(read_error_pct) ? 2'b10 : 2'b00;
      check_burst("AR", txn.id, txn.addr, txn.len, int'(vif.arsize), int'(vif.arburst));
      read_bursts++;
      if (read_bursts_at.exists(txn.addr)) read_bursts_at[txn.addr]++;
      else read_bursts_at[txn.addr] = 1;
      apply_rules("R", txn, read_bursts_at[txn.addr]);
      if (fill_end != null) fill_end.dram_read(txn);
      outstanding_reads++;
      if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
      if (txn.drop) begin
        dropped++;
        outstanding_reads--;
        dropped_reads[read_bursts] = 1'b1;
      end else if (read_drop_pct > 0 && rng.percent(read_drop_pct)) dropped++;
      else r_pending.push_back(txn);
    end

    // Read data held back by the block
    if (vif.rvalid && !vif.rready) begin
      read_stall_cycles++;
      read_stall_run++;
      if (read_stall_run > read_stall_longest) read_stall_longest = read_stall_run;
    end else read_stall_run = 0;

    // Read data, interleaved across IDs
    if (vif.rvalid && vif.rready) begin
      r_busy = 1'b0;
      read_beats++;
      r_current.beats_done++;
      if (r_current.beats_done == r_current.len + 1) begin
        outstanding_reads--;
        foreach (r_pending[i])
        if (r_pending[i] == r_current) begin
          r_pending.delete(i);
          break;
        end
      end
    end
    if (!r_busy) begin
      int index;
      int prefer;
      prefer = -1;
      foreach (r_pending[i]) if (r_pending[i] == r_current) prefer = i;
      index = pick(r_pending, prefer);
      if (index >= 0) begin
        r_current = r_pending[index];
        vif.rid   <= 6'(r_current.id);
        vif.rdata <= read_word(r_current.addr + 16 * r_current.beats_done);
        vif.rresp <= r_current.resp;
        vif.rlast <= r_current.beats_done == r_current.len;
        r_busy = 1'b1;
      end
    end
    vif.rvalid <= r_busy;

    // The draw is made under a hold too, so that the hold shifts no other
    // random choice
    aw_ready = rng.percent(awready_pct);
    if (aw_hold_addr >= 0)
      aw_ready = vif.awvalid && !vif.awready &&
          !(longint'(vif.awaddr) == aw_hold_addr && aw_hold_pass == 0);
    vif.awready <= aw_ready;
    vif.wready  <= rng.percent(wready_pct);
    vif.arready <= rng.percent(arready_pct);
  endfunction

  // "A <address> <byte>" lines, hex
  function bit preload(string path);
    int     fd;
    string  tag;
    longint addr;
    int     value;
    int     count;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("[tb] ERROR cannot open %s", path);
      return 1'b0;
    end
    count = 0;
    while ($fscanf(
        fd, "%s %h %h", tag, addr, value
    ) == 3) begin
      write_byte(addr, 8'(value));
      count++;
    end
    $fclose(fd);
    $display("[tb] preloaded %0d bytes from %s", count, path);
    return 1'b1;
  endfunction

  // Every listed byte must match. bases holds the header and data bases of
  // luma and chroma so that a mismatch can be named by tile. Besides bytes
  // (A) a file can list headers that must read as invalid (I), lines that
  // hold only when the repeat of a rejected tile was accepted (R) or
  // rejected (X), and record write counts per slot (N). repair is 1 when
  // that repeat got OKAY, 0 when it got SLVERR and -1 when there was none.
  function int compare(string path, longint bases[4], int show, int repair = -1);
    int     fd;
    string  tag;
    longint addr;
    int     value;
    int     count;
    int     mismatches;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("[tb] ERROR cannot open %s", path);
      return -1;
    end
    count = 0;
    mismatches = 0;
    while ($fscanf(
        fd, "%s %h %h", tag, addr, value
    ) == 3) begin
      bit [7:0] actual;
      string    problem;
      count++;
      problem = "";
      if (tag == "I" || (tag == "X" && repair == 0)) begin
        bit [15:0] header;
        header = {read_byte(addr + 1), read_byte(addr)};
        if (header[1:0] != 2'b00 || ^header)
          problem = $sformatf("header %04h, invalid expected", header);
      end else if (tag == "N") begin
        int writes;
        writes = write_bursts_at.exists(addr) ? write_bursts_at[addr] : 0;
        if (writes != value) problem = $sformatf("%0d record writes, %0d expected", writes, value);
      end else if (tag == "A" || (tag == "R" && repair == 1)) begin
        actual = read_byte(addr);
        if (actual != 8'(value)) problem = $sformatf("%02h, %02h expected", actual, value);
      end else if (tag != "R" && tag != "X") begin
        problem = $sformatf("unknown line %s", tag);
      end
      if (problem != "") begin
        mismatches++;
        if (mismatches <= show)
          $display("[tb] ERROR dram %s %010h: %s (%s)", tag, addr, problem, describe(addr, bases));
      end
    end
    $fclose(fd);
    $display("[tb] dram compare %s: %0d lines, %0d mismatches", path, count, mismatches);
    if (count == 0) return -1;
    return mismatches;
  endfunction

  function string describe(longint addr, longint bases[4]);
    longint offset;
    for (int plane = 0; plane < 2; plane++) begin
      offset = addr - bases[plane];
      if (offset >= 0 && offset < 512 * 128)
        return $sformatf(
            "header plane %0d row %0d col %0d", plane, offset / 128, (offset % 128) / 2
        );
      offset = addr - bases[2+plane];
      if (offset >= 0 && offset < 512 * 16384)
        return $sformatf(
            "record plane %0d row %0d col %0d byte %0d",
            plane,
            offset / 16384,
            (offset % 16384) / 256,
            offset % 256
        );
    end
    return "outside the job's buffers";
  endfunction
endclass
