// Arrival checks of codec transactions

class bdn_tb_txn;
  int unsigned         seq;
  bit                  is_read;
  int                  id;
  int                  job;
  int                  plane;
  int                  row;
  int                  col;
  int                  tiles;
  int                  beats;
  longint              departure;
  longint              first_arrival;
  bit          [ 31:0] code;
  bit          [ 31:0] running;
  int                  received;
  bit          [  1:0] expect_resp;
  int                  strobe_beat        = -1;
  bit                  resp_any;
  bit          [127:0] expected      [$];
  bit          [  1:0] beat_resp     [$];
  bit                  lenient;
  bit          [127:0] concealed     [$];
  bit                  tile_concealed[$];
endclass

// Per-job figures
class bdn_tb_job_stats;
  int          read_tiles;
  int          read_bursts;
  int          write_bursts;
  int          read_samples;
  int          write_samples;
  int          latency_limit;
  longint      first_read_departure;
  longint      last_read_arrival;
  longint      first_write_departure;
  longint      last_write_arrival;
  bdn_tb_stats read_first;
  bdn_tb_stats read_total;
  bdn_tb_stats write_latency;
  bdn_tb_cdv   read_cdv;

  function new();
    read_first = new("read first-beat latency");
    read_total = new("read last-beat latency");
    write_latency = new("write AW-to-B latency");
    read_cdv = new("read tile 1-point CDV", 0);
    first_read_departure = -1;
    last_read_arrival = -1;
    first_write_departure = -1;
    last_write_arrival = -1;
  endfunction

  function real read_rate();
    if (last_read_arrival <= first_read_departure) return 0.0;
    return real'(read_samples) / real'(last_read_arrival - first_read_departure);
  endfunction

  function real write_rate();
    if (last_write_arrival <= first_write_departure) return 0.0;
    return real'(write_samples) / real'(last_write_arrival - first_write_departure);
  endfunction

  function void report();
    $display("[tb] reads %0d bursts %0d tiles, writes %0d bursts", read_bursts, read_tiles,
             write_bursts);
    read_first.report();
    read_total.report();
    write_latency.report();
    read_cdv.report();
    if (read_samples > 0)
      $display(
          "[tb] read samples/clock %0.2f (%0d samples, cycles %0d to %0d)",
          read_rate(),
          read_samples,
          first_read_departure,
          last_read_arrival
      );
    if (write_samples > 0)
      $display(
          "[tb] write samples/clock %0.2f (%0d samples, cycles %0d to %0d)",
          write_rate(),
          write_samples,
          first_write_departure,
          last_write_arrival
      );
  endfunction
endclass

class bdn_tb_collector;
  bdn_tb_txn       reads                 [$];
  bdn_tb_txn       writes                [$];
  bdn_tb_job_stats jobs[int];
  int unsigned     read_seq;
  int unsigned     write_seq;
  int unsigned     next_read_arrival;
  int unsigned     next_write_arrival;
  int              errors;
  int              max_errors_shown;
  int              data_mismatches;
  // Response to the repeat of a rejected tile per job, OKAY or SLVERR
  int              repair_resp[int];
  // Tiles of reads outstanding at an abort, returned with data or concealed
  int              abort_tiles        [2];
  // Injected fault of a tile by "job/plane/row/col", and tiles read wrong
  string           notes[string];
  bit              wrong_tiles[string];
  bit              first_per_tile;
  // Injected faults with an error on one of their tiles, by the note's
  // "job J fault N" head, and errors on tiles without a fault
  bit              failed_faults[string];
  int              unaffected_errors;

  function new();
    errors = 0;
    max_errors_shown = 20;
    read_seq = 0;
    write_seq = 0;
    next_read_arrival = 0;
    next_write_arrival = 0;
    data_mismatches = 0;
    first_per_tile = 1'b0;
    unaffected_errors = 0;
  endfunction

  function bdn_tb_job_stats job(int index);
    if (!jobs.exists(index)) jobs[index] = new();
    return jobs[index];
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors_shown) $display("[tb] ERROR %s", text);
    if (errors == max_errors_shown) $display("[tb] further errors are counted only");
  endfunction

  // With first_per_tile only the first error of a tile is printed
  function bit repeated(bdn_tb_txn txn, int per_tile);
    string key;
    key = $sformatf("j%0d/%0d/%0d/%0d", txn.job, txn.plane, txn.row,
                    txn.col + txn.received / per_tile);
    if (first_per_tile && wrong_tiles.exists(key)) begin
      errors++;
      return 1'b1;
    end
    wrong_tiles[key] = 1'b1;
    return 1'b0;
  endfunction

  // Note of a tile in an error message, which also counts the error
  function string note(int job, int plane, int row, int col);
    return noted($sformatf("j%0d/%0d/%0d/%0d", job, plane, row, col));
  endfunction

  function string noted(string key);
    int head;
    if (!notes.exists(key)) begin
      unaffected_errors++;
      return "";
    end
    head = 0;
    while (head < notes[key].len() && notes[key][head] != ":") head++;
    failed_faults[notes[key].substr(0, head-1)] = 1'b1;
    return {" (", notes[key], ")"};
  endfunction

  function void depart_read(bdn_tb_txn txn, longint now);
    bdn_tb_job_stats stats;
    stats = job(txn.job);
    txn.seq = read_seq++;
    txn.is_read = 1'b1;
    txn.departure = now;
    txn.code = 32'hFFFF_FFFF;
    foreach (txn.expected[i]) txn.code = crc32_beat(txn.code, txn.expected[i]);
    txn.running  = 32'hFFFF_FFFF;
    txn.received = 0;
    if (stats.first_read_departure < 0) stats.first_read_departure = now;
    reads.push_back(txn);
  endfunction

  function void depart_write(bdn_tb_txn txn, longint now);
    bdn_tb_job_stats stats;
    stats = job(txn.job);
    txn.seq = write_seq++;
    txn.is_read = 1'b0;
    txn.departure = now;
    txn.code = 32'hFFFF_FFFF;
    foreach (txn.expected[i]) txn.code = crc32_beat(txn.code, txn.expected[i]);
    if (stats.first_write_departure < 0) stats.first_write_departure = now;
    writes.push_back(txn);
  endfunction

  // Reads come back whole and in AR order, so every beat belongs to the
  // oldest outstanding read
  function void arrive_read_beat(int id, bit [127:0] data, bit [1:0] resp, bit last, longint now);
    bdn_tb_txn             txn;
    bdn_tb_job_stats       stats;
    int                    per_tile;
    bit              [1:0] expect_resp;
    if (reads.size() == 0) begin
      error($sformatf("R beat id %0d with no read outstanding (duplicate)", id));
      return;
    end
    txn = reads[0];
    per_tile = txn.beats / txn.tiles;
    stats = job(txn.job);
    if (txn.seq != next_read_arrival)
      error($sformatf("read seq %0d arrives, %0d expected (loss)", txn.seq, next_read_arrival));
    if (id != txn.id)
      error($sformatf(
            "read seq %0d (id %0d, tile %0d/%0d/%0d) gets R beat of id %0d (order)",
            txn.seq,
            txn.id,
            txn.plane,
            txn.row,
            txn.col,
            id
            ));
    expect_resp = txn.received < txn.beat_resp.size() ? txn.beat_resp[txn.received] :
        txn.expect_resp;
    if (txn.lenient) begin
      check_lenient_beat(txn, data, resp, per_tile);
    end else if (resp != expect_resp && !repeated(txn, per_tile)) begin
      error($sformatf(
            "read seq %0d beat %0d resp %0d, %0d expected (tile %0d/%0d/%0d)%s",
            txn.seq,
            txn.received,
            resp,
            expect_resp,
            txn.plane,
            txn.row,
            txn.col + txn.received / per_tile,
            note(
                txn.job, txn.plane, txn.row, txn.col + txn.received / per_tile
            )
            ));
    end
    if (txn.received == 0) begin
      txn.first_arrival = now;
      stats.read_first.add(now - txn.departure);
      if (stats.latency_limit > 0 && now - txn.departure > longint'(stats.latency_limit))
        $display(
            "[tb] slow read seq %0d tile %0d/%0d/%0d: first beat after %0d cycles",
            txn.seq,
            txn.plane,
            txn.row,
            txn.col,
            now - txn.departure
        );
    end
    if (!txn.lenient && txn.received < txn.expected.size() && data != txn.expected[txn.received])
      data_mismatches++;
    if (!txn.lenient && txn.received < txn.expected.size() && data != txn.expected[txn.received]
        && !repeated(txn, per_tile)) begin
      error($sformatf(
            "read seq %0d tile %0d/%0d/%0d beat %0d: got %032h expected %032h%s",
            txn.seq,
            txn.plane,
            txn.row,
            txn.col + txn.received / per_tile,
            txn.received % per_tile,
            data,
            txn.expected[txn.received],
            note(
                txn.job, txn.plane, txn.row, txn.col + txn.received / per_tile
            )
            ));
    end
    txn.running = crc32_beat(txn.running, data);
    txn.received++;
    if (txn.received % per_tile == 0) begin
      stats.read_cdv.arrive(now);
      stats.read_tiles++;
    end
    if (last != (txn.received == txn.beats))
      error($sformatf(
            "read seq %0d RLAST=%0d on beat %0d of %0d", txn.seq, last, txn.received - 1, txn.beats
            ));
    if (last || txn.received == txn.beats) begin
      if (!txn.lenient && txn.running != txn.code)
        error($sformatf(
              "read seq %0d integrity code %08h, %08h expected", txn.seq, txn.running, txn.code));
      stats.read_total.add(now - txn.departure);
      stats.read_bursts++;
      stats.read_samples += txn.tiles * 128;
      stats.last_read_arrival = now;
      next_read_arrival++;
      void'(reads.pop_front());
    end
  endfunction

  // A read outstanding at an abort returns each tile either whole with OKAY
  // or as concealment with SLVERR on every beat
  function void check_lenient_beat(bdn_tb_txn txn, bit [127:0] data, bit [1:0] resp, int per_tile);
    int tile;
    bit concealed;
    tile = txn.received / per_tile;
    while (txn.tile_concealed.size() <= tile) begin
      txn.tile_concealed.push_back(resp != 2'b00);
      abort_tiles[resp!=2'b00]++;
    end
    concealed = txn.tile_concealed[tile];
    if (resp != (concealed ? 2'b10 : 2'b00))
      error($sformatf(
            "read seq %0d tile %0d/%0d/%0d beat %0d resp %0d mixed with resp %0d in one tile",
            txn.seq,
            txn.plane,
            txn.row,
            txn.col + tile,
            txn.received % per_tile,
            resp,
            concealed ? 2 : 0
            ));
    else if (data != (concealed ? txn.concealed[txn.received] : txn.expected[txn.received])) begin
      data_mismatches++;
      error($sformatf(
            "read seq %0d tile %0d/%0d/%0d beat %0d after abort: got %032h expected %032h (%s)",
            txn.seq,
            txn.plane,
            txn.row,
            txn.col + tile,
            txn.received % per_tile,
            data,
            concealed ? txn.concealed[txn.received] : txn.expected[txn.received],
            concealed ? "concealment" : "data"
            ));
    end
  endfunction

  // A B response carries no data, so the write integrity code is kept for
  // the report only and the data is checked in the DRAM image
  function void arrive_write(int id, bit [1:0] resp, longint now);
    bdn_tb_txn       txn;
    bdn_tb_job_stats stats;
    if (writes.size() == 0) begin
      error($sformatf("B id %0d with no write outstanding (duplicate)", id));
      return;
    end
    txn   = writes.pop_front();
    stats = job(txn.job);
    if (txn.seq != next_write_arrival)
      error($sformatf("write seq %0d answered, %0d expected (loss)", txn.seq, next_write_arrival));
    if (id != txn.id)
      error($sformatf(
            "write seq %0d (id %0d, tile %0d/%0d/%0d) gets B of id %0d (order)",
            txn.seq,
            txn.id,
            txn.plane,
            txn.row,
            txn.col,
            id
            ));
    if (txn.resp_any && (resp == 2'b00 || resp == 2'b10)) begin
      repair_resp[txn.job] = int'(resp);
      $display("[tb] repeat of rejected tile %0d/%0d/%0d answered with %s at cycle %0d", txn.plane,
               txn.row, txn.col, resp == 2'b00 ? "OKAY" : "SLVERR", now);
    end else if (resp != txn.expect_resp)
      error($sformatf(
            "write seq %0d tile %0d/%0d/%0d resp %0d, %0d expected",
            txn.seq,
            txn.plane,
            txn.row,
            txn.col,
            resp,
            txn.expect_resp
            ));
    stats.write_latency.add(now - txn.departure);
    stats.write_bursts++;
    stats.write_samples += txn.tiles * 128;
    stats.last_write_arrival = now;
    next_write_arrival++;
  endfunction

  // Transactions cut off by a reset are neither lost nor late
  function void flush();
    next_read_arrival  = read_seq;
    next_write_arrival = write_seq;
    reads.delete();
    writes.delete();
  endfunction

  function int outstanding();
    return reads.size() + writes.size();
  endfunction

  function void report_lost();
    foreach (reads[i])
    error($sformatf(
          "read seq %0d id %0d tile %0d/%0d/%0d never completed (%0d of %0d beats)",
          reads[i].seq,
          reads[i].id,
          reads[i].plane,
          reads[i].row,
          reads[i].col,
          reads[i].received,
          reads[i].beats
          ));
    foreach (writes[i])
    error($sformatf(
          "write seq %0d id %0d tile %0d/%0d/%0d never answered",
          writes[i].seq,
          writes[i].id,
          writes[i].plane,
          writes[i].row,
          writes[i].col
          ));
  endfunction
endclass
