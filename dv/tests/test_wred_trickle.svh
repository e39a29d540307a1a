task automatic test_wred_trickle(tu_env env);
  localparam int QueueId = 576;  // port 9
  localparam int WredProfile = 3;
  localparam int BurstPackets = 40;
  localparam int TricklePackets = 20;
  localparam int PacketBytes = 1500;
  localparam int TrickleGap = 4700;  // 1% of the 32 B per cycle port rate
  localparam longint WredMax = 8000;
  int admitted = 0;
  bit [31:0] trickle[$];

  env.set_cycle_limit(250_000);
  env.start();
  env.set_table(WredTable, WredProfile * 4 + 0, wred_entry(2000, WredMax, 6000));
  env.set_table(WredTable, WredProfile * 4 + WredWeightSlot, wred_weight_entry(3));
  env.set_table(int'(TableQueueProfile), QueueId, profile_entry(0, WredProfile, 0, 1'b0));

  // BURST WITH DEQUEUE STOPPED
  env.set_control(1'b1, 1'b0);
  repeat (BurstPackets) void'(env.post(QueueId, PacketBytes, 0));
  env.wait_posted();
  env.wait_cycles(50);
  $display("RESULT wred_trickle average_after_burst %0d B %0d", env.model.admit.average(QueueId),
           WredMax);
  if (env.model.admit.average_low(QueueId) < WredMax)
    env.error(
        $sformatf(
        "burst left the average at %0d B, below the maximum", env.model.admit.average_low(QueueId)
        ));

  // DRAIN TO EMPTY
  env.set_control(1'b1, 1'b1);
  env.drain(50_000);

  // TRICKLE, EACH PACKET FINDING THE QUEUE EMPTY
  for (int i = 0; i < TricklePackets; i++) begin
    trickle.push_back(env.post_expect(QueueId, PacketBytes, 0, 0));
    env.wait_cycles(TrickleGap);
  end
  env.drain(20_000);
  env.check_expected();
  foreach (trickle[i])
    if (env.outcomes.exists(trickle[i]) && !env.outcomes[trickle[i]].discard) admitted++;
  $display("RESULT wred_trickle admitted %0d of %0d", admitted, TricklePackets);
endtask
