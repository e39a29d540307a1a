// The throughput run with every subscriber held by its own PIR to 1.25 times
// its share of the offered load (charges with overhead), with a 1,500 B
// burst. Evenly spread beats almost never empty such a bucket, so each beat
// follows the one before it to the same subscriber with a chance of 60%,
// which keeps every share even but sends short trains that spend buckets all
// through the window. The first 4,000 beats wait with dequeue off, because at
// one beat per slot a slot lost before the window is never made up.
task automatic test_throughput_shaped(tu_env env);
  localparam longint Packets = 200_000;
  localparam longint Backlog = 4_000;
  localparam longint WindowStart = 20_000;
  localparam longint WindowEnd = 180_000;
  localparam int Quarters = 4;
  localparam real Headroom = 1.25;
  localparam int Burst = 1500;
  localparam int StayPercent = 60;
  localparam real SpendFloor = 0.01;  // PIR spends per departure over the window
  localparam real QuarterFloor = 0.0025;  // in each quarter of the window
  localparam int NumSubscribers = NumQueues / ClassSlots;
  longint enqueue_start_cycle = -1;
  longint enqueue_end_cycle = -1;
  longint dequeue_start_cycle = -1;
  longint dequeue_end_cycle = -1;
  longint quarter_spends[Quarters];
  longint spends_mark = 0;
  longint spends;
  int quarter = 0;
  bit dequeue_on = 1'b0;
  real enqueue_rate;
  real dequeue_rate;
  real share_bps;
  real refill_cycles;
  longint deepest = 0;
  int result;

  env.set_cycle_limit(2_000_000);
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
  env.set_control(1'b1, 1'b0);
  env.traffic_trains(StayPercent);
  env.traffic(1, 2, 0, NumQueues - 1, LenFixed);
  while (env.accepted < Packets || dequeue_end_cycle < 0) begin
    @(env.sampled);
    if (!dequeue_on && env.accepted >= Backlog) begin
      dequeue_on = 1'b1;
      env.set_control(1'b1, 1'b1);
    end
    if (enqueue_start_cycle < 0 && env.accepted >= WindowStart) enqueue_start_cycle = env.cycle;
    if (enqueue_end_cycle < 0 && env.accepted >= WindowEnd) enqueue_end_cycle = env.cycle;
    if (dequeue_start_cycle < 0 && env.dequeued >= WindowStart) begin
      dequeue_start_cycle = env.cycle;
      spends_mark = env.model.shaper.spends;
    end
    if (dequeue_start_cycle >= 0 && quarter < Quarters &&
        env.dequeued >= WindowStart + (WindowEnd - WindowStart) * (longint'(quarter) + 1) /
        longint'(Quarters)) begin
      quarter_spends[quarter] = env.model.shaper.spends - spends_mark;
      spends_mark = env.model.shaper.spends;
      quarter++;
    end
    if (dequeue_end_cycle < 0 && env.dequeued >= WindowEnd) dequeue_end_cycle = env.cycle;
    if (env.accepted >= Packets) env.traffic_stop();
  end
  env.traffic_stop();
  env.traffic_trains(0);

  // DRAIN
  // The deepest subscriber leaves at its PIR, one charge per refill.
  for (int s = 0; s < NumSubscribers; s++) begin
    longint depth = 0;
    for (int c = 0; c < ClassSlots; c++) depth += env.model.queue_backlog(s * ClassSlots + c);
    if (depth > deepest) deepest = depth;
  end
  refill_cycles = real'(longint'(MinPacketBytes) + env.model.overhead) /
      tu_model_pkg::bytes_per_cycle(Headroom * share_bps);
  $display("RESULT throughput_shaped_deepest %0d descriptors on one subscriber at the end", deepest);
  env.drain(int'(real'(deepest + 2) * refill_cycles) + 20_000);

  // STEADY WINDOW RATES
  enqueue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(enqueue_end_cycle - enqueue_start_cycle);
  dequeue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(dequeue_end_cycle - dequeue_start_cycle);
  spends = 0;
  foreach (quarter_spends[i]) spends += quarter_spends[i];
  $display("RESULT throughput_shaped enqueue %.3f per 2 cycles (target 1.000)", enqueue_rate);
  $display("RESULT throughput_shaped dequeue %.3f per 2 cycles (target 1.000)", dequeue_rate);
  $display("RESULT throughput_shaped_spends %.4f per departure, %0d in the window (floor %.4f)",
           real'(spends) / real'(WindowEnd - WindowStart), spends, SpendFloor);
  foreach (quarter_spends[i]) begin
    real per_departure = real'(quarter_spends[i]) * real'(Quarters) /
        real'(WindowEnd - WindowStart);
    $display("RESULT throughput_shaped_spends_quarter_%0d %.4f per departure (floor %.4f)", i + 1,
             per_departure, QuarterFloor);
    if (per_departure < QuarterFloor)
      env.error($sformatf("quarter %0d of the window: %.4f spends per departure", i + 1,
                          per_departure));
  end
  if (real'(spends) / real'(WindowEnd - WindowStart) < SpendFloor)
    env.error($sformatf("%0d spends in the window, under %.4f per departure", spends, SpendFloor));
  if (env.discarded != 0) env.error($sformatf("%0d descriptors discarded", env.discarded));
  if (enqueue_rate < 0.999 || dequeue_rate < 0.999)
    env.error($sformatf("rates %.3f and %.3f per 2 cycles, below one per slot", enqueue_rate,
                        dequeue_rate));
endtask
