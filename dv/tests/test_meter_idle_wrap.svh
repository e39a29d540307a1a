task automatic test_meter_idle_wrap(tu_env env);
  localparam int QueueId = 512;  // port 8
  localparam int MeterId = 20;
  localparam longint IdleCycles = (longint'(1) << 20) * 13 / 4;  // 3.25 wraps at one cycle per tick
  bit [31:0] train[2][$];

  env.set_cycle_limit(IdleCycles + 200_000);
  env.start();

  // ONE CYCLE PER TICK
  // The committed bucket needs about 1.4 wraps to refill from empty, so an
  // aliased elapsed time would show as a short refill.
  env.set_tick(1);
  env.set_table(MeterTable, MeterId, meter_entry(
                7000, 14_000, MeterTrainCbs, MeterTrainPbs, 1'b0, 1'b1));
  env.set_table(int'(TableQueueProfile), QueueId, profile_entry(0, 0, MeterId, 1'b1));
  env.wait_cycles(100);

  // TRAIN, IDLE, TRAIN
  for (int run = 0; run < 2; run++) begin
    env.post_meter_train(QueueId, 1'b1, train[run]);
    env.wait_posted();
    env.drain(20_000);
    if (run == 0) env.wait_cycles(int'(IdleCycles));
  end

  // SAME COLORS AFTER THE IDLE
  env.check_expected();
  for (int run = 0; run < 2; run++) begin
    int misses = env.meter_train_misses(train[run]);
    $display("RESULT meter_idle_wrap train_%0d_colors_as_expected %0d of %0d", run,
             MeterTrainPackets - misses, MeterTrainPackets);
  end
endtask
