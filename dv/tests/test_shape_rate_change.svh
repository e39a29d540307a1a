task automatic test_shape_rate_change(tu_env env);
  localparam int Fast = 8;  // subscriber on port 1
  localparam int Parked = 16;  // subscriber on port 2
  real fast_rates[3] = '{1.0e9, 3.0e9, 400.0e6};
  string fast_names[3] = '{"1Gbps", "3Gbps", "400Mbps"};
  shape_feed_q_t fast_feed;
  shape_feed_q_t parked_feed;
  int fast_node;
  int parked_node;
  real shortfall;
  longint change_cycle;
  longint expected_cycle;
  longint limit_cycle;
  longint packets_before;

  shape_start(env, 3_000_000);
  env.model.expect_drain = 1'b1;
  fast_node = env.model.shaper.subscriber_node(Fast);
  parked_node = env.model.shaper.subscriber_node(Parked);

  // BACKLOGGED NODE THROUGH TWO CHANGES
  // Each rate is measured from the second departure once the returns that
  // the write may delay are over.
  foreach (fast_rates[i]) begin
    fast_feed = '{shape_feed_of(8 * Fast, ShapeLen64, fast_rates[i])};
    shape_set(env, fast_node, fast_rates[i], fast_rates[i], 1500, 1500);
    shape_keep(env, fast_feed, tu_model_pkg::RewriteCycles);
    env.model.shaper.measure_node(fast_node, env.cycle, 2, i > 0);
    shape_measure(env, fast_feed, fast_node, 150_000, 600_000);
    void'(shape_judge(env, $sformatf("rate_change_%s", fast_names[i]), fast_node,
                      fast_rates[i]));
  end

  // NODE WAITING FOR PIR
  // One 9,216 B packet spends the 1,500 B burst at 1 Mb/s, which would hold
  // the node for about 25 million cycles. At 1 Gb/s the shortfall refills in
  // about 25,000 cycles, and the node must return then, or at most 8,192
  // cycles and the return lateness after that because it was written while
  // waiting.
  parked_feed = '{shape_feed_of(8 * Parked, ShapeLenJumbo, 1.0e9)};
  shape_set(env, parked_node, 1.0e6, 1.0e6, 1500, 1500);
  shape_keep(env, parked_feed, 20_000);
  packets_before = env.model.shaper.sent_packets[parked_node];
  if (packets_before == 0) env.error("parked subscriber sent nothing from its burst");
  shortfall = -env.model.shaper.pir_now(parked_node, env.cycle);
  shape_set(env, parked_node, 1.0e9, 1.0e9, 1500, 1500);
  change_cycle = env.cycle;
  expected_cycle = change_cycle + longint'(shortfall / tu_model_pkg::bytes_per_cycle(1.0e9));
  limit_cycle = (expected_cycle > change_cycle ? expected_cycle : change_cycle) + 8192 +
      shape_return_lateness(2) + ShapePickCycles;
  env.model.shaper.measure_node(parked_node, env.cycle, 0, 1'b1);
  while (env.model.shaper.sent_packets[parked_node] == 0 && env.cycle < limit_cycle)
    shape_keep(env, parked_feed, ShapeLoopCycles);
  if (env.model.shaper.sent_packets[parked_node] == 0 ||
      env.model.shaper.first_cycle[parked_node] > limit_cycle)
    env.error($sformatf("parked subscriber returned %0d cycles after its rate change",
                        env.model.shaper.first_cycle[parked_node] - change_cycle));
  $display("RESULT shape_rate_change_return %0d cycles, refilled at %0d ",
           "(target %0d cycles or less)",
           env.model.shaper.first_cycle[parked_node] - change_cycle,
           expected_cycle - change_cycle, limit_cycle - change_cycle);
  env.model.shaper.measure_node(parked_node, env.cycle, 1, 1'b1);
  shape_measure(env, parked_feed, parked_node, 250_000, 600_000);
  void'(shape_judge(env, "rate_change_parked_1Gbps", parked_node, 1.0e9));

  shape_open(env, fast_node);
  shape_open(env, parked_node);
  shape_finish(env);
endtask
