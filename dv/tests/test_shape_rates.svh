// SHAPING RUNS
// Each case shapes one subscriber, group or port, keeps the queues below it
// backlogged, and measures its rate from its departures once the burst has
// gone. Cases start while the ports and the decision rate have room and end
// when their window of departures is complete.
localparam int ShapeSubscriber = 0;
localparam int ShapeGroup = 1;
localparam int ShapePort = 2;

localparam int ShapeLen64 = 0;
localparam int ShapeLenJumbo = 1;
localparam int ShapeLenMixed = 2;  // uniform 64 to 9,216 B
localparam int ShapeLen1500 = 3;

localparam int ShapeWaiting = 0;
localparam int ShapeRunning = 1;
localparam int ShapeDone = 2;

localparam real ShapeTolerance = 0.01;
localparam real ShapePortShare = 15.0;  // bytes per cycle of shared ports
localparam real ShapePacketRate = 0.45;  // packets per cycle over all cases
localparam real ShapeExclusiveBps = 10.0e9;  // from this rate a case takes a port alone
localparam longint ShapeLoopCycles = 64;
localparam int ShapeFeedCycles = 1024;  // backlog kept ahead of the node's rate
localparam int ShapeSkip = 1;  // departures left out after the bucket first empties
localparam int ShapeShortTick = 8;  // the shortest TICK that counts
localparam int ShapeStampBits = 20;  // width of the step count

typedef struct {
  int     level;
  real    bps;
  int     burst;
  int     lengths;
  longint window;  // cycles of departures to measure
  int     class_quantum;  // 0 keeps the reset quantum
  int     index;
  int     port;
  int     node;
  int     queues[4];
  int     state;
  real    ratio;
  longint packets;
  longint cycles;
  longint started;
} shape_case_t;

typedef shape_case_t shape_case_q_t[$];

function automatic shape_case_t shape_case(int level, real bps, int burst, int lengths,
                                           longint window);
  shape_case_t entry;
  entry.level = level;
  entry.bps = bps;
  entry.burst = burst;
  entry.lengths = lengths;
  entry.window = window;
  entry.class_quantum = 0;
  entry.state = ShapeWaiting;
  entry.ratio = 0.0;
  return entry;
endfunction

function automatic string shape_rate_name(real bps);
  if (bps >= 1.0e9) return $sformatf("%0dGbps", longint'(bps / 1.0e9));
  if (bps >= 1.0e6) return $sformatf("%0dMbps", longint'(bps / 1.0e6));
  return $sformatf("%0dkbps", longint'(bps / 1.0e3));
endfunction

function automatic string shape_case_name(shape_case_t entry);
  string level_name[3] = '{"subscriber", "group", "port"};
  string length_name[4] = '{"64B", "9216B", "mixed", "1500B"};
  return $sformatf("%s_%s_%s_burst%0d", level_name[entry.level], shape_rate_name(entry.bps),
                   length_name[entry.lengths], entry.burst);
endfunction

function automatic int shape_length(tu_env env, int lengths);
  case (lengths)
    ShapeLen64: return MinPacketBytes;
    ShapeLenJumbo: return MaxPacketBytes;
    ShapeLen1500: return 1500;
    default: return env.rand_range(MinPacketBytes, MaxPacketBytes);
  endcase
endfunction

function automatic real shape_mean_charge(tu_env env, int lengths);
  case (lengths)
    ShapeLen64: return real'(longint'(MinPacketBytes) + env.model.overhead);
    ShapeLenJumbo: return real'(longint'(MaxPacketBytes) + env.model.overhead);
    ShapeLen1500: return real'(1500 + env.model.overhead);
    default: return real'(MinPacketBytes + MaxPacketBytes) / 2.0 + real'(env.model.overhead);
  endcase
endfunction

function automatic bit shape_exclusive(shape_case_t entry);
  return entry.level == ShapePort || entry.bps >= ShapeExclusiveBps;
endfunction

// Node, port and queues of a case on the free groups of a port from the
// given slot. Group g sits on port g mod 16 and holds subscribers 8g to 8g + 7
// under the reset map. A port case takes two groups.
function automatic shape_case_t shape_place(tu_env env, shape_case_t entry, int port, int slot);
  int group = port + NumPorts * slot;
  entry.port = port;
  case (entry.level)
    ShapeSubscriber: begin
      entry.index = 8 * group;
      entry.node = env.model.shaper.subscriber_node(entry.index);
      foreach (entry.queues[i]) entry.queues[i] = 8 * entry.index;
    end
    ShapeGroup: begin
      entry.index = group;
      entry.node = env.model.shaper.group_node(group);
      foreach (entry.queues[i]) entry.queues[i] = 8 * (8 * group + i);
    end
    default: begin
      entry.index = port;
      entry.node = env.model.shaper.port_node(port);
      foreach (entry.queues[i])
        entry.queues[i] = 8 * (8 * (group + NumPorts * (i / 2)) + i % 2);
    end
  endcase
  return entry;
endfunction

function automatic int shape_table_index(tu_env env, int level, int index);
  case (level)
    ShapeSubscriber: return env.model.shaper.subscriber_node(index);
    ShapeGroup: return env.model.shaper.group_node(index);
    default: return env.model.shaper.port_node(index);
  endcase
endfunction

task automatic shape_set(tu_env env, int table_index, real cir_bps, real pir_bps, int cir_burst,
                         int pir_burst);
  int result;
  env.shaper_write(table_index, cir_bps, pir_bps, cir_burst, pir_burst, result);
  if (result != 0)
    env.error($sformatf("shaper write for entry %0d ended with %0d", table_index, result));
endtask

// Writes the open setting, rate fields of zero with 1 MB bursts, as after reset.
task automatic shape_open(tu_env env, int table_index);
  shape_set(env, table_index, tu_model_pkg::OpenRateBps, tu_model_pkg::OpenRateBps,
            tu_model_pkg::OpenBurstBytes, tu_model_pkg::OpenBurstBytes);
endtask

task automatic shape_class(tu_env env, int queue_id, int quantum);
  int result;
  env.table_write(int'(TableClass), queue_id, 128'(quantum), result);
  if (result != 0)
    env.error($sformatf("class write for queue %0d ended with %0d", queue_id, result));
endtask

task automatic shape_node_quantum(tu_env env, int subscriber, int quantum);
  int result;
  env.table_write(int'(TableSubscriberNode), subscriber, 128'(quantum), result);
  if (result != 0)
    env.error($sformatf("node write for subscriber %0d ended with %0d", subscriber, result));
endtask

// Tops every queue of a node up to the backlog that covers ShapeFeedCycles at
// its rate.
task automatic shape_feed(tu_env env, int queues[$], int lengths, real bytes_per_cycle_rate);
  real charge = shape_mean_charge(env, lengths);
  int depth = int'($ceil(bytes_per_cycle_rate * real'(ShapeFeedCycles) / charge /
                          real'(queues.size()))) + 4;
  foreach (queues[i]) begin
    longint missing = longint'(depth) - env.model.queue_backlog(queues[i]);
    for (longint n = 0; n < missing; n++) void'(env.post(queues[i], shape_length(env, lengths)));
  end
endtask

function automatic void shape_queues(shape_case_t entry, output int queues[$]);
  queues.delete();
  foreach (entry.queues[i]) begin
    bit seen = 1'b0;
    foreach (queues[j]) if (queues[j] == entry.queues[i]) seen = 1'b1;
    if (!seen) queues.push_back(entry.queues[i]);
  end
endfunction

// Prints the buckets and flags of a table 11 entry, read through the window,
// next to the model's buckets.
task automatic shape_dump(tu_env env, int index);
  // verilator lint_off UNUSEDSIGNAL
  bit [127:0] data;  // only the buckets and flags are printed
  // verilator lint_on UNUSEDSIGNAL
  int result;
  logic signed [21:0] cir_bucket;
  logic signed [21:0] pir_bucket;
  env.table_read(int'(TableShaper), index, data, result);
  cir_bucket = data[97:76];
  pir_bucket = data[119:98];
  $display("SHAPER entry %0d (result %0d): CIR bucket %0d B, PIR bucket %0d B, waiting %0b, %s",
           index, result, cir_bucket, pir_bucket, data[120], data[121] ? "excess" : "committed");
  $display("SHAPER model of entry %0d: CIR bucket %.1f B, PIR bucket %.1f B", index,
           env.model.shaper.cir_now(index, env.cycle), env.model.shaper.pir_now(index, env.cycle));
endtask

// Judges one measured node against its configured rate and returns the
// measured rate over the configured one.
function automatic real shape_judge(tu_env env, string name, int node, real bps);
  real measured = env.model.shaper.rate(node);
  real ratio = measured < 0.0 ? 0.0 : measured / tu_model_pkg::bytes_per_cycle(bps);
  $display(
      "RESULT shape_%s %.4f (target 1.00 within 1%%) over %0d packets and %0d cycles", name,
      ratio, env.model.shaper.intervals(node), env.model.shaper.span_cycles(node));
  if (measured < 0.0)
    env.error($sformatf("%s: fewer than two departures after the burst", name));
  else if (ratio < 1.0 - ShapeTolerance || ratio > 1.0 + ShapeTolerance)
    env.error($sformatf("%s: rate %.4f of the configured rate", name, ratio));
  return ratio;
endfunction

task automatic shape_run(tu_env env, ref shape_case_t cases[$], input longint cycle_budget);
  real port_load[NumPorts];
  bit port_alone[NumPorts];
  int port_cases[NumPorts];
  int next_group[NumPorts];
  real packet_load = 0.0;
  longint run_start;
  int done = 0;
  int queues[$];
  bit feed_now;

  for (int p = 0; p < NumPorts; p++) begin
    port_load[p] = 0.0;
    port_alone[p] = 1'b0;
    port_cases[p] = 0;
    next_group[p] = 0;
  end
  run_start = env.cycle;

  while (done < cases.size() && env.cycle - run_start < cycle_budget) begin
    // START CASES THAT FIT
    foreach (cases[i]) begin
      real need = tu_model_pkg::bytes_per_cycle(cases[i].bps) * 1.1;
      real packets = need / shape_mean_charge(env, cases[i].lengths);
      int chosen = -1;
      if (cases[i].state != ShapeWaiting) continue;
      if (packet_load + packets > ShapePacketRate && packet_load > 0.0) continue;
      for (int p = 0; p < NumPorts && chosen < 0; p++) begin
        if (port_alone[p] || next_group[p] > 29) continue;
        if (shape_exclusive(cases[i]) ? port_cases[p] == 0 :
            port_load[p] + need <= ShapePortShare)
          chosen = p;
      end
      if (chosen < 0) continue;
      cases[i] = shape_place(env, cases[i], chosen, next_group[chosen]);
      next_group[chosen] += cases[i].level == ShapePort ? 2 : 1;
      port_load[chosen] += need;
      port_alone[chosen] = shape_exclusive(cases[i]);
      port_cases[chosen]++;
      packet_load += packets;
      if (cases[i].class_quantum != 0) begin
        shape_queues(cases[i], queues);
        foreach (queues[j]) shape_class(env, queues[j], cases[i].class_quantum);
      end
      shape_set(env, shape_table_index(env, cases[i].level, cases[i].index), cases[i].bps,
                cases[i].bps, cases[i].burst, cases[i].burst);
      env.model.shaper.measure_node(cases[i].node, env.cycle, ShapeSkip);
      cases[i].state = ShapeRunning;
      cases[i].started = env.cycle;
    end

    // FEED AND COLLECT
    feed_now = env.directed.size() == 0;
    foreach (cases[i]) begin
      if (cases[i].state != ShapeRunning) continue;
      if (env.model.shaper.span_cycles(cases[i].node) >= cases[i].window &&
          env.model.shaper.intervals(cases[i].node) >= 2) begin
        real need = tu_model_pkg::bytes_per_cycle(cases[i].bps) * 1.1;
        cases[i].ratio = shape_judge(env, shape_case_name(cases[i]), cases[i].node,
                                     cases[i].bps);
        cases[i].packets = env.model.shaper.intervals(cases[i].node);
        cases[i].cycles = env.model.shaper.span_cycles(cases[i].node);
        cases[i].state = ShapeDone;
        done++;
        port_load[cases[i].port] -= need;
        port_cases[cases[i].port]--;
        if (port_cases[cases[i].port] == 0) port_alone[cases[i].port] = 1'b0;
        packet_load -= need / shape_mean_charge(env, cases[i].lengths);
        shape_open(env, shape_table_index(env, cases[i].level, cases[i].index));
        continue;
      end
      if (feed_now) begin
        shape_queues(cases[i], queues);
        shape_feed(env, queues, cases[i].lengths, tu_model_pkg::bytes_per_cycle(cases[i].bps));
      end
    end
    env.wait_cycles(int'(ShapeLoopCycles));
  end

  foreach (cases[i]) begin
    if (cases[i].state == ShapeDone) continue;
    env.error($sformatf("%s: %s after %0d cycles", shape_case_name(cases[i]),
                        cases[i].state == ShapeWaiting ? "never started" : "window not complete",
                        env.cycle - run_start));
    if (cases[i].state == ShapeRunning)
      cases[i].ratio = shape_judge(env, shape_case_name(cases[i]), cases[i].node, cases[i].bps);
  end
endtask

// MAC and credit wide enough that only the shapers limit a port.
task automatic shape_start(tu_env env, longint cycle_limit);
  env.set_cycle_limit(cycle_limit);
  for (int p = 0; p < NumPorts; p++) begin
    env.set_pool(p, 262_144);
    env.set_drain(p, 64, 1);
  end
  env.start();
endtask

task automatic shape_finish(tu_env env);
  for (int p = 0; p < NumPorts; p++) env.set_drain(p, 2048, 1);
  env.drain(200_000);
endtask

// CI SUBSET
// One case per mechanism: each decade from 1 Mb/s up, each level, every
// length kind and both burst sizes.
task automatic test_shape_rates(tu_env env);
  shape_case_t cases[$];
  cases.push_back(shape_case(ShapeSubscriber, 1.0e6, 1500, ShapeLen64, 1_500_000));
  cases.push_back(shape_case(ShapeSubscriber, 10.0e6, 1 << 20, ShapeLen64, 1_000_000));
  cases.push_back(shape_case(ShapeSubscriber, 100.0e6, 1500, ShapeLenJumbo, 1_500_000));
  cases.push_back(shape_case(ShapeSubscriber, 100.0e6, 1500, ShapeLenMixed, 1_000_000));
  cases.push_back(shape_case(ShapeSubscriber, 1.0e9, 1500, ShapeLen64, 200_000));
  cases.push_back(shape_case(ShapeSubscriber, 10.0e9, 1 << 20, ShapeLenMixed, 200_000));
  cases.push_back(shape_case(ShapeSubscriber, 100.0e9, 1500, ShapeLen64, 100_000));
  cases.push_back(shape_case(ShapeGroup, 1.0e9, 1500, ShapeLenMixed, 400_000));
  cases.push_back(shape_case(ShapeGroup, 10.0e6, 1500, ShapeLen64, 1_000_000));
  cases.push_back(shape_case(ShapePort, 10.0e9, 1500, ShapeLen64, 200_000));
  cases.push_back(shape_case(ShapePort, 50.0e9, 1 << 20, ShapeLenJumbo, 200_000));
  shape_start(env, 4_000_000);
  env.model.expect_drain = 1'b1;
  shape_run(env, cases, 3_000_000);
  shape_finish(env);
endtask

// Latest return of a node after the cycle at which the model's PIR bucket
// turns positive, with the given returns due. The due step can start up to
// one step before that cycle.
function automatic longint shape_return_lateness(int entries_due);
  return tu_model_pkg::StepCycles + 24 + 2 * longint'(entries_due);
endfunction

// Cycles from the return of a node on an otherwise idle port to its first
// departure on the bus, taken from the strict-wait figure of 48 cycles.
localparam longint ShapePickCycles = 48;

// BACKLOG KEEPING
// A feed tops one queue up to the backlog that covers ShapeFeedCycles at the
// rate its node is expected to send.
typedef struct {
  int  queue_id;
  int  lengths;
  real rate;  // bytes per cycle
} shape_feed_t;

typedef shape_feed_t shape_feed_q_t[$];

function automatic shape_feed_t shape_feed_of(int queue_id, int lengths, real bps);
  shape_feed_t feed;
  feed.queue_id = queue_id;
  feed.lengths = lengths;
  feed.rate = tu_model_pkg::bytes_per_cycle(bps);
  return feed;
endfunction

task automatic shape_keep(tu_env env, shape_feed_q_t feeds, longint cycles);
  longint stop_cycle = env.cycle + cycles;
  int queue_list[$];
  while (env.cycle < stop_cycle) begin
    if (env.directed.size() == 0) begin
      foreach (feeds[i]) begin
        queue_list = '{feeds[i].queue_id};
        shape_feed(env, queue_list, feeds[i].lengths, feeds[i].rate);
      end
    end
    env.wait_cycles(int'(ShapeLoopCycles));
  end
endtask

// Keeps the feeds going until the node has measured the given cycles of
// departures, or the cycle budget is spent.
task automatic shape_measure(tu_env env, shape_feed_q_t feeds, int node, longint window,
                             longint budget);
  longint stop_cycle = env.cycle + budget;
  while (env.cycle < stop_cycle &&
         (env.model.shaper.span_cycles(node) < window || env.model.shaper.intervals(node) < 2))
    shape_keep(env, feeds, ShapeLoopCycles);
endtask
