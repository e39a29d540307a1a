// NODES AND METER
localparam int BatchRatesShaped = 16;  // subscriber on port 2
localparam int BatchRatesParked = 32;  // subscriber on port 4
localparam int BatchRatesGroup = 5;  // on port 5, fed through subscriber 40
localparam int BatchRatesGroupQueue = 320;
localparam int BatchRatesMeteredQueue = 192;  // port 3
localparam int BatchRatesMeter = 7;
localparam int BatchRatesTick = 64;
localparam real BatchRatesOffered = 2.5;  // B per cycle offered to the meter, 8 Gb/s
localparam int BatchRatesMeterShortest = 64;
localparam int BatchRatesMeterLongest = 1500;
localparam real BatchRatesTolerance = 0.01;

// METER BEFORE AND AFTER THE BATCH
// Rates in bytes per tick at TICK 64
localparam longint BatchRatesCirOld = 20;  // 1 Gb/s
localparam longint BatchRatesPirOld = 40;  // 2 Gb/s
localparam longint BatchRatesCbsOld = 10_000;
localparam longint BatchRatesPbsOld = 20_000;
localparam longint BatchRatesCirNew = 60;  // 3 Gb/s
localparam longint BatchRatesPirNew = 100;  // 5 Gb/s
localparam longint BatchRatesCbsNew = 12_000;
localparam longint BatchRatesPbsNew = 24_000;

typedef struct {
  bit        on;
  real       credit;
  longint    stamp;        // cycle the credit was last brought up to
  int        next_length;
  longint    first;        // cycle of the first and last beat posted
  longint    last;
  bit [31:0] handles[$];
} batch_meter_train_t;

// Keeps every queue of the test backlogged and posts the meter train at its
// offered rate, then waits one round.
task automatic batch_rates_round(tu_env env, ref batch_meter_train_t train);
  int drr_queues[3] = '{64, 65, 72};
  foreach (drr_queues[i]) policy_top_up(env, drr_queues[i], 192, PolicyMixed);
  policy_top_up(env, 8 * BatchRatesShaped, 3, MaxPacketBytes);
  policy_top_up(env, BatchRatesGroupQueue, 8, 1500);
  policy_top_up(env, 8 * BatchRatesParked, 2, MaxPacketBytes);
  if (train.on) begin
    train.credit += BatchRatesOffered * real'(env.cycle - train.stamp);
    train.stamp = env.cycle;
    while (train.credit >= real'(train.next_length)) begin
      train.credit -= real'(train.next_length);
      train.handles.push_back(env.post(BatchRatesMeteredQueue, train.next_length));
      if (train.first < 0) train.first = env.cycle;
      train.last = env.cycle;
      train.next_length = env.rand_range(BatchRatesMeterShortest, BatchRatesMeterLongest);
    end
  end
  env.wait_cycles(64);
endtask

task automatic batch_rates_train_start(tu_env env, ref batch_meter_train_t train);
  train.on = 1'b1;
  train.credit = 0.0;
  train.stamp = env.cycle;
  train.first = -1;
  train.last = -1;
  train.handles.delete();
  train.next_length = env.rand_range(BatchRatesMeterShortest, BatchRatesMeterLongest);
endtask

// Bytes of each color in a finished train against the token buckets. With the
// offered rate above PIR and packets far shorter than the bursts, the green
// bytes differ from CIR times the train's length by at most one burst, one
// packet and one tick of refill, and the green and yellow bytes likewise
// from PIR.
task automatic batch_rates_judge_train(tu_env env, string name, batch_meter_train_t train,
                                       longint cir, longint pir, longint cbs, longint pbs);
  longint bytes[3] = '{0, 0, 0};
  longint dropped = 0;
  real cycles = real'(train.last - train.first);
  real green_expected = real'(cir) * cycles / real'(BatchRatesTick);
  real peak_expected = real'(pir) * cycles / real'(BatchRatesTick);
  real green_slack = real'(cbs + longint'(BatchRatesMeterLongest) + cir);
  real peak_slack = real'(pbs + longint'(BatchRatesMeterLongest) + pir);
  foreach (train.handles[i]) begin
    outcome_t out;
    if (!env.outcomes.exists(train.handles[i])) continue;
    out = env.outcomes[train.handles[i]];
    bytes[out.color] += longint'(out.length);
    if (out.discard) begin
      dropped += longint'(out.length);
      if (out.reason != 3 || out.color != 2)
        env.error(
            $sformatf(
            "%s: meter beat dropped with reason %0d and color %0d", name, out.reason, out.color));
    end else if (out.color == 2)
      env.error($sformatf("%s: red beat of a policing meter sent", name));
  end
  $display("RESULT batch_rates_meter_%s_green %.4f B/cycle (CIR %.4f, bound %.4f)", name,
           real'(bytes[0]) / cycles, real'(cir) / real'(BatchRatesTick), green_slack / cycles);
  $display("RESULT batch_rates_meter_%s_green_yellow %.4f B/cycle (PIR %.4f, bound %.4f)", name,
           real'(bytes[0] + bytes[1]) / cycles, real'(pir) / real'(BatchRatesTick),
           peak_slack / cycles);
  $display("RESULT batch_rates_meter_%s_dropped %0d B of %0d B offered over %0d cycles", name,
           dropped, bytes[0] + bytes[1] + bytes[2], train.last - train.first);
  if (real'(bytes[0]) > green_expected + green_slack ||
      real'(bytes[0]) < green_expected - green_slack)
    env.error($sformatf(
              "%s: %0d green bytes, expected %.0f within %.0f",
              name,
              bytes[0],
              green_expected,
              green_slack
              ));
  if (real'(bytes[0] + bytes[1]) > peak_expected + peak_slack ||
      real'(bytes[0] + bytes[1]) < peak_expected - peak_slack)
    env.error($sformatf(
              "%s: %0d green and yellow bytes, expected %.0f within %.0f",
              name,
              bytes[0] + bytes[1],
              peak_expected,
              peak_slack
              ));
  if (dropped == 0) env.error($sformatf("%s: the meter dropped nothing", name));
endtask

// Beats taken and descriptors that left the bus while the commit ran, and
// descriptors between the last BATCH_STATUS read that showed busy and the
// first that showed done, whose side of the batch the pins do not tell. The
// model takes the latter as decided before the batch.
function automatic void batch_rates_cut(tu_env env, longint commit_cycle);
  int taken = 0;
  int during = 0;
  int unknown = 0;
  longint last_during = commit_cycle;
  foreach (env.outstanding[handle])
  if (env.outstanding[handle].cycle > commit_cycle &&
      env.outstanding[handle].cycle <= env.batch_busy_last)
    taken++;
  foreach (env.outcomes[handle]) begin
    outcome_t out = env.outcomes[handle];
    if (out.accept_cycle > commit_cycle && out.accept_cycle <= env.batch_busy_last) taken++;
    if (out.cycle <= commit_cycle || out.cycle > env.batch_free_first) continue;
    if (out.cycle <= env.batch_busy_last) begin
      during++;
      if (out.cycle > last_during) last_during = out.cycle;
    end else unknown++;
  end
  $display("RESULT batch_rates_cut %0d beats taken and %0d out in the commit (last at +%0d)",
           taken, during, last_during - commit_cycle);
  $display("RESULT batch_rates_unknown_side %0d out in the %0d cycles to the done read", unknown,
           env.batch_free_first - env.batch_busy_last);
endfunction

function automatic real batch_rates_judge_shaper(tu_env env, string name, int node, real bps);
  real measured = env.model.shaper.rate(node);
  real ratio = measured < 0.0 ? 0.0 : measured / tu_model_pkg::bytes_per_cycle(bps);
  $display("RESULT batch_rates_%s %.4f (target 1.00 within 1%%) over %0d packets and %0d cycles",
           name, ratio, env.model.shaper.intervals(node), env.model.shaper.span_cycles(node));
  if (measured < 0.0) env.error($sformatf("%s: fewer than two departures measured", name));
  else if (ratio < 1.0 - BatchRatesTolerance || ratio > 1.0 + BatchRatesTolerance)
    env.error($sformatf("%s: rate %.4f of the setting", name, ratio));
  return ratio;
endfunction

// Class share of queue 65 over 64, and node share of subscriber 8 over 9,
// each with the heavier one on top.
function automatic void batch_rates_shares(tu_env env, bit reversed, output real class_ratio,
                                           output real node_ratio);
  class_ratio = reversed ? real'(env.model.bytes_out(64)) / real'(env.model.bytes_out(65)) :
      real'(env.model.bytes_out(65)) / real'(env.model.bytes_out(64));
  node_ratio = reversed ?
      real'(env.model.subscriber_bytes(9)) / real'(env.model.subscriber_bytes(8)) :
      real'(env.model.subscriber_bytes(8)) / real'(env.model.subscriber_bytes(9));
endfunction

function automatic longint batch_rates_lightest(tu_env env);
  longint lightest = env.model.bytes_out(64);
  if (env.model.bytes_out(65) < lightest) lightest = env.model.bytes_out(65);
  if (env.model.bytes_out(72) < lightest) lightest = env.model.bytes_out(72);
  return lightest;
endfunction

task automatic test_batch_rates(tu_env env);
  localparam int DrrPort = 1;
  localparam longint ShareBytes = 3_000_000;  // of the lightest queue in each window
  localparam longint RateWindow = 300_000;  // cycles of departures for each shaped rate
  localparam longint BurstLeft = 20_000;  // PIR bytes left when the burst counts as spent
  localparam int WarmRounds = 30;
  localparam int WheelDue = 4;  // wheel entries that can be due at one tick
  localparam real ShapedOld = 2.0e9;
  localparam real ShapedNew = 5.0e9;
  localparam real GroupCirOld = 4.0e9;
  localparam real GroupPirOld = 8.0e9;
  localparam real GroupCirNew = 1.0e9;
  localparam real GroupPirNew = 3.0e9;
  localparam real ParkedOld = 1.0e6;
  localparam real ParkedNew = 1.0e9;
  localparam int OpenBurst = tu_model_pkg::OpenBurstBytes;
  int table_ids[8];
  int indices[8];
  bit [127:0] entries[8];
  bit [127:0] meter_old;
  bit [127:0] meter_new;
  longint cir_field;
  longint pir_field;
  batch_meter_train_t old_train;
  batch_meter_train_t new_train;
  int shaped_node;
  int group_node;
  int parked_node;
  bit slverr;
  int result;
  int position;
  int code;
  longint commit_cycle;
  longint parked_due;
  longint parked_limit;
  longint parked_return;
  real parked_shortfall;
  real class_ratio;
  real node_ratio;
  bit shares_done;

  env.set_cycle_limit(1_500_000);
  env.set_pool(DrrPort, 65536);
  env.set_drain(DrrPort, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  shaped_node = env.model.shaper.subscriber_node(BatchRatesShaped);
  group_node = env.model.shaper.group_node(BatchRatesGroup);
  parked_node = env.model.shaper.subscriber_node(BatchRatesParked);
  env.set_tick(BatchRatesTick);

  // OLD SETTINGS
  // Overhead 0 makes every charge equal the length.
  env.reg_write(env.reg_overhead, 32'h0, slverr);
  cir_field = BatchRatesCirOld << 20;
  pir_field = BatchRatesPirOld << 20;
  meter_old = meter_entry(cir_field, pir_field, BatchRatesCbsOld, BatchRatesPbsOld, 1'b0, 1'b1);
  cir_field = BatchRatesCirNew << 20;
  pir_field = BatchRatesPirNew << 20;
  meter_new = meter_entry(cir_field, pir_field, BatchRatesCbsNew, BatchRatesPbsNew, 1'b0, 1'b1);
  table_ids = '{1, 1, 2, 2, 11, 11, 11, MeterTable};
  indices = '{64, 65, 8, 9, shaped_node, group_node, parked_node, BatchRatesMeter};
  entries = '{
      128'd1500,
      128'd4500,
      128'd27648,
      128'd9216,
      env.shaper_entry(ShapedOld, ShapedOld, OpenBurst, OpenBurst),
      env.shaper_entry(GroupCirOld, GroupPirOld, OpenBurst, OpenBurst),
      env.shaper_entry(ParkedOld, ParkedOld, 1500, 1500),
      meter_old
  };
  foreach (entries[i]) env.set_table(table_ids[i], indices[i], entries[i]);
  entries[0] = profile_entry(0, 0, BatchRatesMeter, 1'b1);
  env.set_table(int'(TableQueueProfile), BatchRatesMeteredQueue, entries[0]);

  // FULL LOAD UNDER THE OLD SETTINGS
  // The shaped nodes spend their 1 MB bursts first, and the parked subscriber
  // sends one packet and waits about 25 million cycles for its next one.
  env.traffic(1, 8, 384, 1023, LenMix);
  old_train.on = 1'b0;
  new_train.on = 1'b0;
  for (int round = 0; round < WarmRounds; round++) batch_rates_round(env, old_train);
  env.model.window_start();
  batch_rates_train_start(env, old_train);
  forever begin
    batch_rates_round(env, old_train);
    if (batch_rates_lightest(env) < ShareBytes) continue;
    if (env.model.shaper.pir_now(shaped_node, env.cycle) > real'(BurstLeft)) continue;
    if (env.model.shaper.pir_now(group_node, env.cycle) <= real'(BurstLeft)) break;
  end
  old_train.on = 1'b0;
  policy_expect_backlogged(env, 64);
  policy_expect_backlogged(env, 65);
  policy_expect_backlogged(env, 72);
  batch_rates_shares(env, 1'b0, class_ratio, node_ratio);
  $display("RESULT batch_rates_class_before %.4f (target 3.00 within 1%%)", class_ratio);
  $display("RESULT batch_rates_node_before %.4f (target 3.00 within 1%%)", node_ratio);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f before the batch", class_ratio));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f before the batch", node_ratio));
  if (env.model.shaper.sent_packets[parked_node] != 1)
    env.error($sformatf(
              "parked subscriber sent %0d packets before the batch, expected 1",
              env.model.shaper.sent_packets[parked_node]
              ));

  // BATCH OF EIGHT
  // No metered beat is inside the block during the commit, because the model
  // cannot tell which side of the hold such a beat was metered on.
  entries = '{
      128'd4500,
      128'd1500,
      128'd30000,
      128'd90000,
      env.shaper_entry(ShapedNew, ShapedNew, OpenBurst, OpenBurst),
      env.shaper_entry(GroupCirNew, GroupPirNew, OpenBurst, OpenBurst),
      env.shaper_entry(ParkedNew, ParkedNew, 1500, 1500),
      meter_new
  };
  foreach (entries[i]) begin
    env.batch_stage(table_ids[i], indices[i], entries[i], result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", i, result));
  end
  batch_rates_round(env, old_train);

  // Intake full through the commit
  for (int i = 0; i < 16; i++) begin
    void'(env.post(64, env.packet_length(LenMix)));
    void'(env.post(65, env.packet_length(LenMix)));
    void'(env.post(72, env.packet_length(LenMix)));
  end
  commit_cycle = env.cycle;
  env.batch_commit(result, position, code, slverr);
  if (slverr || result != int'(tu_model_pkg::BatchApplied))
    env.error($sformatf(
              "commit ended with pslverr %0d result %0d entry %0d code %0d",
              slverr,
              result,
              position,
              code
              ));
  $display("RESULT batch_rates_commit_cycles %0d", env.batch_free_first - commit_cycle);
  batch_rates_cut(env, commit_cycle);

  // NEW SETTINGS
  // The parked subscriber's bucket was settled at 1 Mb/s up to the write, so
  // it leaves the wheel once 1 Gb/s has refilled the rest, no earlier than
  // the model's overdraw check allows and no later than the wheel bound.
  parked_shortfall = -env.model.shaper.pir_now(parked_node, env.cycle);
  parked_due = env.batch_free_first +
      longint'($ceil(parked_shortfall / tu_model_pkg::bytes_per_cycle(ParkedNew))) +
      (env.batch_free_first - commit_cycle > tu_model_pkg::CommandCycles ?
       env.batch_free_first - commit_cycle : tu_model_pkg::CommandCycles);
  parked_limit = parked_due + 257 * BatchRatesTick + 4 * WheelDue + 200;
  env.model.shaper.measure_node(shaped_node, env.cycle, 2, 1'b1);
  env.model.shaper.measure_node(group_node, env.cycle, 2, 1'b1);
  env.model.shaper.measure_node(parked_node, env.cycle, 0, 1'b1);
  batch_rates_train_start(env, new_train);
  for (int round = 0; round < WarmRounds; round++) batch_rates_round(env, new_train);
  env.model.window_start();
  shares_done = 1'b0;
  forever begin
    batch_rates_round(env, new_train);
    if (!shares_done && batch_rates_lightest(env) >= ShareBytes) begin
      shares_done = 1'b1;
      policy_expect_backlogged(env, 64);
      policy_expect_backlogged(env, 65);
      policy_expect_backlogged(env, 72);
      batch_rates_shares(env, 1'b1, class_ratio, node_ratio);
    end
    if (!shares_done) continue;
    if (env.model.shaper.span_cycles(shaped_node) < RateWindow) continue;
    if (env.model.shaper.span_cycles(group_node) < RateWindow) continue;
    if (env.model.shaper.sent_packets[parked_node] != 0 || env.cycle > parked_limit) break;
  end
  new_train.on = 1'b0;

  $display("RESULT batch_rates_class_after %.4f (target 3.00 within 1%%)", class_ratio);
  $display("RESULT batch_rates_node_after %.4f (target 3.00 within 1%%)", node_ratio);
  if (class_ratio < 2.97 || class_ratio > 3.03)
    env.error($sformatf("class share %.4f after the batch", class_ratio));
  if (node_ratio < 2.97 || node_ratio > 3.03)
    env.error($sformatf("node share %.4f after the batch", node_ratio));
  void'(batch_rates_judge_shaper(env, "subscriber_5Gbps", shaped_node, ShapedNew));
  void'(batch_rates_judge_shaper(env, "group_3Gbps", group_node, GroupPirNew));
  parked_return = env.model.shaper.first_cycle[parked_node];
  $display("RESULT batch_rates_parked_return %0d cycles after the commit (due %0d, limit %0d)",
           parked_return - env.batch_free_first, parked_due - env.batch_free_first,
           parked_limit - env.batch_free_first);
  if (env.model.shaper.sent_packets[parked_node] == 0 || parked_return > parked_limit)
    env.error($sformatf("parked subscriber not back by cycle %0d", parked_limit));

  // DRAIN AND METER
  env.traffic_stop();
  for (int p = 0; p < NumPorts; p++) env.set_drain(p, 2048, 1);
  env.drain(200_000);
  batch_rates_judge_train(env, "before", old_train, BatchRatesCirOld, BatchRatesPirOld,
                          BatchRatesCbsOld, BatchRatesPbsOld);
  batch_rates_judge_train(env, "after", new_train, BatchRatesCirNew, BatchRatesPirNew,
                          BatchRatesCbsNew, BatchRatesPbsNew);
endtask
