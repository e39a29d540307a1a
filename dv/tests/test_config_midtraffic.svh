task automatic test_config_midtraffic(tu_env env);
  int queues[2] = '{384, 385};  // subscriber 48, port 6
  longint target_bytes = 2_000_000;  // of the lighter class in each window
  real ratio;
  longint drr_bytes;
  int result;

  env.set_cycle_limit(600_000);
  env.set_pool(6, 65536);
  env.set_drain(6, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // EQUAL QUANTA
  foreach (queues[i]) policy_top_up(env, queues[i], 192, PolicyMixed);
  policy_share_window(env, queues, '{PolicyMixed, PolicyMixed}, target_bytes, ratio);
  $display("RESULT config_midtraffic_before %.4f (target 1.00 within 1%%)", ratio);
  if (ratio < 0.99 || ratio > 1.01)
    env.error($sformatf("share %.4f before the change is not within 1%% of 1", ratio));

  // WEIGHT CHANGE UNDER LOAD
  // The policy checks pause while the new quantum is in flight, because the
  // block applies it a few cycles before the model's mirror sees it.
  env.model.set_policy_checks(1'b0);
  env.table_write(int'(TableClass), queues[1], 128'd4608, result);
  if (result != 0) env.error($sformatf("class write in mid-traffic ended with %0d", result));
  env.model.set_policy_checks(1'b1);
  policy_share_window(env, queues, '{PolicyMixed, PolicyMixed}, target_bytes, ratio);
  $display("RESULT config_midtraffic_after %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03)
    env.error($sformatf("share %.4f after the change is not within 1%% of 3", ratio));

  // STRICT-MASK CHANGE UNDER LOAD
  // With the light class strict the other class of the subscriber gets only
  // the decisions already in flight at the change.
  env.model.set_policy_checks(1'b0);
  env.table_write(int'(TableClass), queues[0], 128'd1536 | (128'd1 << 17), result);
  if (result != 0) env.error($sformatf("strict-mask write in mid-traffic ended with %0d", result));
  env.model.set_policy_checks(1'b1);
  env.wait_cycles(100);
  env.model.window_start();
  for (int round = 0; round < 100; round++) begin
    foreach (queues[i]) policy_top_up(env, queues[i], 192, PolicyMixed);
    env.wait_cycles(64);
  end
  policy_expect_backlogged(env, queues[0]);
  drr_bytes = env.model.bytes_out(queues[1]);
  $display("RESULT config_midtraffic_strict_share %0d bytes to the DRR class (target 0)",
           drr_bytes);
  if (drr_bytes != 0)
    env.error($sformatf("DRR class sent %0d B while the strict class was backlogged", drr_bytes));

  // BACK TO DRR
  env.model.set_policy_checks(1'b0);
  env.table_write(int'(TableClass), queues[0], 128'd1536, result);
  if (result != 0) env.error($sformatf("strict-mask write in mid-traffic ended with %0d", result));
  env.model.set_policy_checks(1'b1);
  policy_share_window(env, queues, '{PolicyMixed, PolicyMixed}, target_bytes, ratio);
  $display("RESULT config_midtraffic_restored %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03)
    env.error($sformatf("share %.4f after the strict change is not within 1%% of 3", ratio));

  env.set_drain(6, 2048, 1);
  env.drain(100_000);
endtask
