// Unit bench of the shaper engine with an exact bucket model and a node scheduler model.
module tb_shaper;
  import tu_pkg::*;

  localparam tu_cfg_t ShaperCfg = '{
      NumQueues: 512,
      NumClasses: 8,
      NumSubscribers: 64,
      NumGroups: 8,
      NumPorts: 4,
      NumDescriptors: 1024,
      NumMeters: 64,
      MaxPacketBytes: 9216,
      InFifoDepth: 4,
      NumThresholdProfiles: 16,
      NumWredProfiles: 16,
      BatchEntries: 8,
      ShaperWheelSlots: 4096,
      ShaperShortEntries: 32,
      ShaperEventDepth: 32
  };

  localparam int Subscribers = ShaperCfg.NumSubscribers;
  localparam int Groups = ShaperCfg.NumGroups;
  localparam int Ports = ShaperCfg.NumPorts;
  localparam int Nodes = Subscribers + Groups + Ports;  // table 11 order
  localparam int Waiters = Subscribers + Groups;
  localparam int Overhead = 20;
  localparam int StepCycles = 8;
  localparam int StampSteps = 1 << 20;
  localparam longint Unit = 64'sd1 <<< 32;
  localparam longint BurstMaxUnits = 64'sd1 <<< 52;
  localparam longint Floor = -BurstMaxUnits;
  localparam real ClockHz = 400.0e6;
  localparam longint WatchdogCycles = 120_000_000;
  localparam longint LongWatchdogCycles = 160_000_000;  // the 120 million cycle rate run
  localparam int ReturnBaseCycles = 24;  // return lateness with nothing else due
  localparam int ShortReturnCycles = 32;  // shaped-throughput target for a short wait
  localparam int CappedWaitSteps = 32768;  // a longer PIR wait can cost a visit that returns nothing
  // Return allowance W after a table write of a waiting node, and its addition for a
  // shaper entry of a shadow batch, counted from the end of the commit.
  localparam int RewriteSubscriberCycles = 24_600;
  localparam int RewriteGroupCycles = 3_100;
  localparam int RewriteBatchCycles = 131_100;
  localparam int BatchWriteCycles = 104;  // a shaper write inside a commit
  // Steps of stall and table counts kept for the allowance, 8,388,608 cycles. A return
  // due longer ago than that gets no allowance.
  localparam int LogSteps = 1 << 20;

  // SEEDS
  localparam int unsigned SeedRandomTraffic = 32'h5a9e_0001;
  localparam int unsigned SeedRateDecades = 32'h5a9e_0002;
  localparam int unsigned SeedRateChange = 32'h5a9e_0003;
  localparam int unsigned SeedExactCheck = 32'h5a9e_0004;
  localparam int unsigned SeedFineRefill = 32'h5a9e_0005;
  localparam int unsigned SeedEventQueue = 32'h5a9e_0006;
  localparam int unsigned SeedBatchWalk = 32'h5a9e_0007;
  localparam int unsigned SeedStaleReads = 32'h5a9e_0008;
  localparam int unsigned SeedRewriteSend = 32'h5a9e_0009;
  localparam int unsigned SeedSameStep = 32'h5a9e_000a;
  localparam int unsigned SeedCirRewrite = 32'h5a9e_000b;

  // CLOCK, RESET AND PHASE
  logic   clk = 1'b0;
  logic   rst_n;
  logic   phase_q;
  longint cycle;  // cycle index since reset release, as the step count sees it

  always #1 clk = ~clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= 1'b0;
    else phase_q <= ~phase_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  longint total_cycles = 0;
  longint watchdog_limit = WatchdogCycles;
  always @(posedge clk) begin
    total_cycles <= total_cycles + 1;
    if (total_cycles > watchdog_limit) begin
      $display("shaper: watchdog expired");
      $display("shaper: 0 passed, 1 failed");
      $fatal(1);
    end
  end

  // DUT
  control_t control;
  logic table_req_valid;
  table_req_t table_req;
  logic table_rsp_valid;
  table_rsp_t table_rsp;
  logic s3_valid;
  class_req_t s3_req;
  logic check_valid;
  shaper_check_t check;
  shaper_ok_t ok;
  logic s5_squash;
  logic commit_valid;
  commit_t commit;
  logic spend_valid;
  shaper_spend_t spend;
  logic event_valid;
  shaper_event_t event_info;
  logic event_ready;
  shaper_port_t port_levels;
  logic init_done;

  tu_shaper #(
      .Cfg(ShaperCfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phase_i          (phase_q),
      .init_done_o      (init_done),
      .control_i        (control),
      .table_req_valid_i(table_req_valid),
      .table_req_i      (table_req),
      .table_rsp_valid_o(table_rsp_valid),
      .table_rsp_o      (table_rsp),
      .s3_valid_i       (s3_valid),
      .s3_req_i         (s3_req),
      .check_valid_i    (check_valid),
      .check_i          (check),
      .ok_o             (ok),
      .s5_squash_i      (s5_squash),
      .commit_valid_i   (commit_valid),
      .commit_i         (commit),
      .spend_valid_o    (spend_valid),
      .spend_o          (spend),
      .event_valid_o    (event_valid),
      .event_o          (event_info),
      .event_ready_i    (event_ready),
      .port_o           (port_levels)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string only_case;

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("shaper: error at cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit selected(string name);
    return only_case == "" || only_case == name;
  endfunction

  // BUCKET MODEL
  // Exact arithmetic in 2^-32 B with unwrapped steps, written from the Shaping
  // section of the interface specification.
  typedef struct {
    longint value;
    longint rate;   // 2^-32 B per step
    longint burst;
    bit     open;
  } bucket_t;

  longint tick_cycles;
  bucket_t cir[Nodes];
  bucket_t pir[Nodes];
  longint stamp[Nodes];
  shaper_rate_t cir_field[Nodes];
  shaper_rate_t pir_field[Nodes];
  bit waiting[Nodes];  // PIR spent, no PirReturn yet
  bit excess[Nodes];  // CIR spent, no CirReturn yet
  longint pir_due[Nodes];  // first step of a positive PIR bucket while waiting
  longint wait_start_step[Nodes];
  longint slack_cycles[Nodes];  // a table write can leave an older record on the wheel
  longint stale_until[Nodes];
  longint last_table_cycle[Nodes];
  longint cir_due[Nodes];
  longint sent_bytes[Nodes];
  longint first_spend_step[Nodes];
  longint last_return_cycle[Nodes];
  longint last_cir_return_cycle[Nodes];
  longint max_lateness;
  longint max_short_lateness;
  longint short_returns;
  int waits_now;
  int waits_most;
  longint return_cycle_log[$];
  longint return_due_log[$];
  longint checks_compared;
  longint refusals;

  function automatic longint rewrite_cycles(int node);
    return node < Subscribers ? RewriteSubscriberCycles : RewriteGroupCycles;
  endfunction

  function automatic longint step_of(longint at_cycle);
    return at_cycle / StepCycles;
  endfunction

  function automatic longint value_at(bucket_t bucket, longint from_step, longint at_step);
    longint base;
    longint elapsed;
    if (bucket.open) return bucket.burst;
    base = bucket.value < Floor ? Floor : bucket.value;
    elapsed = at_step - from_step;
    if (elapsed < 0) elapsed = 0;
    if (bucket.rate != 0 && elapsed > (4 * BurstMaxUnits) / bucket.rate) return bucket.burst;
    return (base + bucket.rate * elapsed > bucket.burst) ? bucket.burst : base + bucket.rate * elapsed;
  endfunction

  function automatic longint pir_at(int node, longint at_step);
    return value_at(pir[node], stamp[node], at_step);
  endfunction

  function automatic longint cir_at(int node, longint at_step);
    return value_at(cir[node], stamp[node], at_step);
  endfunction

  // First step at which a bucket that is not positive at its stamp turns positive.
  function automatic longint due_of(bucket_t bucket, longint from_step);
    longint base;
    if (bucket.open) return from_step;
    base = bucket.value < Floor ? Floor : bucket.value;
    if (base > 0) return from_step;
    return from_step + (-base) / bucket.rate + 1;
  endfunction

  function automatic longint floor_bytes(longint value);
    return value >>> 32;
  endfunction

  function automatic bound_t bound_of(longint value);
    longint bytes;
    bytes = floor_bytes(value);
    if (value <= 0) return '0;
    if (bytes == 0) return bound_t'(1);
    if (bytes > 65535) return '1;
    return bound_t'(bytes);
  endfunction

  // Step rate of a rate field, with the TICK in force at the write.
  function automatic longint step_rate(shaper_rate_t rate, longint tick);
    longint t;
    longint s;
    longint q;
    int length;
    int shift;
    t = tick < 8 ? 8 : tick;
    s = (64'sd1 <<< 27) / t;
    q = longint'(rate.mantissa) * s;
    length = 0;
    while ((q >> length) != 0) length++;
    shift = int'(rate.exponent) + length - 32;
    q = q >> (length - 16);
    return shift >= 0 ? q <<< shift : q >>> (-shift);
  endfunction

  // Rate field for a rate in bit/s, as the register header computes it.
  function automatic shaper_rate_t rate_field(real bits_per_second);
    real bytes_per_tick;
    int  exponent;
    int  mantissa;
    bytes_per_tick = bits_per_second * real'(tick_cycles) / (8.0 * ClockHz);
    exponent = 13;
    while (bytes_per_tick >= 2.0) begin
      bytes_per_tick = bytes_per_tick / 2.0;
      exponent++;
    end
    while (bytes_per_tick < 1.0) begin
      bytes_per_tick = bytes_per_tick * 2.0;
      exponent--;
    end
    mantissa = int'($floor(bytes_per_tick * 2048.0 + 0.5));
    if (mantissa == 4096) begin
      mantissa = 2048;
      exponent++;
    end
    return '{exponent: 5'(exponent), mantissa: 12'(mantissa)};
  endfunction

  function automatic real step_bits(longint units_per_step);
    return real'(units_per_step) / real'(Unit) * 8.0 * ClockHz / real'(StepCycles);
  endfunction

  function automatic void model_reset();
    for (int n = 0; n < Nodes; n++) begin
      cir[n] = '{value: BurstMaxUnits, rate: 0, burst: BurstMaxUnits, open: 1'b1};
      pir[n] = cir[n];
      stamp[n] = 0;
      cir_field[n] = '0;
      pir_field[n] = '0;
      waiting[n] = 1'b0;
      excess[n] = 1'b0;
      pir_due[n] = 0;
      slack_cycles[n] = 0;
      stale_until[n] = 0;
      last_table_cycle[n] = -RewriteBatchCycles;
      cir_due[n] = 0;
      sent_bytes[n] = 0;
      first_spend_step[n] = -1;
      last_return_cycle[n] = 0;
      last_cir_return_cycle[n] = 0;
    end
    for (int k = 0; k < LogSteps; k++) begin
      stalls_at[k] = 0;
      tables_at[k] = 0;
    end
    max_lateness = 0;
    max_short_lateness = 0;
    short_returns = 0;
    waits_now = 0;
    waits_most = 0;
    checks_compared = 0;
    refusals = 0;
    return_cycle_log.delete();
    return_due_log.delete();
    for (int level = 0; level < 2; level++) begin
      pir_return_due_log[level].delete();
      cir_return_cycle_log[level].delete();
      cir_return_node_log[level].delete();
    end
    for (int n = 0; n < Waiters; n++) last_send_cycle[n] = -1_000_000;
  endfunction

  int trace_node = -1;

  function automatic void start_wait(int node, longint at_step);
    if (node == trace_node)
      $display("trace %0d: wait at step %0d, waiting %0d", cycle, at_step, waiting[node]);
    if (waiting[node]) return;
    waiting[node] = 1'b1;
    wait_start_step[node] = at_step;
    pir_due[node] = due_of(pir[node], stamp[node]);
    slack_cycles[node] = cycle < stale_until[node] ? rewrite_cycles(node) : 0;
    if (first_spend_step[node] < 0) first_spend_step[node] = at_step;
    waits_now++;
    if (waits_now > waits_most) waits_most = waits_now;
  endfunction

  // Charge of one committed decision to one node, at the step of its check.
  function automatic void model_charge(int node, longint at_step, int charge_bytes);
    longint cir_before;
    longint pir_before;
    cir_before = cir_at(node, at_step);
    pir_before = pir_at(node, at_step);
    if (node == trace_node) begin
      $display("trace %0d: charge %0d at step %0d, pir %0d cir %0d", cycle, charge_bytes, at_step,
               pir_before, cir_before);
    end
    if (!pir[node].open && pir_before <= 0) begin
      error($sformatf("node %0d sent with PIR %0d", node, pir_before));
    end
    cir[node].value = cir[node].open ? cir_before : cir_before - longint'(charge_bytes) * Unit;
    pir[node].value = pir[node].open ? pir_before : pir_before - longint'(charge_bytes) * Unit;
    stamp[node] = at_step;
    sent_bytes[node] += charge_bytes;
    if (node >= Waiters) return;
    if (waiting[node]) pir_due[node] = due_of(pir[node], at_step);
    if (pir[node].value <= 0) start_wait(node, at_step);
    if (cir[node].value <= 0 && !excess[node]) excess[node] = 1'b1;
    if (excess[node]) cir_due[node] = due_of(cir[node], at_step);
  endfunction

  // LATENESS ALLOWANCES
  // Slots in which an offered event was not taken and table commands, counted up
  // to the start of each step, so that a return can be given its allowance.
  longint stall_slots;
  longint table_commands;
  longint stalls_at[LogSteps];
  longint tables_at[LogSteps];

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_slots = 0;
      table_commands = 0;
    end else begin
      if (cycle % StepCycles == 0) begin
        stalls_at[step_of(cycle)%LogSteps] = stall_slots;
        tables_at[step_of(cycle)%LogSteps] = table_commands;
      end
      if (phase_q && event_valid && !event_ready) stall_slots++;
      if (table_req_valid) table_commands++;
    end
  end

  function automatic longint allowance_since(longint due_step);
    longint elapsed;
    longint counted;
    longint from_step;
    elapsed = cycle - due_step * StepCycles;
    if (elapsed < 0) return 0;
    if (step_of(cycle) - due_step >= LogSteps) return 0;
    from_step = due_step < 0 ? 0 : due_step;
    counted = 2 * (stall_slots - stalls_at[from_step%LogSteps]) +
        2 * (table_commands - tables_at[from_step%LogSteps]);
    // one refresh of each level per 128 cycles
    return counted + 2 * (elapsed / 128 + 1);
  endfunction

  // Returns of both levels due at or before a step and not yet made when it began, and
  // once more each node of the same level whose PIR wait is long enough to be capped.
  // A CIR return made with the PIR return of its node is a second event of the entry,
  // so it counts too, and one held back by a later PIR return does not.
  function automatic longint returns_due_by(longint due_step, int self);
    longint count;
    count = 0;
    for (int n = 0; n < Waiters; n++) begin
      if (n == self) continue;
      if (waiting[n] && (n < Subscribers) == (self < Subscribers) &&
          pir_due[n] - wait_start_step[n] > CappedWaitSteps)
        count++;
      if (waiting[n] && pir_due[n] <= due_step) count++;
      if (excess[n] && cir_due[n] <= due_step && !(waiting[n] && pir_due[n] > due_step)) count++;
    end
    foreach (return_cycle_log[k]) begin
      if (return_due_log[k] <= due_step && return_cycle_log[k] >= due_step * StepCycles) count++;
    end
    return count;
  endfunction

  function automatic longint return_bound(longint due_step, int self);
    return ReturnBaseCycles + 2 * returns_due_by(due_step, self) + allowance_since(due_step);
  endfunction

  function automatic void log_return(longint due_step);
    return_cycle_log.push_back(cycle);
    return_due_log.push_back(due_step);
    while (return_cycle_log.size() > 4096) begin
      void'(return_cycle_log.pop_front());
      void'(return_due_log.pop_front());
    end
  endfunction

  // A CIR return gives way to the PIR returns of its level. Its bound also counts those
  // due after its due step and by the step of the return, and the other nodes of its
  // level whose CIR bucket was spent at its due step.
  longint pir_return_due_log[2][$];
  longint cir_return_cycle_log[2][$];
  int cir_return_node_log[2][$];
  longint last_send_cycle[Waiters];

  function automatic int level_of(int node);
    return node < Subscribers ? 0 : 1;
  endfunction

  function automatic void log_level_return(int node, bit cir_kind, longint due_step);
    int level;
    level = level_of(node);
    if (cir_kind) begin
      cir_return_cycle_log[level].push_back(cycle);
      cir_return_node_log[level].push_back(node);
      if (cir_return_cycle_log[level].size() > 4096) begin
        void'(cir_return_cycle_log[level].pop_front());
        void'(cir_return_node_log[level].pop_front());
      end
    end else begin
      pir_return_due_log[level].push_back(due_step);
      if (pir_return_due_log[level].size() > 4096) void'(pir_return_due_log[level].pop_front());
    end
  endfunction

  function automatic longint cir_return_bound(longint due_step, int self);
    int level;
    longint later_pir;
    longint spent;
    level = level_of(self);
    later_pir = 0;
    spent = 0;
    foreach (pir_return_due_log[level][k]) begin
      if (pir_return_due_log[level][k] > due_step && pir_return_due_log[level][k] <= step_of(cycle))
        later_pir++;
    end
    for (int n = 0; n < Waiters; n++) begin
      if (n == self || level_of(n) != level) continue;
      if (waiting[n] && pir_due[n] > due_step && pir_due[n] <= step_of(cycle)) later_pir++;
      if (excess[n]) spent++;
    end
    foreach (cir_return_cycle_log[level][k]) begin
      if (cir_return_cycle_log[level][k] >= due_step * StepCycles && cir_return_node_log[level][k] != self)
        spent++;
    end
    return return_bound(due_step, self) + 2 * (later_pir + spent);
  endfunction

  // EVENTS
  task automatic handle_event(shaper_event_t info);
    int node;
    longint now_step;
    longint lateness;
    longint bound;
    node = info.level == LevelSubscriber ? int'(info.node) : Subscribers + int'(info.node);
    now_step = step_of(cycle);
    if (node == trace_node) begin
      $display("trace %0d: event %0d bound %0d pir %0d cir %0d cir due %0d waiting %0d excess %0d",
               cycle, info.kind, info.bound, pir_at(node, now_step), cir_at(node, now_step),
               cir_due[node], waiting[node], excess[node]);
    end
    unique case (info.kind)
      ShaperPirReturn: begin
        if (!waiting[node]) begin
          error($sformatf("PirReturn for node %0d that is not waiting", node));
        end else begin
          lateness = cycle - pir_due[node] * StepCycles;
          bound = return_bound(pir_due[node], node) + slack_cycles[node];
          if (lateness < 0) error($sformatf("PirReturn for node %0d before its due step", node));
          if (lateness > bound) begin
            error($sformatf(
                  "PirReturn for node %0d late by %0d cycles, bound %0d", node, lateness, bound));
          end
          if (info.bound > bound_of(
                  pir_at(node, now_step)
              ) || info.bound < bound_of(
                  pir_at(node, pir_due[node])
              )) begin
            error($sformatf(
                  "PirReturn for node %0d with bound %0d, model %0d",
                  node,
                  info.bound,
                  bound_of(
                      pir_at(node, now_step)
                  )
                  ));
          end
          if (lateness > max_lateness) max_lateness = lateness;
          if (pir_due[node] - stamp[node] <= 8) begin
            short_returns++;
            if (lateness > max_short_lateness) max_short_lateness = lateness;
          end
          log_return(pir_due[node]);
          log_level_return(node, 1'b0, pir_due[node]);
        end
        waiting[node] = 1'b0;
        last_return_cycle[node] = cycle;
        waits_now--;
      end
      ShaperCirReturn: begin
        if (!excess[node]) begin
          error($sformatf("CirReturn for node %0d not in excess", node));
        end else begin
          lateness = cycle - cir_due[node] * StepCycles;
          bound = cir_return_bound(cir_due[node], node) +
              (last_table_cycle[node] + rewrite_cycles(node) > cycle ? rewrite_cycles(node) : 0);
          if (lateness < 0) error($sformatf("CirReturn for node %0d before its due step", node));
          // The bound holds for a node that sends nothing from its due step on.
          if (!waiting[node] && last_send_cycle[node] < cir_due[node] * StepCycles - StepCycles
              && lateness > bound) begin
            error($sformatf(
                  "CirReturn for node %0d late by %0d cycles, bound %0d", node, lateness, bound));
          end
          log_return(cir_due[node]);
          log_level_return(node, 1'b1, cir_due[node]);
        end
        excess[node] = 1'b0;
        last_cir_return_cycle[node] = cycle;
      end
      default: error($sformatf("event kind %0d raised", info.kind));
    endcase
  endtask

  // Excess nodes not waiting for PIR must be back by the bound.
  task automatic check_overdue();
    for (int n = 0; n < Waiters; n++) begin
      if (waiting[n] && cycle - pir_due[n] * StepCycles > return_bound(
              pir_due[n], n
          ) + slack_cycles[n] + 2) begin
        error($sformatf(
              "node %0d not returned %0d cycles after its due step",
              n,
              cycle - pir_due[n] * StepCycles
              ));
        waiting[n] = 1'b0;
        waits_now--;
      end
    end
  endtask

  // DECISION PIPELINE MODEL
  typedef struct {
    bit valid;
    bit send;
    bit killed;
    bit passed;
    bit held;
    int subscriber;
    int group;
    int port;
    int length;
    longint at_step;
    bit sub_ok;
    bit group_ok;
    bit port_ok;
  } decision_t;

  decision_t stage3;
  decision_t stage4;
  decision_t stage5;
  bit traffic_on;
  int length_min;
  int length_max;
  int length_choice[$];  // lengths drawn from when not empty
  int credit_fail_percent;
  int idle_percent;
  int ready_percent;
  int pick_pointer;
  bit eligible[Subscribers];
  longint decisions;
  longint squashes;
  longint event_count[4];
  longint overdue_count;
  bit waiting_at_answer;  // the model's wait when the last table command answered
  bit table_busy;
  int table_node;
  longint table_started;
  longint table_limit;  // cycles a command may take before it counts as hung, 0 for no limit
  bit spend_expected;
  shaper_spend_t spend_model;
  longint align_cir_due[Subscribers];  // next decision makes its CIR record due here
  longint align_pir_due[Subscribers];
  longint picks[Subscribers];
  int stale_reader;  // a subscriber read at S3 in every slot by picks dropped before S5
  int next_lengths[Subscribers][$];  // lengths of a subscriber's next decisions, in order

  function automatic int group_of(int subscriber);
    return subscriber % Groups;
  endfunction

  function automatic int port_of(int subscriber);
    return group_of(subscriber) % Ports;
  endfunction

  function automatic bit node_waiting(int subscriber);
    return waiting[subscriber] || waiting[Subscribers+group_of(subscriber)] ||
        !port_levels.pir_ok[port_of(subscriber)];
  endfunction

  function automatic int pick_subscriber();
    for (int k = 0; k < Subscribers; k++) begin
      int candidate;
      candidate = (pick_pointer + k) % Subscribers;
      if (eligible[candidate] && !node_waiting(candidate)) begin
        pick_pointer = candidate + 1;
        return candidate;
      end
    end
    return -1;
  endfunction

  function automatic bit on_path(decision_t decision, int node);
    return node == decision.subscriber || node == Subscribers + decision.group ||
        node == Subscribers + Groups + decision.port;
  endfunction

  function automatic void kill_younger(decision_t failed_decision, bit credit);
    if (stage3.valid && ((!failed_decision.sub_ok && stage3.subscriber == failed_decision.subscriber)
        || (!failed_decision.group_ok && stage3.group == failed_decision.group)
        || ((!failed_decision.port_ok || credit) && stage3.port == failed_decision.port))) begin
      stage3.killed = 1'b1;
    end
  endfunction

  // The check is exact: it must agree with the model bucket at the step of the check,
  // after every older charge. A decision through a node under a table command is held.
  function automatic void compare_check(ref decision_t decision);
    bit sub_expected;
    bit group_expected;
    bit port_expected;
    decision.held = table_busy && on_path(decision, table_node);
    if (decision.held) return;
    sub_expected = pir[decision.subscriber].open ||
        pir_at(decision.subscriber, decision.at_step) > 0;
    group_expected = pir[Subscribers+decision.group].open ||
        pir_at(Subscribers + decision.group, decision.at_step) > 0;
    port_expected = pir[Subscribers+Groups+decision.port].open ||
        pir_at(Subscribers + Groups + decision.port, decision.at_step) > 0;
    checks_compared++;
    if ({decision.sub_ok, decision.group_ok, decision.port_ok} !=
        {sub_expected, group_expected, port_expected}) begin
      error($sformatf(
            "check of subscriber %0d group %0d port %0d gave %b%b%b, model %b%b%b",
            decision.subscriber,
            decision.group,
            decision.port,
            decision.sub_ok,
            decision.group_ok,
            decision.port_ok,
            sub_expected,
            group_expected,
            port_expected
            ));
    end
  endfunction

  function automatic void expect_spend(decision_t decision);
    int group_node;
    group_node = Subscribers + decision.group;
    spend_expected = 1'b1;
    spend_model = '0;
    spend_model.subscriber_pir_spent = !pir[decision.subscriber].open &&
        pir[decision.subscriber].value <= 0;
    spend_model.subscriber_cir_spent = !cir[decision.subscriber].open &&
        cir[decision.subscriber].value <= 0;
    spend_model.subscriber_bound = bound_of(pir[decision.subscriber].value);
    spend_model.group_pir_spent = !pir[group_node].open && pir[group_node].value <= 0;
    spend_model.group_cir_spent = !cir[group_node].open && cir[group_node].value <= 0;
    spend_model.group_bound = bound_of(pir[group_node].value);
  endfunction

  // The length whose charge leaves the bucket positive again exactly at the target
  // step, for a decision checked at the given step.
  function automatic int aligned_length(bucket_t bucket, longint from_step, longint at_step,
                                        longint target);
    longint value;
    longint charge;
    value  = value_at(bucket, from_step, at_step);
    charge = ((target - 1 - at_step) * bucket.rate + value + Unit - 1) / Unit;
    if (charge * Unit - value >= (target - at_step) * bucket.rate || charge - Overhead < 64 ||
        charge - Overhead > 9216) begin
      error($sformatf("no length makes a record due at step %0d from step %0d", target, at_step));
      return 64;
    end
    return int'(charge) - Overhead;
  endfunction

  // One step per falling edge: phase 0 commits and then checks, phase 1 squashes,
  // issues and advances the pipeline. stage3 holds the decision in S4, stage4 the
  // one in S5 and stage5 the one in S6.
  always @(negedge clk) begin
    if (!rst_n) begin
      s3_valid = 1'b0;
      check_valid = 1'b0;
      s5_squash = 1'b0;
      commit_valid = 1'b0;
      event_ready = 1'b0;
      spend_expected = 1'b0;
    end else if (!phase_q) begin
      if (spend_valid) error("spend result outside phase 1 of S6");

      // S6 COMMIT
      commit_valid = stage5.valid && stage5.passed;
      commit = '0;
      commit.kind = DecSend;
      commit.subscriber = subscriber_t'(stage5.subscriber);
      commit.group = group_t'(stage5.group);
      commit.port = port_t'(stage5.port);
      commit.length = length_t'(stage5.length);
      spend_expected = 1'b0;
      if (commit_valid) begin
        last_send_cycle[stage5.subscriber] = cycle;
        last_send_cycle[Subscribers+stage5.group] = cycle;
        model_charge(stage5.subscriber, stage5.at_step, stage5.length + Overhead);
        model_charge(Subscribers + stage5.group, stage5.at_step, stage5.length + Overhead);
        model_charge(Subscribers + Groups + stage5.port, stage5.at_step, stage5.length + Overhead);
        expect_spend(stage5);
      end

      // S5 CHECK
      check_valid = stage4.valid && stage4.send && !stage4.killed;
      check = '0;
      check.subscriber = subscriber_t'(stage4.subscriber);
      check.group = group_t'(stage4.group);
      check.port = port_t'(stage4.port);
      check.length = length_t'(stage4.length);
      stage4.at_step = step_of(cycle);
      #0.25;
      stage4.sub_ok   = ok.subscriber_ok;
      stage4.group_ok = ok.group_ok;
      stage4.port_ok  = ok.port_ok;
      if (check_valid) compare_check(stage4);
      s3_valid = 1'b0;
      s5_squash = 1'b0;
      event_ready = 1'b0;
    end else begin
      bit squash;
      bit credit;
      check_valid  = 1'b0;
      commit_valid = 1'b0;

      // SPEND RESULT
      if (spend_valid != spend_expected) begin
        error($sformatf("spend_valid %0d, expected %0d", spend_valid, spend_expected));
      end else if (spend_valid && spend != spend_model) begin
        error($sformatf("spend %p, model %p", spend, spend_model));
      end
      spend_expected = 1'b0;

      // EVENTS
      event_ready = $urandom_range(99) < ready_percent;
      if (event_valid && event_ready) begin
        event_count[event_info.kind]++;
        handle_event(event_info);
      end
      overdue_count++;
      if (overdue_count % 128 == 0) check_overdue();

      // S5 SQUASH
      squash = 1'b0;
      credit = 1'b0;
      stage4.passed = 1'b0;
      if (stage4.valid && stage4.send && !stage4.killed) begin
        credit = $urandom_range(99) < credit_fail_percent;
        squash = credit || !(stage4.sub_ok && stage4.group_ok && stage4.port_ok);
        if (squash) begin
          squashes++;
          kill_younger(stage4, credit);
          if (!stage4.sub_ok) begin
            refusals++;
            start_wait(stage4.subscriber, stage4.at_step);
          end
          if (!stage4.group_ok) begin
            refusals++;
            start_wait(Subscribers + stage4.group, stage4.at_step);
          end
        end
        stage4.passed = !squash;
      end
      s5_squash = squash;

      // S3 ISSUE
      stage5 = stage4;
      stage4 = stage3;
      stage4.valid = stage3.valid && !stage3.killed;
      stage3 = '{valid: 1'b0, default: 0};
      if (stale_reader >= 0) begin
        stage3.valid = 1'b1;
        stage3.send = 1'b1;
        stage3.killed = 1'b1;
        stage3.subscriber = stale_reader;
        stage3.group = group_of(stale_reader);
        stage3.port = port_of(stale_reader);
        stage3.length = 64;
      end else if (traffic_on && !squash && $urandom_range(99) >= idle_percent) begin
        int subscriber;
        subscriber = pick_subscriber();
        if (subscriber >= 0) begin
          stage3.valid = 1'b1;
          stage3.send = 1'b1;
          stage3.subscriber = subscriber;
          stage3.group = group_of(subscriber);
          stage3.port = port_of(subscriber);
          if (length_choice.size() != 0) begin
            stage3.length = length_choice[$urandom_range(length_choice.size()-1)];
          end else begin
            stage3.length = $urandom_range(length_max, length_min);
          end
          if (next_lengths[subscriber].size() != 0) begin
            stage3.length = next_lengths[subscriber].pop_front();
          end else if (align_cir_due[subscriber] >= 0) begin
            stage3.length = aligned_length(cir[subscriber], stamp[subscriber], step_of(cycle + 3),
                                           align_cir_due[subscriber]);
            align_cir_due[subscriber] = -1;
          end else if (align_pir_due[subscriber] >= 0) begin
            stage3.length = aligned_length(pir[subscriber], stamp[subscriber], step_of(cycle + 3),
                                           align_pir_due[subscriber]);
            align_pir_due[subscriber] = -1;
          end
          picks[subscriber]++;
          decisions++;
        end
      end
      s3_valid = stage3.valid;
      s3_req = '0;
      s3_req.subscriber = subscriber_t'(stage3.subscriber);
      s3_req.group = group_t'(stage3.group);
      s3_req.port = port_t'(stage3.port);
    end
  end

  // TABLE ACCESS
  task automatic table_command(input bit write, input bit check_only, input int index,
                               input shaper_entry_t entry, output table_status_e status,
                               output shaper_entry_t answer);
    @(negedge clk);
    table_busy = 1'b1;
    table_node = index;
    table_req_valid = 1'b1;
    table_req = '0;
    table_req.table_id = TableShaper;
    table_req.index = TableIndexWidth'(index);
    table_req.write = write;
    table_req.check = check_only;
    table_req.data = TableDataWidth'(entry);
    @(negedge clk);
    table_req_valid = 1'b0;
    table_started = cycle;
    while (!table_rsp_valid) begin
      if (table_limit != 0 && cycle - table_started > table_limit) begin
        error($sformatf("table command of node %0d not answered in %0d cycles", index, table_limit));
        break;
      end
      @(negedge clk);
    end
    waiting_at_answer = index < Waiters && waiting[index];
    status = table_rsp.status;
    answer = shaper_entry_t'(table_rsp.data[$bits(shaper_entry_t)-1:0]);
    // Decisions that read the node under the hold are still in flight.
    repeat (6) @(negedge clk);
    table_busy = 1'b0;
  endtask

  // The op of a command has the step of the cycle three before its answer.
  function automatic longint command_step(longint answer_cycle);
    return step_of(answer_cycle - 3);
  endfunction

  task automatic check_readback(int node, shaper_entry_t answer, longint at_step);
    if (longint'(answer.pir_bucket) != floor_bytes(
            pir_at(node, at_step)
        ) || longint'(answer.cir_bucket) != floor_bytes(
            cir_at(node, at_step)
        ) || answer.pir != pir_field[node] || answer.cir != cir_field[node] ||
            longint'(answer.pbs) * Unit != pir[node].burst || longint'(answer.cbs) * Unit !=
            cir[node].burst || (answer.pir_wait && !waiting_at_answer)) begin
      error($sformatf(
            "node %0d reads CIR %0d PIR %0d wait %0d, model %0d %0d %0d",
            node,
            answer.cir_bucket,
            answer.pir_bucket,
            answer.pir_wait,
            floor_bytes(
                cir_at(node, at_step)
            ),
            floor_bytes(
                pir_at(node, at_step)
            ),
            waiting[node]
            ));
    end
  endtask

  task automatic read_entry(int node, output shaper_entry_t answer);
    table_status_e status;
    longint answer_cycle;
    table_command(1'b0, 1'b0, node, '0, status, answer);
    answer_cycle = cycle - 6;
    if (status != TableOk) error($sformatf("read of node %0d gave status %0d", node, status));
    check_readback(node, answer, command_step(answer_cycle));
  endtask

  task automatic read_node(int node);
    shaper_entry_t answer;
    read_entry(node, answer);
  endtask

  function automatic bit rate_open(shaper_rate_t rate);
    return rate == '0;
  endfunction

  task automatic write_entry(int node, shaper_entry_t entry, bit check_only,
                             table_status_e expected);
    table_status_e status;
    shaper_entry_t answer;
    longint at_step;
    longint answer_cycle;
    table_command(1'b1, check_only, node, entry, status, answer);
    answer_cycle = cycle - 6;
    if (status != expected) begin
      error($sformatf("write of node %0d gave status %0d, expected %0d", node, status, expected));
    end
    if (status != TableOk || check_only) return;
    at_step = command_step(answer_cycle);
    if (node == trace_node) $display("trace %0d: table write at step %0d", cycle, at_step);

    // settle at the old rate, cap at the new burst, then the new rate
    cir[node].value = cir_at(node, at_step);
    pir[node].value = pir_at(node, at_step);
    stamp[node] = at_step;
    cir[node].burst = longint'(entry.cbs) * Unit;
    pir[node].burst = longint'(entry.pbs) * Unit;
    if (cir[node].value > cir[node].burst) cir[node].value = cir[node].burst;
    if (pir[node].value > pir[node].burst) pir[node].value = pir[node].burst;
    cir[node].open = rate_open(entry.cir);
    pir[node].open = rate_open(entry.pir);
    cir[node].rate = cir[node].open ? 0 : step_rate(entry.cir, tick_cycles);
    pir[node].rate = pir[node].open ? 0 : step_rate(entry.pir, tick_cycles);
    if (cir[node].open) cir[node].value = cir[node].burst;
    if (pir[node].open) pir[node].value = pir[node].burst;
    cir_field[node] = entry.cir;
    pir_field[node] = entry.pir;
    check_readback(node, answer, at_step);

    // A waiting node is examined at once and is due at the write when its bucket is
    // positive. It, and any wait that begins within W cycles, may come back as late as
    // W after the write. A write of a spent node expires its records, and each visit
    // can return nothing.
    if (node < Waiters) table_commands += longint'(waiting[node]) + longint'(excess[node]);
    if (node < Waiters) stale_until[node] = answer_cycle + rewrite_cycles(node);
    last_table_cycle[node] = answer_cycle;
    if (node < Waiters && waiting[node]) begin
      if (pir_at(node, at_step) > 0) pir_due[node] = at_step;
      else pir_due[node] = due_of(pir[node], at_step);
      slack_cycles[node] = rewrite_cycles(node);
    end
    if (node < Waiters && excess[node]) cir_due[node] = due_of(cir[node], at_step);
  endtask

  task automatic configure(int node, shaper_rate_t cir_rate, shaper_rate_t pir_rate, int cbs,
                           int pbs, table_status_e expected);
    shaper_entry_t entry;
    entry = '0;
    entry.cir = cir_rate;
    entry.pir = pir_rate;
    entry.cbs = ShaperBurstWidth'(cbs);
    entry.pbs = ShaperBurstWidth'(pbs);
    write_entry(node, entry, 1'b0, expected);
  endtask

  task automatic start(int tick_length, int seed);
    rst_n = 1'b0;
    void'($urandom(seed));
    control = '0;
    control.tick = TickWidth'(tick_length);
    control.overhead = overhead_t'(Overhead);
    tick_cycles = tick_length;
    table_req_valid = 1'b0;
    table_req = '0;
    table_busy = 1'b0;
    table_node = -1;
    stale_reader = -1;
    table_limit = 0;
    traffic_on = 1'b0;
    length_min = 64;
    length_max = 64;
    length_choice.delete();
    credit_fail_percent = 0;
    idle_percent = 0;
    ready_percent = 100;
    pick_pointer = 0;
    decisions = 0;
    squashes = 0;
    for (int k = 0; k < 4; k++) event_count[k] = 0;
    errors = 0;
    stage3 = '{valid: 1'b0, default: 0};
    stage4 = stage3;
    stage5 = stage3;
    for (int s = 0; s < Subscribers; s++) begin
      eligible[s] = 1'b0;
      align_cir_due[s] = -1;
      align_pir_due[s] = -1;
      next_lengths[s].delete();
      picks[s] = 0;
    end
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    repeat (40) @(negedge clk);
  endtask

  // Waits until every waiting node has returned, or the limit passes. A node still
  // waiting then is an error only when its due step and bound have passed.
  task automatic settle(longint limit_cycles);
    longint limit;
    limit = cycle + limit_cycles;
    while ((waits_now != 0 || any_excess()) && cycle < limit) @(negedge clk);
    for (int n = 0; n < Waiters; n++) begin
      if (waiting[n] && cycle - pir_due[n] * StepCycles > return_bound(
              pir_due[n], n
          ) + slack_cycles[n]) begin
        error($sformatf(
              "node %0d never returned, due at step %0d, PIR %0d",
              n,
              pir_due[n],
              pir_at(
                  n, step_of(cycle)
              )
              ));
      end
    end
  endtask

  function automatic bit any_excess();
    for (int n = 0; n < Waiters; n++) begin
      if (excess[n] && !cir[n].open && !waiting[n]) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic finish(string name, string detail);
    if (errors == 0) begin
      passed++;
      $display("shaper: %s passed (%s)", name, detail);
    end else begin
      failed++;
      $display("shaper: %s FAILED (%0d errors)", name, errors);
    end
  endtask

  // MEASUREMENT
  // The rate is the bytes sent in a window, corrected by the change of the model's
  // bucket over the window.
  function automatic real window_rate(int node, longint sent_start, longint pir_start);
    return real'(sent_bytes[node] - sent_start) +
        real'(pir_at(node, step_of(cycle)) - pir_start) / real'(Unit);
  endfunction

  function automatic real bits_per_second(real bytes, longint cycle_start);
    return bytes * 8.0 * ClockHz / real'(cycle - cycle_start);
  endfunction

  // CASES
  task automatic case_open_reset();
    shaper_entry_t answer;
    shaper_entry_t again;
    start(64, SeedRandomTraffic);
    for (int n = 0; n < Nodes; n += 13) begin
      read_entry(n, answer);
      if (answer.cir != '0 || answer.pir != '0 || answer.cbs != ShaperBurstWidth'(1 << 20) ||
          answer.pbs != ShaperBurstWidth'(1 << 20)) begin
        error($sformatf("node %0d reads %p after reset", n, answer));
      end
      // the reset entry written back keeps the node open
      write_entry(n, answer, 1'b0, TableOk);
      read_entry(n, again);
      if (again != answer)
        error($sformatf("node %0d reads %p after writing back %p", n, again, answer));
    end
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_min = 64;
    length_max = 9216;
    traffic_on = 1'b1;
    repeat (4000) @(negedge clk);
    drain();
    if (squashes != 0) error($sformatf("%0d squashes with every shaper open", squashes));
    if (waits_most != 0) error("an open node waited");
    finish("open_reset", $sformatf("%0d decisions, no squash, reset entries written back", decisions
           ));
  endtask

  task automatic case_refused_values();
    shaper_rate_t  good;
    shaper_entry_t earlier;
    shaper_entry_t entry;
    start(64, SeedRandomTraffic);
    good = rate_field(10.0e6);
    configure(3, good, good, 1499, 1500, TableBadValue);
    configure(3, good, good, 1500, (1 << 20) + 1, TableBadValue);
    configure(3, '{exponent: 5'd20, mantissa: 12'd2047}, good, 1500, 1500, TableBadValue);
    configure(3, '{exponent: 5'd0, mantissa: 12'd1}, good, 1500, 1500, TableBadValue);
    configure(3, good, rate_field(110.0e9), 1500, 1500, TableBadValue);
    configure(3, rate_field(60.0e3), good, 1500, 1500, TableBadValue);
    configure(3, '{exponent: 5'd31, mantissa: 12'd4095}, good, 1500, 1500, TableBadValue);
    configure(3, rate_field(64.0e3), rate_field(100.0e9), 1500, 1 << 20, TableOk);
    read_node(3);
    configure(Nodes, good, good, 1500, 1500, TableBadIndex);

    // a check-only write answers the status and changes nothing
    read_entry(3, earlier);
    entry = '0;
    entry.cir = good;
    entry.pir = good;
    entry.cbs = 1500;
    entry.pbs = 1499;
    write_entry(3, entry, 1'b1, TableBadValue);
    entry.pbs = 1500;
    write_entry(3, entry, 1'b1, TableOk);
    write_entry(Nodes + 1, entry, 1'b1, TableBadIndex);
    read_node(3);
    finish("refused_values", "bursts and rates outside the range refused, check-only writes");
  endtask

  // Random rates and bursts, mixed lengths, credit squashes and a slow event
  // consumer, checked decision by decision against the model.
  task automatic case_random_traffic();
    start(8, SeedRandomTraffic);
    for (int n = 0; n < Waiters; n++) begin
      real rate;
      rate = 10.0e6 * (1 << $urandom_range(10));
      configure(n, rate_field(rate / 2.0), rate_field(rate), $urandom_range(20000, 1500),
                $urandom_range(20000, 1500), TableOk);
    end
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_min = 64;
    length_max = 2000;
    credit_fail_percent = 5;
    idle_percent = 10;
    ready_percent = 70;
    traffic_on = 1'b1;
    for (int round = 0; round < 20; round++) begin
      real rate;
      int  node;
      repeat (10000) @(negedge clk);
      read_node($urandom_range(Nodes - 1));
      // a rate change of a node that is likely to be in flight
      rate = 10.0e6 * (1 << $urandom_range(10));
      node = (pick_pointer + Subscribers - 1) % Subscribers;
      configure(node, rate_field(rate / 2.0), rate_field(rate), $urandom_range(20000, 1500),
                $urandom_range(20000, 1500), TableOk);
    end
    drain();
    settle(400_000);
    finish("random_traffic", $sformatf(
           "%0d decisions, %0d checks compared, %0d refusals, returns PIR %0d CIR %0d, latest return %0d cycles",
           decisions,
           checks_compared,
           refusals,
           event_count[ShaperPirReturn],
           event_count[ShaperCirReturn],
           max_lateness
           ));
  endtask

  // Four subscribers under one shaped group and port, with bursts near one packet,
  // so that most decisions meet a bucket near zero, with reads and refreshes of
  // the same nodes in flight.
  task automatic case_exact_check();
    start(37, SeedExactCheck);
    for (int s = 0; s < 4; s++) begin
      configure(s * Groups, rate_field(5.0e9), rate_field(20.0e9 + 10.0e9 * s), 1500,
                1500 + 700 * s, TableOk);
    end
    configure(Subscribers, rate_field(30.0e9), rate_field(60.0e9), 1500, 3000, TableOk);
    configure(Subscribers + Groups, rate_field(50.0e9), rate_field(80.0e9), 1500, 9300, TableOk);
    for (int s = 0; s < 4; s++) eligible[s*Groups] = 1'b1;
    length_min = 64;
    length_max = 1500;
    credit_fail_percent = 3;
    traffic_on = 1'b1;
    for (int round = 0; round < 40; round++) begin
      repeat (2000) @(negedge clk);
      read_node((round % 4) * Groups);
      if (round % 8 == 0) read_node(Subscribers);
    end
    drain();
    settle(100_000);
    if (refusals == 0) error("no decision was refused");
    finish("exact_check", $sformatf(
           "%0d checks compared, %0d refusals, latest return %0d cycles",
           checks_compared,
           refusals,
           max_lateness
           ));
  endtask

  // A 100 Gb/s subscriber with a 1,500 B burst at TICK 8, 37 and 64, with 64 B,
  // 9,216 B and mixed packets. Its rate must be within 1% and a short wait must
  // come back within 32 cycles.
  task automatic fine_refill_run(int tick_length, int kind, output real ratio);
    longint sent_start;
    longint pir_start;
    longint cycle_start;
    start(tick_length, SeedFineRefill);
    configure(9, rate_field(100.0e9), rate_field(100.0e9), 1500, 1500, TableOk);
    eligible[9] = 1'b1;
    if (kind == 0) length_choice = '{64};
    else if (kind == 1) length_choice = '{9216};
    else length_choice = '{64, 500, 1500, 9216};
    traffic_on = 1'b1;
    repeat (4000) @(negedge clk);
    cycle_start = cycle;
    sent_start  = sent_bytes[9];
    pir_start   = pir_at(9, step_of(cycle));
    repeat (kind == 1 ? 200_000 : 60_000) @(negedge clk);
    ratio = bits_per_second(window_rate(9, sent_start, pir_start), cycle_start) / 100.0e9;
    drain();
    settle(20_000);
  endtask

  task automatic case_fine_refill();
    int ticks[3] = '{8, 37, 64};
    string names[3] = '{"64 B", "9,216 B", "mixed"};
    string detail;
    int total_errors;
    real ratio;
    real worst;
    longint short_worst;
    total_errors = 0;
    worst = 0.0;
    short_worst = 0;
    detail = "";
    foreach (ticks[t]) begin
      for (int kind = 0; kind < 3; kind++) begin
        fine_refill_run(ticks[t], kind, ratio);
        if (ratio < 0.99 || ratio > 1.01) begin
          error($sformatf("TICK %0d %s: %0.5f of the rate", ticks[t], names[kind], ratio));
        end
        if (max_short_lateness > ShortReturnCycles) begin
          error($sformatf(
                "TICK %0d %s: short wait returned after %0d cycles",
                ticks[t],
                names[kind],
                max_short_lateness
                ));
        end
        if (kind != 1 && short_returns == 0) error("no short wait");
        if (1.0 - ratio > worst) worst = 1.0 - ratio;
        if (ratio - 1.0 > worst) worst = ratio - 1.0;
        if (max_short_lateness > short_worst) short_worst = max_short_lateness;
        detail = {detail, $sformatf(" %0d/%s %0.4f,", ticks[t], names[kind], ratio)};
        total_errors += errors;
      end
    end
    errors = total_errors;
    finish("fine_refill", $sformatf(
           "measured/configured%s worst %0.3f%%, short waits back within %0d cycles",
           detail,
           worst * 100.0,
           short_worst
           ));
  endtask

  // A TICK change leaves written rates as they are, and a rewrite at the new TICK
  // gives the same byte rate.
  task automatic case_tick_change();
    longint sent_start;
    longint pir_start;
    longint cycle_start;
    real first_rate;
    real measured;
    real rewritten;
    start(64, SeedFineRefill);
    configure(4, rate_field(100.0e9), rate_field(2.0e9), 1500, 1500, TableOk);
    eligible[4] = 1'b1;
    traffic_on  = 1'b1;
    repeat (4000) @(negedge clk);
    for (int phase = 0; phase < 4; phase++) begin
      if (phase == 1) begin
        control.tick = 16'd8;
        tick_cycles  = 8;
        repeat (100) @(negedge clk);
      end else if (phase == 2) begin
        configure(4, rate_field(100.0e9), rate_field(2.0e9), 1500, 1500, TableOk);
      end else if (phase == 3) begin
        // a write that starts while the new TICK is being divided
        control.tick = 16'd16;
        tick_cycles  = 16;
        configure(4, rate_field(100.0e9), rate_field(2.0e9), 1500, 1500, TableOk);
      end
      cycle_start = cycle;
      sent_start  = sent_bytes[4];
      pir_start   = pir_at(4, step_of(cycle));
      repeat (100_000) @(negedge clk);
      measured = bits_per_second(window_rate(4, sent_start, pir_start), cycle_start) / 2.0e9;
      if (measured < 0.99 || measured > 1.01)
        error($sformatf("phase %0d: %0.5f of 2 Gb/s", phase, measured));
      if (phase == 0) first_rate = measured;
      if (phase == 2) rewritten = measured;
    end
    drain();
    settle(20_000);
    finish("tick_change", $sformatf(
           "2 Gb/s at TICK 64 %0.5f, at TICK 8 after the rewrite %0.5f, written during the divide %0.5f",
           first_rate,
           rewritten,
           measured
           ));
  endtask

  // One charge spends both buckets. With CIR faster than PIR the CIR bucket is
  // positive again while PIR waits, and the PIR return brings a CIR return ahead of
  // it; with CIR slower the CIR record is armed at the PIR return.
  task automatic case_spend_both();
    longint cir_returns;
    start(64, SeedRandomTraffic);
    length_choice = '{9216};
    for (int round = 0; round < 2; round++) begin
      if (round == 0) configure(6, rate_field(2.0e9), rate_field(1.0e9), 1500, 1500, TableOk);
      else configure(6, rate_field(1.0e9), rate_field(1.2e9), 1500, 1500, TableOk);
      eligible[6] = 1'b1;
      traffic_on  = 1'b1;
      while (!waiting[6] && cycle < 4_000_000) @(negedge clk);
      traffic_on  = 1'b0;
      eligible[6] = 1'b0;
      if (!excess[6]) error("a charge that spent both buckets left the node out of excess");
      settle(200_000);
      if (excess[6]) error("no CIR return after both buckets were spent");
    end
    cir_returns = event_count[ShaperCirReturn];
    finish("spend_both", $sformatf(
           "%0d CIR returns after charges that spent both buckets", cir_returns));
  endtask

  // Every subscriber spends its PIR within a few steps and waits for about the
  // same step.
  task automatic case_full_wheel();
    start(2000, SeedRandomTraffic);
    for (int s = 0; s < Subscribers; s++) begin
      configure(s, rate_field(1.0e9), rate_field(1.0e9), 1 << 20, 1500, TableOk);
    end
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_choice = '{9216};
    traffic_on = 1'b1;
    repeat (2 * Subscribers + 20) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b0;
    settle(200_000);
    if (waits_most != Subscribers) error($sformatf("only %0d nodes waited at once", waits_most));
    if (event_count[ShaperPirReturn] != Subscribers)
      error($sformatf("%0d of %0d nodes returned", event_count[ShaperPirReturn], Subscribers));
    finish("full_wheel", $sformatf("%0d nodes, latest return %0d cycles", Subscribers, max_lateness
           ));
  endtask

  // Nodes with waits from a few steps to past the horizon return in due order.
  task automatic case_wheel_order();
    longint order_cycle[8];
    start(8, SeedRandomTraffic);
    for (int s = 0; s < 8; s++) begin
      configure(s, rate_field(100.0e9), rate_field(80.0e9 / (1 << s)), 1500, 1500, TableOk);
    end
    for (int s = 0; s < 8; s++) eligible[s] = 1'b1;
    length_choice = '{9216};
    traffic_on = 1'b1;
    repeat (40) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < 8; s++) eligible[s] = 1'b0;
    settle(4_000_000);
    for (int s = 0; s < 8; s++) order_cycle[s] = last_return_cycle[s];
    for (int s = 1; s < 8; s++) begin
      if (order_cycle[s] < order_cycle[s-1])
        error($sformatf("node %0d returned before node %0d", s, s - 1));
    end
    finish("wheel_order", $sformatf(
           "waits up to %0d steps, latest return %0d cycles",
           pir_due[7] - first_spend_step[7],
           max_lateness
           ));
  endtask

  // A node is read back to back while it waits, so that table commands meet its
  // own visits, in rounds of one spend and one return.
  task automatic case_wheel_reads();
    int rounds;
    start(64, SeedRandomTraffic);
    configure(5, rate_field(2.0e9), rate_field(2.0e9), 1500, 1500, TableOk);
    length_choice = '{9216};
    for (rounds = 0; rounds < 24; rounds++) begin
      eligible[5] = 1'b1;
      traffic_on  = 1'b1;
      while (!waiting[5] && cycle < 4_000_000) @(negedge clk);
      traffic_on  = 1'b0;
      eligible[5] = 1'b0;
      while (waiting[5] && cycle < 4_000_000) read_node(5);
    end
    settle(20_000);
    finish("wheel_reads", $sformatf(
           "%0d returns under reads, latest return %0d cycles", rounds, max_lateness));
  endtask

  // Every group waits while the refresh sweep of the eight groups passes them.
  task automatic case_refresh_meets_wheel();
    start(64, SeedRandomTraffic);
    for (int g = 0; g < Groups; g++) begin
      configure(Subscribers + g, rate_field(1.0e9), rate_field(1.0e9), 1500, 1500, TableOk);
    end
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_choice = '{9216};
    traffic_on = 1'b1;
    repeat (20000) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b0;
    settle(200_000);
    finish("refresh_meets_wheel", $sformatf(
           "%0d nodes waited at once, latest return %0d cycles", waits_most, max_lateness));
  endtask

  // The node scheduler takes no event while 48 subscribers spend and come due, so
  // their returns fill the subscriber event queue to its issue limit. Decisions go on
  // through the 16 open subscribers and are checked against the model, and the
  // refresh sweep keeps its period. The queue then drains and every return is checked.
  task automatic case_event_queue_full();
    localparam int Shaped = 48;
    localparam longint StallCycles = 20_000;
    localparam int Limit = 32 - 8;  // FifoDepth - FifoReserve of tu_shaper_level
    longint stall_end;
    longint checks_start;
    longint refreshes;
    int most;
    start(64, SeedEventQueue);
    for (int s = 0; s < Shaped; s++) configure(s, '0, rate_field(10.0e9), 1 << 20, 1500, TableOk);
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_choice = '{9216};
    ready_percent = 0;
    traffic_on = 1'b1;
    checks_start = checks_compared;
    refreshes = 0;
    most = 0;
    stall_end = cycle + StallCycles;
    while (cycle < stall_end) begin
      @(negedge clk);
      if (int'(dut.u_subscriber.fifo_count) > most) most = int'(dut.u_subscriber.fifo_count);
      if (dut.u_subscriber.refresh_issue) refreshes++;
    end
    ready_percent = 100;
    repeat (4000) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b0;
    settle(200_000);
    if (most <= Limit) error($sformatf("the event queue reached only %0d entries", most));
    if (checks_compared - checks_start < StallCycles / 4)
      error($sformatf("only %0d checks while the queue was full", checks_compared - checks_start));
    if (refreshes < StallCycles / 128 - 1)
      error($sformatf("%0d refreshes in %0d cycles without events", refreshes, StallCycles));
    finish("event_queue_full", $sformatf(
           "queue at %0d of 32 entries, %0d checks and %0d refreshes in %0d cycles, latest return %0d cycles",
           most,
           checks_compared - checks_start,
           refreshes,
           StallCycles,
           max_lateness
           ));
  endtask

  // A node in the excess tier meets one decision squashed for credit next to its
  // CIR return, at offsets swept across the due step.
  task automatic case_cir_return_squash();
    longint due;
    longint offset;
    longint latest = 0;
    start(64, SeedRandomTraffic);
    configure(5, rate_field(1.0e9), rate_field(100.0e9), 1500, 1 << 20, TableOk);
    length_choice = '{9216};
    for (int round = 0; round < 16; round++) begin
      eligible[5] = 1'b1;
      credit_fail_percent = 0;
      traffic_on = 1'b1;
      while (!excess[5] && cycle < 4_000_000) @(negedge clk);
      traffic_on = 1'b0;
      repeat (20) @(negedge clk);
      due = cir_due[5];
      offset = longint'(round) - 12;
      while (cycle < due * StepCycles + offset - 2) @(negedge clk);
      while (!phase_q) @(negedge clk);
      credit_fail_percent = 100;
      traffic_on = 1'b1;
      @(negedge clk);
      @(negedge clk);
      traffic_on = 1'b0;
      while (excess[5] && cycle < due * StepCycles + 4000) @(negedge clk);
      if (excess[5]) error("node 5 still in excess 4,000 cycles after its CIR refill");
      if (last_cir_return_cycle[5] - due * StepCycles > latest) begin
        latest = last_cir_return_cycle[5] - due * StepCycles;
      end
      eligible[5] = 1'b0;
      repeat (20) @(negedge clk);
    end
    credit_fail_percent = 0;
    finish("cir_return_squash", $sformatf(
           "16 CIR returns with a squashed decision swept across the due step, latest %0d cycles",
           latest
           ));
  endtask

  // Long-run rate of backlogged subscribers at each decade, 1,500 B bursts. The
  // long run puts every subscriber at 1 Mb/s or 64 kb/s.
  task automatic case_rate_decades(bit long_run);
    real rates[7] = '{100.0e9, 10.0e9, 1.0e9, 100.0e6, 10.0e6, 1.0e6, 64.0e3};
    real node_rate[Subscribers];
    longint sent_start[Subscribers];
    longint pir_start[Subscribers];
    real low[7];
    real high[7];
    int count;
    longint run_cycles;
    longint cycle_start;
    real worst;
    string detail;
    start(8, SeedRateDecades);
    count = long_run ? Subscribers : 5;
    run_cycles = long_run ? 64'd120_000_000 : 64'd600_000;
    for (int k = 0; k < count; k++) begin
      node_rate[k] = long_run ? rates[5+k%2] : rates[k];
      configure(k, rate_field(100.0e9), rate_field(node_rate[k]), 1500, 1500, TableOk);
    end
    for (int k = 0; k < count; k++) eligible[k] = 1'b1;
    traffic_on = 1'b1;
    repeat (20_000) @(negedge clk);
    cycle_start = cycle;
    for (int k = 0; k < count; k++) begin
      sent_start[k] = sent_bytes[k];
      pir_start[k]  = pir_at(k, step_of(cycle));
    end
    repeat (run_cycles) @(negedge clk);
    traffic_on = 1'b0;
    worst = 0.0;
    foreach (low[r]) begin
      low[r]  = 2.0;
      high[r] = 0.0;
    end
    for (int k = 0; k < count; k++) begin
      real measured;
      measured = bits_per_second(window_rate(k, sent_start[k], pir_start[k]), cycle_start);
      if (measured / node_rate[k] - 1.0 > worst) worst = measured / node_rate[k] - 1.0;
      if (1.0 - measured / node_rate[k] > worst) worst = 1.0 - measured / node_rate[k];
      if (measured > node_rate[k] * 1.01 || measured < node_rate[k] * 0.99) begin
        error($sformatf(
              "rate %0.0f measured %0.1f, step rate %0.1f",
              node_rate[k],
              measured,
              step_bits(
                  pir[k].rate
              )
              ));
      end
      foreach (rates[r]) begin
        if (rates[r] == node_rate[k]) begin
          if (measured / node_rate[k] < low[r]) low[r] = measured / node_rate[k];
          if (measured / node_rate[k] > high[r]) high[r] = measured / node_rate[k];
        end
      end
    end
    detail = "";
    foreach (rates[r]) begin
      if (high[r] > 0.0) begin
        detail = {detail, $sformatf(" %0.0f b/s %0.5f to %0.5f,", rates[r], low[r], high[r])};
      end
    end
    drain();
    finish(long_run ? "rate_decades_long" : "rate_decades", $sformatf(
           "measured/configured%s worst %0.3f%%", detail, worst * 100.0));
  endtask

  // A backlogged node changes rate, and a node on the wheel comes back when its
  // rate is raised.
  task automatic case_rate_change();
    longint sent_start;
    longint pir_start;
    longint cycle_start;
    longint returned_by;
    real measured;
    start(8, SeedRateChange);
    configure(0, rate_field(100.0e9), rate_field(50.0e6), 1500, 1500, TableOk);
    configure(1, rate_field(100.0e9), rate_field(64.0e3), 1500, 1500, TableOk);
    eligible[0] = 1'b1;
    eligible[1] = 1'b1;
    traffic_on  = 1'b1;
    repeat (200_000) @(negedge clk);
    configure(0, rate_field(100.0e9), rate_field(20.0e6), 1500, 1500, TableOk);
    sent_start  = sent_bytes[0];
    cycle_start = cycle;
    pir_start   = pir_at(0, step_of(cycle));
    repeat (600_000) @(negedge clk);
    measured = bits_per_second(window_rate(0, sent_start, pir_start), cycle_start);
    if (measured > 20.0e6 * 1.01 || measured < 20.0e6 * 0.99) begin
      error($sformatf("rate after the change %0.1f", measured));
    end
    if (!waiting[1]) error("the 64 kb/s node is not waiting");
    configure(1, rate_field(100.0e9), rate_field(10.0e9), 1500, 1500, TableOk);
    returned_by = cycle + rewrite_cycles(1) + 200;
    while (waiting[1] && cycle < returned_by) @(negedge clk);
    if (waiting[1]) error("a node on the wheel did not come back after its rate was raised");
    drain();
    settle(20_000);
    finish("rate_change", $sformatf("20 Mb/s after the change measured %0.5f", measured / 20.0e6));
  endtask

  // A subscriber idle for three timestamp wraps comes back with its burst exactly.
  task automatic case_timestamp_wrap();
    longint sent_start;
    int packets;
    start(8, SeedRandomTraffic);
    configure(5, rate_field(100.0e9), rate_field(1.0e6), 1500, 1500, TableOk);
    eligible[5] = 1'b1;
    traffic_on  = 1'b1;
    while (!waiting[5]) @(negedge clk);
    traffic_on  = 1'b0;
    eligible[5] = 1'b0;
    repeat (3 * StampSteps * StepCycles + 1000) @(negedge clk);
    read_node(5);
    if (waiting[5]) error("node still waiting after three wraps");
    sent_start  = sent_bytes[5];
    eligible[5] = 1'b1;
    traffic_on  = 1'b1;
    while (!waiting[5]) @(negedge clk);
    traffic_on = 1'b0;
    packets = int'((sent_bytes[5] - sent_start) / 84);
    if (packets != 18)
      error($sformatf("sent %0d packets of 64 B after the idle time, burst holds 18", packets));
    drain();
    settle(200_000);
    finish("timestamp_wrap", $sformatf("idle %0d steps, then %0d packets", 3 * StampSteps, packets
           ));
  endtask

  // A node waiting on the wheel is rewritten with its own rate at times swept across
  // the last 60 cycles before its due step, so that the write finds its record on the
  // wheel, being moved or in the short-wait list. The wheel asserts that it is sent an
  // expiry only for a record that it holds.
  task automatic case_rewrite_short_wait();
    localparam int Node = 7;
    shaper_rate_t rate;
    longint write_cycles;
    longint started;
    longint due;
    longint target;
    longint latest = 0;
    start(64, SeedRateChange);
    rate = rate_field(1.0e9);
    configure(Node, rate, rate, 1500, 1500, TableOk);
    started = cycle;
    configure(Node, rate, rate, 1500, 1500, TableOk);
    write_cycles = cycle - started;
    length_choice = '{9216};
    for (int round = 0; round < 24; round++) begin
      eligible[Node] = 1'b1;
      traffic_on = 1'b1;
      while (!waiting[Node] && cycle < 40_000_000) @(negedge clk);
      traffic_on = 1'b0;
      eligible[Node] = 1'b0;
      due = pir_due[Node];
      target = due * StepCycles - write_cycles - 60 + 3 * round;
      while (cycle < target) @(negedge clk);
      configure(Node, rate, rate, 1500, 1500, TableOk);
      while (waiting[Node] && cycle < due * StepCycles + 20_000) @(negedge clk);
      if (waiting[Node]) error($sformatf("round %0d: node %0d still waiting", round, Node));
      if (last_return_cycle[Node] - due * StepCycles > latest) begin
        latest = last_return_cycle[Node] - due * StepCycles;
      end
      repeat (20) @(negedge clk);
    end
    finish("rewrite_short_wait", $sformatf(
           "24 rewrites from %0d cycles before the due step on, %0d cycles per write, latest return %0d cycles",
           60, write_cycles, latest));
  endtask

  // Twenty-four subscribers in the excess tier have their CIR records due at one step
  // D, and each is charged again after its record was armed, so that all 24 visits at
  // D find the bucket not positive. A subscriber whose PIR record is due at D + 1 must
  // still come back within the bound, in which those visits are not returns.
  task automatic case_not_positive_visits();
    localparam int Stale = 24;
    localparam int Probe = 24;
    longint due;
    start(64, SeedRandomTraffic);
    for (int s = 0; s < Stale; s++) configure(s, rate_field(10.0e9), '0, 1500, 1500, TableOk);
    configure(Probe, '0, rate_field(10.0e9), 1500, 1500, TableOk);
    // past the allowance that a wait begun soon after a table write gets
    repeat (RewriteSubscriberCycles + 100) @(negedge clk);
    due = (step_of(cycle) + 120) / 4 * 4;
    length_choice = '{64};
    for (int s = 0; s < Stale; s++) begin
      align_cir_due[s] = due;
      eligible[s] = 1'b1;
    end
    traffic_on = 1'b1;
    for (int s = 0; s < Stale; s++) begin
      while (picks[s] < 2 && cycle < 1_000_000) @(negedge clk);
      eligible[s] = 1'b0;
    end
    align_pir_due[Probe] = due + 1;
    eligible[Probe] = 1'b1;
    while (!waiting[Probe] && cycle < 1_000_000) @(negedge clk);
    traffic_on = 1'b0;
    eligible[Probe] = 1'b0;
    for (int s = 0; s < Stale; s++) begin
      if (!excess[s] || cir_due[s] <= due) error($sformatf("subscriber %0d is not stale at step %0d", s, due));
    end
    if (pir_due[Probe] != due + 1) error($sformatf("probe due at step %0d, not %0d", pir_due[Probe], due + 1));
    settle(200_000);
    if (waiting[Probe]) error("the probe never came back");
    finish("not_positive_visits", $sformatf(
           "24 CIR visits at one step that return nothing, PIR return due one step later back after %0d cycles",
           last_return_cycle[Probe] - (due + 1) * StepCycles));
  endtask

  // A waiting subscriber is read at S3 in every slot by picks that never reach the
  // check, as the node scheduler's picks of a stale list entry are, from its spend
  // until its return. Its PIR visit must not be dropped, so it comes back within the
  // bound. Short waits go straight to the short-wait list and long ones to the wheel.
  task automatic case_stale_reads();
    localparam int Node = 9;
    localparam int Rounds = 16;
    longint due;
    longint latest = 0;
    start(64, SeedStaleReads);
    configure(Node, '0, rate_field(10.0e9), 1500, 1500, TableOk);
    for (int round = 0; round < Rounds; round++) begin
      length_choice = (round % 2 == 0) ? '{64} : '{9216};
      eligible[Node] = 1'b1;
      traffic_on = 1'b1;
      while (!waiting[Node] && cycle < 4_000_000) @(negedge clk);
      traffic_on = 1'b0;
      eligible[Node] = 1'b0;
      due = pir_due[Node];
      stale_reader = Node;
      while (waiting[Node] && cycle < due * StepCycles + 20_000) @(negedge clk);
      stale_reader = -1;
      if (waiting[Node]) error($sformatf("round %0d: node %0d still waiting", round, Node));
      if (last_return_cycle[Node] - due * StepCycles > latest) begin
        latest = last_return_cycle[Node] - due * StepCycles;
      end
      repeat (20) @(negedge clk);
    end
    settle(20_000);
    finish("stale_reads", $sformatf(
           "%0d waits read in every slot until their return, latest return %0d cycles", Rounds,
           latest));
  endtask

  // A waiting subscriber is written open and then sent in every other slot, while a
  // second subscriber spends and waits. The write must leave no PIR record behind
  // whose visit the decisions through the written node would drop, and the second
  // subscriber must come back within the bound. Waits of 64 B packets end within 34
  // steps, so the writes, spread over 112 cycles, find the record on the wheel or in
  // the short-wait list, and those of 9,216 B packets find it on the wheel.
  task automatic case_rewrite_then_send();
    localparam int Node = 11;
    localparam int Other = 12;
    localparam int Rounds = 8;
    longint latest = 0;
    start(64, SeedRewriteSend);
    for (int round = 0; round < Rounds; round++) begin
      configure(Node, '0, rate_field(1.0e9), 1500, 1500, TableOk);
      configure(Other, '0, rate_field(10.0e9), 1500, 1500, TableOk);
      repeat (RewriteSubscriberCycles + 100) @(negedge clk);
      length_choice = (round % 2 == 0) ? '{64} : '{9216};
      eligible[Node] = 1'b1;
      traffic_on = 1'b1;
      while (!waiting[Node] && cycle < 40_000_000) @(negedge clk);
      eligible[Node] = 1'b0;
      repeat (16 * round) @(negedge clk);
      configure(Node, '0, '0, 1500, 1500, TableOk);
      length_choice = '{64};
      eligible[Node] = 1'b1;
      eligible[Other] = 1'b1;
      while (!waiting[Other] && cycle < 40_000_000) @(negedge clk);
      eligible[Other] = 1'b0;
      while ((waiting[Node] || waiting[Other]) && cycle < 40_000_000) @(negedge clk);
      repeat (2_000) @(negedge clk);
      traffic_on = 1'b0;
      eligible[Node] = 1'b0;
      if (last_return_cycle[Other] - pir_due[Other] * StepCycles > latest) begin
        latest = last_return_cycle[Other] - pir_due[Other] * StepCycles;
      end
    end
    settle(20_000);
    finish("rewrite_then_send", $sformatf(
           "%0d waiting nodes written open and sent, latest return of the other node %0d cycles",
           Rounds, latest));
  endtask

  // Twenty-four subscribers with CIR at twice the PIR rate and half the burst each
  // spend CIR with a 2,500 B charge and PIR with a 2,000 B charge six steps later, so
  // that both buckets turn positive at one step. The CIR record is visited while PIR
  // waits and unlinked, so the PIR visit makes both returns in one entry of two events.
  // Those returns come at about four per step for six steps, and each must be within
  // its bound, as must the CIR return of an idle subscriber in excess due one step
  // after the last of them.
  task automatic case_cir_pir_same_step();
    localparam int Pairs = 24;
    localparam int Probe = 30;
    longint due;
    start(64, SeedSameStep);
    for (int s = 0; s < Pairs; s++) begin
      configure(s, rate_field(2.0e9), rate_field(1.0e9), 1500, 3000, TableOk);
    end
    configure(Probe, rate_field(1.0e9), '0, 1500, 1500, TableOk);
    // past the allowance that a wait begun soon after a table write gets
    repeat (RewriteSubscriberCycles + 100) @(negedge clk);
    for (int s = 0; s < Pairs; s++) begin
      next_lengths[s] = '{2500 - Overhead, 2000 - Overhead};
      eligible[s] = 1'b1;
    end
    traffic_on = 1'b1;
    for (int s = 0; s < Pairs; s++) begin
      while (picks[s] < 2 && cycle < 1_000_000) @(negedge clk);
      eligible[s] = 1'b0;
    end
    // the last charges are applied at S6
    repeat (10) @(negedge clk);
    due = 0;
    for (int s = 0; s < Pairs; s++) begin
      if (!waiting[s] || !excess[s] || pir_due[s] != cir_due[s]) begin
        error($sformatf("subscriber %0d is not due for both buckets at one step", s));
      end
      if (pir_due[s] + 1 > due) due = pir_due[s] + 1;
    end
    align_cir_due[Probe] = due;
    eligible[Probe] = 1'b1;
    while (picks[Probe] < 1 && cycle < 1_000_000) @(negedge clk);
    traffic_on = 1'b0;
    eligible[Probe] = 1'b0;
    repeat (10) @(negedge clk);
    if (!excess[Probe] || cir_due[Probe] != due) error($sformatf("probe not due at step %0d", due));
    settle(200_000);
    if (excess[Probe]) error("the probe never came back");
    for (int s = 0; s < Pairs; s++) begin
      if (excess[s] || waiting[s]) error($sformatf("subscriber %0d never came back", s));
    end
    finish("cir_pir_same_step", $sformatf(
           "%0d nodes due for both buckets at one step, CIR return due one step later back after %0d cycles",
           Pairs, last_cir_return_cycle[Probe] - due * StepCycles));
  endtask

  // A subscriber in excess with its CIR record on the wheel is written with its CIR
  // open, so its CIR bucket is positive at the write. The write must return nothing and
  // leave the return to the visit of the expired record, within W, so that no CIR
  // record stays linked for a node back in the committed tier. Rounds alternate with
  // the same write of a subscriber that waits for PIR with its PIR written open.
  task automatic case_cir_rewrite_open();
    localparam int Node = 13;
    localparam int Rounds = 8;
    longint latest = 0;
    longint started;
    start(64, SeedCirRewrite);
    for (int round = 0; round < Rounds; round++) begin
      bit pir_side;
      pir_side = round % 2 == 1;
      if (pir_side) configure(Node, '0, rate_field(1.0e9), 1500, 1500, TableOk);
      else configure(Node, rate_field(1.0e9), '0, 1500, 1500, TableOk);
      repeat (RewriteSubscriberCycles + 100) @(negedge clk);
      length_choice = '{9216};
      eligible[Node] = 1'b1;
      traffic_on = 1'b1;
      while (!(pir_side ? waiting[Node] : excess[Node]) && cycle < 40_000_000) @(negedge clk);
      traffic_on = 1'b0;
      eligible[Node] = 1'b0;
      repeat (100 + 37 * round) @(negedge clk);
      started = cycle;
      configure(Node, '0, '0, 1500, 1500, TableOk);
      while ((waiting[Node] || excess[Node]) && cycle < started + 40_000) @(negedge clk);
      if (waiting[Node] || excess[Node]) error($sformatf("round %0d: node %0d not back", round, Node));
      if (cycle - started > latest) latest = cycle - started;
    end
    settle(20_000);
    finish("cir_rewrite_open", $sformatf(
           "%0d nodes in excess or waiting written open, latest return %0d cycles after the write",
           Rounds, latest));
  endtask

  // Every subscriber waits, the node scheduler takes no event, so the event FIFO and
  // the short-wait list fill while the wheel's walk offers moves. A single write of a
  // waiting node queues an out-of-turn walk. Under the batch hold three more waiting
  // nodes are written, as the entries of one commit, and each must end within the
  // shaper write time of a commit. Once the hold drops every node must return within
  // the rewrite allowance of a batch entry counted from the end of the hold.
  task automatic case_batch_crowded_walk();
    localparam int Written = 4;
    int written[Written];
    longint hold_start;
    longint hold_end;
    longint longest;
    int found;
    int fifo_most;
    bit held_seen;
    start(64, SeedBatchWalk);
    for (int s = 0; s < Subscribers; s++) configure(s, '0, rate_field(1.0e9), 1 << 20, 1500, TableOk);
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_choice = '{9216};
    ready_percent = 0;
    traffic_on = 1'b1;
    while (waits_now < Subscribers && cycle < 200_000) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b0;
    drain();

    // wait for the returns to fill the FIFO and the list while the walk offers moves
    fifo_most = 0;
    held_seen = 1'b0;
    while (!held_seen && cycle < 400_000) begin
      @(negedge clk);
      if (int'(dut.u_subscriber.fifo_count) > fifo_most) fifo_most = int'(dut.u_subscriber.fifo_count);
      held_seen = fifo_most >= 24 && &dut.u_subscriber.gen_returns.u_returns.u_short.valid_q
          && dut.u_subscriber.gen_returns.u_returns.u_wheel.move_valid_o;
    end
    if (!held_seen) error("the short-wait list never filled while the walk offered a move");
    repeat (200) @(negedge clk);

    // the highest-numbered waiting nodes, whose records the walk has not reached
    found = 0;
    for (int s = Subscribers - 1; s >= 0 && found < Written; s--) begin
      if (waiting[s]) begin
        written[found] = s;
        found++;
      end
    end
    if (found < Written) error($sformatf("only %0d waiting nodes to write", found));
    table_limit = 4 * BatchWriteCycles;
    configure(written[0], '0, rate_field(10.0e9), 1 << 20, 1500, TableOk);

    control.batch_hold = 1'b1;
    hold_start = cycle;
    longest = 0;
    for (int k = 1; k < found; k++) begin
      longint took;
      configure(written[k], '0, rate_field(10.0e9), 1 << 20, 1500, TableOk);
      took = cycle - table_started - 6;
      if (took > longest) longest = took;
    end
    if (longest > BatchWriteCycles) begin
      error($sformatf("a shaper write under the batch hold took %0d cycles", longest));
    end
    control.batch_hold = 1'b0;
    hold_end = cycle;
    table_limit = 0;
    for (int k = 1; k < found; k++) begin
      slack_cycles[written[k]] = RewriteBatchCycles + rewrite_cycles(written[k]) + (hold_end - hold_start);
    end

    ready_percent = 100;
    settle(400_000);
    finish("batch_crowded_walk", $sformatf(
           "event FIFO at %0d, longest shaper write under the hold %0d cycles, latest return %0d cycles",
           fifo_most, longest, max_lateness));
  endtask

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("CASE=%s", only_case)) only_case = "";
    void'($value$plusargs("TRACE=%d", trace_node));
    if ($test$plusargs("long")) begin
      watchdog_limit = LongWatchdogCycles;
      case_rate_decades(1'b1);
    end else begin
      if (selected("open_reset")) case_open_reset();
      if (selected("refused_values")) case_refused_values();
      if (selected("random_traffic")) case_random_traffic();
      if (selected("exact_check")) case_exact_check();
      if (selected("fine_refill")) case_fine_refill();
      if (selected("tick_change")) case_tick_change();
      if (selected("spend_both")) case_spend_both();
      if (selected("full_wheel")) case_full_wheel();
      if (selected("wheel_order")) case_wheel_order();
      if (selected("wheel_reads")) case_wheel_reads();
      if (selected("refresh_meets_wheel")) case_refresh_meets_wheel();
      if (selected("cir_return_squash")) case_cir_return_squash();
      if (selected("event_queue_full")) case_event_queue_full();
      if (selected("rate_decades")) case_rate_decades(1'b0);
      if (selected("rate_change")) case_rate_change();
      if (selected("timestamp_wrap")) case_timestamp_wrap();
      if (selected("rewrite_short_wait")) case_rewrite_short_wait();
      if (selected("not_positive_visits")) case_not_positive_visits();
      if (selected("batch_crowded_walk")) case_batch_crowded_walk();
      if (selected("stale_reads")) case_stale_reads();
      if (selected("rewrite_then_send")) case_rewrite_then_send();
      if (selected("cir_pir_same_step")) case_cir_pir_same_step();
      if (selected("cir_rewrite_open")) case_cir_rewrite_open();
      if (passed + failed == 0) begin
        $display("shaper: no case named %s", only_case);
        failed++;
      end
    end
    $display("shaper: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
