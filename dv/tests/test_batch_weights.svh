task automatic test_batch_weights(tu_env env);
  localparam int Port = 1;  // group 1, subscribers 8 and 9
  localparam int OldQueue = 1030;  // port 0, enabled up to the batch
  localparam int NewQueue = 1031;  // port 0, enabled by the batch
  localparam int Witnesses = 240;
  localparam longint TargetBytes = 3_000_000;  // of the lightest queue in each window
  localparam bit [127:0] ProfileEnabled = 128'(1) << 21;
  int table_ids[8];
  int indices[8];
  bit [127:0] entries[8];
  bit [31:0] handles[$];
  bit slverr;
  int result;
  int position;
  int code;
  longint commit_cycle;
  real class_ratio;
  real node_ratio;
  int old_seen = 0;
  int new_seen = 0;
  int mixed = 0;
  stat_kind_e kinds[3] = '{StatEnqueue, StatDequeue, StatDrop};

  env.set_cycle_limit(1_200_000);
  env.set_pool(Port, 65536);
  env.set_drain(Port, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // OLD SETTINGS
  // Class 1 of subscriber 8 weighs three times class 0, and subscriber 8
  // three times subscriber 9. Overhead 0 makes a charge equal the length.
  env.reg_write(env.reg_overhead, 32'h0, slverr);
  table_ids = '{1, 1, 2, 2, 3, 3, 0, 0};
  indices = '{64, 65, 8, 9, 1, 17, OldQueue, NewQueue};
  entries = '{
      128'd1500,
      128'd4500,
      128'd27648,
      128'd9216,
      128'd20000,
      128'd16384,
      ProfileEnabled,
      128'd0
  };
  foreach (entries[i]) begin
    env.table_write(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("setting %0d ended with %0d", i, result));
  end

  // FULL LOAD
  // The other ports carry the 64 to 9,216 B mix while port 1 stays backlogged.
  env.traffic(1, 8, 128, 1023, LenMix);
  batch_share_window(env, TargetBytes, 1'b0, class_ratio, node_ratio);
  $display("RESULT batch_weights_class_before %.4f (target 3.00 within 1%%)", class_ratio);
  $display("RESULT batch_weights_node_before %.4f (target 3.00 within 1%%)", node_ratio);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f before the batch", class_ratio));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f before the batch", node_ratio));

  // BATCH OF EIGHT
  // The weights are reversed, and two queue profiles swap their enables so
  // that every admission shows which side of the batch it saw. The node
  // quanta only grow here, and batch_quantum_down lowers one.
  entries = '{
      128'd4500,
      128'd1500,
      128'd30000,
      128'd90000,
      128'd30000,
      128'd40000,
      128'd0,
      ProfileEnabled
  };
  foreach (entries[i]) begin
    env.batch_stage(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
  for (int i = 0; i < Witnesses; i++)
    handles.push_back(env.post(i % 2 == 0 ? OldQueue : NewQueue, MinPacketBytes));
  env.wait_cycles(40);
  env.model.set_policy_checks(1'b0);
  commit_cycle = env.cycle;
  env.batch_commit(result, position, code, slverr);
  env.model.set_policy_checks(1'b1);
  if (slverr || result != int'(tu_model_pkg::BatchApplied))
    env.error($sformatf(
              "commit ended with pslverr %0d result %0d entry %0d code %0d",
              slverr,
              result,
              position,
              code
              ));
  $display("RESULT batch_weights_commit_cycles %0d", env.batch_free_first - commit_cycle);

  // ONE CUT IN ARRIVAL ORDER
  // An admission with the old profiles admits the old queue and drops the
  // new one, and one with the new profiles the reverse. A discard that left
  // before the commit ended must be old, and one that left after it new.
  env.wait_posted();
  for (int wait_round = 0; wait_round < 100; wait_round++) begin
    int missing = 0;
    foreach (handles[i]) missing += int'(!env.outcomes.exists(handles[i]));
    if (missing == 0) break;
    env.wait_cycles(100);
  end
  foreach (handles[i]) begin
    outcome_t out;
    bit is_new;
    if (!env.outcomes.exists(handles[i])) begin
      env.error($sformatf("witness %0d never came out", i));
      continue;
    end
    out = env.outcomes[handles[i]];
    is_new = (out.queue_id == OldQueue) == out.discard;
    if (is_new) new_seen++;
    else begin
      old_seen++;
      if (new_seen > 0) mixed++;
    end
    if (out.discard && is_new && out.cycle < env.batch_busy_last - 1)
      env.error($sformatf(
                "witness %0d dropped with the new profile in cycle %0d, before the commit ended",
                i,
                out.cycle
                ));
    if (out.discard && !is_new && out.cycle > env.batch_free_first)
      env.error($sformatf(
                "witness %0d dropped with the old profile in cycle %0d, after the commit ended",
                i,
                out.cycle
                ));
  end
  $display("RESULT batch_weights_witnesses %0d old then %0d new, %0d out of order (target 0)",
           old_seen, new_seen, mixed);
  if (mixed != 0 || old_seen == 0 || new_seen == 0)
    env.error($sformatf(
              "witnesses %0d old, %0d new, %0d old after a new one", old_seen, new_seen, mixed));

  // NEW SETTINGS
  batch_share_window(env, TargetBytes, 1'b1, class_ratio, node_ratio);
  $display("RESULT batch_weights_class_after %.4f (target 3.00 within 1%%)", class_ratio);
  $display("RESULT batch_weights_node_after %.4f (target 3.00 within 1%%)", node_ratio);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f after the batch", class_ratio));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f after the batch", node_ratio));

  env.traffic_stop();
  env.set_drain(Port, 2048, 1);
  env.drain(200_000);

  // COUNTERS ACROSS THE COMMIT
  foreach (kinds[k]) begin
    stats_probe(env, int'(TableQueueCounter), env.model.stats.queue_row(OldQueue, kinds[k]), 1'b0);
    env.model.stats.check_row(int'(TableQueueCounter), env.model.stats.queue_row(OldQueue, kinds[k]
                              ));
    stats_probe(env, int'(TableQueueCounter), env.model.stats.queue_row(NewQueue, kinds[k]), 1'b0);
    env.model.stats.check_row(int'(TableQueueCounter), env.model.stats.queue_row(NewQueue, kinds[k]
                              ));
  end
  stats_probe(env, int'(TableDropCounter), int'(DropQueueOff), 1'b0);
  env.model.stats.check_row(int'(TableDropCounter), int'(DropQueueOff));
endtask

// Keeps queues 64 and 65 of subscriber 8 and queue 72 of subscriber 9
// backlogged and gives the heavier over the lighter at class and node level.
task automatic batch_share_window(tu_env env, longint target_bytes, bit reversed,
                                  output real class_ratio, output real node_ratio);
  int queues[3] = '{64, 65, 72};
  longint lightest;
  for (int round = 0; round < 30; round++) begin
    foreach (queues[i]) policy_top_up(env, queues[i], 192, PolicyMixed);
    env.wait_cycles(64);
  end
  env.model.window_start();
  do begin
    foreach (queues[i]) policy_top_up(env, queues[i], 192, PolicyMixed);
    env.wait_cycles(64);
    lightest = env.model.bytes_out(queues[0]);
    foreach (queues[i])
    if (env.model.bytes_out(queues[i]) < lightest) lightest = env.model.bytes_out(queues[i]);
  end while (lightest < target_bytes);
  foreach (queues[i]) policy_expect_backlogged(env, queues[i]);
  class_ratio = reversed ? real'(env.model.bytes_out(64)) / real'(env.model.bytes_out(65)) :
      real'(env.model.bytes_out(65)) / real'(env.model.bytes_out(64));
  node_ratio = reversed ?
      real'(env.model.subscriber_bytes(9)) / real'(env.model.subscriber_bytes(8)) :
      real'(env.model.subscriber_bytes(8)) / real'(env.model.subscriber_bytes(9));
endtask
