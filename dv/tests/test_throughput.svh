task automatic test_throughput(tu_env env);
  localparam longint Packets = 200_000;
  localparam longint WindowStart = 20_000;
  localparam longint WindowEnd = 180_000;
  longint enqueue_start_cycle = -1;
  longint enqueue_end_cycle = -1;
  longint dequeue_start_cycle = -1;
  longint dequeue_end_cycle = -1;
  real enqueue_rate;
  real dequeue_rate;

  env.set_cycle_limit(650_000);
  for (int p = 0; p < NumPorts; p++) begin
    env.set_pool(p, 262_144);
    env.set_drain(p, 64, 1);
  end
  env.start();

  // OFFER ONE PER SLOT
  env.traffic(1, 2, 0, NumQueues - 1, LenFixed);
  while (env.accepted < Packets || dequeue_end_cycle < 0) begin
    @(env.sampled);
    if (enqueue_start_cycle < 0 && env.accepted >= WindowStart) enqueue_start_cycle = env.cycle;
    if (enqueue_end_cycle < 0 && env.accepted >= WindowEnd) enqueue_end_cycle = env.cycle;
    if (dequeue_start_cycle < 0 && env.dequeued >= WindowStart) dequeue_start_cycle = env.cycle;
    if (dequeue_end_cycle < 0 && env.dequeued >= WindowEnd) dequeue_end_cycle = env.cycle;
    if (env.accepted >= Packets) env.traffic_stop();
  end
  env.traffic_stop();
  env.drain(100_000);

  // STEADY WINDOW RATES
  enqueue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(enqueue_end_cycle - enqueue_start_cycle);
  dequeue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(dequeue_end_cycle - dequeue_start_cycle);
  $display("RESULT throughput enqueue %.3f per 2 cycles", enqueue_rate);
  $display("RESULT throughput dequeue %.3f per 2 cycles", dequeue_rate);
  if (env.discarded != 0) env.error($sformatf("%0d descriptors discarded", env.discarded));
endtask
