// The delay that one rate write of a waiting node puts on the other returns
// of the subscriber level when the node shares its wheel slot with nearly
// every record of the level. Subscribers 0 to 4,031 (groups 0 to 503) are
// shaped to 640 Mb/s on both CIR and PIR with 1,500 B bursts, so each spend
// empties both buckets. Each gets one spending packet and one 64 B witness with
// dequeue disabled, and trim rounds set the length of every spending packet
// by its departure so that all waits end in one 4-step window about 20,000
// cycles after the last spend. The microarchitecture notes give a wheel slot
// of 4 steps, so the window is the slot of the written node or splits over
// two. Subscribers 4,032 + 8k (groups 504 to 511, ports 8 to 15) run beside
// the crowd at 0.6 to 1.3 Gb/s with 64 B packets, spending on almost every
// packet, so their returns fall due all through the wait.
//
// A control round runs the crowd without a write. In each of two written
// rounds the node nearest the middle of the window is raised to 10 Gb/s 500
// cycles after the last spend, while it waits. Every other return must come within
// the return lateness of the interface plus the 800 cycles of a crowded wheel
// and the 16,400 cycles by which the write may delay it. The written node
// must come back within its own bound or within W = 24,600 + 24 + 2 × n
// cycles of the TABLE_CMD write, whichever is later.
localparam int RewriteCrowd = 4032;
localparam int RewriteBackground = 8;
localparam int RewriteBackgroundFirst = 4032;
localparam real RewriteCrowdRate = 640.0e6;
localparam real RewriteRaisedRate = 10.0e9;
localparam int RewriteBurst = 1500;
localparam longint RewriteMinWait = 20_000;  // last spend to the common due
localparam longint RewriteWindow = 32;  // 4 steps
localparam int RewriteTrimRounds = 4;
localparam real RewriteCrowdedShare = 0.75;  // of the crowd in one window
localparam longint RewriteWriteDelay = 500;  // last spend to the TABLE_CMD write
localparam longint RewriteRefill = 10_000;  // a drained bucket back at its burst
localparam int RewriteBackgroundDepth = 16;
localparam int RewriteGroupQuantum = 1_000_000;  // no group rotates within a round
localparam longint RewriteWheelCycles = 800;  // a crowded wheel at subscriber level
localparam longint RewriteOtherDelay = 16_400;  // a write of a waiting node, other returns
localparam longint RewriteAllowance = 24_600;  // W at subscriber level
localparam longint RewriteCommandCycles = 6 + 2;  // a table command of the level

typedef struct {
  longint due;
  longint out;
  bit crowd;
  bit written;
} rewrite_return_t;

typedef struct {
  longint spend_first;
  longint spend_last;
  longint densest;
  longint densest_start;
  longint write;  // TABLE_CMD write, -1 without
  int written;  // crowd index, -1 without
  longint due[RewriteCrowd];
  rewrite_return_t returns[$];
  longint background_sent[RewriteBackground];  // departures seen of each background node
  longint background_due[RewriteBackground];  // refill of its wait, -1 when not waiting
  longint spends[$];  // cycles of charges that left a bucket of the level not positive
} rewrite_round_t;

function automatic int rewrite_background_subscriber(int k);
  return RewriteBackgroundFirst + 8 * k;
endfunction

function automatic real rewrite_background_rate(int k);
  return 0.6e9 + 0.1e9 * real'(k);
endfunction

// Writes one table entry to a run of indices with the data registers loaded
// once, since a command takes them as they are when TABLE_CMD is written.
task automatic rewrite_fill(tu_env env, int table_id, int first, int count, int stride,
                            bit [127:0] data);
  bit slverr;
  int result;
  env.write_table_data(data);
  for (int i = 0; i < count; i++) begin
    int index = first + i * stride;
    env.reg_write(env.reg_table_index, index, slverr);
    env.reg_write(env.reg_table_cmd, (32'(table_id) & 32'hf) | env.table_cmd_write, slverr);
    if (slverr) env.error($sformatf("table %0d command for %0d refused", table_id, index));
    env.table_wait(table_id, index, result);
    if (result != 0)
      env.error($sformatf("table %0d entry %0d write ended with %0d", table_id, index, result));
    env.model.settle(env.cycle);
    env.model.table_write(table_id, index, data);
  end
endtask

// Background subscribers: their queues topped up, and every departure that
// ends a wait recorded with the cycle at which the model's bucket turned
// positive.
task automatic rewrite_background(tu_env env, bit feed, ref rewrite_round_t round);
  for (int k = 0; k < RewriteBackground; k++) begin
    int node = env.model.shaper.subscriber_node(rewrite_background_subscriber(k));
    int queue_id = 8 * rewrite_background_subscriber(k);
    if (feed && env.cycle % 64 == 0)
      for (longint n = env.model.queue_backlog(queue_id); n < longint'(RewriteBackgroundDepth); n++)
        void'(env.post(queue_id, MinPacketBytes));
    if (env.model.shaper.sent_packets[node] == round.background_sent[k]) continue;
    round.background_sent[k] = env.model.shaper.sent_packets[node];
    if (round.background_due[k] >= 0)
      round.returns.push_back('{due: round.background_due[k], out: env.model.shaper.charged_at[node],
                                crowd: 1'b0, written: 1'b0});
    round.background_due[k] = -1;
    if (env.model.shaper.charged_to[node] <= 0.0)
      round.spends.push_back(env.model.shaper.charged_at[node]);
    if (env.model.shaper.surely_waiting(node, env.model.shaper.charged_at[node]) &&
        env.model.shaper.written[node] + tu_model_pkg::RewriteCycles < env.cycle)
      round.background_due[k] = env.model.shaper.pir_positive[node];
  end
endtask

// One round of the crowd. With write set, the node of the crowd whose due
// cycle from the last round lies nearest the middle of its window is raised
// while it waits.
task automatic rewrite_round(tu_env env, int lengths[RewriteCrowd], bit write, int written,
                             output rewrite_round_t round);
  bit [31:0] spend_handle[RewriteCrowd];
  bit [31:0] witness_handle[RewriteCrowd];
  longint limit;
  int left;
  bit slverr;
  int result;

  round.returns.delete();
  round.spends.delete();
  round.write = -1;
  round.written = -1;

  // POST WITH DEQUEUE DISABLED
  env.set_control(1'b1, 1'b0);
  for (int i = 0; i < RewriteCrowd; i++) begin
    spend_handle[i] = env.post(8 * i, lengths[i]);
    witness_handle[i] = env.post(8 * i, MinPacketBytes);
  end
  env.wait_posted();
  env.wait_cycles(64);
  for (int k = 0; k < RewriteBackground; k++) begin
    int node = env.model.shaper.subscriber_node(rewrite_background_subscriber(k));
    round.background_sent[k] = env.model.shaper.sent_packets[node];
    round.background_due[k] = -1;
  end
  env.set_control(1'b1, 1'b1);

  // SPENDS
  limit = env.cycle + 100_000;
  left = RewriteCrowd;
  while (left > 0 && env.cycle < limit) begin
    env.wait_cycles(64);
    left = 0;
    foreach (spend_handle[i]) if (!env.outcomes.exists(spend_handle[i])) left++;
  end
  if (left > 0) env.error($sformatf("%0d spending packets of the crowd never left", left));
  round.spend_first = -1;
  round.spend_last = 0;
  for (int i = 0; i < RewriteCrowd; i++) begin
    int node = env.model.shaper.subscriber_node(i);
    longint out = env.outcomes.exists(spend_handle[i]) ? env.outcomes[spend_handle[i]].cycle : 0;
    if (round.spend_first < 0 || out < round.spend_first) round.spend_first = out;
    if (out > round.spend_last) round.spend_last = out;
    round.due[i] = -1;
    if (env.outcomes.exists(spend_handle[i]) && !env.outcomes.exists(witness_handle[i]) &&
        env.model.shaper.charged_at[node] == out &&
        env.model.shaper.surely_waiting(node, out)) begin
      round.due[i] = env.model.shaper.pir_positive[node];
      round.spends.push_back(out);
      round.spends.push_back(out);
    end
  end

  // THE WRITE
  while (env.cycle < round.spend_last + RewriteWriteDelay) begin
    @(env.sampled);
    rewrite_background(env, 1'b1, round);
  end
  if (write) begin
    bit [127:0] data = env.shaper_entry(RewriteRaisedRate, RewriteRaisedRate, RewriteBurst,
                                        RewriteBurst);
    round.written = written;
    env.write_table_data(data);
    env.reg_write(env.reg_table_index, written, slverr);
    env.reg_write(env.reg_table_cmd, 32'(int'(TableShaper)) | env.table_cmd_write, slverr);
    round.write = env.apb_done_cycle;
    if (slverr) env.error("TABLE_CMD write of the waiting node refused");
    env.table_wait(int'(TableShaper), written, result);
    if (result != 0) env.error($sformatf("write of waiting subscriber %0d ended with %0d",
                                         written, result));
    env.model.settle(env.cycle);
    env.model.table_write(int'(TableShaper), written, data);
    if (round.due[written] >= 0)
      round.due[written] = env.model.shaper.pir_open[written] ? round.write :
          env.model.shaper.pir_positive[written];
  end

  // RETURNS
  limit = env.cycle + 200_000;
  left = RewriteCrowd;
  while (left > 0 && env.cycle < limit) begin
    @(env.sampled);
    rewrite_background(env, 1'b1, round);
    if (env.cycle % 64 == 0) begin
      left = 0;
      foreach (witness_handle[i]) if (!env.outcomes.exists(witness_handle[i])) left++;
    end
  end
  if (left > 0) env.error($sformatf("%0d witnesses of the crowd never left", left));
  for (int i = 0; i < RewriteCrowd; i++) begin
    if (round.due[i] < 0 || !env.outcomes.exists(witness_handle[i])) continue;
    round.returns.push_back('{due: round.due[i], out: env.outcomes[witness_handle[i]].cycle,
                              crowd: 1'b1, written: i == round.written});
    if (env.model.shaper.charged_to[env.model.shaper.subscriber_node(i)] <= 0.0) begin
      round.spends.push_back(env.outcomes[witness_handle[i]].cycle);
      round.spends.push_back(env.outcomes[witness_handle[i]].cycle);
    end
  end

  // DRAIN AND REFILL
  limit = env.cycle + RewriteRefill + 20_000;
  while (env.cycle < limit) begin
    @(env.sampled);
    rewrite_background(env, 1'b0, round);
    if (env.cycle % 64 == 0 && env.model.queued() == 0 && env.directed.size() == 0) break;
  end
  env.wait_cycles(int'(RewriteRefill));

  // DENSEST WINDOW
  round.densest = 0;
  round.densest_start = 0;
  begin
    longint sorted[$];
    int j = 0;
    foreach (round.due[i]) if (round.due[i] >= 0) sorted.push_back(round.due[i]);
    sorted.sort();
    foreach (sorted[i]) begin
      while (sorted[j] + RewriteWindow <= sorted[i]) j++;
      if (longint'(i) - longint'(j) + 1 > round.densest) begin
        round.densest = longint'(i) - longint'(j) + 1;
        round.densest_start = sorted[j];
      end
    end
  end
endtask

// Returns of both levels due at or before the step of the given one and
// still not made at the start of that step, counting each departure as its
// return. The block's step can start up to one step before the model's
// cycle, so every return due less than one step after it counts.
function automatic int rewrite_pending(rewrite_round_t round, int index);
  int pending = 0;
  longint due = round.returns[index].due;
  foreach (round.returns[j])
    if (round.returns[j].due < due + tu_model_pkg::StepCycles &&
        round.returns[j].out > due - tu_model_pkg::StepCycles)
      pending++;
  return pending;
endfunction

function automatic int rewrite_spends(rewrite_round_t round, longint from, longint to);
  int count = 0;
  foreach (round.spends[i]) if (round.spends[i] >= from && round.spends[i] <= to) count++;
  return count;
endfunction

// Judges every return of a round against the interface's bound and prints
// the worst lateness of the background and of the crowd.
function automatic void rewrite_judge(tu_env env, string name, rewrite_round_t round);
  longint worst_background = 0;
  longint worst_crowd = 0;
  longint worst_background_bound = 0;
  longint worst_crowd_bound = 0;
  longint worst_quiet = 0;
  int quiet_count = 0;
  longint quiet_from = round.write >= 0 ? round.write : round.spend_last + RewriteWriteDelay;
  longint spread_first = round.densest_start + RewriteWindow;
  longint spread_last = round.densest_start;
  longint written_late = -1;
  longint written_limit = 0;
  int over = 0;
  int background_count = 0;

  foreach (round.due[i]) begin
    if (round.due[i] < round.densest_start || round.due[i] >= round.densest_start + RewriteWindow)
      continue;
    if (round.due[i] < spread_first) spread_first = round.due[i];
    if (round.due[i] > spread_last) spread_last = round.due[i];
  end

  foreach (round.returns[i]) begin
    rewrite_return_t entry = round.returns[i];
    int pending = rewrite_pending(round, i);
    longint lateness = entry.out - entry.due;
    longint wheel_from = round.write >= 0 && round.write < entry.due ? round.write : entry.due;
    longint limit_cycle = entry.due + shape_return_lateness(pending) +
        return_channel_allowance(pending, 0) + RewriteWheelCycles +
        4 * longint'(rewrite_spends(round, wheel_from, entry.out)) + ShapePickCycles;
    if (round.write >= 0) begin
      limit_cycle += RewriteCommandCycles;
      if (round.write >= entry.due - RewriteAllowance && round.write <= entry.due)
        limit_cycle += RewriteOtherDelay;
    end

    // The written node may take W from the TABLE_CMD write instead.
    if (entry.written) begin
      longint rewrite_limit = round.write + RewriteAllowance + 24 + 2 * longint'(pending) +
          longint'(rewrite_spends(round, round.write, entry.out)) + ShapePickCycles;
      if (rewrite_limit > limit_cycle) limit_cycle = rewrite_limit;
      written_late = entry.out - round.write;
      written_limit = limit_cycle - round.write;
    end else if (entry.crowd) begin
      if (lateness > worst_crowd) begin
        worst_crowd = lateness;
        worst_crowd_bound = limit_cycle - entry.due;
      end
    end else begin
      background_count++;

      // Background returns due after the write and before the crowd, where
      // only the walks of the write can make them late
      if (entry.due > quiet_from && entry.due < round.densest_start) begin
        quiet_count++;
        if (lateness > worst_quiet) worst_quiet = lateness;
      end
      if (lateness > worst_background) begin
        worst_background = lateness;
        worst_background_bound = limit_cycle - entry.due;
      end
    end
    if (entry.out > limit_cycle) begin
      over++;
      env.error($sformatf("%s: %s return %0d cycles after its refill at %0d, limit %0d with %0d due",
                          name, entry.written ? "written" : entry.crowd ? "crowd" : "background",
                          lateness, entry.due, limit_cycle - entry.due, pending));
    end
  end
  $display("RESULT shape_crowded_rewrite_delay_%s %0d of %0d waits in one window (spread over %0d cycles), %0d background returns worst %0d cycles after the refill (limit %0d), crowd worst %0d (limit %0d), %0d over the limit", name, round.densest, RewriteCrowd, spread_last - spread_first, background_count, worst_background, worst_background_bound,
           worst_crowd, worst_crowd_bound, over);
  $display("RESULT shape_crowded_rewrite_delay_%s_before_crowd %0d background returns due between %0d cycles after the last spend and the crowd's window, worst %0d cycles after the refill", name, quiet_count, RewriteWriteDelay, worst_quiet);
  if (written_late >= 0)
    $display("RESULT shape_crowded_rewrite_delay_written subscriber %0d back %0d cycles after the TABLE_CMD write (limit %0d)", round.written, written_late, written_limit);
endfunction

task automatic test_shape_crowded_rewrite_delay(tu_env env);
  int lengths[RewriteCrowd];
  rewrite_round_t round;
  rewrite_round_t control;
  real rate = tu_model_pkg::bytes_per_cycle(RewriteCrowdRate);
  longint target;
  longint center;
  longint nearest;
  int written = -1;
  int next_written = -1;
  int clamped;
  bit crowded = 1'b0;

  env.set_cycle_limit(3_000_000);
  for (int p = 0; p < NumPorts; p++) begin
    env.set_pool(p, 1_000_000);
    env.set_drain(p, 8192, 1);
  end
  env.start();
  env.model.expect_drain = 1'b1;

  // SETUP
  rewrite_fill(env, int'(TableGroupNode), 0, RewriteCrowd / 8, 1, 128'(RewriteGroupQuantum));
  rewrite_fill(env, int'(TableShaper), 0, RewriteCrowd, 1,
               env.shaper_entry(RewriteCrowdRate, RewriteCrowdRate, RewriteBurst, RewriteBurst));
  for (int k = 0; k < RewriteBackground; k++)
    shape_set(env, env.model.shaper.subscriber_node(rewrite_background_subscriber(k)),
              tu_model_pkg::OpenRateBps, rewrite_background_rate(k),
              tu_model_pkg::OpenBurstBytes, RewriteBurst);
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));
  foreach (lengths[i])
    lengths[i] = RewriteBurst - 20 + int'(real'(RewriteMinWait) * rate);

  // TRIM ROUNDS
  // The first round aligns every due cycle to the latest one, which keeps
  // each wait at least RewriteMinWait. Later rounds pull the dues towards the
  // middle of the densest window.
  for (int r = 0; r < RewriteTrimRounds && !crowded; r++) begin
    rewrite_round(env, lengths, 1'b0, -1, round);
    $display("RESULT shape_crowded_rewrite_delay_trial_%0d %0d of %0d waits end in one window, spends over %0d cycles", r, round.densest, RewriteCrowd, round.spend_last - round.spend_first);
    crowded = real'(round.densest) >= RewriteCrowdedShare * real'(RewriteCrowd);
    target = 0;
    foreach (round.due[i]) if (round.due[i] > target) target = round.due[i];
    center = r == 0 ? target : round.densest_start + RewriteWindow / 2;
    clamped = 0;
    foreach (lengths[i]) begin
      if (round.due[i] < 0) continue;
      lengths[i] += int'($floor(real'(center - round.due[i]) * rate + 0.5));
      if (lengths[i] > MaxPacketBytes) begin
        lengths[i] = MaxPacketBytes;
        clamped++;
      end
    end
    if (clamped > 0) env.error($sformatf("%0d spending packets clamped at 9,216 B", clamped));
  end

  // CONTROL ROUND
  rewrite_round(env, lengths, 1'b0, -1, control);
  rewrite_judge(env, "control", control);
  if (real'(control.densest) < RewriteCrowdedShare * real'(RewriteCrowd))
    env.error($sformatf("the control round put only %0d waits in one window", control.densest));

  // WRITTEN ROUNDS
  // The block's slot boundaries are not seen at the pins, so the second
  // round moves every wait half a slot later, and one of the two rounds has
  // the whole crowd in the slot of the written node. The node written in
  // the first round keeps its 10 Gb/s and leaves the crowd.
  for (int w = 0; w < 2; w++) begin
    center = control.densest_start + RewriteWindow / 2 + longint'(w) * RewriteWindow / 2;
    nearest = -1;
    foreach (control.due[i]) begin
      longint distance = control.due[i] > center ? control.due[i] - center :
          center - control.due[i];
      if (control.due[i] >= 0 && i != written && (nearest < 0 || distance < nearest)) begin
        nearest = distance;
        next_written = i;
      end
    end
    written = next_written;
    if (w == 1)
      foreach (lengths[i]) lengths[i] += int'($floor(real'(RewriteWindow / 2) * rate + 0.5));
    rewrite_round(env, lengths, 1'b1, written, round);
    rewrite_judge(env, $sformatf("written_%0d", w), round);
    if (real'(round.densest) < RewriteCrowdedShare * real'(RewriteCrowd - w))
      env.error($sformatf("written round %0d put only %0d waits in one window", w,
                          round.densest));
  end

  shape_finish(env);
endtask
