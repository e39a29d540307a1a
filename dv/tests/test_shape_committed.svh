// Group 4 at 40 Gb/s. Subscriber 32 is held to 16 Gb/s by CIR and PIR alike,
// and subscribers 33 and 34 have the minimum CIR, an open PIR and node quanta
// 1:3. With equal quanta, DRR alone would give subscriber 32 a fifth of the
// group, so its full 16 Gb/s shows that the committed tier goes first. The
// excess left over is shared 1:3.
task automatic test_shape_committed(tu_env env);
  localparam int Group = 4;
  localparam real GroupRate = 40.0e9;
  localparam real CommittedRate = 16.0e9;
  localparam real MinimumRate = 64.0e3;
  localparam int Quantum = 10_000;
  localparam longint Window = 2_000_000;
  int subscribers[3] = '{32, 33, 34};
  int quanta[3] = '{Quantum, Quantum, 3 * Quantum};
  shape_feed_q_t feeds;
  int committed_node;
  int group_node;
  real share;

  shape_start(env, 3_000_000);
  env.model.expect_drain = 1'b1;
  committed_node = env.model.shaper.subscriber_node(subscribers[0]);
  group_node = env.model.shaper.group_node(Group);

  // TREE
  shape_set(env, group_node, GroupRate, GroupRate, 1500, 1500);
  shape_set(env, committed_node, CommittedRate, CommittedRate, 1500, 1500);
  for (int i = 1; i < 3; i++)
    shape_set(env, env.model.shaper.subscriber_node(subscribers[i]), MinimumRate,
              tu_model_pkg::OpenRateBps, 1500, tu_model_pkg::OpenBurstBytes);
  foreach (subscribers[i]) begin
    shape_node_quantum(env, subscribers[i], quanta[i]);
    feeds.push_back(shape_feed_of(8 * subscribers[i], ShapeLen1500, GroupRate));
  end

  // SETTLE, THEN ONE WINDOW
  shape_keep(env, feeds, 100_000);
  env.model.window_start();
  env.model.shaper.measure_node(committed_node, env.cycle, ShapeSkip);
  env.model.shaper.measure_node(group_node, env.cycle, ShapeSkip);
  shape_keep(env, feeds, Window);
  foreach (subscribers[i]) policy_expect_backlogged(env, 8 * subscribers[i]);

  void'(shape_judge(env, "committed_16Gbps_first", committed_node, CommittedRate));
  if (env.model.shaper.intervals(committed_node) == 0) shape_dump(env, committed_node);
  void'(shape_judge(env, "committed_group_40Gbps", group_node, GroupRate));
  share = real'(env.model.subscriber_bytes(subscribers[2])) /
      real'(env.model.subscriber_bytes(subscribers[1]));
  $display("RESULT shape_committed_excess_ratio %.4f (target 3.00 within 1%%)", share);
  if (share < 2.97 || share > 3.03)
    env.error($sformatf("excess shares %.4f, not within 1%% of 3", share));

  foreach (subscribers[i]) shape_open(env, env.model.shaper.subscriber_node(subscribers[i]));
  shape_open(env, group_node);
  shape_finish(env);
endtask

// A group whose committed rates add up to its PIR. Subscriber S has CIR 10
// and PIR 20, nine siblings CIR 10 and PIR 100, all in units of a tenth of
// the group rate, with 1,500 B packets. S must keep its committed rate, which
// it loses if a PIR wait replaces its CIR refill.
task automatic shape_committed_refill(tu_env env, real group_rate, longint window);
  localparam int Group = 5;  // port 5
  localparam int Moved[2] = '{48, 49};  // from group 6 into group 5
  int subscribers[$];
  shape_feed_q_t feeds;
  int result;
  int node;
  real unit_rate = group_rate / 10.0;

  shape_start(env, 2 * window + 1_000_000);
  env.model.expect_drain = 1'b1;
  for (int s = 8 * Group; s < 8 * Group + 8; s++) subscribers.push_back(s);
  foreach (Moved[i]) begin
    env.table_write(int'(TableSubscriberMap), Moved[i], 128'(Group), result);
    if (result != 0)
      env.error($sformatf("map write for subscriber %0d ended with %0d", Moved[i], result));
    subscribers.push_back(Moved[i]);
  end

  // RATES
  shape_set(env, env.model.shaper.group_node(Group), group_rate, group_rate, 1500, 1500);
  foreach (subscribers[i]) begin
    shape_set(env, env.model.shaper.subscriber_node(subscribers[i]), unit_rate,
              (i == 0 ? 2.0 : 10.0) * unit_rate, 1500, 1500);
    feeds.push_back(shape_feed_of(8 * subscribers[i], ShapeLen1500, unit_rate));
  end

  // S OVER ONE WINDOW
  node = env.model.shaper.subscriber_node(subscribers[0]);
  shape_keep(env, feeds, window / 10);
  env.model.window_start();
  env.model.shaper.measure_node(node, env.cycle, 0, 1'b1);
  shape_measure(env, feeds, node, window, 2 * window);
  foreach (subscribers[i]) policy_expect_backlogged(env, 8 * subscribers[i]);
  void'(shape_judge(env, $sformatf("committed_refill_%s", shape_rate_name(unit_rate)), node,
                    unit_rate));
  if (env.model.shaper.intervals(node) == 0) begin
    foreach (subscribers[i]) shape_dump(env, subscribers[i]);
    shape_dump(env, env.model.shaper.group_node(Group));
  end

  foreach (subscribers[i]) shape_open(env, env.model.shaper.subscriber_node(subscribers[i]));
  shape_open(env, env.model.shaper.group_node(Group));
  shape_finish(env);
endtask

task automatic test_shape_committed_refill(tu_env env);
  shape_committed_refill(env, 1.0e9, 2_000_000);
endtask

task automatic test_shape_committed_refill_full(tu_env env);
  shape_committed_refill(env, 100.0e6, 20_000_000);
endtask
