task automatic test_throughput(tu_env env);
  localparam longint Packets = 200_000;
  localparam longint WindowStart = 20_000;
  localparam longint WindowEnd = 180_000;
  localparam real MinRate = 0.9995;
  longint enqueue_start_cycle = -1;
  longint enqueue_end_cycle = -1;
  longint dequeue_start_cycle = -1;
  longint dequeue_end_cycle = -1;
  longint stop_cycle = -1;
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
    if (stop_cycle < 0 && env.accepted >= Packets) begin
      env.traffic_stop();
      stop_cycle = env.cycle;
    end
  end
  env.traffic_stop();
  env.drain(100_000);
  if (env.discarded != 0) env.error($sformatf("%0d descriptors discarded", env.discarded));

  // STEADY WINDOW RATES
  if (enqueue_start_cycle < 0 || enqueue_end_cycle <= enqueue_start_cycle ||
      dequeue_start_cycle < 0 || dequeue_end_cycle <= dequeue_start_cycle) begin
    env.error("rate window never opened or closed");
    return;
  end
  // The dequeue window must close while beats still arrive, or it would
  // measure the drain of the last queues.
  if (dequeue_end_cycle > stop_cycle)
    env.error($sformatf(
              "dequeue window ran %0d cycles into the drain", dequeue_end_cycle - stop_cycle));
  enqueue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(enqueue_end_cycle - enqueue_start_cycle);
  dequeue_rate = 2.0 * real'(WindowEnd - WindowStart) /
      real'(dequeue_end_cycle - dequeue_start_cycle);
  $display("RESULT throughput enqueue %.4f per 2 cycles", enqueue_rate);
  $display("RESULT throughput dequeue %.4f per 2 cycles", dequeue_rate);
  if (enqueue_rate < MinRate || dequeue_rate < MinRate)
    env.error("below one enqueue and one dequeue every 2 cycles");
endtask
