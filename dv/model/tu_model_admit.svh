// ADMISSION FIGURES
localparam longint MeterFraction = 20;  // fraction bits of rates and buckets
localparam longint NoLimit = (longint'(1) << 30) - 1;
localparam int ThresholdProfiles = 16;
localparam int ThresholdBufferIndex = 32;
localparam int WredColors = 4;  // three colors and the weight slot per profile
localparam longint DiscardDelay = 5;  // admission slot start to the discard on the bus
localparam longint AdmitAfterTaken = 7;  // earliest admission slot after the beat
localparam longint ReleaseLag = 1;  // release to deq_valid_o
localparam int MaxGuesses = 16;  // meter states kept while colors depend on the tick
localparam longint SeenBefore = 3;  // a release this many cycles before the slot counts
localparam longint MeterBeforeAdmit = 4;  // meter slot start to admission slot start
localparam longint WindowSlack = 1;  // one cycle each side for the pin sampling
localparam longint ReleaseSlack = 4;  // rst_ni rising to the end of the synchronized reset, at most
localparam longint TickReset = 64;
localparam bit [15:0] LfsrReset = 16'hace1;

localparam int NumMeters = 4096;
localparam int TableMeterId = 8;
localparam int TableThresholdId = 9;
localparam int TableWredId = 10;
localparam int OutcomeAdmit = 0;  // bit of the allowed-outcome mask; reasons use their code

typedef struct {
  longint q;
  longint p;
  longint s;
  longint d;
  longint average;
} admit_counts_t;

// Tick boundaries of one timing: the tick in progress at base_cycle less one
// tick, then a tick every period cycles from base_cycle.
typedef struct {
  longint floor_tick;
  longint floor_start;
  longint base_tick;
  longint base_cycle;
  longint period;
} tick_timeline_t;

typedef struct {
  longint cir;     // bytes per tick, 20 fraction bits
  longint pir;
  longint cbs;     // bytes
  longint pbs;
  bit     aware;
  bit     police;
} meter_cfg_t;

typedef struct {
  longint tc;  // bytes, 20 fraction bits
  longint tp;
  longint last_tick;
} meter_state_t;

typedef struct {
  longint static_limit;
  int     alpha_exponent;
  bit     dynamic_enable;
} threshold_cfg_t;

typedef struct {
  longint min;
  longint max;
  longint span;
} wred_cfg_t;

// One taken descriptor that passed the format and enable checks.
typedef struct {
  longint    seq;
  int        queue_id;
  int        port;
  longint    length;
  int        precedence;
  bit [15:0] lfsr;
  longint    taken;
  longint    admit_lo;    // first cycle of the admission slot, bounds
  longint    admit_hi;
} admit_pending_t;

typedef struct {
  bit [15:0]     allowed;   // bit 0 admitted, bit n reason n
  bit [3:0]      colors;    // colors the meter may have given
  bit            counted;   // bytes and descriptor held in the counts
  bit            maybe;     // counted but possibly dropped
  longint        admit_lo;  // first cycle of the admission slot, bounds
  longint        admit_hi;
  admit_counts_t low;
  admit_counts_t high;
  int            queue_id;
  int            port;
  longint        length;
  int            meter;     // -1 when not metered
} admit_result_t;

typedef struct {
  longint cycle;
  int     queue_id;
  int     port;
  longint length;
} admit_release_t;

// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL
// One possible state of a meter, with the colors it may have given to
// descriptors that have not left yet.
class tu_meter_guess;
  meter_state_t state;
  bit [2:0] color_of[longint];

  function new(meter_state_t start);
    state = start;
  endfunction

  function tu_meter_guess copy();
    tu_meter_guess twin = new(state);
    twin.color_of = color_of;
    return twin;
  endfunction
endclass

// The admission model is part of the reference model package. Table entries
// and int arguments carry fields narrower than their type.
class tu_admit_model;
  // verilator lint_on DECLFILENAME
  int num_queues;
  int num_ports;
  int num_meters;
  longint num_descriptors;

  // CONFIGURATION MIRROR
  int queue_threshold[];
  int queue_wred[];
  int queue_meter[];
  bit queue_meter_on[];
  meter_cfg_t meter_cfg[];
  threshold_cfg_t threshold[ThresholdProfiles];
  longint port_limit[];
  longint buffer_size;
  wred_cfg_t wred[ThresholdProfiles][3];
  int wred_weight[ThresholdProfiles];

  // TIME
  tick_timeline_t late;  // latest boundaries the pins allow, for the lowest tick
  tick_timeline_t early;  // earliest boundaries, for the highest tick
  longint last_admit_lo;
  longint last_admit_hi;

  // STATE
  tu_meter_guess guesses[][$];  // per meter
  longint queue_held[];  // bytes, counted descriptors including maybes
  longint port_held[];
  longint buffer_held;
  longint in_use;
  longint queue_maybe[];
  longint port_maybe[];
  longint buffer_maybe;
  longint in_use_maybe;
  longint average_lo[];
  longint average_hi[];
  bit [15:0] lfsr;
  admit_pending_t pending[$];
  admit_result_t result[longint];
  longint maybe_seq[$];
  admit_release_t released[$];
  longint slot[longint][2];  // admission slot bounds of every beat still inside

  // MEASUREMENT
  longint ambiguous;
  longint decided_total;
  longint dropped_guesses;

  function new(int queues, int ports, int meters, longint descriptors);
    num_queues = queues;
    num_ports = ports;
    num_meters = meters;
    num_descriptors = descriptors;
    queue_threshold = new[num_queues];
    queue_wred = new[num_queues];
    queue_meter = new[num_queues];
    queue_meter_on = new[num_queues];
    meter_cfg = new[num_meters];
    guesses = new[num_meters];
    port_limit = new[num_ports];
    queue_held = new[num_queues];
    port_held = new[num_ports];
    queue_maybe = new[num_queues];
    port_maybe = new[num_ports];
    average_lo = new[num_queues];
    average_hi = new[num_queues];
    reset(0);
  endfunction

  // RESET
  function void reset(longint cycle);
    tu_meter_guess full;
    for (int q = 0; q < num_queues; q++) begin
      queue_threshold[q] = 0;
      queue_wred[q] = 0;
      queue_meter[q] = 0;
      queue_meter_on[q] = 1'b0;
      queue_held[q] = 0;
      queue_maybe[q] = 0;
      average_lo[q] = 0;
      average_hi[q] = 0;
    end
    for (int m = 0; m < num_meters; m++) begin
      meter_cfg[m] = '{
          cir: 2_097_152_000,
          pir: 2_097_152_000,
          cbs: 1_048_576,
          pbs: 1_048_576,
          aware: 1'b0,
          police: 1'b0
      };
      full = new('{tc: 1_048_576 << MeterFraction, tp: 1_048_576 << MeterFraction, last_tick: 0});
      guesses[m].delete();
      guesses[m].push_back(full);
    end
    for (int t = 0; t < ThresholdProfiles; t++) begin
      threshold[t] = '{static_limit: NoLimit, alpha_exponent: 8, dynamic_enable: 1'b0};
      for (int c = 0; c < 3; c++) wred[t][c] = '{min: NoLimit, max: NoLimit, span: 0};
      wred_weight[t] = 0;
    end
    for (int p = 0; p < num_ports; p++) begin
      port_limit[p] = NoLimit;
      port_held[p]  = 0;
      port_maybe[p] = 0;
    end
    buffer_size = NoLimit;
    buffer_held = 0;
    buffer_maybe = 0;
    in_use = 0;
    in_use_maybe = 0;
    lfsr = LfsrReset;
    pending.delete();
    result.delete();
    maybe_seq.delete();
    released.delete();
    slot.delete();
    last_admit_lo = -Never;
    last_admit_hi = -Never;
    release_reset(cycle);
  endfunction

  // The timestamp starts when the synchronized reset ends, two cycles after
  // rst_ni rises.
  function void release_reset(longint cycle);
    late  = start_timeline(cycle + ReleaseSlack);
    early = start_timeline(cycle);
  endfunction

  // TIME
  function longint floor_div(longint value, longint divisor);
    return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  function tick_timeline_t start_timeline(longint origin);
    return
    '{
        floor_tick: 0,
        floor_start: origin,
        base_tick: 1,
        base_cycle: origin + TickReset,
        period: TickReset
    }
    ;
  endfunction

  function longint tick_in(tick_timeline_t line, longint cycle);
    if (cycle < line.base_cycle) return line.floor_tick;
    return line.base_tick + (cycle - line.base_cycle) / line.period;
  endfunction

  function longint tick_start(tick_timeline_t line, longint cycle);
    if (cycle < line.base_cycle) return line.floor_start;
    return line.base_cycle + (cycle - line.base_cycle) / line.period * line.period;
  endfunction

  function longint tick_lo(longint cycle);
    return tick_in(late, cycle);
  endfunction

  function longint tick_hi(longint cycle);
    return tick_in(early, cycle);
  endfunction

  // The tick in progress when the write takes effect ends once it has lasted
  // the new length, or at the end of that cycle if it already has.
  function tick_timeline_t retime(tick_timeline_t line, longint effect, longint period);
    longint tick = tick_in(line, effect);
    longint begun = tick_start(line, effect);
    longint next = begun + period > effect + 1 ? begun + period : effect + 1;
    return
    '{
        floor_tick: tick,
        floor_start: begun,
        base_tick: tick + 1,
        base_cycle: next,
        period: period
    }
    ;
  endfunction

  // A TICK write takes effect in the cycle after its access phase, which the
  // testbench reports in the cycle the access completed.
  function void set_tick(longint cycle, int value);
    longint period = value == 0 ? 1 : longint'(value);
    late  = retime(late, cycle + 1 + WindowSlack, period);
    early = retime(early, cycle + 1 - WindowSlack, period);
  endfunction

  // CONFIGURATION
  function void queue_profile(int queue_id, bit [127:0] data);
    queue_threshold[queue_id] = int'(data[3:0]);
    queue_wred[queue_id] = int'(data[7:4]);
    queue_meter[queue_id] = int'(data[19:8]);
    queue_meter_on[queue_id] = data[20];
  endfunction

  function void meter_write(longint cycle, int index, bit [127:0] data);
    foreach (guesses[index][g])
    guesses[index][g].state =
        refill(guesses[index][g].state, meter_cfg[index], (tick_lo(cycle) + tick_hi(cycle)) / 2);
    meter_cfg[index].cir = longint'(data[31:0]);
    meter_cfg[index].pir = longint'(data[63:32]);
    meter_cfg[index].cbs = longint'(data[84:64]);
    meter_cfg[index].aware = data[88];
    meter_cfg[index].police = data[89];
    meter_cfg[index].pbs = longint'(data[116:96]);
  endfunction

  function void threshold_write(int index, bit [127:0] data);
    if (index < ThresholdProfiles) begin
      threshold[index].static_limit   = longint'(data[29:0]);
      threshold[index].alpha_exponent = int'(data[35:32]);
      threshold[index].dynamic_enable = data[36];
    end else if (index < ThresholdProfiles + num_ports) begin
      port_limit[index-ThresholdProfiles] = longint'(data[29:0]);
    end else if (index == ThresholdBufferIndex) begin
      buffer_size = longint'(data[29:0]);
    end
  endfunction

  function void wred_write(int index, bit [127:0] data);
    int profile = index / WredColors;
    int color = index % WredColors;
    if (color == 3) wred_weight[profile] = int'(data[3:0]);
    else
      wred[profile][color] = '{
          min: longint'(data[29:0]),
          max: longint'(data[61:32]),
          span: longint'(data[87:64])
      };
  endfunction

  // METER
  function meter_state_t refill(meter_state_t state, meter_cfg_t cfg, longint tick);
    longint elapsed = tick - state.last_tick;
    if (elapsed < 0) elapsed = 0;
    state.tc = state.tc + elapsed * cfg.cir;
    state.tp = state.tp + elapsed * cfg.pir;
    if (state.tc > cfg.cbs << MeterFraction) state.tc = cfg.cbs << MeterFraction;
    if (state.tp > cfg.pbs << MeterFraction) state.tp = cfg.pbs << MeterFraction;
    if (tick > state.last_tick) state.last_tick = tick;
    return state;
  endfunction

  function int color_of(meter_state_t state, meter_cfg_t cfg, longint length, int precedence);
    longint bytes = length << MeterFraction;
    if (state.tp < bytes || (cfg.aware && precedence >= 2)) return 2;
    if (state.tc < bytes || (cfg.aware && precedence == 1)) return 1;
    return 0;
  endfunction

  // Colors the descriptor in every kept state at the earliest, middle and
  // latest tick it can see. A state splits when the ticks lead to different
  // states, and the colors seen at the bus later remove the states that
  // disagree.
  function bit [3:0] meter_colors(int index, longint seq, longint length, int precedence,
                                  longint cycle_lo, longint cycle_hi);
    meter_cfg_t cfg = meter_cfg[index];
    longint first = tick_lo(cycle_lo);
    longint last = tick_hi(cycle_hi);
    tu_meter_guess kept[$];
    bit [3:0] colors = '0;

    foreach (guesses[index][g]) begin
      longint ticks[3] = '{first, (first + last) / 2, last};
      foreach (ticks[t]) begin
        meter_state_t state = refill(guesses[index][g].state, cfg, ticks[t]);
        meter_state_t later;
        int color = color_of(state, cfg, length, precedence);
        int twin = -1;
        tu_meter_guess child;
        if (color <= 1) state.tp -= length << MeterFraction;
        if (color == 0) state.tc -= length << MeterFraction;
        colors[color] = 1'b1;

        // States that agree once refilled to the last tick are kept as one,
        // with the colors of both.
        later = refill(state, cfg, last);
        foreach (kept[k]) begin
          meter_state_t other = refill(kept[k].state, cfg, last);
          if (twin < 0 && other.tc == later.tc && other.tp == later.tp) twin = k;
        end
        if (twin >= 0) begin
          foreach (guesses[index][g].color_of[earlier])
          kept[twin].color_of[earlier] |= guesses[index][g].color_of[earlier];
          kept[twin].color_of[seq] |= 3'(1) << color;
          continue;
        end
        child = guesses[index][g].copy();
        child.state = state;
        child.color_of[seq] = 3'(1) << color;
        if (kept.size() < MaxGuesses) kept.push_back(child);
        else dropped_guesses++;
      end
    end
    guesses[index] = kept;
    return colors;
  endfunction

  // Keeps the states that gave a descriptor the color seen on the bus.
  function bit meter_seen(int index, longint seq, int color);
    tu_meter_guess kept[$];
    foreach (guesses[index][g]) begin
      if (guesses[index][g].color_of.exists(seq) && !guesses[index][g].color_of[seq][color])
        continue;
      guesses[index][g].color_of.delete(seq);
      kept.push_back(guesses[index][g]);
    end
    if (kept.size() == 0) begin
      foreach (guesses[index][g]) guesses[index][g].color_of.delete(seq);
      return 1'b0;
    end
    guesses[index] = kept;
    return 1'b1;
  endfunction

  // THRESHOLDS
  function longint next_average(longint average, longint held, int weight);
    if (held == 0) return 0;
    return average + floor_div(held - average, longint'(1) << weight);
  endfunction

  function bit reason_applies(int queue_id, int port, int color, longint length,
                              admit_counts_t counts, bit [15:0] r, int reason);
    threshold_cfg_t t = threshold[queue_threshold[queue_id]];
    wred_cfg_t w = wred[queue_wred[queue_id]][color];
    longint free_bytes = buffer_size > counts.s ? buffer_size - counts.s : 0;
    case (reason)
      4: return counts.d >= num_descriptors;
      5: return counts.s + length > buffer_size;
      6: return counts.p + length > port_limit[port];
      7: return counts.q + length > t.static_limit;
      8:
      return t.dynamic_enable &&
          (counts.q + length) * 256 > free_bytes * (longint'(1) << t.alpha_exponent);
      9: return counts.average >= w.max || counts.average - w.min > (longint'(r) * w.span) / 65536;
      default: return 1'b0;
    endcase
  endfunction

  // First reason from 4 to 9 that applies, or 0.
  function int first_reason(int queue_id, int port, int color, longint length,
                            admit_counts_t counts, bit [15:0] r);
    for (int reason = 4; reason <= 9; reason++) begin
      if (reason_applies(queue_id, port, color, length, counts, r, reason)) return reason;
    end
    return 0;
  endfunction

  // ACCEPT
  function void step_lfsr();
    lfsr = {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
  endfunction

  // Every beat taken steps the register, whatever its outcome.
  function void on_taken(longint cycle, longint seq, int queue_id, int port, longint length,
                         int precedence, bit checked);
    admit_pending_t entry;
    longint slot_lo = cycle + AdmitAfterTaken;
    longint slot_hi = cycle + AdmitAfterTaken + 1;
    if (last_admit_lo + 2 > slot_lo) slot_lo = last_admit_lo + 2;
    if (last_admit_hi + 2 > slot_hi) slot_hi = last_admit_hi + 2;
    last_admit_lo = slot_lo;
    last_admit_hi = slot_hi;
    entry = '{
        seq: seq,
        queue_id: queue_id,
        port: port,
        length: length,
        precedence: precedence,
        lfsr: lfsr,
        taken: cycle,
        admit_lo: slot_lo,
        admit_hi: slot_hi
    };
    step_lfsr();
    slot[seq][0] = slot_lo;
    slot[seq][1] = slot_hi;
    if (checked) pending.push_back(entry);
  endfunction

  // DECISIONS
  // Decides every pending descriptor whose admission cannot see a dequeue at
  // or after this cycle.
  function void advance(longint cycle);
    while (pending.size() > 0 && pending[0].admit_hi + WindowSlack < cycle)
    decide(pending.pop_front(), cycle);
    while (maybe_seq.size() > 0 &&
           result[maybe_seq[0]].admit_hi + DiscardDelay + WindowSlack < cycle) begin
      longint seq = maybe_seq.pop_front();
      if (result.exists(seq) && result[seq].maybe) clear_maybe(result[seq]);
      if (result.exists(seq)) result[seq].maybe = 1'b0;
    end
    while (released.size() > 0 && released[0].cycle + 64 < cycle) void'(released.pop_front());
  endfunction

  // Descriptors taken before a table or TICK write are decided under the old
  // entries. The testbench learns of a write only after it has completed, so
  // ones still inside the block then may see either entry.
  function void settle_before_write(longint cycle);
    advance(cycle);
    while (pending.size() > 0) decide(pending.pop_front(), cycle);
  endfunction

  // A descriptor on the bus was admitted already, so it and every older one
  // can be decided.
  function void decide_through(longint cycle, longint seq);
    while (pending.size() > 0 && pending[0].seq <= seq) decide(pending.pop_front(), cycle);
  endfunction

  function void clear_maybe(admit_result_t entry);
    queue_maybe[entry.queue_id] -= entry.length;
    port_maybe[entry.port] -= entry.length;
    buffer_maybe -= entry.length;
    in_use_maybe--;
  endfunction

  // A descriptor is admitted 7 or 8 cycles after it is taken, later behind a
  // full intake FIFO, and counts a dequeue only if it was released two slots
  // before. The model decides it once every dequeue that could count has been
  // seen. Dequeues inside the uncertain window give low and high counts, and
  // an outcome is allowed when it holds at the high counts with no earlier
  // reason at the low ones.
  function void decide(admit_pending_t entry, longint cycle);
    admit_counts_t low;
    admit_counts_t high;
    admit_result_t outcome;
    bit [3:0] colors;
    bit any_passes = 1'b0;
    bit all_pass = 1'b1;
    bit admit_sure = 1'b1;
    bit drop_sure = 1'b1;
    longint uncertain_from = entry.admit_lo - SeenBefore + ReleaseLag + 1 - WindowSlack;
    longint unseen_from = entry.admit_hi - SeenBefore + ReleaseLag + 1 + WindowSlack;
    int queue_id = entry.queue_id;
    int port = entry.port;
    int weight = wred_weight[queue_wred[queue_id]];

    // Counts as the descriptor may have seen them
    low = '{
        q: queue_held[queue_id] - queue_maybe[queue_id],
        p: port_held[port] - port_maybe[port],
        s: buffer_held - buffer_maybe,
        d: in_use - in_use_maybe,
        average: 0
    };
    high = '{
        q: queue_held[queue_id],
        p: port_held[port],
        s: buffer_held,
        d: in_use,
        average: 0
    };
    foreach (released[i]) begin
      if (released[i].cycle < uncertain_from) continue;
      high.q += released[i].queue_id == queue_id ? released[i].length : 0;
      high.p += released[i].port == port ? released[i].length : 0;
      high.s += released[i].length;
      high.d++;
      if (released[i].cycle < unseen_from) continue;
      low.q += released[i].queue_id == queue_id ? released[i].length : 0;
      low.p += released[i].port == port ? released[i].length : 0;
      low.s += released[i].length;
      low.d++;
    end

    // Meter
    if (queue_meter_on[queue_id])
      colors = meter_colors(
          queue_meter[queue_id],
          entry.seq,
          entry.length,
          entry.precedence,
          entry.admit_lo - MeterBeforeAdmit - WindowSlack,
          entry.admit_hi - MeterBeforeAdmit + WindowSlack
      );
    else colors = 4'(1) << (entry.precedence >= 2 ? 2 : entry.precedence);

    // Average, updated when the descriptor is not policed
    outcome.allowed = '0;
    for (int c = 0; c < 3; c++) begin
      bit policed;
      if (!colors[c]) continue;
      policed = c == 2 && queue_meter_on[queue_id] && meter_cfg[queue_meter[queue_id]].police;
      if (policed) all_pass = 1'b0;
      else any_passes = 1'b1;
    end
    low.average  = next_average(average_lo[queue_id], low.q, weight);
    high.average = next_average(average_hi[queue_id], high.q, weight);
    if (all_pass) begin
      average_lo[queue_id] = low.average;
      average_hi[queue_id] = high.average;
    end else if (any_passes) begin
      if (low.average < average_lo[queue_id]) average_lo[queue_id] = low.average;
      if (high.average > average_hi[queue_id]) average_hi[queue_id] = high.average;
    end

    // Allowed outcomes over the colors and the count bounds
    for (int c = 0; c < 3; c++) begin
      int reason_low;
      int reason_high;
      if (!colors[c]) continue;
      if (c == 2 && queue_meter_on[queue_id] && meter_cfg[queue_meter[queue_id]].police) begin
        outcome.allowed[3] = 1'b1;
        admit_sure = 1'b0;
        continue;
      end
      reason_low  = first_reason(queue_id, port, c, entry.length, low, entry.lfsr);
      reason_high = first_reason(queue_id, port, c, entry.length, high, entry.lfsr);
      if (reason_low == 0) begin
        outcome.allowed[OutcomeAdmit] = 1'b1;
        drop_sure = 1'b0;
      end
      if (reason_high != 0) admit_sure = 1'b0;
      // A reason is allowed when it applies at the high counts and no
      // earlier one applies at the low counts.
      for (int r = 4; r <= 9; r++) begin
        bit no_earlier = reason_low == 0 || r <= reason_low;
        if (no_earlier && reason_applies(queue_id, port, c, entry.length, high, entry.lfsr, r))
          outcome.allowed[r] = 1'b1;
      end
    end

    outcome.colors = colors;
    outcome.low = low;
    outcome.high = high;
    outcome.queue_id = queue_id;
    outcome.meter = queue_meter_on[queue_id] ? queue_meter[queue_id] : -1;
    outcome.port = port;
    outcome.length = entry.length;
    outcome.admit_lo = entry.admit_lo;
    outcome.admit_hi = entry.admit_hi;
    outcome.counted = !drop_sure;
    outcome.maybe = !drop_sure && !admit_sure;
    decided_total++;
    if (outcome.maybe) ambiguous++;
    if (outcome.counted) begin
      queue_held[queue_id] += entry.length;
      port_held[port] += entry.length;
      buffer_held += entry.length;
      in_use++;
    end
    if (outcome.maybe) begin
      queue_maybe[queue_id] += entry.length;
      port_maybe[port] += entry.length;
      buffer_maybe += entry.length;
      in_use_maybe++;
      maybe_seq.push_back(entry.seq);
    end
    result[entry.seq] = outcome;
  endfunction

  // OUTCOMES
  function bit known(longint seq);
    return result.exists(seq);
  endfunction

  function bit color_possible(longint seq, int color);
    return result.exists(seq) && color >= 0 && color <= 2 && result[seq].colors[color];
  endfunction

  // A red descriptor of a policing meter is always dropped for reason 3, and
  // only such a descriptor is.
  function bit outcome_ok(longint seq, int color, int reason);
    admit_result_t entry;
    bit police;
    if (!result.exists(seq) || color < 0 || color > 2) return 1'b0;
    entry  = result[seq];
    police = queue_meter_on[entry.queue_id] && meter_cfg[queue_meter[entry.queue_id]].police;
    if (!entry.colors[color]) return 1'b0;
    if (police && ((color == 2) != (reason == 3))) return 1'b0;
    return entry.allowed[reason==0?OutcomeAdmit : reason];
  endfunction

  function string describe(longint seq);
    admit_result_t entry;
    string text = "";
    if (!result.exists(seq)) return "no decision";
    entry = result[seq];
    if (entry.allowed[OutcomeAdmit]) text = "admission";
    for (int r = 3; r <= 9; r++) begin
      if (entry.allowed[r]) text = {text, text == "" ? "" : " or ", $sformatf("reason %0d", r)};
    end
    return $sformatf(
        "%s with color mask %b (Q %0d..%0d, P %0d..%0d, S %0d..%0d, D %0d..%0d, A %0d..%0d)",
        text,
        entry.colors[2:0],
        entry.low.q,
        entry.high.q,
        entry.low.p,
        entry.high.p,
        entry.low.s,
        entry.high.s,
        entry.low.d,
        entry.high.d,
        entry.low.average,
        entry.high.average
    );
  endfunction

  // A discard leaves a fixed delay after the start of its admission slot.
  function bit discard_on_time(longint seq, longint cycle);
    bit on_time;
    if (!slot.exists(seq)) return 1'b0;
    on_time = cycle >= slot[seq][0] + DiscardDelay - WindowSlack &&
        cycle <= slot[seq][1] + DiscardDelay + WindowSlack;
    slot.delete(seq);
    return on_time;
  endfunction

  function void forget_slot(longint seq);
    slot.delete(seq);
  endfunction

  // A dequeue releases what admission counted, and a discard of a counted
  // descriptor takes back what the model counted for it. Returns 0 when the
  // color seen fits none of the meter states kept.
  function bit on_out(longint cycle, longint seq, bit discard, int color);
    admit_result_t entry;
    bit fits = 1'b1;
    if (!result.exists(seq)) return 1'b1;
    entry = result[seq];
    result.delete(seq);
    if (entry.meter >= 0) fits = meter_seen(entry.meter, seq, color);
    if (!entry.counted) return fits;
    if (entry.maybe) clear_maybe(entry);
    queue_held[entry.queue_id] -= entry.length;
    port_held[entry.port] -= entry.length;
    buffer_held -= entry.length;
    in_use--;
    if (!discard)
      released.push_back('{cycle: cycle, queue_id: entry.queue_id, port: entry.port,
                         length: entry.length});
    return fits;
  endfunction

  // QUERIES
  function longint average(int queue_id);
    return average_hi[queue_id];
  endfunction

  function longint average_low(int queue_id);
    return average_lo[queue_id];
  endfunction
endclass
// verilator lint_on UNUSEDSIGNAL
