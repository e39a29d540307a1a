task automatic test_admit_throughput(tu_env env);
  localparam longint Packets = 200_000;
  localparam longint WindowStart = 20_000;
  localparam longint WindowEnd = 180_000;
  localparam int NumMeters = 4096;
  localparam int ThresholdProfile = 1;
  localparam int WredProfile = 1;
  longint enqueue_start_cycle = -1;
  longint enqueue_end_cycle = -1;
  longint dequeue_start_cycle = -1;
  longint dequeue_end_cycle = -1;
  real enqueue_rate;
  real dequeue_rate;
  bit slverr;
  int result;

  env.set_cycle_limit(1_500_000);
  for (int p = 0; p < NumPorts; p++) begin
    env.set_pool(p, 262_144);
    env.set_drain(p, 64, 1);
  end
  env.start();

  // METER, THRESHOLDS AND WRED ON EVERY QUEUE
  // The meters keep their reset entries (100 Gb/s, 1 MB bursts), and the WRED
  // minimum sits above what a queue holds in this run, so nothing is dropped.
  env.set_table(ThresholdTable, ThresholdProfile, threshold_entry(1_000_000, 4, 1'b1));
  for (int c = 0; c < 3; c++)
    env.set_table(WredTable, WredProfile * 4 + c, wred_entry(100_000, 200_000, 100_000));
  env.set_table(WredTable, WredProfile * 4 + WredWeightSlot, wred_weight_entry(2));

  // Only data word 0 of a queue profile is used, so the other words are
  // written once.
  for (int word = 1; word < 4; word++) env.reg_write(env.reg_table_data[word], 32'b0, slverr);
  for (int q = 0; q < NumQueues; q++) begin
    bit [127:0] entry = profile_entry(ThresholdProfile, WredProfile, q % NumMeters, 1'b1);
    env.reg_write(env.reg_table_data[0], entry[31:0], slverr);
    env.table_command(int'(TableQueueProfile), q, 1'b1, result);
    if (slverr || result != 0) env.error($sformatf("queue %0d profile write failed", q));
    env.model.now_cycle = env.cycle;
    env.model.table_write(int'(TableQueueProfile), q, entry);
  end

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
  $display("RESULT admit_throughput enqueue %.3f per 2 cycles", enqueue_rate);
  $display("RESULT admit_throughput dequeue %.3f per 2 cycles", dequeue_rate);
  if (env.discarded != 0) env.error($sformatf("%0d descriptors discarded", env.discarded));
  if (enqueue_rate < 0.9995 || dequeue_rate < 0.9995)
    env.error("below one enqueue and one dequeue every 2 cycles");
endtask
