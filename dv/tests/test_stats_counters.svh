task automatic test_stats_counters(tu_env env);
  localparam int QueueSpan = 1024;  // 128 subscribers on every port
  localparam int Phases = 6;
  localparam int ProbesPerPhase = 40;
  localparam int SampledRows = 4096;  // untouched queue rows drawn for the final reads
  int disabled[4] = '{37, 300, 555, 1000};
  int rows[$];
  bit touched[int];
  int result;
  int reads_with_clear = 0;
  int rows_checked = 0;

  env.set_cycle_limit(1_500_000);
  for (int p = 0; p < NumPorts; p++) env.set_pool(p, env.rand_range(MaxPacketBytes, 65_536));
  env.start();
  env.model.expect_drain = 1'b1;
  env.gap_percent = 10;
  env.pause_random(300, 2_000);

  // DISABLED QUEUES
  foreach (disabled[i]) begin
    env.table_write(int'(TableQueueProfile), disabled[i], 128'd0, result);
    if (result != 0) env.error($sformatf("profile write of queue %0d ended with %0d", i, result));
  end

  // TRAFFIC WITH DROPS AND READS WITH CLEAR
  for (int phase = 0; phase < Phases; phase++) begin
    int len_kind = phase % 3;
    int rate_den = len_kind == LenFixed ? 3 : len_kind == LenMix ? 8 : 32;
    for (int p = 0; p < NumPorts; p++)
    env.set_drain(p, env.rand_range(8, 64), env.rand_range(1, 3));
    env.traffic(1, rate_den, 0, QueueSpan - 1, len_kind);
    for (int probe = 0; probe < ProbesPerPhase; probe++) begin
      int queue_id = env.rand_range(0, QueueSpan - 1);
      stat_kind_e kind = stat_kind_e'(env.rand_range(0, 2));
      bit clear = env.rand_range(0, 3) != 0;
      void'(env.post(queue_id, 0, env.rand_range(0, 3)));
      void'(env.post(env.rand_range(0, QueueSpan - 1), MaxPacketBytes + env.rand_range(1, 50_000)));
      void'(env.post(NumQueues + env.rand_range(0, NumQueues - 1), MinPacketBytes));
      void'(env.post(disabled[env.rand_range(0, 3)], env.packet_length(LenMix)));
      stats_probe(env, int'(TableQueueCounter), env.model.stats.queue_row(queue_id, kind), clear);
      stats_probe(env, int'(TableDropCounter), env.rand_range(1, 2), 1'b1);
      reads_with_clear += 1 + int'(clear);
      env.wait_cycles(env.rand_range(20, 400));
    end
  end
  env.traffic_stop();
  env.release_pauses();
  for (int p = 0; p < NumPorts; p++) env.set_drain(p, 64, 1);
  env.drain(200_000);

  // FINAL READS
  // Every row that saw an event or a read, and a random sample of the others.
  env.model.stats.touched_rows(int'(TableQueueCounter), rows);
  foreach (rows[i]) touched[rows[i]] = 1'b1;
  for (int i = 0; i < SampledRows; i++) begin
    int row = env.rand_range(0, 3 * NumQueues - 1);
    if (!touched.exists(row)) begin
      rows.push_back(row);
      touched[row] = 1'b1;
    end
  end
  foreach (rows[i]) begin
    stats_probe(env, int'(TableQueueCounter), rows[i], 1'b0);
    env.model.stats.check_row(int'(TableQueueCounter), rows[i]);
    rows_checked++;
  end
  for (int reason = 0; reason < 16; reason++) begin
    stats_probe(env, int'(TableDropCounter), reason, 1'b0);
    env.model.stats.check_row(int'(TableDropCounter), reason);
    rows_checked++;
  end
  $display("RESULT stats_counters_rows_checked %0d (queue rows touched or sampled, and 16 reasons)",
           rows_checked);
  $display("RESULT stats_counters_reads_with_clear %0d", reads_with_clear);
endtask

// A counter read whose value only the model checks.
task automatic stats_probe(tu_env env, int table_id, int index, bit clear);
  bit [127:0] data;
  int result;
  env.counter_read(table_id, index, clear, data, result);
  if (result != 0)
    env.error($sformatf(
              "read of table %0d row %0d ended with %0d, data 0x%0h", table_id, index, result, data
              ));
endtask
