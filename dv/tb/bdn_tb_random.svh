// Random sources of the traffic models

// xorshift64* generator, one per model so that streams stay independent of
// each other and of the scheduling order
class bdn_tb_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    repeat (4) void'(next());
  endfunction

  function longint unsigned next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Uniform in [low, high]
  function int range(int low, int high);
    longint unsigned span;
    if (high <= low) return low;
    span = longint'(high) - longint'(low) + 1;
    return low + int'(next() % span);
  endfunction

  // Uniform in [0, 1)
  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  function bit percent(int pct);
    return range(0, 99) < pct;
  endfunction
endclass

// Discrete distribution drawn in constant time through an alias table.
// The table is filled with Walker's method: every slot starts as its own
// alias, and each step pairs the most underfull slot with the most overfull
// one until the residuals vanish.
class bdn_tb_alias;
  int values[$];
  real weights[$];
  real keep[];
  int alias_index[];

  function void add(int value, real weight);
    values.push_back(value);
    weights.push_back(weight);
  endfunction

  function void build();
    int  n;
    real total;
    real excess[];
    bit  paired[];
    n = values.size();
    if (n == 0) begin
      values.push_back(0);
      weights.push_back(1.0);
      n = 1;
    end
    total = 0.0;
    foreach (weights[i]) total += weights[i];
    keep = new[n];
    alias_index = new[n];
    excess = new[n];
    paired = new[n];
    foreach (excess[i]) begin
      alias_index[i] = i;
      keep[i] = 0.0;
      excess[i] = weights[i] / total - 1.0 / n;
    end

    for (int step = 0; step < n; step++) begin
      int  low;
      int  high;
      real residual;
      low = -1;
      high = 0;
      residual = 0.0;
      foreach (excess[i]) begin
        if (!paired[i] && (low < 0 || excess[i] < excess[low])) low = i;
        if (excess[i] > excess[high]) high = i;
        residual += excess[i] < 0.0 ? -excess[i] : excess[i];
      end
      if (residual < 1.0e-12 || low < 0 || low == high) break;
      alias_index[low] = high;
      keep[low] = 1.0 + excess[low] * n;
      excess[high] = excess[high] + excess[low];
      excess[low] = 0.0;
      paired[low] = 1'b1;
    end
  endfunction

  // A slot whose keep value was never set stays its own alias, so the
  // comparison below returns it through the alias path as well.
  function int draw(bdn_tb_rng rng);
    int slot;
    slot = rng.range(0, keep.size() - 1);
    if (rng.uniform() < keep[slot]) return values[slot];
    return values[alias_index[slot]];
  endfunction

  function real mean();
    real total;
    real sum;
    total = 0.0;
    sum   = 0.0;
    foreach (weights[i]) begin
      total += weights[i];
      sum += weights[i] * values[i];
    end
    return total > 0.0 ? sum / total : 0.0;
  endfunction
endclass

// Markov-modulated ON-OFF burst source. The state changes after each burst
// (ON) or each idle draw (OFF) with a fixed probability, so the sojourns are
// geometric. The gap in front of every burst is drawn from the ON table, and
// every OFF draw adds a gap from the OFF table.
class bdn_tb_onoff;
  bdn_tb_alias on_gaps;
  bdn_tb_alias off_gaps;
  int          on_exit_pct;
  int          off_exit_pct;
  bit          on;

  function new();
    on_gaps = new();
    off_gaps = new();
    on_exit_pct = 0;
    off_exit_pct = 100;
    on = 1'b1;
  endfunction

  function void build();
    on_gaps.build();
    off_gaps.build();
  endfunction

  function int next_gap(bdn_tb_rng rng);
    int gap;
    gap = 0;
    while (!on) begin
      gap += off_gaps.draw(rng);
      if (rng.percent(off_exit_pct)) on = 1'b1;
    end
    gap += on_gaps.draw(rng);
    if (rng.percent(on_exit_pct)) on = 1'b0;
    return gap;
  endfunction
endclass
