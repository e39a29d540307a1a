// A node configured strict, first a group and then, as a control, a
// subscriber. Port 3 has a MAC at 32 B per cycle. In the group case group 3
// is written strict while groups 19 and 35 keep the port busy with 9,216 B
// bulk packets, and subscriber 24 of group 3 gets 256 B packets in its bulk
// class 2 at 10% of the port rate, then a burst of twelve 1,500 B packets.
// Every packet is strict work of the port, so each must leave within one
// maximum packet, the bytes of its group ahead of it at the port rate and 48
// cycles. With the port at 256 B per cycle and group 3 kept backlogged, the
// strict bit is then cleared, and the group must share the port with the
// other two 1:1:1 by DRR. The control does the same with subscriber 24
// written strict beside its siblings 25 and 26 in group 3, the only group
// of the port.
localparam int StrictNodePort = 3;
localparam int StrictNodeQueue = 8 * 24 + 2;  // subscriber 24, class 2
localparam int StrictNodeDrainBytes = 32;
localparam int StrictNodeShareDrainBytes = 256;
localparam int StrictNodeLength = 256;
localparam int StrictNodeGap = 80;  // 10% of the port rate
localparam int StrictNodeArrivals = 100;
localparam int StrictNodeBurst = 12;
localparam int StrictNodeBurstLength = 1500;
localparam int StrictNodeQuantum = 16_384;
localparam longint StrictNodeShareBytes = 3_000_000;  // of the first bulk node
localparam int InFlightDecisions = 4;  // bulk packets that may already be decided

function automatic bit [127:0] strict_node_entry(bit strict);
  return (128'(strict) << 20) | 128'(StrictNodeQuantum);
endfunction

// Keeps the bulk queues and, when given, the strict queue at their depths.
// Beats are posted only once the ones posted before have been taken, since
// the model counts a queue's backlog from the beats taken.
task automatic strict_node_wait(tu_env env, int bulk[2], int bulk_length, int bulk_depth,
                                int strict_depth, longint cycles);
  longint stop_cycle = env.cycle + cycles;
  while (env.cycle < stop_cycle) begin
    if (env.directed.size() == 0 && !env.beat_valid) begin
      foreach (bulk[i])
        for (longint n = env.model.queue_backlog(bulk[i]); n < longint'(bulk_depth); n++)
          void'(env.post(bulk[i], bulk_length));
      for (longint n = env.model.queue_backlog(StrictNodeQueue); n < longint'(strict_depth); n++)
        void'(env.post(StrictNodeQueue, StrictNodeBurstLength));
    end
    @(env.sampled);
  end
endtask

// Strict arrivals against a bulk backlog, each judged against the strict
// wait.
task automatic strict_node_arrivals(tu_env env, string name, int bulk[2]);
  tu_model_pkg::wait_sample_q_t samples;
  longint worst = 0;
  longint worst_margin = -1_000_000;
  int late = 0;

  env.model.watch_wait(StrictNodeQueue);
  strict_node_wait(env, bulk, MaxPacketBytes, 4, 0, 1000);
  env.model.window_start();
  for (int n = 0; n < StrictNodeArrivals; n++) begin
    int gap = env.rand_range(StrictNodeGap - 8, StrictNodeGap + 8);
    void'(env.post(StrictNodeQueue, StrictNodeLength));
    strict_node_wait(env, bulk, MaxPacketBytes, 4, 0, longint'(gap));
  end
  for (int n = 0; n < StrictNodeBurst; n++)
    void'(env.post(StrictNodeQueue, StrictNodeBurstLength));
  strict_node_wait(env, bulk, MaxPacketBytes, 4, 0, 3000);

  samples = env.model.wait_samples[StrictNodeQueue];
  if (env.model.packets_out(StrictNodeQueue) !=
      longint'(StrictNodeArrivals) + longint'(StrictNodeBurst))
    env.error($sformatf("%s: %0d of %0d strict packets left", name,
                        env.model.packets_out(StrictNodeQueue),
                        StrictNodeArrivals + StrictNodeBurst));
  foreach (samples[n]) begin
    longint bound = (longint'(MaxPacketBytes) + samples[n].bytes_ahead +
                     longint'(StrictNodeDrainBytes) - 1) / longint'(StrictNodeDrainBytes) + 48;
    if (samples[n].wait_cycles > worst) worst = samples[n].wait_cycles;
    if (samples[n].wait_cycles - bound > worst_margin) worst_margin = samples[n].wait_cycles - bound;
    if (samples[n].wait_cycles > bound) begin
      late++;
      if (late <= 8)
        env.error($sformatf("%s: strict packet %0d waited %0d cycles with %0d B ahead, bound %0d",
                            name, n, samples[n].wait_cycles, samples[n].bytes_ahead, bound));
    end
  end
  $display("RESULT strict_group_%s_wait %0d strict packets, worst wait %0d cycles, worst margin %0d cycles (target 0 or less), %0d over the bound",
           name, samples.size(), worst, worst_margin, late);
endtask

// With the strict node kept backlogged the bulk nodes get nothing. Its strict
// bit is then cleared and the three nodes must share by DRR at equal quanta.
task automatic strict_node_clear(tu_env env, string name, int table_id, int index, int bulk[2]);
  longint written;
  longint first_bulk = -1;
  longint starved_bytes;
  longint strict_bytes;
  real ratio[2];

  env.set_drain(StrictNodePort, StrictNodeShareDrainBytes, 1);
  strict_node_wait(env, bulk, StrictNodeBurstLength, 24, 24, 1000);
  env.model.window_start();
  strict_node_wait(env, bulk, StrictNodeBurstLength, 24, 24, 4000);
  starved_bytes = env.model.bytes_out(bulk[0]) + env.model.bytes_out(bulk[1]);
  strict_bytes = env.model.bytes_out(StrictNodeQueue);
  $display("RESULT strict_group_%s_backlogged %0d B of bulk and %0d B of the strict node in 4,000 cycles",
           name, starved_bytes, strict_bytes);
  if (starved_bytes > longint'(InFlightDecisions * StrictNodeBurstLength))
    env.error($sformatf("%s: %0d B of bulk sent while the strict node was backlogged", name,
                        starved_bytes));

  // CLEARED UNDER BACKLOG
  env.model.set_policy_checks(1'b0);
  env.set_table(table_id, index, strict_node_entry(1'b0));
  written = env.cycle;
  env.model.window_start();
  while (first_bulk < 0 && env.cycle < written + 2000) begin
    strict_node_wait(env, bulk, StrictNodeBurstLength, 24, 24, 1);
    if (env.model.bytes_out(bulk[0]) + env.model.bytes_out(bulk[1]) > 0) first_bulk = env.cycle;
  end
  strict_node_wait(env, bulk, StrictNodeBurstLength, 32, 32, 2000);
  env.model.set_policy_checks(1'b1);

  env.model.window_start();
  while (env.model.bytes_out(bulk[0]) < StrictNodeShareBytes && env.cycle < env.cycle_limit - 1000)
    strict_node_wait(env, bulk, StrictNodeBurstLength, 32, 32, 64);
  policy_expect_backlogged(env, StrictNodeQueue);
  foreach (bulk[i]) policy_expect_backlogged(env, bulk[i]);
  foreach (ratio[i])
    ratio[i] = env.model.bytes_out(bulk[0]) == 0 ? 0.0 :
        real'(env.model.bytes_out(i == 0 ? StrictNodeQueue : bulk[1])) /
        real'(env.model.bytes_out(bulk[0]));
  $display("RESULT strict_group_%s_cleared first bulk packet %0d cycles after the write, then shares %.4f and %.4f of the first bulk node (target 1.00 within 1%%)",
           name, first_bulk < 0 ? -1 : first_bulk - written, ratio[0], ratio[1]);
  foreach (ratio[i])
    if (ratio[i] < 0.99 || ratio[i] > 1.01)
      env.error($sformatf("%s: share %.4f after the strict bit was cleared, not within 1%% of 1",
                          name, ratio[i]));
  env.set_drain(StrictNodePort, 2048, 1);
  env.drain(100_000);
  env.set_drain(StrictNodePort, StrictNodeDrainBytes, 1);
endtask

task automatic test_strict_group(tu_env env);
  int groups_bulk[2] = '{8 * 152, 8 * 280};  // groups 19 and 35, class 0
  int siblings_bulk[2] = '{8 * 25, 8 * 26};  // subscribers 25 and 26 of group 3, class 0

  env.set_cycle_limit(1_000_000);
  env.set_pool(StrictNodePort, 32_768);
  env.set_drain(StrictNodePort, StrictNodeDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // GROUP 3 STRICT
  env.set_table(int'(TableGroupNode), 3, strict_node_entry(1'b1));
  strict_node_arrivals(env, "group", groups_bulk);
  strict_node_clear(env, "group", int'(TableGroupNode), 3, groups_bulk);

  // SUBSCRIBER 24 STRICT
  env.set_table(int'(TableSubscriberNode), 24, strict_node_entry(1'b1));
  strict_node_arrivals(env, "subscriber", siblings_bulk);
  strict_node_clear(env, "subscriber", int'(TableSubscriberNode), 24, siblings_bulk);
endtask
