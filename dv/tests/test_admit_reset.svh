task automatic test_admit_reset(tu_env env);
  localparam int MeterQueue = 64;  // port 1
  localparam int LimitQueue = 128;  // port 2
  localparam int WredQueue = 192;  // port 3
  localparam int ProbeQueue = 256;  // port 4
  localparam int MeterId = 30;
  longint ready_cycle = -1;
  bit [31:0] first_handle;
  bit [31:0] train[$];
  int misses;

  env.set_cycle_limit(300_000);
  for (int p = 1; p <= 4; p++) env.set_drain(p, 4, 1);
  env.start();

  // THRESHOLDS, WRED AND A POLICING METER
  env.set_table(MeterTable, MeterId, meter_entry(
                7000, 14_000, MeterTrainCbs, MeterTrainPbs, 1'b0, 1'b1));
  env.set_table(int'(TableQueueProfile), MeterQueue, profile_entry(0, 0, MeterId, 1'b1));
  env.set_table(ThresholdTable, 1, threshold_entry(2000, 8, 1'b0));
  env.set_table(int'(TableQueueProfile), LimitQueue, profile_entry(1, 0, 0, 1'b0));
  env.set_table(WredTable, 4 + 0, wred_entry(0, 100_000, 0));
  env.set_table(int'(TableQueueProfile), WredQueue, profile_entry(0, 1, 0, 1'b0));
  env.set_table(ThresholdTable, PortLimitIndex + 4, limit_entry(5000));

  // RESET UNDER TRAFFIC
  env.traffic(1, 3, MeterQueue, WredQueue + 7, LenMix);
  env.wait_cycles(20_000);
  env.traffic_stop();
  if (env.discarded == 0) env.error("no drop before the reset");
  env.reset_begin();
  env.wait_cycles(8);

  // BEAT TAKEN IN THE FIRST CYCLE INTAKE ACCEPTS
  // It exceeds the old static limit of its queue, which the reset clears.
  first_handle = env.post_expect(LimitQueue, 9000, 0, 0);
  env.reset_end();
  fork
    // Read after a sample, s_axis_tready is the value the next edge takes.
    begin
      while (!env.vif.s_axis_tready) @(env.sampled);
      ready_cycle = env.cycle + 1;
    end
    env.wait_ready();
  join
  env.wait_posted();

  // RESET ENTRIES AND EMPTY COUNTS
  // The buffer is limited to one maximum packet, so every probe needs an
  // empty buffer, and the other queues are back on their reset profiles.
  void'(env.post_expect(MeterQueue, 1500, 2, 0));
  void'(env.post_expect(WredQueue, 1500, 0, 0));
  void'(env.post_expect(WredQueue, 1500, 0, 0));
  env.drain(20_000);
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(longint'(MaxPacketBytes)));
  void'(env.post_expect(ProbeQueue, MaxPacketBytes, 0, 0));
  env.drain(20_000);
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(UnlimitedBytes));

  // METER FULL AFTER RESET
  // The written bursts cap the full buckets of the reset.
  env.set_table(MeterTable, MeterId, meter_entry(
                7000, 14_000, MeterTrainCbs, MeterTrainPbs, 1'b0, 1'b1));
  env.set_table(int'(TableQueueProfile), MeterQueue, profile_entry(0, 0, MeterId, 1'b1));
  env.post_meter_train(MeterQueue, 1'b1, train);
  env.wait_posted();
  env.drain(50_000);
  env.check_expected();
  misses = env.meter_train_misses(train);
  $display("RESULT admit_reset train_colors_as_expected %0d of %0d", MeterTrainPackets - misses,
           MeterTrainPackets);

  if (!env.outcomes.exists(first_handle)) begin
    env.error("beat held through the reset never came out");
  end else if (env.outcomes[first_handle].accept_cycle != ready_cycle) begin
    env.error($sformatf(
              "beat held through the reset taken in cycle %0d, s_axis_tready first high in %0d",
              env.outcomes[first_handle].accept_cycle,
              ready_cycle
              ));
  end else if (env.outcomes[first_handle].color != 0) begin
    env.error($sformatf("first beat colored %0d", env.outcomes[first_handle].color));
  end
endtask
