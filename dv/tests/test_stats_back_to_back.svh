task automatic test_stats_back_to_back(tu_env env);
  localparam int LineQueue = 9;
  localparam int MixedQueue = 700;
  localparam int DisabledQueue = 701;  // same subscriber as the mixed queue
  localparam int Backlog = 64;
  localparam longint Packets = 20_000;
  localparam int MixedBeats = 4_000;
  int port = default_port(LineQueue);
  int mixed_port = default_port(MixedQueue);
  int rows[$];
  int result;
  longint start_cycle;
  longint start_dequeued;
  real rate;
  int clears = 0;
  int writes = 0;

  env.set_cycle_limit(400_000);
  env.set_pool(port, 1_000_000);
  env.set_drain(port, 128, 1);
  env.set_pool(mixed_port, 1_000_000);
  env.set_drain(mixed_port, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // ENQUEUE AND DEQUEUE IN THE SAME SLOT
  // One queue takes a beat and sends a packet in every slot, so its enqueue and
  // dequeue rows are both written every slot while software reads them with
  // clear and now and then writes them.
  env.set_control(1'b1, 1'b0);
  for (int i = 0; i < Backlog; i++) void'(env.post(LineQueue, MinPacketBytes));
  env.wait_posted();
  env.set_control(1'b1, 1'b1);
  env.traffic(1, 2, LineQueue, LineQueue, LenFixed);
  env.wait_cycles(200);
  start_cycle = env.cycle;
  start_dequeued = env.dequeued;
  while (env.dequeued - start_dequeued < Packets) begin
    stat_kind_e kind = clears % 2 == 0 ? StatEnqueue : StatDequeue;
    stats_probe(env, int'(TableQueueCounter), env.model.stats.queue_row(LineQueue, kind), 1'b1);
    clears++;
    if (clears % 64 == 0) begin
      env.counter_write(int'(TableQueueCounter), env.model.stats.queue_row(LineQueue, kind), {
                        64'(clears) << 32, 64'(clears) << 40}, result);
      if (result != 0) env.error($sformatf("counter write ended with %0d", result));
      writes++;
    end
  end
  rate = 2.0 * real'(env.dequeued - start_dequeued) / real'(env.cycle - start_cycle);
  env.traffic_stop();
  env.drain(20_000);
  $display("RESULT stats_back_to_back_line_rate %.3f dequeues per 2 cycles (target 1)", rate);
  if (rate < 0.99) env.error($sformatf("one queue sent %.3f per 2 cycles", rate));

  // DROPS AND ENQUEUES OF ONE QUEUE IN CONSECUTIVE SLOTS
  // Beats go back to back in a random order of admitted, bad-format and
  // bad-queue beats, and beats for a disabled queue of the same subscriber.
  env.table_write(int'(TableQueueProfile), DisabledQueue, 128'd0, result);
  if (result != 0) env.error($sformatf("profile write ended with %0d", result));
  for (int i = 0; i < MixedBeats; i++) begin
    case (env.rand_range(
        0, 5
    ))
      0, 1: void'(env.post(MixedQueue, env.rand_range(1, MaxPacketBytes)));
      2: void'(env.post(MixedQueue, 0));
      3: void'(env.post(MixedQueue, MaxPacketBytes + 1));
      4: void'(env.post(DisabledQueue, MinPacketBytes));
      default: void'(env.post(NumQueues + MixedQueue, MinPacketBytes));
    endcase
    if (i % 500 == 250) begin
      stats_probe(env, int'(TableQueueCounter), env.model.stats.queue_row(MixedQueue, StatDrop),
                  1'b1);
      stats_probe(env, int'(TableDropCounter), int'(DropBadFormat), 1'b1);
      clears += 2;
    end
  end
  env.drain(100_000);

  // EXACT COUNTS
  rows = '{
      env.model.stats.queue_row(LineQueue, StatEnqueue),
      env.model.stats.queue_row(LineQueue, StatDequeue),
      env.model.stats.queue_row(LineQueue, StatDrop),
      env.model.stats.queue_row(MixedQueue, StatEnqueue),
      env.model.stats.queue_row(MixedQueue, StatDequeue),
      env.model.stats.queue_row(MixedQueue, StatDrop),
      env.model.stats.queue_row(DisabledQueue, StatEnqueue),
      env.model.stats.queue_row(DisabledQueue, StatDrop)
  };
  foreach (rows[i]) begin
    stats_probe(env, int'(TableQueueCounter), rows[i], 1'b0);
    env.model.stats.check_row(int'(TableQueueCounter), rows[i]);
  end
  for (int reason = int'(DropBadFormat); reason <= int'(DropQueueOff); reason++) begin
    stats_probe(env, int'(TableDropCounter), reason, 1'b0);
    env.model.stats.check_row(int'(TableDropCounter), reason);
  end
  $display("RESULT stats_back_to_back_reads_with_clear %0d", clears);
  $display("RESULT stats_back_to_back_writes_under_traffic %0d", writes);
  $display("RESULT stats_back_to_back_edge_events %0d (events one cycle outside a read)",
           env.model.stats.edge_events);
endtask
