// A subscriber at 10 Mb/s and a 1,500 B burst sends one burst, stays idle
// across the given number of wraps of the 20-bit step count, and must then
// send exactly one burst again before it settles at its rate. Over the same
// time a second subscriber waits on the wheel behind a 9,216 B packet, at a
// rate that makes its wait 131,072 cycles longer than the wraps, so its 64 B
// packet must leave within the return bound of its refill.
task automatic shape_idle_wrap(tu_env env, int wraps);
  localparam int Subscriber = 24;  // port 3
  localparam int QueueId = 8 * Subscriber;
  localparam real Rate = 10.0e6;
  localparam int Burst = 1500;
  localparam longint GapCycles = 2000;  // far above a back-to-back departure
  localparam int Waiting = 40;  // port 5
  localparam longint WaitPastWraps = 131_072;
  shape_feed_q_t feed = '{shape_feed_of(QueueId, ShapeLen64, Rate)};
  int node;
  int expected_burst;
  int burst_count;
  longint idle_cycles;
  bit slverr;
  longint wrap_cycles = tu_model_pkg::StepCycles << ShapeStampBits;
  int waiting_node;
  real waiting_rate;
  longint waiting_before;
  longint waiting_due;
  longint waiting_limit;

  shape_start(env, (longint'(wraps) + 1) * wrap_cycles + 3_000_000);
  env.model.expect_drain = 1'b1;
  node = env.model.shaper.subscriber_node(Subscriber);
  expected_burst = (Burst + MinPacketBytes + int'(env.model.overhead) - 1) /
      (MinPacketBytes + int'(env.model.overhead));

  // FIRST BURST
  env.reg_write(env.register_value("TICK"), ShapeShortTick, slverr);
  if (slverr) env.error("TICK write refused");
  shape_set(env, node, Rate, Rate, Burst, Burst);
  shape_burst(env, QueueId, expected_burst + 2, node, GapCycles, burst_count);
  $display("RESULT shape_idle_wrap_first_burst %0d packets (target %0d)", burst_count,
           expected_burst);
  if (burst_count != expected_burst)
    env.error($sformatf("first burst of %0d packets, expected %0d", burst_count, expected_burst));
  env.drain(200_000);

  // SPENT ACROSS THE SAME WRAPS
  waiting_node = env.model.shaper.subscriber_node(Waiting);
  waiting_rate = real'(MaxPacketBytes + int'(env.model.overhead) - Burst) * 8.0 *
      tu_model_pkg::ClockHz / real'(longint'(wraps) * wrap_cycles + WaitPastWraps);
  shape_set(env, waiting_node, tu_model_pkg::OpenRateBps, waiting_rate,
            tu_model_pkg::OpenBurstBytes, Burst);
  waiting_before = env.model.shaper.sent_packets[waiting_node];
  void'(env.post(8 * Waiting, MaxPacketBytes));
  void'(env.post(8 * Waiting, MinPacketBytes));
  env.wait_posted();
  env.wait_cycles(1000);
  if (env.model.shaper.sent_packets[waiting_node] != waiting_before + 1)
    env.error("the 9,216 B packet of the spent subscriber did not leave alone");
  waiting_due = env.model.shaper.pir_positive[waiting_node];
  waiting_limit = waiting_due + shape_return_lateness(2) + ShapePickCycles;
  $display("RESULT shape_idle_wrap_spent waits %0d cycles from its 9,216 B packet at %.3f Mb/s",
           waiting_due - env.model.shaper.charged_at[waiting_node], waiting_rate / 1.0e6);

  // IDLE ACROSS SEVERAL WRAPS
  idle_cycles = longint'(wraps) * wrap_cycles + longint'(env.rand_range(0, 1 << 16));
  env.wait_cycles(int'(idle_cycles));

  // EXACTLY ONE BURST, THEN THE RATE
  env.model.shaper.measure_node(node, env.cycle, 1);
  shape_burst(env, QueueId, expected_burst + 4, node, GapCycles, burst_count);
  $display("RESULT shape_idle_wrap_burst %0d packets after %0d idle cycles (target %0d)",
           burst_count, idle_cycles, expected_burst);
  if (burst_count != expected_burst)
    env.error($sformatf("burst after idle of %0d packets, expected %0d", burst_count,
                        expected_burst));
  shape_measure(env, feed, node, 200_000, 1_000_000);
  void'(shape_judge(env, "idle_wrap_10Mbps", node, Rate));

  // RETURN OF THE SPENT SUBSCRIBER
  while (env.model.shaper.sent_packets[waiting_node] < waiting_before + 2 &&
         env.cycle <= waiting_limit)
    @(env.sampled);
  if (env.model.shaper.sent_packets[waiting_node] < waiting_before + 2)
    env.error($sformatf("spent subscriber not back %0d cycles after its refill",
                        waiting_limit - waiting_due));
  else
    $display("RESULT shape_idle_wrap_spent_return %0d cycles after the refill (limit %0d)",
             env.model.shaper.charged_at[waiting_node] - waiting_due, waiting_limit - waiting_due);
  if (env.model.shaper.charged_at[waiting_node] > waiting_limit)
    env.error($sformatf("spent subscriber left %0d cycles after its refill, limit %0d",
                        env.model.shaper.charged_at[waiting_node] - waiting_due,
                        waiting_limit - waiting_due));

  shape_open(env, waiting_node);
  shape_open(env, node);
  shape_finish(env);
endtask

task automatic test_shape_idle_wrap(tu_env env);
  shape_idle_wrap(env, 1);
endtask

task automatic test_shape_idle_wrap_full(tu_env env);
  shape_idle_wrap(env, 4);
endtask

// Posts the packets at once and counts the departures of the node up to the
// first gap longer than gap_cycles.
task automatic shape_burst(tu_env env, int queue_id, int packets, int node, longint gap_cycles,
                           output int count);
  longint start_packets = env.model.shaper.sent_packets[node];
  longint last_seen = start_packets;
  longint last_cycle = -1;
  longint start_cycle = env.cycle;
  for (int n = 0; n < packets; n++) void'(env.post(queue_id, MinPacketBytes));
  forever begin
    @(env.sampled);
    if (env.model.shaper.sent_packets[node] != last_seen) begin
      last_seen = env.model.shaper.sent_packets[node];
      last_cycle = env.cycle;
    end
    if (last_cycle >= 0 && env.cycle - last_cycle > gap_cycles) break;
    if (last_cycle < 0 && env.cycle - start_cycle > 100_000) break;
  end
  count = int'(last_seen - start_packets);
endtask
