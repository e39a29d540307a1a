// Every group on port 0, 3,596 subscribers at 10 Mb/s and 500 at 120 Mb/s,
// 1,500 B bursts, all backlogged with 64 B packets. The offered load is 96% of
// the port's open PIR. The outcome of every decision slot in the window is
// counted from the top's slot outcome net.
task automatic test_shape_mixed_port(tu_env env);
  localparam int NumSlow = 3596;
  localparam int NumSubscribers = 4096;
  localparam int NumGroups = 512;
  localparam real SlowRate = 10.0e6;
  localparam real FastRate = 120.0e6;
  localparam longint Settle = 400_000;
  localparam longint Window = 2_000_000;
  localparam int SlowDepth = 8;
  localparam int FastDepth = 20;  // more than a burst of 64 B packets
  localparam real SlotLossLimit = 0.02;  // of the slots, for PIR squashes and stale heads
  int result;
  real slots;
  real squash_pir;
  real stale;
  real offered;
  real carried;
  real ratio;
  real worst_low[2];
  real worst_high[2];
  int worst_node[2];
  int outside = 0;
  int unmeasured = 0;
  int dry = 0;
  longint window_packets;

  shape_start(env, Settle + Window + 1_500_000);
  env.set_pool(0, 262_144);
  env.model.expect_drain = 1'b1;

  // TREE AND RATES
  for (int g = 0; g < NumGroups; g++) begin
    env.table_write(int'(TableGroupMap), g, 128'(0), result);
    if (result != 0) env.error($sformatf("map write for group %0d ended with %0d", g, result));
  end
  for (int s = 0; s < NumSubscribers; s++) begin
    real rate = s < NumSlow ? SlowRate : FastRate;
    shape_set(env, env.model.shaper.subscriber_node(s), rate, rate, 1500, 1500);
  end
  offered = real'(NumSlow) * tu_model_pkg::bytes_per_cycle(SlowRate) +
      real'(NumSubscribers - NumSlow) * tu_model_pkg::bytes_per_cycle(FastRate);

  // BURSTS, THEN THE WINDOW
  shape_mixed_feed(env, NumSlow, SlowDepth, FastDepth, Settle);
  env.model.window_start();
  env.model.shaper.measure_start(env.cycle, ShapeSkip);
  env.slot_count_clear();
  shape_mixed_feed(env, NumSlow, SlowDepth, FastDepth, Window);
  window_packets = env.model.port_packets(0);
  slots = real'(env.model.window_cycles()) / 2.0;
  carried = real'(env.model.port_bytes(0) + env.model.overhead * window_packets) /
      real'(env.model.window_cycles());

  // EVERY SUBSCRIBER
  foreach (worst_low[k]) begin
    worst_low[k] = 2.0;
    worst_high[k] = 0.0;
    worst_node[k] = -1;
  end
  for (int s = 0; s < NumSubscribers; s++) begin
    int kind = s < NumSlow ? 0 : 1;
    real measured = env.model.shaper.rate(s);
    if (env.model.empties(8 * s) != 0) dry++;
    if (measured < 0.0) begin
      unmeasured++;
      continue;
    end
    ratio = measured / tu_model_pkg::bytes_per_cycle(kind == 0 ? SlowRate : FastRate);
    if (ratio < worst_low[kind]) begin
      worst_low[kind] = ratio;
      worst_node[kind] = s;
    end
    if (ratio > worst_high[kind]) worst_high[kind] = ratio;
    if (ratio < 1.0 - ShapeTolerance || ratio > 1.0 + ShapeTolerance) outside++;
  end
  $display("RESULT shape_mixed_port_10Mbps_range %.4f to %.4f (target 1.00 within 1%%)",
           worst_low[0], worst_high[0]);
  $display("RESULT shape_mixed_port_120Mbps_range %.4f to %.4f (target 1.00 within 1%%)",
           worst_low[1], worst_high[1]);
  $display("RESULT shape_mixed_port_carried %.4f of the offered load (target 0.99 or more)",
           carried / offered);
  $display("RESULT shape_mixed_port_dequeues_per_slot %.4f over %0d packets",
           2.0 * real'(window_packets) / real'(env.model.window_cycles()), window_packets);
  $display("RESULT shape_mixed_port_dry_queues %0d subscribers ran out of backlog in the window",
           dry);

  // SLOT BREAKDOWN
  $display("RESULT shape_mixed_port_slots %0d outcomes reported over %.0f slots", env.slot_reports,
           slots);
  for (int i = 0; i < SlotOutcomes; i++) begin
    slot_outcome_e outcome = slot_outcome_e'(i);
    string name = outcome.name();
    if (name == "") begin
      if (env.slot_count[i] == 0) continue;
      name = $sformatf("Code%0d", i);
    end
    $display("RESULT shape_mixed_port_slot_%s %.4f per slot", name,
             real'(env.slot_count[i]) / slots);
  end
  squash_pir = real'(env.slot_count[int'(SlotSquashPir)]) / slots;
  stale = real'(env.slot_count[int'(SlotStale)]) / slots;
  if (env.slot_reports == 0) env.error("no slot outcome was reported in the window");
  if (squash_pir >= SlotLossLimit)
    env.error($sformatf("%.4f of the slots squashed for PIR, limit %.2f", squash_pir,
                        SlotLossLimit));
  if (stale >= SlotLossLimit)
    env.error($sformatf("%.4f of the slots popped a stale head, limit %.2f", stale,
                        SlotLossLimit));
  if (outside != 0)
    env.error($sformatf("%0d subscribers outside 1%% of their rate, worst %0d and %0d", outside,
                        worst_node[0], worst_node[1]));
  if (unmeasured != 0) env.error($sformatf("%0d subscribers not measured", unmeasured));
  if (carried < 0.99 * offered)
    env.error($sformatf("carried %.4f of the offered load", carried / offered));

  for (int s = 0; s < NumSubscribers; s++) shape_open(env, env.model.shaper.subscriber_node(s));
  shape_finish(env);
endtask

// Keeps the class 0 queue of every subscriber at its depth, the first ones
// at slow_depth and the rest at fast_depth.
task automatic shape_mixed_feed(tu_env env, int slow, int slow_depth, int fast_depth,
                                longint cycles);
  longint stop_cycle = env.cycle + cycles;
  while (env.cycle < stop_cycle) begin
    if (env.directed.size() == 0) begin
      for (int s = 0; s < 4096; s++) begin
        int depth = s < slow ? slow_depth : fast_depth;
        longint missing = longint'(depth) -
            env.model.queue_backlog(8 * s);
        for (longint n = 0; n < missing; n++) void'(env.post(8 * s, MinPacketBytes));
      end
    end
    env.wait_cycles(128);
  end
endtask
