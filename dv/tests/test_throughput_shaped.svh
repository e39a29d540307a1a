// The throughput run with every subscriber held by its own PIR to 1.25 times
// its share of the offered load (charges with overhead), with a 1,500 B
// burst, so every departure spends from a bucket that refills under it.
task automatic test_throughput_shaped(tu_env env);
  localparam longint Packets = 200_000;
  localparam longint WindowStart = 20_000;
  localparam longint WindowEnd = 180_000;
  localparam real Headroom = 1.25;
  localparam int Burst = 1500;
  localparam int NumSubscribers = NumQueues / ClassSlots;
  longint enqueue_start_cycle = -1;
  longint enqueue_end_cycle = -1;
  longint dequeue_start_cycle = -1;
  longint dequeue_end_cycle = -1;
  longint spends_start = 0;
  longint spends;
  real enqueue_rate;
  real dequeue_rate;
  real share_bps;
  int result;

  env.set_cycle_limit(1_500_000);
  for (int p = 0; p < NumPorts; p++) begin
    env.set_pool(p, 262_144);
    env.set_drain(p, 64, 1);
  end
  env.start();

  // SUBSCRIBER RATES
  // One packet of 64 B plus overhead per slot, spread over every subscriber.
  share_bps = real'(longint'(MinPacketBytes) + env.model.overhead) / 2.0 * 8.0 *
      tu_model_pkg::ClockHz / real'(NumSubscribers);
  for (int s = 0; s < NumSubscribers; s++) begin
    env.shaper_write(env.model.shaper.subscriber_node(s), Headroom * share_bps,
                     Headroom * share_bps, Burst, Burst, result);
    if (result != 0)
      env.error($sformatf("shaper write for subscriber %0d ended with %0d", s, result));
  end
  $display("RESULT throughput_shaped_subscriber_pir %.3f Mb/s with a %0d B burst",
           Headroom * share_bps / 1.0e6, Burst);

  // OFFER ONE PER SLOT
  env.traffic(1, 2, 0, NumQueues - 1, LenFixed);
  while (env.accepted < Packets || dequeue_end_cycle < 0) begin
    @(env.sampled);
    if (enqueue_start_cycle < 0 && env.accepted >= WindowStart) enqueue_start_cycle = env.cycle;
    if (enqueue_end_cycle < 0 && env.accepted >= WindowEnd) enqueue_end_cycle = env.cycle;
    if (dequeue_start_cycle < 0 && env.dequeued >= WindowStart) begin
      dequeue_start_cycle = env.cycle;
      spends_start = env.model.shaper.spends;
    end
    if (dequeue_end_cycle < 0 && env.dequeued >= WindowEnd) dequeue_end_cycle = env.cycle;
    if (env.accepted >= Packets) env.traffic_stop();
  end
  spends = env.model.shaper.spends - spends_start;
  env.traffic_stop();
  env.drain(200_000);

  // STEADY WINDOW RATES
  enqueue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(enqueue_end_cycle - enqueue_start_cycle);
  dequeue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(dequeue_end_cycle - dequeue_start_cycle);
  $display("RESULT throughput_shaped enqueue %.3f per 2 cycles (target 1.000)", enqueue_rate);
  $display("RESULT throughput_shaped dequeue %.3f per 2 cycles (target 1.000)", dequeue_rate);
  $display("RESULT throughput_shaped_spends %0d departures left a PIR bucket spent in the window",
           spends);
  if (env.discarded != 0) env.error($sformatf("%0d descriptors discarded", env.discarded));
  if (enqueue_rate < 0.999 || dequeue_rate < 0.999)
    env.error($sformatf("rates %.3f and %.3f per 2 cycles, below one per slot", enqueue_rate,
                        dequeue_rate));
endtask
