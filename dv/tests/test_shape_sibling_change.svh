// Subscribers 48 and 49 of group 6 with node quanta 1:3, both backlogged with
// 64 B packets. Subscriber 48 first runs under a 10 Gb/s PIR for the given
// number of packets, returning from the wheel after nearly every one. Its PIR
// is then opened, and the next window must show the 1:3 share.
// With shaped_packets at 0 no shaper is written, which gives the same share
// without any shaping as a control.
task automatic shape_sibling_change(tu_env env, longint shaped_packets);
  localparam int Quantum = 10_000;
  localparam real ShapedRate = 10.0e9;
  localparam longint WindowBytes = 2_000_000;  // of the lighter subscriber
  localparam int Port = 6;
  int subscribers[2] = '{48, 49};
  int queues[2] = '{8 * 48, 8 * 49};
  shape_feed_q_t feeds;
  int shaped_node;
  real ratio;
  longint cycles_per_packet = longint'(real'(MinPacketBytes + 20) /
                                      tu_model_pkg::bytes_per_cycle(ShapedRate)) + 1;

  // Four times what the shaped packets need, so a slow node is measured
  // rather than stopped by the watchdog.
  shape_start(env, shaped_packets * cycles_per_packet * 4 + 3_000_000);

  // The MAC of port 6 is the limit, at half the enqueue rate of 64 B packets,
  // so both queues stay backlogged.
  env.set_drain(Port, 16, 1);
  env.model.expect_drain = 1'b1;
  shaped_node = env.model.shaper.subscriber_node(subscribers[0]);
  shape_node_quantum(env, subscribers[0], Quantum);
  shape_node_quantum(env, subscribers[1], 3 * Quantum);
  foreach (queues[i]) feeds.push_back(shape_feed_of(queues[i], ShapeLen64, 100.0e9));

  // LONG SHAPED RUN
  if (shaped_packets > 0) begin
    shape_set(env, shaped_node, ShapedRate, ShapedRate, 1500, 1500);
    env.model.shaper.measure_node(shaped_node, env.cycle, ShapeSkip);
    while (env.model.shaper.sent_packets[shaped_node] < shaped_packets)
      shape_keep(env, feeds, 4096);
    $display("RESULT shape_sibling_change_shaped_packets %0d (target %0d)",
             env.model.shaper.sent_packets[shaped_node], shaped_packets);
    void'(shape_judge(env, "sibling_change_10Gbps", shaped_node, ShapedRate));
    shape_open(env, shaped_node);
  end

  // THE SHARE
  shape_keep(env, feeds, 20_000);
  env.model.window_start();
  while (env.model.bytes_out(queues[0]) < WindowBytes &&
         env.model.bytes_out(queues[1]) < 3 * WindowBytes)
    shape_keep(env, feeds, 1024);
  foreach (queues[i]) policy_expect_backlogged(env, queues[i]);
  ratio = real'(env.model.bytes_out(queues[1])) / real'(env.model.bytes_out(queues[0]));
  if (shaped_packets > 0)
    $display("RESULT shape_sibling_change_ratio %.4f (target 3.00 within 1%%)", ratio);
  else $display("RESULT shape_sibling_control_ratio %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03)
    env.error($sformatf("share after the rate change %.4f, not within 1%% of 3", ratio));
  shape_finish(env);
endtask

task automatic test_shape_sibling_change(tu_env env);
  shape_sibling_change(env, 20_000);
endtask

task automatic test_shape_sibling_control(tu_env env);
  shape_sibling_change(env, 0);
endtask

task automatic test_shape_sibling_change_full(tu_env env);
  shape_sibling_change(env, 1_000_000);
endtask
