// Shaper buckets of every subscriber, group and port, kept in exact time.
localparam real ClockHz = 400.0e6;
localparam real OpenRateBps = 0.0;  // a rate field of all zeros leaves the bucket open
localparam int OpenBurstBytes = 1 << 20;
localparam longint ShaperTickReset = 64;
localparam longint ShaperTickMin = 8;  // a smaller TICK counts as this
localparam longint StepCycles = 8;  // refill time resolution
localparam real BucketFloor = -1048576.0;
localparam longint SettleCycles = 32;  // S5 check to the dequeue bus
localparam longint CommandCycles = 256;  // a table write from TABLE_CMD to done

// Return of a spent node, counted from the cycle at which the model's bucket
// turns positive. The specification allows 24 + 2 x n cycles from the start
// of the due step, and that step can start up to one step before the model's
// cycle. We take n as 2, the node and its parent.
localparam longint ReturnCycles = StepCycles + 24 + 2 * 2;

// A wait that begins within 8,192 cycles after a write of the node may
// return up to 8,192 cycles late, so rates are measured from after that.
localparam longint RewriteCycles = 8192 + ReturnCycles;
localparam longint ArmCycles = 100_000;

// Table 11 entry fields
localparam int ShaperCirMantissaBit = 0;
localparam int ShaperCirExponentBit = 12;
localparam int ShaperPirMantissaBit = 17;
localparam int ShaperPirExponentBit = 29;
localparam int ShaperCbsBit = 34;
localparam int ShaperPbsBit = 55;
localparam int ShaperMantissaBits = 12;
localparam int ShaperExponentBits = 5;
localparam int ShaperBurstBits = 21;

function automatic real bytes_per_cycle(real bits_per_second);
  return bits_per_second / 8.0 / ClockHz;
endfunction

// verilator lint_off DECLFILENAME
class tu_model_shaper;
  // verilator lint_on DECLFILENAME
  int     num_subscribers;
  int     num_groups;
  int     num_nodes;
  longint tick;  // cycles per tick in effect

  // CONFIGURATION
  real    cir_rate   [];  // bytes per cycle of the step rate
  real    pir_rate   [];
  real    cir_burst  [];  // bytes
  real    pir_burst  [];
  bit     cir_open   [];
  bit     pir_open   [];
  bit     shaped     [];  // a bucket that is not open

  // BUCKETS
  real    cir_level  [];
  real    pir_level  [];
  longint stamp      [];  // cycle of the last settle
  longint written    [];  // cycle of the last table write
  longint pir_positive[];  // cycle from which the PIR bucket stays positive
  longint charged_at [];  // cycle of the last charge
  real    charged_to [];  // PIR level that the last charge left
  longint charges;
  longint spends;  // charges that left a PIR bucket not positive
  longint overdrawn;
  real    worst_margin;  // lowest PIR level seen before a charge, in bytes

  // DEPARTURE MEASUREMENT
  // A node is measured from the first departure after a charge has left its
  // PIR bucket spent behind a measure_start, and RewriteCycles after its last
  // write, so the burst is left out and the first departure finds a nearly
  // empty bucket.
  // A node that never gets there because it sends below its rate is measured
  // from ArmCycles plus one cycle per byte of its burst. The rate is the bytes
  // charged from that departure up to the last one, over the time between
  // the two.
  bit     armed      [];
  longint arm_cycle  [];
  int     skip_left  [];
  longint first_cycle[];
  longint last_cycle [];
  longint last_charge[];
  longint span_bytes [];
  longint span_packets[];
  longint sent_bytes [];  // every charge since measure_start
  longint sent_packets[];

  function new(int subscribers, int groups, int ports);
    num_subscribers = subscribers;
    num_groups = groups;
    num_nodes = subscribers + groups + ports;
    cir_rate = new[num_nodes];
    pir_rate = new[num_nodes];
    cir_burst = new[num_nodes];
    pir_burst = new[num_nodes];
    cir_open = new[num_nodes];
    pir_open = new[num_nodes];
    shaped = new[num_nodes];
    cir_level = new[num_nodes];
    pir_level = new[num_nodes];
    stamp = new[num_nodes];
    written = new[num_nodes];
    pir_positive = new[num_nodes];
    charged_at = new[num_nodes];
    charged_to = new[num_nodes];
    armed = new[num_nodes];
    arm_cycle = new[num_nodes];
    skip_left = new[num_nodes];
    first_cycle = new[num_nodes];
    last_cycle = new[num_nodes];
    last_charge = new[num_nodes];
    span_bytes = new[num_nodes];
    span_packets = new[num_nodes];
    sent_bytes = new[num_nodes];
    sent_packets = new[num_nodes];
    reset(0);
  endfunction

  // NODE NUMBERS
  function int subscriber_node(int subscriber);
    return subscriber;
  endfunction

  function int group_node(int group);
    return num_subscribers + group;
  endfunction

  function int port_node(int port);
    return num_subscribers + num_groups + port;
  endfunction

  function string node_name(int node);
    if (node < num_subscribers) return $sformatf("subscriber %0d", node);
    if (node < num_subscribers + num_groups)
      return $sformatf("group %0d", node - num_subscribers);
    return $sformatf("port %0d", node - num_subscribers - num_groups);
  endfunction

  // RESET
  function void reset(longint cycle);
    tick = ShaperTickReset;
    charges = 0;
    spends = 0;
    overdrawn = 0;
    worst_margin = 1.0e30;
    for (int n = 0; n < num_nodes; n++) begin
      cir_rate[n] = 0.0;
      pir_rate[n] = 0.0;
      cir_burst[n] = real'(OpenBurstBytes);
      pir_burst[n] = real'(OpenBurstBytes);
      cir_open[n] = 1'b1;
      pir_open[n] = 1'b1;
      shaped[n] = 1'b0;
      cir_level[n] = cir_burst[n];
      pir_level[n] = pir_burst[n];
      stamp[n] = cycle;
      written[n] = cycle - RewriteCycles;
      pir_positive[n] = cycle;
      charged_at[n] = cycle - RewriteCycles;
      charged_to[n] = pir_level[n];
    end
    measure_start(cycle, 0);
  endfunction

  // BUCKETS
  // The model refills in exact time. The block refills in steps of 8 cycles,
  // so it can be up to one step's refill ahead of the model.
  function real pir_per_cycle(int node);
    return pir_rate[node];
  endfunction

  function void settle(int node, longint cycle);
    real elapsed;
    if (cycle <= stamp[node]) return;
    elapsed = real'(cycle - stamp[node]);
    if (cir_level[node] < BucketFloor) cir_level[node] = BucketFloor;
    if (pir_level[node] < BucketFloor) pir_level[node] = BucketFloor;
    cir_level[node] += elapsed * cir_rate[node];
    pir_level[node] += elapsed * pir_rate[node];
    if (cir_level[node] > cir_burst[node] || cir_open[node]) cir_level[node] = cir_burst[node];
    if (pir_level[node] > pir_burst[node] || pir_open[node]) pir_level[node] = pir_burst[node];
    stamp[node] = cycle;
  endfunction

  function real pir_now(int node, longint cycle);
    settle(node, cycle);
    return pir_level[node];
  endfunction

  function real cir_now(int node, longint cycle);
    settle(node, cycle);
    return cir_level[node];
  endfunction

  // The check is exact at the step of S5, but the model charges at the
  // dequeue bus. An older decision with a longer way to the bus is charged
  // late, which can cost the model the refill of that delay at the burst cap,
  // and the block's step can run up to one step ahead of exact time.
  function real allowance(int node);
    return pir_per_cycle(node) * real'(StepCycles + SettleCycles);
  endfunction

  // Charges one departure and returns a message when the node sent with its
  // PIR bucket spent.
  function string charge(int node, longint cycle, longint bytes);
    real level;
    string message = "";

    settle(node, cycle);
    level = pir_level[node];
    charges++;
    if (level < worst_margin) worst_margin = level;
    if (level + allowance(node) <= 0.0) begin
      overdrawn++;
      message = $sformatf(
          "%s sent %0d B with its PIR bucket at %.1f B (allowance %.1f B, rate %.6f B per cycle)",
          node_name(node),
          bytes,
          level,
          allowance(node),
          pir_per_cycle(node)
      );
    end
    if (!cir_open[node]) cir_level[node] -= real'(bytes);
    if (!pir_open[node]) pir_level[node] -= real'(bytes);
    if (pir_level[node] <= 0.0) spends++;
    charged_at[node] = cycle;
    charged_to[node] = pir_level[node];
    update_positive(node, cycle);
    record(node, cycle, bytes);
    return message;
  endfunction

  // CONFIGURATION
  // Step rate of a rate field as the block computes it when the entry is
  // written, in bytes per cycle. Q = M x floor(2^27 / T) keeps its 16 leading
  // bits and scales by 2^(E - 32) per step of 8 cycles.
  function real step_rate(int mantissa, int exponent, longint tick_value);
    longint t = tick_value < ShaperTickMin ? ShaperTickMin : tick_value;
    longint q = longint'(mantissa) * ((longint'(1) << 27) / t);
    int length = 0;
    longint kept;
    while (length < 63 && (q >> length) != 0) length++;
    kept = length >= 16 ? q >> (length - 16) : q << (16 - length);
    return real'(kept) * (2.0 ** real'(exponent + length - 32)) / (2.0 ** 32.0) /
        real'(StepCycles);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The buckets and flags of an entry are read only and ignored by a write.
  function void write_entry(int node, longint cycle, bit [127:0] data);
    // verilator lint_on UNUSEDSIGNAL
    int cir_mantissa = int'(data[ShaperCirMantissaBit+:ShaperMantissaBits]);
    int cir_exponent = int'(data[ShaperCirExponentBit+:ShaperExponentBits]);
    int pir_mantissa = int'(data[ShaperPirMantissaBit+:ShaperMantissaBits]);
    int pir_exponent = int'(data[ShaperPirExponentBit+:ShaperExponentBits]);
    int cbs = int'(data[ShaperCbsBit+:ShaperBurstBits]);
    int pbs = int'(data[ShaperPbsBit+:ShaperBurstBits]);
    bit new_cir_open = cir_mantissa == 0 && cir_exponent == 0;
    bit new_pir_open = pir_mantissa == 0 && pir_exponent == 0;
    write(node, cycle, new_cir_open ? 0.0 : step_rate(cir_mantissa, cir_exponent, tick),
          new_pir_open ? 0.0 : step_rate(pir_mantissa, pir_exponent, tick), real'(cbs),
          real'(pbs), new_cir_open, new_pir_open);
  endfunction

  // A stored step rate keeps its byte rate across a change of TICK, which
  // only sets the unit of later rate fields.
  function void set_tick(longint value);
    tick = value < ShaperTickMin ? ShaperTickMin : value;
  endfunction

  // A rate change settles the bucket at the old rate up to the change. The
  // block takes the entry somewhere between the command and its completion,
  // so a rate increase is granted over that time as well.
  function void write(int node, longint cycle, real new_cir, real new_pir, real new_cir_burst,
                      real new_pir_burst, bit new_cir_open, bit new_pir_open);
    real old_cir = cir_rate[node];
    real old_pir = pir_rate[node];
    settle(node, cycle);
    cir_rate[node] = new_cir;
    pir_rate[node] = new_pir;
    cir_burst[node] = new_cir_burst;
    pir_burst[node] = new_pir_burst;
    cir_open[node] = new_cir_open;
    pir_open[node] = new_pir_open;
    shaped[node] = !(new_cir_open && new_pir_open);
    written[node] = cycle;
    grant_increase(node, old_cir, old_pir, real'(CommandCycles), cycle);
  endfunction

  // Adds the refill that a rate increase could have given over the cycles
  // before the model took the write, caps both buckets at their bursts and
  // restarts the positive time.
  function void grant_increase(int node, real old_cir, real old_pir, real cycles, longint cycle);
    if (cir_rate[node] > old_cir) cir_level[node] += (cir_rate[node] - old_cir) * cycles;
    if (pir_rate[node] > old_pir) pir_level[node] += (pir_rate[node] - old_pir) * cycles;
    if (cir_level[node] > cir_burst[node] || cir_open[node]) cir_level[node] = cir_burst[node];
    if (pir_level[node] > pir_burst[node] || pir_open[node]) pir_level[node] = pir_burst[node];
    if (pir_level[node] > 0.0) pir_positive[node] = cycle;
    else update_positive(node, cycle);
  endfunction

  function void update_positive(int node, longint cycle);
    if (pir_level[node] > 0.0) return;
    pir_positive[node] = cycle + longint'($ceil(-pir_level[node] / pir_per_cycle(node)));
  endfunction

  // A strict packet is eligible once every PIR bucket on its path has been
  // positive for the given time.
  function bit path_open(int subscriber, int group, int port, longint cycle, longint window);
    longint since = pir_positive[subscriber_node(subscriber)];
    if (pir_positive[group_node(group)] > since) since = pir_positive[group_node(group)];
    if (pir_positive[port_node(port)] > since) since = pir_positive[port_node(port)];
    return since + window <= cycle;
  endfunction

  // LIST MEMBERSHIP
  // The block's bucket differs from the model's by at most one step of refill,
  // and a spent node is back in its lists within ReturnCycles of the cycle at
  // which the model's bucket turns positive. A node is surely listed at a
  // cycle when it has returned from its last spend by then and its last
  // charge left it positive in the block too.
  function bit surely_positive(int node, longint cycle);
    if (pir_open[node]) return 1'b1;
    if (written[node] + RewriteCycles > cycle || pir_positive[node] + ReturnCycles > cycle)
      return 1'b0;
    return charged_to[node] > allowance(node) ||
        charged_at[node] + StepCycles + SettleCycles + ReturnCycles <= cycle;
  endfunction

  // A node surely waits on the wheel from its last charge up to the given
  // cycle when that charge spent its bucket in the block as well, no write has
  // touched it since, and its due step starts after that cycle.
  function bit surely_waiting(int node, longint cycle);
    if (pir_open[node] || written[node] >= charged_at[node]) return 1'b0;
    return charged_to[node] <= -pir_rate[node] * real'(StepCycles) &&
        pir_positive[node] - StepCycles > cycle;
  endfunction

  // MEASUREMENT
  function void measure_start(longint cycle, int skip_departures);
    for (int n = 0; n < num_nodes; n++) measure_node(n, cycle, skip_departures);
  endfunction

  // With arm_now set, the measurement starts after the skipped departures
  // whether or not the bucket has emptied, for a node that another limit holds
  // below its own rate.
  function void measure_node(int node, longint cycle, int skip_departures, bit arm_now = 1'b0);
    armed[node] = arm_now;
    arm_cycle[node] = cycle + ArmCycles + longint'(pir_burst[node]);
    skip_left[node] = skip_departures;
    first_cycle[node] = -1;
    last_cycle[node] = -1;
    last_charge[node] = 0;
    span_bytes[node] = 0;
    span_packets[node] = 0;
    sent_bytes[node] = 0;
    sent_packets[node] = 0;
  endfunction

  function void record(int node, longint cycle, longint bytes);
    sent_bytes[node] += bytes;
    sent_packets[node]++;
    if (first_cycle[node] >= 0) begin
      span_bytes[node] += last_charge[node];
      span_packets[node]++;
      last_cycle[node] = cycle;
    end else if (armed[node]) begin
      if (skip_left[node] > 0) skip_left[node]--;
      else begin
        first_cycle[node] = cycle;
        last_cycle[node] = cycle;
      end
    end
    last_charge[node] = bytes;
    if ((pir_level[node] <= 0.0 && cycle >= written[node] + RewriteCycles) ||
        cycle >= arm_cycle[node])
      armed[node] = 1'b1;
  endfunction

  // Measured rate in bytes per cycle, or -1 with fewer than two departures.
  function real rate(int node);
    if (span_packets[node] == 0 || last_cycle[node] <= first_cycle[node]) return -1.0;
    return real'(span_bytes[node]) / real'(last_cycle[node] - first_cycle[node]);
  endfunction

  function longint intervals(int node);
    return span_packets[node];
  endfunction

  function longint span_cycles(int node);
    return first_cycle[node] < 0 ? 0 : last_cycle[node] - first_cycle[node];
  endfunction
endclass
