// The strict class of subscriber 16 on port 2 is held to 10% of the port by
// the subscriber's own PIR, while the source offers it a little less than
// that in random gaps. Bulk 9,216 B packets of subscribers 17 and 144 keep the
// port busy. A strict packet may wait for its PIR when the bucket is short,
// and that wait is added to the bound from the model's bucket at the post.
task automatic test_shape_strict_wait(tu_env env);
  localparam int Port = 2;
  localparam int StrictQueue = 16 * 8 + 7;
  localparam int DrainBytes = 32;  // per cycle, about 100 Gb/s
  localparam int StrictLength = 256;
  localparam int StrictPackets = 400;
  int bulk_queues[3] = '{17 * 8, 17 * 8 + 1, 144 * 8};
  real port_bps = real'(DrainBytes) * 8.0 * tu_model_pkg::ClockHz;
  real shaped_bps = port_bps / 10.0;
  real shaped_rate = tu_model_pkg::bytes_per_cycle(shaped_bps);
  int mean_gap;
  int node;
  int result;
  longint extra[$];
  longint worst_wait = 0;
  longint worst_excess = -1_000_000;
  longint limit_cycles;
  tu_model_pkg::wait_sample_q_t samples;

  env.set_cycle_limit(400_000);
  env.set_pool(Port, 32768);
  env.set_drain(Port, DrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  node = env.model.shaper.subscriber_node(16);

  // SHAPED STRICT CLASS
  env.table_write(int'(TableClass), StrictQueue, 128'(1536) | (128'(1) << 17), result);
  if (result != 0) env.error($sformatf("class write ended with %0d", result));
  shape_set(env, node, shaped_bps, shaped_bps, 1500, 1500);
  env.model.watch_wait(StrictQueue);
  mean_gap = int'($ceil(real'(StrictLength + int'(env.model.overhead)) / (0.95 * shaped_rate)));

  // BULK BACKLOG AND STRICT ARRIVALS
  foreach (bulk_queues[i]) policy_top_up(env, bulk_queues[i], 4, MaxPacketBytes);
  env.wait_cycles(1000);
  env.model.window_start();
  for (int n = 0; n < StrictPackets; n++) begin
    real level = env.model.shaper.pir_now(node, env.cycle);
    real ahead = real'(env.model.queue_bytes[StrictQueue] +
                       env.model.overhead * env.model.queue_backlog(StrictQueue));
    extra.push_back(level - ahead > 0.0 ? 0 : longint'($ceil((ahead - level) / shaped_rate)) +
                    shape_return_lateness(2));
    void'(env.post(StrictQueue, StrictLength));
    foreach (bulk_queues[i])
      if (env.model.queue_backlog(bulk_queues[i]) < 3) void'(env.post(bulk_queues[i],
                                                                      MaxPacketBytes));
    env.wait_cycles(mean_gap - 8 + env.rand_range(0, 16));
  end
  env.wait_cycles(3000);

  // EVERY STRICT PACKET AGAINST ITS BOUND
  samples = env.model.wait_samples[StrictQueue];
  if (samples.size() != StrictPackets)
    env.error($sformatf("%0d of %0d strict packets left", samples.size(), StrictPackets));
  foreach (samples[n]) begin
    limit_cycles = (longint'(MaxPacketBytes) + samples[n].bytes_ahead + longint'(DrainBytes) - 1) /
        longint'(DrainBytes) + 48 + (n < extra.size() ? extra[n] : 0);
    if (samples[n].wait_cycles > worst_wait) worst_wait = samples[n].wait_cycles;
    if (samples[n].wait_cycles - limit_cycles > worst_excess)
      worst_excess = samples[n].wait_cycles - limit_cycles;
    if (samples[n].wait_cycles > limit_cycles)
      env.error($sformatf("strict packet %0d waited %0d cycles, bound %0d", n,
                          samples[n].wait_cycles, limit_cycles));
  end
  $display("RESULT shape_strict_wait_max %0d cycles (target %0d cycles with an empty strict queue)",
           worst_wait, (MaxPacketBytes + DrainBytes - 1) / DrainBytes + 48);
  $display("RESULT shape_strict_wait_margin %0d cycles (target 0 or less)", worst_excess);

  shape_open(env, node);
  env.set_drain(Port, 2048, 1);
  env.drain(100_000);
endtask
