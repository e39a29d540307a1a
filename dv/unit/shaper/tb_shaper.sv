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
      InFifoDepth: 4
  };

  localparam int Subscribers = ShaperCfg.NumSubscribers;
  localparam int Groups = ShaperCfg.NumGroups;
  localparam int Ports = ShaperCfg.NumPorts;
  localparam int Nodes = Subscribers + Groups + Ports;  // table 11 order
  localparam int Overhead = 20;
  localparam longint Unit = 64'sd1 <<< 32;
  localparam longint BurstMaxUnits = 64'sd1 <<< 52;
  localparam longint Floor = -BurstMaxUnits;
  localparam real ClockHz = 400.0e6;
  localparam longint WatchdogCycles = 80_000_000;
  localparam longint LongWatchdogCycles = 160_000_000;  // the 120 million cycle rate run
  localparam int ReturnSlackCycles = 200;
  localparam int WheelTicks = 256;
  localparam int ReturnTicks = 128;  // return level in ticks of PIR, when the events back up

  // SEEDS
  localparam int unsigned SeedRandomTraffic = 32'h5a9e_0001;
  localparam int unsigned SeedRateDecades = 32'h5a9e_0002;
  localparam int unsigned SeedRateChange = 32'h5a9e_0003;
  localparam int unsigned SeedReturnLevel = 32'h5a9e_0004;

  // CLOCK, RESET AND PHASE
  logic   clk = 1'b0;
  logic   rst_n;
  logic   phase_q;
  longint cycle;  // rising edges since reset release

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
      .event_valid_o    (event_valid),
      .event_o          (event_info),
      .event_ready_i    (event_ready),
      .port_o           (port_levels)
  );

  // RESULTS
  int passed = 0;
  int failed = 0;
  int errors = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("shaper: error at cycle %0d: %s", cycle, text);
  endfunction

  // BUCKET MODEL
  // Exact arithmetic in 2^-32 B, with unwrapped ticks.
  longint tick_cycles;
  longint cir_value[Nodes];
  longint pir_value[Nodes];
  longint stamp[Nodes];
  longint cir_rate[Nodes];
  longint pir_rate[Nodes];
  longint cir_burst[Nodes];
  longint pir_burst[Nodes];
  bit waiting[Nodes];  // PirSpent seen, no PirReturn yet
  bit excess[Nodes];  // CirSpent seen, no CirReturn yet
  bit spend_due[Nodes];  // a charge left PIR not positive and its event is awaited
  longint due_tick[Nodes];
  longint due_cycle[Nodes];  // start of the due tick, or the refusal of a node still positive
  bit level_armed[Nodes];  // record placed at the return level
  longint level_returns;
  longint slack_ticks[Nodes];  // a raised rate can leave a return behind an older record
  longint sent_bytes[Nodes];
  longint first_spend_tick[Nodes];
  longint last_return_cycle[Nodes];
  longint last_cir_return_cycle[Nodes];
  longint max_lateness;
  int waits_now;
  int waits_most;
  longint return_cycle_log[$];
  longint return_due_log[$];

  function automatic longint tick_of(longint at_cycle);
    return at_cycle / tick_cycles;
  endfunction

  function automatic longint refill(longint value, longint rate, longint burst, longint elapsed);
    longint base;
    base = value < Floor ? Floor : value;
    if (elapsed < 0) elapsed = 0;
    if (rate != 0 && elapsed > (4 * BurstMaxUnits) / rate) return burst;
    return (base + rate * elapsed > burst) ? burst : base + rate * elapsed;
  endfunction

  function automatic longint pir_at(int node, longint at_tick);
    return refill(pir_value[node], pir_rate[node], pir_burst[node], at_tick - stamp[node]);
  endfunction

  function automatic longint cir_at(int node, longint at_tick);
    return refill(cir_value[node], cir_rate[node], cir_burst[node], at_tick - stamp[node]);
  endfunction

  function automatic longint floor_bytes(longint value);
    return value >>> 32;
  endfunction

  function automatic longint rate_units(shaper_rate_t rate);
    return longint'(rate.mantissa) <<< (rate.exponent + 8);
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

  function automatic real rate_bits(longint units_per_tick);
    return real'(units_per_tick) / real'(Unit) * 8.0 * ClockHz / real'(tick_cycles);
  endfunction

  function automatic void model_reset();
    for (int n = 0; n < Nodes; n++) begin
      cir_value[n] = BurstMaxUnits;
      pir_value[n] = BurstMaxUnits;
      stamp[n] = 0;
      cir_rate[n] = longint'(4095) <<< 39;
      pir_rate[n] = longint'(4095) <<< 39;
      cir_burst[n] = BurstMaxUnits;
      pir_burst[n] = BurstMaxUnits;
      waiting[n] = 1'b0;
      level_armed[n] = 1'b0;
      excess[n] = 1'b0;
      spend_due[n] = 1'b0;
      due_tick[n] = 0;
      slack_ticks[n] = 0;
      sent_bytes[n] = 0;
      first_spend_tick[n] = -1;
      last_return_cycle[n] = 0;
    end
    max_lateness = 0;
    level_returns = 0;
    waits_now = 0;
    waits_most = 0;
    return_cycle_log.delete();
    return_due_log.delete();
  endfunction

  // Charge of one committed decision to one node.
  function automatic void model_charge(int node, longint at_tick, int charge_bytes, bit check_send);
    longint cir_before;
    longint pir_before;
    cir_before = cir_at(node, at_tick);
    pir_before = pir_at(node, at_tick);
    if (check_send && pir_before <= 0) begin
      error($sformatf("node %0d sent with PIR %0d", node, pir_before));
    end
    cir_value[node] = cir_before - longint'(charge_bytes) * Unit;
    pir_value[node] = pir_before - longint'(charge_bytes) * Unit;
    stamp[node] = at_tick;
    sent_bytes[node] += charge_bytes;
    if (pir_value[node] <= 0 && node < Subscribers + Groups) begin
      spend_due[node] = 1'b1;
      if (first_spend_tick[node] < 0) first_spend_tick[node] = at_tick;
    end
  endfunction

  // First tick at which a spent PIR bucket is positive again, or above its return
  // level when the record was placed there.
  function automatic longint pir_due(int node);
    longint base;
    base = pir_value[node] < Floor ? Floor : pir_value[node];
    return stamp[node] + (level_of(node) - base) / pir_rate[node] + 1;
  endfunction

  function automatic longint level_of(int node);
    longint level;
    if (!level_armed[node]) return 0;
    level = pir_rate[node] * ReturnTicks;
    return level < pir_burst[node] / 2 ? level : pir_burst[node] / 2;
  endfunction

  // Service slots that a level loses to a full event FIFO, counted up to the start
  // of each tick. Each one adds two cycles to the lateness bound.
  localparam int FullLogTicks = 4096;
  longint full_slots[2];
  longint full_at_tick[2][FullLogTicks];

  always @(posedge clk) begin
    if (!rst_n) begin
      full_slots = '{0, 0};
    end else begin
      if (cycle % tick_cycles == 0) begin
        full_at_tick[0][tick_of(cycle)%FullLogTicks] = full_slots[0];
        full_at_tick[1][tick_of(cycle)%FullLogTicks] = full_slots[1];
      end
      if (!phase_q && dut.u_subscriber.init_done_q && !dut.u_subscriber.fifo_room) full_slots[0]++;
      if (!phase_q && dut.u_group.init_done_q && !dut.u_group.fifo_room) full_slots[1]++;
    end
  end

  function automatic longint full_since(int node, longint at_tick);
    int level;
    level = node < Subscribers ? 0 : 1;
    if (at_tick < 0 || tick_of(cycle) - at_tick >= FullLogTicks) return 0;
    return full_slots[level] - full_at_tick[level][at_tick%FullLogTicks];
  endfunction

  // A charge that spends PIR while the event FIFO backs up arms its record at the
  // return level. The bench learns of it at the arm, ahead of the PirSpent but
  // possibly after a younger decision through the node was refused.
  function automatic void arm_at_level(int node);
    level_armed[node] = 1'b1;
    if (waiting[node]) begin
      due_tick[node]  = pir_due(node);
      due_cycle[node] = due_tick[node] * tick_cycles;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && dut.u_subscriber.arm && !dut.u_subscriber.arm_cir
        && dut.u_subscriber.spend_level != 0) begin
      arm_at_level(int'(dut.u_subscriber.op5.node));
    end
    if (rst_n && dut.u_group.arm && !dut.u_group.arm_cir && dut.u_group.spend_level != 0) begin
      arm_at_level(Subscribers + int'(dut.u_group.op5.node));
    end
  end

  // DECISION PIPELINE MODEL
  typedef struct {
    bit valid;
    bit send;
    bit killed;
    bit passed;
    int subscriber;
    int group;
    int port;
    int length;
    longint at_tick;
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
  int credit_fail_percent;
  int idle_percent;
  int ready_percent;
  int pick_pointer;
  bit eligible[Subscribers];
  longint decisions;
  longint squashes;
  longint event_count[4];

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

  function automatic void kill_younger(decision_t failed_decision, bit credit);
    decision_t younger[1];
    younger[0] = stage3;
    for (int k = 0; k < 1; k++) begin
      if (younger[k].valid && ((!failed_decision.sub_ok && younger[k].subscriber == failed_decision.subscriber)
          || (!failed_decision.group_ok && younger[k].group == failed_decision.group)
          || ((!failed_decision.port_ok || credit) && younger[k].port == failed_decision.port))) begin
        younger[k].killed = 1'b1;
      end
    end
    stage3 = younger[0];
  endfunction

  // Wheel records due at or before a tick and still waiting when it began, two per
  // node, for the lateness bound.
  function automatic longint records_due_by(longint at_tick);
    longint count;
    count = 0;
    for (int n = 0; n < Subscribers + Groups; n++) begin
      if (waiting[n] && due_tick[n] <= at_tick) count += 2;
    end
    foreach (return_cycle_log[k]) begin
      if (return_due_log[k] <= at_tick && return_cycle_log[k] >= at_tick * tick_cycles) count += 2;
    end
    return count;
  endfunction

  // The node scheduler puts a node on the wheel at a PirSpent or when its check
  // was low in a squashed decision.
  // A refused node still positive is due at once, and one spent by a charge at the
  // tick its bucket turns positive.
  function automatic void start_wait(int node, bit refused);
    bit positive;
    if (waiting[node]) return;
    positive = refused && pir_at(node, tick_of(cycle)) > 0;
    waiting[node] = 1'b1;
    due_tick[node] = positive ? tick_of(cycle) : pir_due(node);
    due_cycle[node] = positive ? cycle : due_tick[node] * tick_cycles;
    slack_ticks[node] = 0;
    waits_now++;
    if (waits_now > waits_most) waits_most = waits_now;
  endfunction

  task automatic handle_event(shaper_event_t info);
    int node;
    longint now_tick;
    node = info.level == LevelSubscriber ? int'(info.node) : Subscribers + int'(info.node);
    event_count[info.kind]++;
    now_tick = tick_of(cycle);
    unique case (info.kind)
      ShaperPirSpent: begin
        // A younger decision checked after the next tick's refill can still be sent
        // before this event arrives, so the model's bucket may be positive again.
        if (spend_due[node]) begin
          spend_due[node] = 1'b0;
          start_wait(node, 1'b0);
        end else if (!waiting[node]) begin
          error($sformatf("PirSpent for node %0d without a spending charge or a refused check", node
                ));
        end
      end
      ShaperCirSpent: begin
        if (excess[node]) error($sformatf("second CirSpent for node %0d", node));
        excess[node] = 1'b1;
      end
      ShaperPirReturn: begin
        longint lateness;
        longint bound;
        if (!waiting[node]) error($sformatf("PirReturn for node %0d that is not waiting", node));
        if (pir_at(node, now_tick) <= 0)
          error($sformatf("PirReturn for node %0d before its bucket is positive", node));
        lateness = cycle - due_cycle[node];
        bound = 4 * records_due_by(due_tick[node]) + ReturnSlackCycles +
            slack_ticks[node] * tick_cycles + 2 * full_since(node, due_tick[node]);
        if (lateness > bound) begin
          error($sformatf(
                "PirReturn for node %0d late by %0d cycles, bound %0d", node, lateness, bound));
        end
        if (lateness > max_lateness) max_lateness = lateness;
        if (level_armed[node]) level_returns++;
        level_armed[node] = 1'b0;
        waiting[node] = 1'b0;
        last_return_cycle[node] = cycle;
        return_cycle_log.push_back(cycle);
        return_due_log.push_back(due_tick[node]);
        waits_now--;
      end
      ShaperCirReturn: begin
        longint bound;
        longint late_tick;
        if (!excess[node]) error($sformatf("CirReturn for node %0d not in excess", node));
        if (cir_at(node, now_tick) <= 0)
          error($sformatf("CirReturn for node %0d before its bucket is positive", node));
        // A node not waiting for PIR returns by the wheel bound after the first tick
        // of a positive CIR bucket, unless a charge since then restarts the count.
        bound = 4 * records_due_by(now_tick) + ReturnSlackCycles;
        late_tick = tick_of(cycle - bound) - 1;
        if (!waiting[node] && cycle > bound + tick_cycles && stamp[node] <= late_tick
            && cir_at(node, late_tick) > 0) begin
          error($sformatf("CirReturn for node %0d later than %0d cycles", node, bound));
        end
        excess[node] = 1'b0;
        last_cir_return_cycle[node] = cycle;
      end
      default: error("unknown event");
    endcase
  endtask

  // One step per falling edge: phase 0 checks and commits, phase 1 squashes,
  // issues and advances the pipeline. stage3 holds the decision in S4, stage4
  // the one in S5 and stage5 the one in S6.
  always @(negedge clk) begin
    if (!rst_n) begin
      s3_valid = 1'b0;
      check_valid = 1'b0;
      s5_squash = 1'b0;
      commit_valid = 1'b0;
      event_ready = 1'b0;
    end else if (!phase_q) begin
      // S5 CHECK
      check_valid = stage4.valid && stage4.send && !stage4.killed;
      check = '0;
      check.subscriber = subscriber_t'(stage4.subscriber);
      check.group = group_t'(stage4.group);
      check.port = port_t'(stage4.port);
      check.length = length_t'(stage4.length);
      #0.25;
      stage4.sub_ok = ok.subscriber_ok;
      stage4.group_ok = ok.group_ok;
      stage4.port_ok = ok.port_ok;

      // S6 COMMIT
      commit_valid = stage5.valid && stage5.passed;
      commit = '0;
      commit.kind = DecSend;
      commit.subscriber = subscriber_t'(stage5.subscriber);
      commit.group = group_t'(stage5.group);
      commit.port = port_t'(stage5.port);
      commit.length = length_t'(stage5.length);
      if (commit_valid) begin
        model_charge(stage5.subscriber, stage5.at_tick, stage5.length + Overhead, 1'b1);
        model_charge(Subscribers + stage5.group, stage5.at_tick, stage5.length + Overhead, 1'b1);
        model_charge(Subscribers + Groups + stage5.port, stage5.at_tick, stage5.length + Overhead,
                     1'b1);
      end
      s3_valid = 1'b0;
      s5_squash = 1'b0;
      event_ready = 1'b0;
    end else begin
      bit squash;
      bit credit;
      check_valid  = 1'b0;
      commit_valid = 1'b0;

      // EVENTS
      event_ready  = $urandom_range(99) < ready_percent;
      if (event_valid && event_ready) handle_event(event_info);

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
          if (!stage4.sub_ok) start_wait(stage4.subscriber, 1'b1);
          if (!stage4.group_ok) start_wait(Subscribers + stage4.group, 1'b1);
        end
        stage4.passed = !squash;
      end
      s5_squash = squash;

      // S3 ISSUE
      stage5 = stage4;
      stage4 = stage3;
      stage4.valid = stage3.valid && !stage3.killed;
      stage3 = '{valid: 1'b0, default: 0};
      if (traffic_on && !squash && $urandom_range(99) >= idle_percent) begin
        int subscriber;
        subscriber = pick_subscriber();
        if (subscriber >= 0) begin
          stage3.valid = 1'b1;
          stage3.send = 1'b1;
          stage3.subscriber = subscriber;
          stage3.group = group_of(subscriber);
          stage3.port = port_of(subscriber);
          stage3.length = $urandom_range(length_max, length_min);
          stage3.at_tick = tick_of(cycle);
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
  task automatic table_command(input bit write, input int index, input shaper_entry_t entry,
                               output table_status_e status, output shaper_entry_t answer);
    @(negedge clk);
    table_req_valid = 1'b1;
    table_req = '0;
    table_req.table_id = TableShaper;
    table_req.index = TableIndexWidth'(index);
    table_req.write = write;
    table_req.data = TableDataWidth'(entry);
    @(negedge clk);
    table_req_valid = 1'b0;
    while (!table_rsp_valid) @(negedge clk);
    status = table_rsp.status;
    answer = shaper_entry_t'(table_rsp.data[$bits(shaper_entry_t)-1:0]);
  endtask

  // The op that applies a command reads the entry six cycles before the answer,
  // which fixes the tick of the settle.
  function automatic longint command_tick();
    return tick_of(cycle - 6);
  endfunction

  task automatic check_readback(int node, shaper_entry_t answer, longint at_tick);
    if (longint'(answer.pir_bucket) != floor_bytes(
            pir_at(node, at_tick)
        ) || longint'(answer.cir_bucket) != floor_bytes(
            cir_at(node, at_tick)
        )) begin
      error($sformatf(
            "node %0d reads CIR %0d PIR %0d, model %0d %0d",
            node,
            answer.cir_bucket,
            answer.pir_bucket,
            floor_bytes(
                cir_at(node, at_tick)
            ),
            floor_bytes(
                pir_at(node, at_tick)
            )
            ));
    end
  endtask

  task automatic read_node(int node);
    table_status_e status;
    shaper_entry_t answer;
    table_command(1'b0, node, '0, status, answer);
    if (status != TableOk) error($sformatf("read of node %0d gave status %0d", node, status));
    check_readback(node, answer, command_tick());
  endtask

  task automatic configure(int node, shaper_rate_t cir, shaper_rate_t pir, int cbs, int pbs,
                           table_status_e expected);
    table_status_e status;
    shaper_entry_t entry;
    shaper_entry_t answer;
    longint at_tick;
    entry = '0;
    entry.cir = cir;
    entry.pir = pir;
    entry.cbs = ShaperBurstWidth'(cbs);
    entry.pbs = ShaperBurstWidth'(pbs);
    table_command(1'b1, node, entry, status, answer);
    if (status != expected) begin
      error($sformatf("write of node %0d gave status %0d, expected %0d", node, status, expected));
    end
    if (status == TableOk) begin
      at_tick = command_tick();
      cir_value[node] = cir_at(node, at_tick);
      pir_value[node] = pir_at(node, at_tick);
      if (cir_value[node] > longint'(cbs) * Unit && cir_burst[node] > longint'(cbs) * Unit) begin
        cir_value[node] = longint'(cbs) * Unit;
      end
      if (pir_value[node] > longint'(pbs) * Unit && pir_burst[node] > longint'(pbs) * Unit) begin
        pir_value[node] = longint'(pbs) * Unit;
      end
      stamp[node] = at_tick;
      cir_rate[node] = rate_units(cir);
      pir_rate[node] = rate_units(pir);
      cir_burst[node] = longint'(cbs) * Unit;
      pir_burst[node] = longint'(pbs) * Unit;
      check_readback(node, answer, at_tick);
      // The command examines a waiting node at once, and any later record is due
      // when the bucket turns positive.
      if (waiting[node] && level_armed[node] && pir_value[node] > 0) begin
        due_tick[node]  = at_tick;
        due_cycle[node] = cycle;
      end
      level_armed[node] = 1'b0;
      if (waiting[node] && pir_value[node] <= 0) begin
        if (pir_due(node) < due_tick[node]) slack_ticks[node] = WheelTicks;
        due_tick[node]  = pir_due(node);
        due_cycle[node] = due_tick[node] * tick_cycles;
      end
    end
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
    traffic_on = 1'b0;
    length_min = 64;
    length_max = 64;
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
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    repeat (40) @(negedge clk);
  endtask

  task automatic finish(string name, string detail);
    for (int n = 0; n < Subscribers + Groups; n++) begin
      if (spend_due[n]) error($sformatf("node %0d never raised PirSpent", n));
    end
    if (errors == 0) begin
      passed++;
      $display("shaper: %s passed (%s)", name, detail);
    end else begin
      failed++;
      $display("shaper: %s FAILED (%0d errors)", name, errors);
    end
  endtask

  // CASES
  task automatic case_open_reset();
    start(64, SeedRandomTraffic);
    for (int n = 0; n < Nodes; n += 13) read_node(n);
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_min = 64;
    length_max = 9216;
    traffic_on = 1'b1;
    repeat (4000) @(negedge clk);
    drain();
    if (squashes != 0) error($sformatf("%0d squashes with every shaper open", squashes));
    finish("open_reset", $sformatf("%0d decisions, no squash", decisions));
  endtask

  task automatic case_refused_values();
    shaper_rate_t good;
    start(64, SeedRandomTraffic);
    good = rate_field(10.0e6);
    configure(3, good, good, 1499, 1500, TableBadValue);
    configure(3, good, good, 1500, (1 << 20) + 1, TableBadValue);
    configure(3, '{exponent: 5'd20, mantissa: 12'd2047}, good, 1500, 1500, TableBadValue);
    configure(3, good, rate_field(110.0e9), 1500, 1500, TableBadValue);
    configure(3, rate_field(60.0e3), good, 1500, 1500, TableBadValue);
    configure(3, rate_field(64.0e3), rate_field(100.0e9), 1500, 1 << 20, TableOk);
    read_node(3);
    finish("refused_values", "bursts and rates outside the range refused");
  endtask

  // Random rates and bursts, mixed lengths, credit squashes and a slow event
  // consumer, checked charge by charge against the model.
  task automatic case_random_traffic();
    start(8, SeedRandomTraffic);
    for (int n = 0; n < Subscribers + Groups; n++) begin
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
    repeat (20000) @(negedge clk);
    finish("random_traffic", $sformatf(
           "%0d decisions, %0d squashes, events PIR %0d/%0d CIR %0d/%0d, latest return %0d cycles",
           decisions,
           squashes,
           event_count[ShaperPirSpent],
           event_count[ShaperPirReturn],
           event_count[ShaperCirSpent],
           event_count[ShaperCirReturn],
           max_lateness
           ));
  endtask

  // Every subscriber spends its PIR in the same tick and waits for the same tick.
  task automatic case_full_wheel();
    start(2000, SeedRandomTraffic);
    for (int s = 0; s < Subscribers; s++) begin
      configure(s, rate_field(1.0e9), rate_field(1.0e9), 1 << 20, 1500, TableOk);
    end
    while (cycle % tick_cycles > 10) @(negedge clk);
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_min = 9216;
    length_max = 9216;
    traffic_on = 1'b1;
    repeat (2 * Subscribers + 20) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b0;
    while (waits_now != 0 && cycle < 200 * tick_cycles) @(negedge clk);
    if (waits_now != 0) error($sformatf("%0d nodes never returned", waits_now));
    if (waits_most != Subscribers) error($sformatf("only %0d nodes waited at once", waits_most));
    finish("full_wheel", $sformatf(
           "%0d nodes, latest return %0d cycles, bound %0d",
           Subscribers,
           max_lateness,
           4 * 2 * Subscribers + ReturnSlackCycles
           ));
  endtask

  // Nodes with waits from one tick to past the horizon return in due order.
  task automatic case_wheel_order();
    longint order_cycle[8];
    start(8, SeedRandomTraffic);
    for (int s = 0; s < 8; s++) begin
      configure(s, rate_field(100.0e9), rate_field(80.0e9 / (1 << s)), 1500, 1500, TableOk);
    end
    for (int s = 0; s < 8; s++) eligible[s] = 1'b1;
    length_min = 9216;
    length_max = 9216;
    traffic_on = 1'b1;
    repeat (40) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < 8; s++) eligible[s] = 1'b0;
    while (waits_now != 0 && cycle < 400_000) @(negedge clk);
    if (waits_now != 0) error($sformatf("%0d nodes never returned", waits_now));
    for (int s = 0; s < 8; s++) order_cycle[s] = last_return_cycle[s];
    for (int s = 1; s < 8; s++) begin
      if (order_cycle[s] < order_cycle[s-1])
        error($sformatf("node %0d returned before node %0d", s, s - 1));
    end
    finish("wheel_order", $sformatf(
           "waits up to %0d ticks, latest return %0d cycles",
           due_tick[7] - first_spend_tick[7],
           max_lateness
           ));
  endtask

  // A node is read back to back while it waits, so that table commands meet its
  // own wheel visits, in rounds of one spend and one return. Each packet spends
  // both buckets, so both of its wheel records fall due in the same tick. The long
  // tick makes a missed visit cost a whole tick, far past the lateness bound.
  task automatic case_wheel_reads();
    int rounds;
    start(2000, SeedRandomTraffic);
    configure(5, rate_field(2.0e9), rate_field(2.0e9), 1500, 1500, TableOk);
    length_min = 9216;
    length_max = 9216;
    for (rounds = 0; rounds < 24; rounds++) begin
      eligible[5] = 1'b1;
      traffic_on = 1'b1;
      while (!waiting[5] && cycle < 2_000_000) @(negedge clk);
      traffic_on = 1'b0;
      eligible[5] = 1'b0;
      while (waiting[5] && cycle < 2_000_000) read_node(5);
    end
    if (waits_now != 0) error($sformatf("%0d nodes never returned", waits_now));
    finish("wheel_reads", $sformatf("%0d returns under reads, latest return %0d cycles", rounds,
                                    max_lateness));
  endtask

  // Every group waits on the wheel at TICK 1024, which is also the period of the
  // refresh sweep over the eight groups, so the same group is refreshed in a
  // service slot at every tick boundary, next to the wheel visits of that tick.
  task automatic case_refresh_meets_wheel();
    start(1024, SeedRandomTraffic);
    for (int g = 0; g < Groups; g++) begin
      configure(Subscribers + g, rate_field(1.0e9), rate_field(1.0e9), 1500, 1500, TableOk);
    end
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_min = 9216;
    length_max = 9216;
    traffic_on = 1'b1;
    repeat (200) @(negedge clk);
    traffic_on = 1'b0;
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b0;
    while (waits_now != 0 && cycle < 2_000_000) @(negedge clk);
    if (waits_now != 0) error($sformatf("%0d nodes never returned", waits_now));
    finish("refresh_meets_wheel", $sformatf("%0d nodes waited at once, latest return %0d cycles",
                                            waits_most, max_lateness));
  endtask

  // A node in the excess tier meets one decision squashed for credit next to its
  // CIR wheel visit, at offsets swept across the tick boundary. Only a decision
  // that reads the node while the visit is in flight may drop it, so a decision
  // that leaves before the visit must not delay the return.
  function automatic longint cir_due(int node);
    longint base;
    base = cir_value[node] < Floor ? Floor : cir_value[node];
    return stamp[node] + (-base) / cir_rate[node] + 1;
  endfunction

  task automatic case_cir_return_squash();
    longint due;
    longint offset;
    longint lateness;
    longint bound;
    longint latest = 0;
    start(2000, SeedRandomTraffic);
    configure(5, rate_field(1.0e9), rate_field(100.0e9), 1500, 1 << 20, TableOk);
    length_min = 9216;
    length_max = 9216;
    for (int round = 0; round < 16; round++) begin
      eligible[5] = 1'b1;
      credit_fail_percent = 0;
      traffic_on = 1'b1;
      while (!excess[5] && cycle < 4_000_000) @(negedge clk);
      traffic_on = 1'b0;
      repeat (20) @(negedge clk);
      due = cir_due(5);
      offset = longint'(round) - 12;
      while (cycle < due * tick_cycles + offset - 2) @(negedge clk);
      while (!phase_q) @(negedge clk);
      credit_fail_percent = 100;
      traffic_on = 1'b1;
      @(negedge clk);
      @(negedge clk);
      traffic_on = 1'b0;
      while (excess[5] && cycle < due * tick_cycles + 4 * tick_cycles) @(negedge clk);
      lateness = last_cir_return_cycle[5] - due * tick_cycles;
      bound = 4 * records_due_by(due) + ReturnSlackCycles;
      if (excess[5]) begin
        error("node 5 still in excess four ticks after its CIR refill");
      end else if (lateness > bound) begin
        error($sformatf("CIR return of node 5 late by %0d cycles with the decision at %0d, bound %0d",
                        lateness, offset, bound));
      end
      if (lateness > latest) latest = lateness;
      eligible[5] = 1'b0;
      repeat (20) @(negedge clk);
    end
    credit_fail_percent = 0;
    finish("cir_return_squash", $sformatf(
           "16 CIR returns with a squashed decision swept across the visit, latest %0d cycles",
           latest));
  endtask

  // Long-run rate of backlogged subscribers at each decade, 1,500 B bursts. The
  // rate is the bytes sent in a window after the first burst, corrected by the
  // change of the model's bucket over the window.
  function automatic real window_rate(int node, longint sent_start, longint pir_start);
    return real'(sent_bytes[node] - sent_start) +
        real'(pir_at(node, tick_of(cycle)) - pir_start) / real'(Unit);
  endfunction

  function automatic real bits_per_second(real bytes, longint tick_start);
    return bytes * 8.0 * ClockHz / (real'(tick_of(cycle) - tick_start) * real'(tick_cycles));
  endfunction

  // The long run puts every subscriber at 1 Mb/s or 64 kb/s, so that the slow
  // decades get many nodes and about 28 packets each at 64 kb/s within the run.
  task automatic case_rate_decades(bit long_run);
    real rates[7] = '{100.0e9, 10.0e9, 1.0e9, 100.0e6, 10.0e6, 1.0e6, 64.0e3};
    real node_rate[Subscribers];
    longint sent_start[Subscribers];
    longint pir_start[Subscribers];
    real low[7];
    real high[7];
    int count;
    longint run_cycles;
    longint tick_start;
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
    length_min = 64;
    length_max = 64;
    traffic_on = 1'b1;
    repeat (20_000) @(negedge clk);
    tick_start = tick_of(cycle);
    for (int k = 0; k < count; k++) begin
      sent_start[k] = sent_bytes[k];
      pir_start[k]  = pir_at(k, tick_start);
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
      measured = bits_per_second(window_rate(k, sent_start[k], pir_start[k]), tick_start);
      if (measured / node_rate[k] - 1.0 > worst) worst = measured / node_rate[k] - 1.0;
      if (1.0 - measured / node_rate[k] > worst) worst = 1.0 - measured / node_rate[k];
      if (measured > node_rate[k] * 1.01 || measured < node_rate[k] * 0.99) begin
        error($sformatf("rate %0.0f measured %0.1f, field %0.1f", node_rate[k], measured,
                        rate_bits(pir_rate[k])));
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
      if (high[r] > 0.0) detail = {detail, $sformatf(" %0.0f b/s %0.5f to %0.5f,", rates[r], low[r], high[r])};
    end
    drain();
    finish(long_run ? "rate_decades_long" : "rate_decades", $sformatf(
           "measured/configured%s worst %0.3f%%", detail, worst * 100.0));
  endtask

  // A backlogged node changes rate, and a node on the wheel comes back at once
  // when its rate is raised.
  task automatic case_rate_change();
    longint sent_start;
    longint pir_start;
    longint tick_start;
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
    sent_start = sent_bytes[0];
    tick_start = tick_of(cycle);
    pir_start  = pir_at(0, tick_start);
    repeat (600_000) @(negedge clk);
    measured = bits_per_second(window_rate(0, sent_start, pir_start), tick_start);
    if (measured > 20.0e6 * 1.01 || measured < 20.0e6 * 0.99) begin
      error($sformatf("rate after the change %0.1f", measured));
    end
    if (!waiting[1]) error("the 64 kb/s node is not waiting");
    // The settle at the old rate leaves the bucket short, so the node comes back from
    // its existing wheel record, at most one revolution later.
    configure(1, rate_field(100.0e9), rate_field(10.0e9), 1500, 1500, TableOk);
    returned_by = cycle + WheelTicks * tick_cycles + ReturnSlackCycles;
    while (waiting[1] && cycle < returned_by) @(negedge clk);
    if (waiting[1]) error("a node on the wheel did not come back after its rate was raised");
    drain();
    finish("rate_change", $sformatf("20 Mb/s after the change measured %0.5f", measured / 20.0e6));
  endtask

  // Every subscriber at 1.5 Gb/s with 64 B packets, 0.71 packets per slot in all.
  // With one packet per wheel turn that would be 1.43 events per slot, which backs
  // up the event FIFO. Spends then place their records at the return level, so
  // each wheel turn carries several packets, and no refill is lost at the cap.
  task automatic case_return_level();
    localparam real Rate = 1.5e9;
    longint sent_start[Subscribers];
    longint pir_start[Subscribers];
    longint tick_start;
    longint events_start;
    longint packets;
    real worst;
    real events_per_packet;
    start(64, SeedReturnLevel);
    for (int s = 0; s < Subscribers; s++) begin
      configure(s, rate_field(100.0e9), rate_field(Rate), 1500, 1500, TableOk);
    end
    for (int s = 0; s < Subscribers; s++) eligible[s] = 1'b1;
    length_min = 64;
    length_max = 64;
    traffic_on = 1'b1;
    repeat (100_000) @(negedge clk);
    tick_start = tick_of(cycle);
    events_start = event_count[ShaperPirSpent] + event_count[ShaperPirReturn];
    packets = 0;
    for (int s = 0; s < Subscribers; s++) begin
      sent_start[s] = sent_bytes[s];
      pir_start[s]  = pir_at(s, tick_start);
    end
    repeat (400_000) @(negedge clk);
    worst = 0.0;
    for (int s = 0; s < Subscribers; s++) begin
      real measured;
      measured = bits_per_second(window_rate(s, sent_start[s], pir_start[s]), tick_start);
      packets += (sent_bytes[s] - sent_start[s]) / (64 + Overhead);
      if (1.0 - measured / Rate > worst) worst = 1.0 - measured / Rate;
      if (measured > Rate * 1.01 || measured < Rate * 0.99) begin
        error($sformatf("subscriber %0d measured %0.1f", s, measured));
      end
    end
    events_per_packet = real'(event_count[ShaperPirSpent] + event_count[ShaperPirReturn]
        - events_start) / real'(packets);
    if (level_returns == 0) error("no record was placed at the return level");
    if (events_per_packet >= 1.0) begin
      error($sformatf("%0.3f PIR events per packet", events_per_packet));
    end
    drain();
    repeat (20_000) @(negedge clk);
    finish("return_level", $sformatf(
           "%0d packets, %0.3f PIR events per packet, %0d returns at the level, worst shortfall %0.3f%%, latest return %0d cycles",
           packets, events_per_packet, level_returns, worst * 100.0, max_lateness));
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
    repeat (3 * (1 << ShaperTimeWidth) * 8 + 1000) @(negedge clk);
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
    finish("timestamp_wrap", $sformatf(
           "idle %0d ticks, then %0d packets", 3 << ShaperTimeWidth, packets));
  endtask

  initial begin
    rst_n = 1'b0;
    if ($test$plusargs("long")) begin
      watchdog_limit = LongWatchdogCycles;
      case_rate_decades(1'b1);
    end else begin
      case_open_reset();
      case_refused_values();
      case_random_traffic();
      case_full_wheel();
      case_wheel_order();
      case_wheel_reads();
      case_refresh_meets_wheel();
      case_cir_return_squash();
      case_rate_decades(1'b0);
      case_rate_change();
      case_return_level();
      case_timestamp_wrap();
    end
    $display("shaper: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
