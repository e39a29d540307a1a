task automatic test_strict_wait(tu_env env);
  int ports[2] = '{2, 3};
  int strict_queues[2] = '{16 * 8 + 7, 24 * 8 + 6};  // subscriber 16 class 7, subscriber 24 class 6
  int bulk_queues[2][3] = '{'{128, 129, 136}, '{192, 193, 200}};
  int drain_bytes = 32;  // per cycle, about 100 Gb/s
  int strict_length = 256;
  int strict_gap = 80;  // 10% of the port rate
  int strict_packets = 200;
  longint limit_cycles;
  longint worst_wait = 0;
  longint worst_excess = -1_000_000;
  int result;

  env.set_cycle_limit(300_000);
  foreach (ports[i]) begin
    env.set_pool(ports[i], 32768);
    env.set_drain(ports[i], drain_bytes, 1);
  end
  env.start();
  env.model.expect_drain = 1'b1;

  // STRICT CLASSES
  foreach (strict_queues[i]) begin
    env.table_write(int'(TableClass), strict_queues[i], 128'(1536) | (128'(1) << 17), result);
    if (result != 0)
      env.error($sformatf("class write for queue %0d ended with %0d", strict_queues[i], result));
    env.model.watch_wait(strict_queues[i]);
  end

  // BULK BACKLOG, THEN STRICT ARRIVALS ON BOTH PORTS IN THE SAME CYCLE
  foreach (bulk_queues[i, j]) policy_top_up(env, bulk_queues[i][j], 4, MaxPacketBytes);
  env.wait_cycles(1000);
  env.model.window_start();
  for (int n = 0; n < strict_packets; n++) begin
    foreach (strict_queues[i]) void'(env.post(strict_queues[i], strict_length));
    foreach (bulk_queues[i, j]) begin
      if (env.model.queue_backlog(bulk_queues[i][j]) < 3)
        void'(env.post(bulk_queues[i][j], MaxPacketBytes));
    end
    env.wait_cycles(strict_gap - 8 + env.rand_range(0, 16));
  end
  env.wait_cycles(2000);

  // Every strict packet against its own bound: one maximum packet of the port,
  // its own class backlog at the port rate, and 48 cycles.
  foreach (strict_queues[i]) begin
    int queue_id = strict_queues[i];
    tu_model_pkg::wait_sample_q_t samples = env.model.wait_samples[queue_id];
    if (env.model.packets_out(queue_id) != longint'(strict_packets))
      env.error($sformatf(
                "%0d of %0d strict packets of queue %0d left",
                env.model.packets_out(queue_id),
                strict_packets,
                queue_id
                ));
    foreach (samples[n]) begin
      tu_model_pkg::wait_sample_t sample = samples[n];
      limit_cycles = (longint'(MaxPacketBytes) + sample.bytes_ahead + longint'(drain_bytes) - 1) /
          longint'(drain_bytes) + 48;
      if (sample.wait_cycles > worst_wait) worst_wait = sample.wait_cycles;
      if (sample.wait_cycles - limit_cycles > worst_excess)
        worst_excess = sample.wait_cycles - limit_cycles;
      if (sample.wait_cycles > limit_cycles)
        env.error($sformatf(
                  "queue %0d packet %0d waited %0d cycles, bound %0d",
                  queue_id,
                  n,
                  sample.wait_cycles,
                  limit_cycles
                  ));
    end
  end
  $display("RESULT strict_wait_max %0d cycles (target %0d cycles with an empty strict queue)",
           worst_wait, (MaxPacketBytes + drain_bytes - 1) / drain_bytes + 48);
  $display("RESULT strict_wait_margin %0d cycles (target 0 or less)", worst_excess);

  foreach (ports[i]) env.set_drain(ports[i], 2048, 1);
  env.drain(100_000);
endtask
