// One committed subscriber beside 32 excess subscribers in group 9 on port 9,
// with 64 B packets. The committed one has CIR = PIR at 30% of the decision
// rate and the excess ones share 55% by their PIRs, so the port has room for
// all of them and each is held by its own bucket alone.
localparam int ExcessGroup = 9;  // port 9 after reset
localparam int ExcessCommitted = 72;  // already in group 9
localparam int ExcessFirst = 73;
localparam int ExcessCount = 32;

// Rate in bit/s of charged bytes that takes the given share of the decision
// slots with 64 B packets.
function automatic real excess_slot_rate(tu_env env, real share);
  real charge = real'(MinPacketBytes) + real'(env.model.overhead);
  return share * tu_model_pkg::ClockHz / 2.0 * charge * 8.0;
endfunction

task automatic test_shape_excess_committed(tu_env env);
  localparam real MinimumRate = 64.0e3;
  localparam int Burst = 1500;
  localparam longint Window = 200_000;
  // An excess subscriber held back can come with a full 1,500 B burst, so its
  // queue is kept deeper than its rate alone needs.
  localparam real FeedMargin = 4.0;
  shape_feed_q_t feeds;
  real committed_rate;
  real excess_rate;
  real ratio;
  real worst_low = 2.0;
  real worst_high = 0.0;
  int result;
  int subscriber;
  int misses = 0;

  shape_start(env, 1_200_000);
  env.model.expect_drain = 1'b1;
  committed_rate = excess_slot_rate(env, 0.30);
  excess_rate = excess_slot_rate(env, 0.55) / real'(ExcessCount);

  // TREE
  for (int i = 0; i < ExcessCount; i++) begin
    subscriber = ExcessFirst + i;
    if (subscriber / 8 != ExcessGroup) begin
      env.table_write(int'(TableSubscriberMap), subscriber, 128'(ExcessGroup), result);
      if (result != 0)
        env.error($sformatf("map write of idle subscriber %0d ended with %0d", subscriber, result));
    end
    shape_set(env, env.model.shaper.subscriber_node(subscriber), MinimumRate, excess_rate, Burst,
              Burst);
    feeds.push_back(shape_feed_of(8 * subscriber, ShapeLen64, FeedMargin * excess_rate));
  end
  shape_set(env, env.model.shaper.subscriber_node(ExcessCommitted), committed_rate,
            committed_rate, Burst, Burst);
  feeds.push_back(shape_feed_of(8 * ExcessCommitted, ShapeLen64, committed_rate));

  // SETTLE, THEN ONE WINDOW
  shape_keep(env, feeds, 20_000);
  env.model.window_start();
  for (int i = 0; i <= ExcessCount; i++)
    env.model.shaper.measure_node(env.model.shaper.subscriber_node(ExcessCommitted + i), env.cycle,
                                  ShapeSkip, 1'b1);
  shape_keep(env, feeds, Window);
  foreach (feeds[i]) policy_expect_backlogged(env, feeds[i].queue_id);

  // JUDGE
  ratio = shape_judge(env, "excess_committed_cir", ExcessCommitted, committed_rate);
  for (int i = 0; i < ExcessCount; i++) begin
    subscriber = ExcessFirst + i;
    ratio = env.model.shaper.rate(subscriber) / tu_model_pkg::bytes_per_cycle(excess_rate);
    if (ratio < worst_low) worst_low = ratio;
    if (ratio > worst_high) worst_high = ratio;
    if (ratio < 1.0 - ShapeTolerance || ratio > 1.0 + ShapeTolerance) begin
      misses++;
      env.error($sformatf("excess subscriber %0d at %.4f of its PIR", subscriber, ratio));
    end
  end
  $display("RESULT shape_excess_committed_pir %0d of %0d within 1%%, %.4f to %.4f (target 1.00)",
           ExcessCount - misses, ExcessCount, worst_low, worst_high);
  $display("RESULT shape_excess_committed_port %.4f B per cycle charged, offered %.4f",
           real'(env.model.port_bytes(ExcessGroup) + env.model.port_packets(ExcessGroup) *
                 env.model.overhead) / real'(env.model.window_cycles()),
           tu_model_pkg::bytes_per_cycle(committed_rate + excess_rate * real'(ExcessCount)));

  for (int i = 0; i <= ExcessCount; i++)
    shape_open(env, env.model.shaper.subscriber_node(ExcessCommitted + i));
  shape_finish(env);
endtask
