// Sorts the outcomes of the profile witnesses. An admission with the old
// profiles admits the old queue and drops the new one, and one with the new
// profiles the reverse.
task automatic batch_atomic_witnesses(tu_env env, bit [31:0] handles[$], int old_queue,
                                      output int old_seen, output int new_seen, output int mixed);
  old_seen = 0;
  new_seen = 0;
  mixed = 0;
  env.wait_posted();
  for (int wait_round = 0; wait_round < 100; wait_round++) begin
    int missing = 0;
    foreach (handles[i]) missing += int'(!env.outcomes.exists(handles[i]));
    if (missing == 0) break;
    env.wait_cycles(100);
  end
  foreach (handles[i]) begin
    outcome_t out;
    if (!env.outcomes.exists(handles[i])) begin
      env.error($sformatf("witness %0d never came out", i));
      continue;
    end
    out = env.outcomes[handles[i]];
    if ((out.queue_id == old_queue) == out.discard) new_seen++;
    else begin
      old_seen++;
      if (new_seen > 0) mixed++;
    end
  end
endtask

// Stages eight entries, each of which must be taken.
task automatic batch_atomic_stage(tu_env env, int table_ids[8], int indices[8],
                                  bit [127:0] entries[8]);
  int result;
  foreach (entries[i]) begin
    env.batch_stage(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
endtask

// Shaper entries are compared on their rates and bursts, without the buckets.
task automatic batch_atomic_expect_entries(tu_env env, int table_ids[8], int indices[8],
                                           bit [127:0] expected[8], string when);
  foreach (table_ids[i]) begin
    bit [127:0] entry;
    bit [127:0] wanted = expected[i];
    int result;
    if (table_ids[i] != int'(TableShaper)) begin
      batch_expect_entry(env, table_ids[i], indices[i], expected[i], when);
      continue;
    end
    env.table_read(table_ids[i], indices[i], entry, result);
    entry[127:76] = '0;
    wanted[127:76] = '0;
    if (result != 0 || entry != wanted)
      env.error($sformatf(
                "shaper %0d reads 0x%0h after %s, expected 0x%0h", indices[i], entry, when, wanted
                ));
  end
endtask

// A batch whose last entry is out of range is committed under traffic, once with
// a meter and once with a class entry at the end. Nothing of either may take
// effect: the table reads, the profile witnesses, the model's admission and
// scheduling checks and the shares must all show the old settings. The
// corrected batch must then take effect whole.
task automatic test_batch_atomic(tu_env env);
  localparam int Port = 1;  // group 1, subscribers 8 and 9
  localparam int OldQueue = 1030;  // port 0, enabled up to the batch
  localparam int NewQueue = 1031;  // port 0, enabled by the batch
  localparam int Meter = 7;
  localparam int Witnesses = 120;
  localparam longint TargetBytes = 3_000_000;  // of the lightest queue in each window
  localparam bit [127:0] ProfileEnabled = 128'(1) << 21;
  localparam longint PirAboveRange = 64 * 32_768_000 + 1;  // just above 100 Gb/s at TICK 64
  int table_ids[8];
  int indices[8];
  bit [127:0] old_entries[8];
  bit [127:0] new_entries[8];
  bit [127:0] staged[8];
  bit [127:0] meter_old;
  bit [127:0] meter_new;
  bit [31:0] handles[$];
  bit slverr;
  int result;
  int position;
  int code;
  int old_seen;
  int new_seen;
  int mixed;
  real class_ratio;
  real node_ratio;

  env.set_cycle_limit(2_000_000);
  env.set_pool(Port, 65536);
  env.set_drain(Port, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // OLD SETTINGS
  // Class 1 of subscriber 8 weighs three times class 0, and subscriber 8
  // three times subscriber 9. Overhead 0 makes a charge equal the length.
  env.reg_write(env.reg_overhead, 32'h0, slverr);
  if (slverr) env.error("OVERHEAD write refused");
  meter_old = meter_entry(20 << 20, 40 << 20, 10_000, 20_000, 1'b0, 1'b1);
  meter_new = meter_entry(60 << 20, 100 << 20, 12_000, 24_000, 1'b0, 1'b1);
  table_ids = '{1, 1, 2, 2, 3, 0, 0, MeterTable};
  indices = '{64, 65, 8, 9, 1, OldQueue, NewQueue, Meter};
  old_entries = '{
      128'd1500,
      128'd4500,
      128'd27648,
      128'd9216,
      128'd20000,
      ProfileEnabled,
      128'd0,
      meter_old
  };
  new_entries = '{
      128'd4500,
      128'd1500,
      128'd30000,
      128'd90000,
      128'd30000,
      128'd0,
      ProfileEnabled,
      meter_new
  };
  foreach (old_entries[i]) env.set_table(table_ids[i], indices[i], old_entries[i]);

  // FULL LOAD
  env.traffic(1, 8, 128, 1023, LenMix);
  batch_share_window(env, TargetBytes, 1'b0, class_ratio, node_ratio);
  $display("RESULT batch_atomic_class_before %.4f (target 3.00 within 1%%)", class_ratio);
  $display("RESULT batch_atomic_node_before %.4f (target 3.00 within 1%%)", node_ratio);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f before the batches", class_ratio));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f before the batches", node_ratio));

  // METER OUT OF RANGE LAST
  // The first entry also makes class 0 of subscriber 8 strict. Its check must not
  // reach the node scheduler's copy of the strict mask, or subscriber 8 would move
  // to the strict tier of its group and the node share below would break.
  staged = new_entries;
  staged[0] |= 128'(1) << 17;
  staged[7] = meter_entry(60 << 20, PirAboveRange, 12_000, 24_000, 1'b0, 1'b1);
  batch_atomic_stage(env, table_ids, indices, staged);
  for (int i = 0; i < Witnesses; i++)
    handles.push_back(env.post(i % 2 == 0 ? OldQueue : NewQueue, MinPacketBytes));
  env.wait_cycles(40);
  env.model.set_policy_checks(1'b0);
  batch_commit_expect(env, int'(tu_model_pkg::BatchRefused), 7, int'(TableBadValue),
                      "a meter out of range", result, position, code);
  env.model.set_policy_checks(1'b1);
  $display("RESULT batch_atomic_meter result %0d entry %0d code %0d (target 1, 7, 3)", result,
           position, code);
  batch_atomic_witnesses(env, handles, OldQueue, old_seen, new_seen, mixed);
  $display("RESULT batch_atomic_meter_witnesses %0d old, %0d new (target 0 new)", old_seen,
           new_seen);
  if (new_seen != 0) env.error($sformatf("%0d witnesses saw a profile of a refused batch", new_seen));
  batch_atomic_expect_entries(env, table_ids, indices, old_entries, "a refused meter entry");

  // CLASS OUT OF RANGE LAST
  // The meter entry moves ahead with a valid value and the group entry gives way
  // to a class quantum above 64 KB.
  table_ids[4] = MeterTable;
  indices[4] = Meter;
  staged = new_entries;
  staged[4] = meter_new;
  table_ids[7] = int'(TableClass);
  indices[7] = 66;
  staged[7] = 128'd65537;
  handles.delete();
  batch_atomic_stage(env, table_ids, indices, staged);
  for (int i = 0; i < Witnesses; i++)
    handles.push_back(env.post(i % 2 == 0 ? OldQueue : NewQueue, MinPacketBytes));
  env.wait_cycles(40);
  env.model.set_policy_checks(1'b0);
  batch_commit_expect(env, int'(tu_model_pkg::BatchRefused), 7, int'(TableBadValue),
                      "a class quantum out of range", result, position, code);
  env.model.set_policy_checks(1'b1);
  $display("RESULT batch_atomic_class result %0d entry %0d code %0d (target 1, 7, 3)", result,
           position, code);
  batch_atomic_witnesses(env, handles, OldQueue, old_seen, new_seen, mixed);
  $display("RESULT batch_atomic_class_witnesses %0d old, %0d new (target 0 new)", old_seen,
           new_seen);
  if (new_seen != 0) env.error($sformatf("%0d witnesses saw a profile of a refused batch", new_seen));
  staged = old_entries;
  staged[4] = meter_old;
  staged[7] = 128'd1536;
  batch_atomic_expect_entries(env, table_ids, indices, staged, "a refused class entry");

  // SHARES KEPT
  batch_share_window(env, TargetBytes, 1'b0, class_ratio, node_ratio);
  $display("RESULT batch_atomic_class_refused %.4f (target 3.00 within 1%%)", class_ratio);
  $display("RESULT batch_atomic_node_refused %.4f (target 3.00 within 1%%)", node_ratio);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f after the refused batches", class_ratio));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f after the refused batches", node_ratio));

  // CORRECTED BATCH
  table_ids = '{1, 1, 2, 2, 3, 0, 0, MeterTable};
  indices = '{64, 65, 8, 9, 1, OldQueue, NewQueue, Meter};
  batch_atomic_stage(env, table_ids, indices, new_entries);
  handles.delete();
  for (int i = 0; i < 2 * Witnesses; i++)
    handles.push_back(env.post(i % 2 == 0 ? OldQueue : NewQueue, MinPacketBytes));
  env.wait_cycles(40);
  env.model.set_policy_checks(1'b0);
  batch_commit_expect(env, int'(tu_model_pkg::BatchApplied), 0, 0, "the corrected batch", result,
                      position, code);
  env.model.set_policy_checks(1'b1);
  batch_atomic_witnesses(env, handles, OldQueue, old_seen, new_seen, mixed);
  $display("RESULT batch_atomic_witnesses %0d old then %0d new, %0d out of order (target 0)",
           old_seen, new_seen, mixed);
  if (mixed != 0 || old_seen == 0 || new_seen == 0)
    env.error($sformatf(
              "witnesses %0d old, %0d new, %0d old after a new one", old_seen, new_seen, mixed));
  batch_atomic_expect_entries(env, table_ids, indices, new_entries, "the corrected batch");

  batch_share_window(env, TargetBytes, 1'b1, class_ratio, node_ratio);
  $display("RESULT batch_atomic_class_after %.4f (target 3.00 within 1%%)", class_ratio);
  $display("RESULT batch_atomic_node_after %.4f (target 3.00 within 1%%)", node_ratio);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f after the corrected batch", class_ratio));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f after the corrected batch", node_ratio));

  env.traffic_stop();
  env.set_drain(Port, 2048, 1);
  env.drain(200_000);
endtask

// Keeps port 1 and the shaped queues backlogged for one window, then gives the
// class and node shares of port 1 and the shaped subscriber's rate.
task automatic batch_atomic_shaper_window(tu_env env, int shaped_node, bit reversed,
                                          output real class_ratio, output real node_ratio,
                                          output real rate);
  localparam longint TargetBytes = 3_000_000;  // of the lightest queue of port 1
  localparam longint RateWindow = 300_000;
  for (int round = 0; round < 30; round++) batch_atomic_shaper_round(env);
  env.model.window_start();
  env.model.shaper.measure_node(shaped_node, env.cycle, 2, 1'b1);
  do batch_atomic_shaper_round(env);
  while (batch_rates_lightest(env) < TargetBytes ||
         env.model.shaper.span_cycles(shaped_node) < RateWindow);
  policy_expect_backlogged(env, 64);
  policy_expect_backlogged(env, 65);
  policy_expect_backlogged(env, 72);
  batch_rates_shares(env, reversed, class_ratio, node_ratio);
  rate = env.model.shaper.rate(shaped_node);
endtask

task automatic batch_atomic_shaper_round(tu_env env);
  int queues[3] = '{64, 65, 72};
  foreach (queues[i]) policy_top_up(env, queues[i], 192, PolicyMixed);
  policy_top_up(env, 8 * 16, 3, MaxPacketBytes);
  policy_top_up(env, 320, 8, 1500);
  env.wait_cycles(64);
endtask

// As batch_atomic with shaper entries. Subscriber 16, shaped to 2 Gb/s, is raised
// to 5 Gb/s by a batch whose last entry is a shaper entry with a burst under
// 1,500 B. The subscriber must keep 2 Gb/s, as the model's overdraw check and
// the measured rate show, and reach 5 Gb/s only with the corrected batch.
task automatic test_batch_atomic_shaper(tu_env env);
  localparam int Port = 1;
  localparam int Shaped = 16;  // subscriber on port 2, queue 128
  localparam int Group = 5;  // on port 5, fed through queue 320 of subscriber 40
  localparam int Refused = 32;  // subscriber on port 4
  localparam longint BurstLeft = 20_000;  // PIR bytes left when the burst counts as spent
  localparam int OpenBurst = tu_model_pkg::OpenBurstBytes;
  localparam real ShapedOld = 2.0e9;
  localparam real ShapedNew = 5.0e9;
  int table_ids[8];
  int indices[8];
  bit [127:0] old_entries[8];
  bit [127:0] new_entries[8];
  bit [127:0] staged[8];
  int shaped_node;
  int group_node;
  int refused_node;
  bit slverr;
  int result;
  int position;
  int code;
  real class_ratio;
  real node_ratio;
  real rate;

  env.set_cycle_limit(3_000_000);
  env.set_pool(Port, 65536);
  env.set_drain(Port, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  shaped_node = env.model.shaper.subscriber_node(Shaped);
  group_node = env.model.shaper.group_node(Group);
  refused_node = env.model.shaper.subscriber_node(Refused);

  // OLD SETTINGS
  env.reg_write(env.reg_overhead, 32'h0, slverr);
  if (slverr) env.error("OVERHEAD write refused");
  table_ids = '{1, 1, 2, 2, 11, 11, 0, 11};
  indices = '{64, 65, 8, 9, shaped_node, group_node, 1030, refused_node};
  old_entries = '{
      128'd1500,
      128'd4500,
      128'd27648,
      128'd9216,
      env.shaper_entry(ShapedOld, ShapedOld, OpenBurst, OpenBurst),
      env.shaper_entry(4.0e9, 8.0e9, OpenBurst, OpenBurst),
      profile_entry(0, 0, 0, 1'b0),
      env.shaper_entry(1.0e9, 1.0e9, OpenBurst, OpenBurst)
  };
  new_entries = '{
      128'd4500,
      128'd1500,
      128'd30000,
      128'd90000,
      env.shaper_entry(ShapedNew, ShapedNew, OpenBurst, OpenBurst),
      env.shaper_entry(1.0e9, 3.0e9, OpenBurst, OpenBurst),
      profile_entry(1, 1, 0, 1'b0),
      env.shaper_entry(2.0e9, 2.0e9, OpenBurst, OpenBurst)
  };
  foreach (old_entries[i]) env.set_table(table_ids[i], indices[i], old_entries[i]);

  // FULL LOAD
  // The shaped subscriber spends its 1 MB burst before the first window.
  env.traffic(1, 8, 384, 1023, LenMix);
  do batch_atomic_shaper_round(env);
  while (env.model.shaper.pir_now(shaped_node, env.cycle) > real'(BurstLeft));
  batch_atomic_shaper_window(env, shaped_node, 1'b0, class_ratio, node_ratio, rate);
  batch_atomic_shaper_judge(env, "before", class_ratio, node_ratio, rate, ShapedOld);

  // SHAPER OUT OF RANGE LAST
  staged = new_entries;
  staged[7] = env.shaper_entry(2.0e9, 2.0e9, OpenBurst, 1000);
  batch_atomic_stage(env, table_ids, indices, staged);
  env.model.set_policy_checks(1'b0);
  batch_commit_expect(env, int'(tu_model_pkg::BatchRefused), 7, int'(TableBadValue),
                      "a shaper burst under 1,500 B", result, position, code);
  env.model.set_policy_checks(1'b1);
  $display("RESULT batch_atomic_shaper result %0d entry %0d code %0d (target 1, 7, 3)", result,
           position, code);
  batch_atomic_expect_entries(env, table_ids, indices, old_entries, "a refused shaper entry");
  batch_atomic_shaper_window(env, shaped_node, 1'b0, class_ratio, node_ratio, rate);
  batch_atomic_shaper_judge(env, "refused", class_ratio, node_ratio, rate, ShapedOld);

  // CORRECTED BATCH
  batch_atomic_stage(env, table_ids, indices, new_entries);
  env.model.set_policy_checks(1'b0);
  batch_commit_expect(env, int'(tu_model_pkg::BatchApplied), 0, 0, "the corrected batch", result,
                      position, code);
  env.model.set_policy_checks(1'b1);
  batch_atomic_expect_entries(env, table_ids, indices, new_entries, "the corrected batch");
  batch_atomic_shaper_window(env, shaped_node, 1'b1, class_ratio, node_ratio, rate);
  batch_atomic_shaper_judge(env, "after", class_ratio, node_ratio, rate, ShapedNew);

  env.traffic_stop();
  for (int p = 0; p < NumPorts; p++) env.set_drain(p, 2048, 1);
  env.drain(200_000);
endtask

task automatic batch_atomic_shaper_judge(tu_env env, string when, real class_ratio,
                                         real node_ratio, real rate, real bps);
  real ratio = rate < 0.0 ? 0.0 : rate / tu_model_pkg::bytes_per_cycle(bps);
  $display("RESULT batch_atomic_shaper_class_%s %.4f (target 3.00 within 1%%)", when, class_ratio);
  $display("RESULT batch_atomic_shaper_node_%s %.4f (target 3.00 within 1%%)", when, node_ratio);
  $display("RESULT batch_atomic_shaper_rate_%s %.4f of %.0f Gb/s (target 1.00 within 1%%)", when,
           ratio, bps / 1.0e9);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f %s", class_ratio, when));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f %s", node_ratio, when));
  if (ratio < 0.99 || ratio > 1.01)
    env.error($sformatf("shaped subscriber at %.4f of %.0f Gb/s %s", ratio, bps / 1.0e9, when));
endtask
