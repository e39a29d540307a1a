// Two siblings with node quanta 1:3, both backlogged with 64 B packets on
// port 6: subscribers 48 and 49 of group 6, or groups 6 and 22 with one
// subscriber each (48 and 176). The first sibling first runs under a 10 Gb/s
// PIR for the given number of packets, returning from the wheel after nearly
// every one. Its PIR is then opened, and the next window must show the 1:3
// share. With shaped_packets at 0 no shaper is written, which gives the same
// share without any shaping as a control.
task automatic shape_sibling_change(tu_env env, longint shaped_packets,
                                    int level = ShapeSubscriber);
  localparam int Quantum = 10_000;
  localparam real ShapedRate = 10.0e9;
  localparam int ShapedBurst = 1500;
  localparam longint WindowBytes = 2_000_000;  // of the lighter sibling
  localparam int Port = 6;
  localparam int DrainBytes = 16;  // per cycle
  string name = level == ShapeGroup ? "sibling_group" : "sibling_change";
  int siblings[2];
  int queues[2];
  shape_feed_q_t feeds;
  int shaped_node;
  real ratio;
  real turn_cycles;
  real burst_cycles;
  longint cycles_per_packet = longint'(real'(MinPacketBytes + 20) /
                                      tu_model_pkg::bytes_per_cycle(ShapedRate)) + 1;

  if (level == ShapeGroup) begin
    siblings = '{6, 22};
    queues = '{8 * 48, 8 * 176};
  end else begin
    siblings = '{48, 49};
    queues = '{8 * 48, 8 * 49};
  end

  // Four times what the shaped packets need, so a slow node is measured
  // rather than stopped by the watchdog.
  shape_start(env, shaped_packets * cycles_per_packet * 4 + 3_000_000);

  // The MAC of port 6 is the limit, at half the enqueue rate of 64 B packets,
  // so both queues stay backlogged.
  env.set_drain(Port, DrainBytes, 1);
  env.model.expect_drain = 1'b1;
  shaped_node = shape_table_index(env, level, siblings[0]);
  shape_sibling_quantum(env, level, siblings[0], Quantum);
  shape_sibling_quantum(env, level, siblings[1], 3 * Quantum);
  foreach (queues[i]) feeds.push_back(shape_feed_of(queues[i], ShapeLen64, 100.0e9));

  // LONG SHAPED RUN
  // The 1% holds while the sibling's turn at the port's rate is shorter than
  // the time the shaped burst lasts at its PIR.
  if (shaped_packets > 0) begin
    turn_cycles = real'(3 * Quantum) / real'(longint'(MinPacketBytes) + env.model.overhead) *
        real'(MinPacketBytes) / real'(DrainBytes);
    burst_cycles = real'(ShapedBurst) / tu_model_pkg::bytes_per_cycle(ShapedRate);
    $display("RESULT shape_%s_turn sibling turn %.0f cycles at the port rate, ", name,
             turn_cycles, "burst %.0f cycles at the PIR", burst_cycles);
    shape_set(env, shaped_node, ShapedRate, ShapedRate, ShapedBurst, ShapedBurst);
    env.model.shaper.measure_node(shaped_node, env.cycle, ShapeSkip);
    while (env.model.shaper.sent_packets[shaped_node] < shaped_packets)
      shape_keep(env, feeds, 4096);
    $display("RESULT shape_%s_shaped_packets %0d (target %0d)", name,
             env.model.shaper.sent_packets[shaped_node], shaped_packets);
    void'(shape_judge(env, $sformatf("%s_10Gbps", name), shaped_node, ShapedRate));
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
    $display("RESULT shape_%s_ratio %.4f (target 3.00 within 1%%)", name, ratio);
  else $display("RESULT shape_sibling_control_ratio %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03)
    env.error($sformatf("share after the rate change %.4f, not within 1%% of 3", ratio));
  shape_finish(env);
endtask

task automatic shape_sibling_quantum(tu_env env, int level, int index, int quantum);
  int result;
  env.table_write(level == ShapeGroup ? int'(TableGroupNode) : int'(TableSubscriberNode), index,
                  128'(quantum), result);
  if (result != 0) env.error($sformatf("node write for %0d ended with %0d", index, result));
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

task automatic test_shape_sibling_group(tu_env env);
  shape_sibling_change(env, 20_000, ShapeGroup);
endtask
