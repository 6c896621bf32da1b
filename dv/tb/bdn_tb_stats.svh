// Latency statistics, one-point delay variation and the integrity code

class bdn_tb_stats;
  string  name;
  longint samples[$];

  function new(string name);
    this.name = name;
  endfunction

  function void add(longint value);
    samples.push_back(value);
  endfunction

  function void clear();
    samples.delete();
  endfunction

  function int count();
    return samples.size();
  endfunction

  // Nearest-rank percentile. The copy is sorted as reals because sort() of a
  // longint queue puts negative values last in this Verilator version.
  function longint percentile(real pct);
    real sorted[$];
    int  rank;
    if (samples.size() == 0) return 0;
    foreach (samples[i]) sorted.push_back(real'(samples[i]));
    sorted.sort();
    rank = int'($ceil(pct / 100.0 * sorted.size()));
    if (rank < 1) rank = 1;
    if (rank > sorted.size()) rank = sorted.size();
    return longint'(sorted[rank-1]);
  endfunction

  function longint minimum();
    return percentile(0.0);
  endfunction

  function longint maximum();
    return percentile(100.0);
  endfunction

  function real mean();
    real sum;
    if (samples.size() == 0) return 0.0;
    sum = 0.0;
    foreach (samples[i]) sum += real'(samples[i]);
    return sum / samples.size();
  endfunction

  function void report();
    if (samples.size() == 0) begin
      $display("[tb] %-28s n=0", name);
      return;
    end
    $display("[tb] %-28s n=%0d min=%0d mean=%0.1f p50=%0d p99=%0d max=%0d", name, samples.size(),
             minimum(), mean(), percentile(50.0), percentile(99.0), maximum());
  endfunction
endclass

// One-point delay variation of an arrival stream, as the ATM traffic
// measurement reference defines it (section 2.3.2.1, One-point CDV): with
// actual arrivals a_k and reference arrivals c_k, c_0 = a_0, y_k = c_k - a_k,
// and c_k+1 = c_k + T when c_k > a_k, otherwise a_k + T. A positive y is an
// early (clumped) arrival and a negative y a late one. With no period given,
// T is the mean inter-arrival time of the stream.
class bdn_tb_cdv;
  string  name;
  longint period;
  longint arrivals[$];

  function new(string name, longint period);
    this.name   = name;
    this.period = period;
  endfunction

  function void arrive(longint actual);
    arrivals.push_back(actual);
  endfunction

  function void report();
    bdn_tb_stats values;
    longint      nominal;
    longint      expected;
    values = new(name);
    if (arrivals.size() < 2) begin
      $display("[tb] %-28s n=%0d", name, arrivals.size());
      return;
    end
    nominal = period;
    if (nominal <= 0) begin
      longint gaps;
      gaps = longint'(arrivals.size()) - 1;
      nominal = (arrivals[$] - arrivals[0] + gaps / 2) / gaps;
    end
    expected = arrivals[0];
    for (int k = 0; k < arrivals.size(); k++) begin
      if (k > 0) begin
        expected = (expected > arrivals[k-1]) ? expected + nominal : arrivals[k-1] + nominal;
      end
      values.add(expected - arrivals[k]);
    end
    $display("[tb] %-28s T=%0d n=%0d p1=%0d p10=%0d p50=%0d p90=%0d p99=%0d min=%0d max=%0d",
             name, nominal, values.count(), values.percentile(1.0), values.percentile(10.0),
             values.percentile(50.0), values.percentile(90.0), values.percentile(99.0),
             values.minimum(), values.maximum());
  endfunction
endclass

// CRC-32 (IEEE 802.3, reflected) over the 16 bytes of a beat, byte 0 first
function automatic bit [31:0] crc32_beat(bit [31:0] crc, bit [127:0] beat);
  bit [31:0] c;
  c = crc;
  for (int byte_index = 0; byte_index < 16; byte_index++) begin
    c ^= 32'(beat[8*byte_index+:8]);
    for (int b = 0; b < 8; b++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : c >> 1;
  end
  return c;
endfunction
