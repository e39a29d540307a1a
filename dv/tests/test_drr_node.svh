task automatic test_drr_node(tu_env env);
  int subscribers[2] = '{8, 9};  // group 1 on port 1
  int queues[2] = '{64, 72};
  int quanta[2] = '{9216, 27648};
  longint target_bytes = 4_000_000;  // of the lighter subscriber
  int result;
  bit slverr;
  longint jumbo_bytes;
  longint total_bytes;
  real ratio;

  env.set_cycle_limit(600_000);
  env.set_pool(1, 65536);
  env.set_drain(1, 384, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // The overhead is set to zero so that a charge equals the length and the
  // minimum node quantum is one maximum packet.
  env.reg_write(env.reg_overhead, 32'h0, slverr);
  if (slverr) env.error("OVERHEAD write refused");

  // WEIGHTED 1:3
  foreach (subscribers[i]) begin
    env.table_write(int'(TableSubscriberNode), subscribers[i], 128'(quanta[i]), result);
    if (result != 0)
      env.error($sformatf("node write for subscriber %0d ended with %0d", subscribers[i], result));
  end
  policy_share_window(env, queues, '{PolicyMixed, PolicyMixed}, target_bytes, ratio);
  $display("RESULT drr_node_ratio %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03)
    env.error($sformatf("node share %.4f is not within 1%% of 3", ratio));
  env.drain(100_000);

  // ONE JUMBO AT A TIME AGAINST A BACKLOG
  // Subscriber 8 sends one 9,216 B packet whenever its last one has left,
  // subscriber 9 stays backlogged with 64 B packets, and both have the minimum
  // quantum. The window runs from one jumbo dequeue to another, so it holds
  // whole turns.
  foreach (subscribers[i]) begin
    env.table_write(int'(TableSubscriberNode), subscribers[i], 128'(quanta[0]), result);
    if (result != 0)
      env.error($sformatf("node write for subscriber %0d ended with %0d", subscribers[i], result));
  end
  env.set_drain(1, 1024, 1);
  policy_top_up(env, queues[1], 256, MinPacketBytes);
  for (int jumbo = 0; jumbo <= 110; jumbo++) begin
    bit [31:0] handle = env.post(queues[0], MaxPacketBytes);
    while (!env.outcomes.exists(handle)) begin
      if (env.model.queue_backlog(queues[1]) < 192 && env.directed.size() < 16) begin
        for (int i = 0; i < 16; i++) void'(env.post(queues[1], MinPacketBytes));
      end
      env.wait_cycles(4);
    end
    if (jumbo == 10) env.model.window_start();
  end
  policy_expect_backlogged(env, queues[1]);
  jumbo_bytes = env.model.subscriber_bytes(subscribers[0]);
  total_bytes = jumbo_bytes + env.model.subscriber_bytes(subscribers[1]);
  ratio = real'(jumbo_bytes) / real'(total_bytes);
  $display("RESULT drr_node_idle_jumbo_share %.4f (target 0.50 within 1%%)", ratio);
  if (ratio < 0.495 || ratio > 0.505)
    env.error($sformatf("share of the jumbo subscriber %.4f is not within 1%% of 0.5", ratio));
  env.drain(100_000);
endtask
