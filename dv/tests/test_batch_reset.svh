task automatic test_batch_reset(tu_env env);
  localparam int TrafficCycles = 5_000;
  bit [31:0] status;
  bit [31:0] init_status;
  bit slverr;
  int result;
  int position;
  int code;
  longint dequeued_before;

  env.set_cycle_limit(400_000);

  // ACCESS IN THE FIRST CYCLE AFTER RESET
  env.reset_begin();
  env.wait_cycles(8);
  fork
    env.reset_end();
    env.reg_read(env.reg_batch_status, status, slverr);
  join
  if (slverr || status != 32'h0)
    env.error($sformatf(
              "BATCH_STATUS read 0x%0h (pslverr %0d) across the reset release", status, slverr));
  if (env.apb_done_cycle != env.release_cycle + longint'(ResetSyncCycles) + 1)
    env.error($sformatf(
              "BATCH_STATUS read completed %0d cycles after the release",
              env.apb_done_cycle - env.release_cycle
              ));

  // STAGE AND COMMIT DURING INITIALIZATION
  // Staging ends at once, and the commit waits for the sweep to end.
  env.batch_stage(int'(TableClass), 10, 128'd3000, result);
  if (result != 0) env.error($sformatf("stage during initialization ended with %0d", result));
  env.reg_read(env.reg_status, init_status, slverr);
  if ((init_status & env.status_init_done) != 0)
    env.error("initialization ended before the stage command, so the case was not exercised");
  env.batch_commit(result, position, code, slverr);
  if (slverr || result != int'(tu_model_pkg::BatchApplied))
    env.error($sformatf(
              "commit during initialization: pslverr %0d result %0d entry %0d code %0d",
              slverr,
              result,
              position,
              code
              ));
  env.reg_read(env.reg_status, init_status, slverr);
  if ((init_status & env.status_init_done) == 0) env.error("commit ended before initialization");
  batch_expect_entry(env, int'(TableClass), 10, 128'd3000, "a commit during initialization");

  // RESET WITH ENTRIES STAGED
  for (int i = 0; i < 3; i++) env.batch_stage(int'(TableClass), 20 + i, 128'd4000, result);
  batch_expect_status(env, 3, "three stages");
  env.reset(DefaultResetCycles);
  env.wait_ready();
  batch_expect_status(env, 0, "a reset with three entries staged");
  batch_expect_refused_cmd(env, env.batch_cmd_commit, "commit after a reset emptied the batch");
  batch_expect_entry(env, int'(TableClass), 10, 128'd1536, "a reset");
  batch_expect_entry(env, int'(TableClass), 20, 128'd1536, "a reset");

  // RESET WHILE A COMMIT APPLIES UNDER TRAFFIC
  env.model.expect_drain = 1'b1;
  env.traffic(1, 3, 0, 4095, LenMix);
  env.wait_cycles(TrafficCycles);
  for (int i = 0; i < 8; i++)
    env.batch_stage(int'(TableSubscriberNode), 30 + i, 128'd20000, result);
  env.reg_write(env.reg_batch_cmd, env.batch_cmd_commit, slverr);
  if (slverr) env.error("commit refused");
  env.reg_read(env.reg_batch_status, status, slverr);
  if ((status & env.batch_status_busy) == 0)
    env.error($sformatf("BATCH_STATUS 0x%0h just after the commit, expected busy", status));
  env.reset(DefaultResetCycles);
  env.wait_ready();
  batch_expect_status(env, 0, "a reset in the middle of a commit");
  env.reg_read(env.reg_batch_status, status, slverr);
  if (status != 32'h0) env.error($sformatf("BATCH_STATUS 0x%0h after the reset", status));
  for (int i = 0; i < 8; i++)
    batch_expect_entry(env, int'(TableSubscriberNode), 30 + i, 128'd16384,
                       "a reset in the middle of a commit");

  // HOLD RELEASED
  dequeued_before = env.dequeued;
  env.wait_cycles(TrafficCycles);
  env.traffic_stop();
  env.drain(100_000);
  if (env.dequeued == dequeued_before) env.error("nothing dequeued after the reset");
  $display("RESULT batch_reset_dequeued_after %0d", env.dequeued - dequeued_before);
endtask
