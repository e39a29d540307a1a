task automatic test_jumbo_small_quantum(tu_env env);
  int queues[2] = '{256, 257};  // subscriber 32, port 4
  int quanta[2] = '{64, 192};
  longint target_bytes = 1_500_000;  // of the lighter class
  longint reference;
  longint jumbo;
  int result;
  real ratio;

  env.set_cycle_limit(300_000);
  env.set_pool(4, 65536);
  env.set_drain(4, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  foreach (queues[i]) begin
    env.table_write(int'(TableClass), queues[i], 128'(quanta[i]), result);
    if (result != 0)
      env.error($sformatf("class write for queue %0d ended with %0d", queues[i], result));
  end

  // ONE JUMBO ALONE
  // Fast-forwarded rounds make this one empty decision, not 144, so it leaves
  // at most one slot later than a 64 B packet that needs no rounds.
  policy_latency(env, queues[1], MinPacketBytes, reference);
  policy_latency(env, queues[0], MaxPacketBytes, jumbo);
  $display("RESULT jumbo_small_quantum_latency %0d cycles (target %0d)", jumbo, reference + 2);
  if (jumbo > reference + 2)
    env.error(
        $sformatf(
        "9,216 B packet behind a 64 B quantum took %0d cycles, a 64 B one %0d", jumbo, reference));

  // SHARE 1:3 WITH JUMBOS IN THE LIGHT CLASS
  policy_share_window(env, queues, '{MaxPacketBytes, PolicyMixed}, target_bytes, ratio);
  $display("RESULT jumbo_small_quantum_ratio %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03)
    env.error($sformatf("class share %.4f is not within 1%% of 3", ratio));

  env.set_drain(4, 2048, 1);
  env.drain(100_000);
endtask

// Cycles from the taking of one packet at an idle queue to its dequeue.
task automatic policy_latency(tu_env env, int queue_id, int length, output longint cycles);
  bit [31:0] handle = env.post(queue_id, length);
  longint taken;
  env.wait_posted();
  taken = env.outstanding.exists(handle) ? env.outstanding[handle].cycle : env.now();
  while (!env.outcomes.exists(handle) && env.now() - taken < 2000) env.wait_cycles(1);
  if (!env.outcomes.exists(handle)) begin
    env.error($sformatf("packet of %0d B at idle queue %0d did not leave", length, queue_id));
    cycles = 2000;
  end else cycles = env.outcomes[handle].cycle - taken;
endtask
