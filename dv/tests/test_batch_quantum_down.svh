task automatic test_batch_quantum_down(tu_env env);
  localparam int Port = 1;  // group 1, subscribers 8 and 9
  // Across an edge of a window of whole turns each subscriber carries less
  // than one maximum packet of deficit plus four packets in flight (46,080 B).
  // Over 30 MB of the lighter one that moves the share by at most 0.31% at 1:1
  // and 0.20% at 1:3.
  localparam longint TargetBytes = 30_000_000;
  localparam int Swaps = 41;
  int queues[2] = '{64, 72};
  bit slverr;
  int result;
  int position;
  int code;
  real ratio;

  env.set_cycle_limit(1_200_000);
  env.set_pool(Port, 65536);
  env.set_drain(Port, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  env.reg_write(env.reg_overhead, 32'h0, slverr);

  // EQUAL QUANTA OF THREE MAXIMUM PACKETS
  foreach (queues[i]) begin
    env.table_write(int'(TableSubscriberNode), 8 + i, 128'd27648, result);
    if (result != 0) env.error($sformatf("node write ended with %0d", result));
  end
  policy_share_window(env, queues, '{PolicyMixed, PolicyMixed}, TargetBytes, ratio);
  $display("RESULT batch_quantum_down_before %.4f (target 1.00 within 1%%)", ratio);
  if (ratio < 0.99 || ratio > 1.01) env.error($sformatf("share %.4f before the batch", ratio));

  // QUANTA SWAPPED UNDER LOAD
  // Each batch lowers one subscriber from three maximum packets to one while
  // raising the other, so a deficit of up to 27,648 B meets a quantum of
  // 9,216 B. The last batch leaves subscriber 9 three times subscriber 8.
  for (int swap = 0; swap < Swaps; swap++) begin
    bit [127:0] low_first = swap % 2 == 0 ? 128'd9216 : 128'd27648;
    bit [127:0] high_first = swap % 2 == 0 ? 128'd27648 : 128'd9216;
    env.batch_stage(int'(TableSubscriberNode), 8, low_first, result);
    env.batch_stage(int'(TableSubscriberNode), 9, high_first, result);
    env.model.set_policy_checks(1'b0);
    env.batch_commit(result, position, code, slverr);
    env.model.set_policy_checks(1'b1);
    if (slverr || result != int'(tu_model_pkg::BatchApplied))
      env.error($sformatf(
                "commit %0d ended with pslverr %0d result %0d entry %0d code %0d",
                swap,
                slverr,
                result,
                position,
                code
                ));
    for (int round = 0; round < 20; round++) begin
      foreach (queues[i]) policy_top_up(env, queues[i], 192, PolicyMixed);
      env.wait_cycles(env.rand_range(16, 128));
    end
  end
  policy_share_window(env, queues, '{PolicyMixed, PolicyMixed}, TargetBytes, ratio);
  $display("RESULT batch_quantum_down_after %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03) env.error($sformatf("share %.4f after the batch", ratio));

  env.set_drain(Port, 2048, 1);
  env.drain(100_000);
endtask
