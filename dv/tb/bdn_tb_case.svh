// Test case description read from the case folder

// A fault the test expects, matched against the log in any order
typedef struct {
  int plane;
  int row;
  int col_low;
  int col_high;
  int tag;
  int cause;
  int recovered;
} bdn_tb_fault_t;

class bdn_tb_job_desc;
  int    index;
  bit    frame_parity;
  bit    depth10;
  bit    conceal_slverr;
  int    width_tiles;
  int    height_rows;
  int    target_tag;
  int    reference_tag;
  int    target_set;
  int    reference_set;
  int    window_rows[2];
  int    trailing_rows[2];
  int    luma_sectors;
  int    read_timeout;
  int    write_timeout;
  int    conceal[3];
  string frame_luma;
  string frame_chroma;
  string alt_luma;
  string alt_chroma;
  bdn_tb_burst_t write_plan[$];
  bdn_tb_burst_t read_plan[$];
  bdn_tb_fault_t faults[$];
  string expect_path;
  string reads_path;
  string campaign_path;
  string read_pattern;
  bit    reads_first;
  int    read_delay;
  int    read_limit;
  int    single_gap;
  int    spread;
  int    repeat_pct;
  int    check_latency_max;
  int    check_latency_p99;
  real   check_read_rate;
  real   check_write_rate;
  int    fill_end_targets[$][4];
  bit    fill_end_quiet;
  int    min_merged;

  function new(int index);
    this.index = index;
    depth10 = 1'b0;
    conceal_slverr = 1'b0;
    width_tiles = 8;
    height_rows = 16;
    target_tag = 1;
    reference_tag = 0;
    target_set = 0;
    reference_set = 1;
    window_rows = '{16, 8};
    trailing_rows = '{4, 2};
    luma_sectors = 5456;
    read_timeout = 4000;
    write_timeout = 4000;
    conceal = '{0, 0, 0};
    frame_luma = "";
    frame_chroma = "";
    alt_luma = "";
    alt_chroma = "";
    expect_path = "none";
    reads_path = "none";
    campaign_path = "";
    read_pattern = "none";
    reads_first = 1'b0;
    read_delay = 0;
    read_limit = 0;
    single_gap = 16;
    spread = 2;
    repeat_pct = 10;
    check_latency_max = 0;
    check_latency_p99 = 0;
    check_read_rate = 0.0;
    check_write_rate = 0.0;
    fill_end_quiet = 1'b0;
    min_merged = 0;
  endfunction
endclass

class bdn_tb_case;
  string             dir;
  bdn_tb_job_desc    jobs            [ $];
  string             preloads        [ $];
  longint            set_bases       [16] [4];
  bit                set_known       [16];
  bit                back_to_back;
  int                write_burst_max;
  int                read_burst_max;
  int                bready_pct;
  int                rready_pct;
  int                wvalid_pct;
  int                latency_min;
  int                latency_max;
  int                ready_pct       [ 3];
  longint            timeout_cycles;
  bit                idle_probe;
  int                reset_job;
  int                reset_after;
  int                expect_stale;
  bit                campaign;
  bdn_tb_dram_rule_t dram_rules      [ $];
  string             scenario;
  int                scenario_args   [ $];
  bdn_tb_onoff       write_source;
  bdn_tb_onoff       read_source;
  int                errors;

  function new();
    back_to_back = 1'b0;
    write_burst_max = 32;
    read_burst_max = 32;
    bready_pct = 100;
    rready_pct = 100;
    wvalid_pct = 100;
    latency_min = 100;
    latency_max = 250;
    ready_pct = '{100, 100, 100};
    timeout_cycles = 2_000_000;
    idle_probe = 1'b0;
    reset_job = -1;
    reset_after = 0;
    expect_stale = 0;
    scenario = "";
    campaign = 1'b0;
    write_source = new();
    read_source = new();
    errors = 0;
  endfunction

  function bit load(string dir);
    int             fd;
    string          line;
    string          key;
    string          text;
    int             a;
    int             b;
    int             c;
    int             d;
    longint         bases  [4];
    real            r;
    bdn_tb_job_desc job;
    bdn_tb_onoff    source;
    this.dir = dir;
    fd = $fopen({dir, "/case.txt"}, "r");
    if (fd == 0) begin
      $display("[tb] ERROR cannot open %s/case.txt", dir);
      return 1'b0;
    end
    job = null;
    while ($fgets(
        line, fd
    ) > 0) begin
      key = "";
      if ($sscanf(line, "%s", key) != 1 || key.substr(0, 0) == "#") continue;
      source = key.substr(0, 4) == "read_" ? read_source : write_source;
      case (key)
        "job": begin
          job = new(jobs.size());
          jobs.push_back(job);
        end
        "end": job = null;
        "back_to_back": void'($sscanf(line, "%s %d", key, back_to_back));
        "write_burst_max": void'($sscanf(line, "%s %d", key, write_burst_max));
        "read_burst_max": void'($sscanf(line, "%s %d", key, read_burst_max));
        "bready_pct": void'($sscanf(line, "%s %d", key, bready_pct));
        "rready_pct": void'($sscanf(line, "%s %d", key, rready_pct));
        "wvalid_pct": void'($sscanf(line, "%s %d", key, wvalid_pct));
        "timeout_cycles": void'($sscanf(line, "%s %d", key, timeout_cycles));
        "idle_probe": void'($sscanf(line, "%s %d", key, idle_probe));
        "reset": void'($sscanf(line, "%s %d %d", key, reset_job, reset_after));
        "expect_stale": void'($sscanf(line, "%s %d", key, expect_stale));
        "scenario": void'($sscanf(line, "%s %s", key, scenario));
        "scenario_arg": begin
          void'($sscanf(line, "%s %d", key, a));
          scenario_args.push_back(a);
        end
        "campaign": begin
          if (job == null) void'($sscanf(line, "%s %d", key, campaign));
          else void'($sscanf(line, "%s %s", key, job.campaign_path));
        end
        "dram_rule": begin
          bdn_tb_dram_rule_t rule;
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
          rule.job = job == null ? -1 : job.index;
          dram_rules.push_back(rule);
        end
        "dram_latency": void'($sscanf(line, "%s %d %d", key, latency_min, latency_max));
        "dram_ready_pct":
        void'($sscanf(line, "%s %d %d %d", key, ready_pct[0], ready_pct[1], ready_pct[2]));
        "write_on_gap", "read_on_gap": begin
          void'($sscanf(line, "%s %d %f", key, a, r));
          source.on_gaps.add(a, r);
        end
        "write_off_gap", "read_off_gap": begin
          void'($sscanf(line, "%s %d %f", key, a, r));
          source.off_gaps.add(a, r);
        end
        "write_on_exit_pct", "read_on_exit_pct":
        void'($sscanf(line, "%s %d", key, source.on_exit_pct));
        "write_off_exit_pct", "read_off_exit_pct":
        void'($sscanf(line, "%s %d", key, source.off_exit_pct));
        "preload": begin
          void'($sscanf(line, "%s %s", key, text));
          preloads.push_back(text);
        end
        "set": begin
          void'($sscanf(line, "%s %d %h %h %h %h", key, a, bases[0], bases[1], bases[2], bases[3]));
          if (a >= 0 && a < 16) begin
            set_bases[a] = bases;
            set_known[a] = 1'b1;
          end
        end
        default: begin
          if (job == null) begin
            $display("[tb] ERROR case.txt: unknown key %s", key);
            errors++;
          end else if (!load_job_key(job, key, line)) begin
            $display("[tb] ERROR case.txt: unknown job key %s", key);
            errors++;
          end
        end
      endcase
    end
    $fclose(fd);
    write_source.build();
    read_source.build();
    if (jobs.size() == 0) begin
      $display("[tb] ERROR case.txt has no job");
      errors++;
    end
    return errors == 0;
  endfunction

  function bit load_job_key(bdn_tb_job_desc job, string key, string line);
    string text;
    case (key)
      "depth10": void'($sscanf(line, "%s %d", key, job.depth10));
      "frame_parity": void'($sscanf(line, "%s %d", key, job.frame_parity));
      "alt_luma": void'($sscanf(line, "%s %s", key, job.alt_luma));
      "alt_chroma": void'($sscanf(line, "%s %s", key, job.alt_chroma));
      "wburst": begin
        bdn_tb_burst_t burst;
        int            fields[9];
        void'($sscanf(
            line,
            "%s %d %d %d %d %d %d %d %d %d",
            key,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8]
        ));
        burst.plane = fields[0];
        burst.row = fields[1];
        burst.col = fields[2];
        burst.tiles = fields[3];
        burst.wait_before = fields[4];
        burst.wait_idle = 1'b0;
        burst.strobe_tile = fields[5];
        burst.alternate = fields[6] != 0;
        burst.wait_writes = fields[7] != 0;
        burst.repair = fields[8] != 0;
        job.write_plan.push_back(burst);
      end
      "rburst": begin
        bdn_tb_burst_t burst;
        int            fields[6];
        void'($sscanf(
            line,
            "%s %d %d %d %d %d %d",
            key,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5]
        ));
        burst.plane = fields[0];
        burst.row = fields[1];
        burst.col = fields[2];
        burst.tiles = fields[3];
        burst.wait_before = fields[4];
        burst.wait_idle = fields[5] != 0;
        burst.strobe_tile = -1;
        burst.alternate = 1'b0;
        burst.wait_writes = 1'b0;
        burst.repair = 1'b0;
        job.read_plan.push_back(burst);
      end
      "fault": begin
        bdn_tb_fault_t fault;
        void'($sscanf(
            line,
            "%s %d %d %d %d %d %d %d",
            key,
            fault.plane,
            fault.row,
            fault.col_low,
            fault.col_high,
            fault.tag,
            fault.cause,
            fault.recovered
        ));
        job.faults.push_back(fault);
      end
      "conceal_slverr": void'($sscanf(line, "%s %d", key, job.conceal_slverr));
      "width_tiles": void'($sscanf(line, "%s %d", key, job.width_tiles));
      "height_rows": void'($sscanf(line, "%s %d", key, job.height_rows));
      "target_tag": void'($sscanf(line, "%s %d", key, job.target_tag));
      "reference_tag": void'($sscanf(line, "%s %d", key, job.reference_tag));
      "target_set": void'($sscanf(line, "%s %d", key, job.target_set));
      "reference_set": void'($sscanf(line, "%s %d", key, job.reference_set));
      "window":
      void'($sscanf(
          line,
          "%s %d %d %d %d",
          key,
          job.window_rows[0],
          job.trailing_rows[0],
          job.window_rows[1],
          job.trailing_rows[1]
      ));
      "luma_sectors": void'($sscanf(line, "%s %d", key, job.luma_sectors));
      "timeouts": void'($sscanf(line, "%s %d %d", key, job.read_timeout, job.write_timeout));
      "conceal":
      void'($sscanf(line, "%s %d %d %d", key, job.conceal[0], job.conceal[1], job.conceal[2]));
      "frame_luma": void'($sscanf(line, "%s %s", key, job.frame_luma));
      "frame_chroma": void'($sscanf(line, "%s %s", key, job.frame_chroma));
      "expect": void'($sscanf(line, "%s %s", key, job.expect_path));
      "reads": void'($sscanf(line, "%s %s", key, job.reads_path));
      "read_pattern": void'($sscanf(line, "%s %s", key, job.read_pattern));
      "reads_first": void'($sscanf(line, "%s %d", key, job.reads_first));
      "read_delay": void'($sscanf(line, "%s %d", key, job.read_delay));
      "read_limit": void'($sscanf(line, "%s %d", key, job.read_limit));
      "single_gap": void'($sscanf(line, "%s %d", key, job.single_gap));
      "spread": void'($sscanf(line, "%s %d", key, job.spread));
      "repeat_pct": void'($sscanf(line, "%s %d", key, job.repeat_pct));
      "check_latency_max": void'($sscanf(line, "%s %d", key, job.check_latency_max));
      "check_latency_p99": void'($sscanf(line, "%s %d", key, job.check_latency_p99));
      "check_read_rate": void'($sscanf(line, "%s %f", key, job.check_read_rate));
      "check_write_rate": void'($sscanf(line, "%s %f", key, job.check_write_rate));
      "fill_end": begin
        int target[4];
        void'($sscanf(line, "%s %d %d %d %d", key, target[0], target[1], target[2], target[3]));
        job.fill_end_targets.push_back(target);
      end
      "fill_end_quiet": void'($sscanf(line, "%s %d", key, job.fill_end_quiet));
      "min_merged": void'($sscanf(line, "%s %d", key, job.min_merged));
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction
endclass
