// A shadow batch of eight shaper entries of subscribers that wait on the
// wheel, committed just before the waits of 64 subscribers end together.
// Subscribers 512 to 575 (groups 64 to 71, ports 0 to 7) are held at 10 Gb/s
// with a 1,500 B burst. Each is spent by one packet whose length is trimmed
// by its departure time in a trial round, so that every wait ends in the
// same 4-step window, and a 64 B packet behind it shows the return. Random
// traffic runs on ports 8 to 15 once the spending packets have left, so that
// it does not shift their departures from the trial round.
localparam int CrowdFirst = 512;
localparam int CrowdCount = 64;
localparam real CrowdRate = 10.0e9;
localparam int CrowdBurst = 1500;
localparam int CrowdLength = 4000;  // spending packet before the trim
localparam longint CrowdWindow = 32;  // 4 steps
localparam longint CrowdTarget = 48;  // waits that must end in one window
localparam int CrowdRounds = 4;
localparam longint CrowdWheelCycles = 800;  // added at subscriber level past 29 waits per window
localparam longint CrowdCommitLead = 300;  // BATCH_CMD write ahead of the common refill

typedef struct {
  longint departure[CrowdCount];
  longint due[CrowdCount];
  longint densest;
  longint densest_start;
} crowd_round_t;

// Writes the entry with the rate fields of the interface's rule.
function automatic bit [127:0] crowd_entry(tu_env env, int kind);
  case (kind)
    0: return env.shaper_entry(tu_model_pkg::OpenRateBps, tu_model_pkg::OpenRateBps,
                               tu_model_pkg::OpenBurstBytes, tu_model_pkg::OpenBurstBytes);
    1: return env.shaper_entry(tu_model_pkg::OpenRateBps, 100.0e9, tu_model_pkg::OpenBurstBytes,
                               CrowdBurst);
    2: return env.shaper_entry(tu_model_pkg::OpenRateBps, 1.0e9, tu_model_pkg::OpenBurstBytes,
                               CrowdBurst);
    default: return env.shaper_entry(tu_model_pkg::OpenRateBps, CrowdRate,
                                     tu_model_pkg::OpenBurstBytes, 3000);
  endcase
endfunction

// Sends one trimmed spending packet and one 64 B packet to every subscriber
// of the crowd with dequeue disabled, then enables dequeue and waits for the
// spending packets to leave.
task automatic crowd_round(tu_env env, int lengths[CrowdCount], bit traffic_after,
                           output crowd_round_t round);
  longint sent_mark[CrowdCount];
  longint limit;
  int left = CrowdCount;
  int node;

  env.set_control(1'b1, 1'b0);
  foreach (lengths[i]) begin
    node = env.model.shaper.subscriber_node(CrowdFirst + i);
    sent_mark[i] = env.model.shaper.sent_packets[node];
    round.departure[i] = -1;
    void'(env.post(8 * (CrowdFirst + i), lengths[i]));
    void'(env.post(8 * (CrowdFirst + i), MinPacketBytes));
  end
  env.wait_posted();
  env.wait_cycles(64);
  env.set_control(1'b1, 1'b1);
  limit = env.cycle + 20_000;
  while (left > 0 && env.cycle < limit) begin
    @(env.sampled);
    foreach (lengths[i]) begin
      node = env.model.shaper.subscriber_node(CrowdFirst + i);
      if (round.departure[i] >= 0 || env.model.shaper.sent_packets[node] == sent_mark[i])
        continue;
      round.departure[i] = env.model.shaper.charged_at[node];
      round.due[i] = env.model.shaper.pir_positive[node];
      if (!env.model.shaper.surely_waiting(node, env.cycle))
        round.due[i] = -1;
      left--;
    end
  end
  if (traffic_after) env.traffic(1, 4, 512, 1023, LenMix);

  // Densest window of due cycles
  round.densest = 0;
  foreach (round.due[i]) begin
    longint count = 0;
    if (round.due[i] < 0) continue;
    foreach (round.due[j]) if (round.due[j] >= round.due[i] &&
                               round.due[j] < round.due[i] + CrowdWindow) count++;
    if (count > round.densest) begin
      round.densest = count;
      round.densest_start = round.due[i];
    end
  end
endtask

// Return lateness with every wait of the crowd due, the node scheduler's
// allowance for them, the crowded wheel and the pick.
function automatic longint crowd_return_bound();
  return shape_return_lateness(CrowdCount) + 6 * (1 + longint'(CrowdCount)) + CrowdWheelCycles +
      ShapePickCycles;
endfunction

// Waits for the 64 B packet of every subscriber of the crowd, judging each
// return from its refill, or from the fall of busy for a return due inside
// the commit. A written node may also take the rewrite allowance.
task automatic crowd_returns(tu_env env, crowd_round_t round, longint busy_fall,
                             bit written[CrowdCount], longint write_cycle,
                             longint written_due[CrowdCount]);
  longint sent_mark[CrowdCount];
  longint returned[CrowdCount];
  longint limit = env.cycle + 40_000;
  longint worst = 0;
  longint worst_written = 0;
  longint records = 0;
  int left = CrowdCount;
  int node;

  foreach (returned[i]) begin
    node = env.model.shaper.subscriber_node(CrowdFirst + i);
    sent_mark[i] = env.model.shaper.sent_packets[node];
    returned[i] = -1;
  end
  while (left > 0 && env.cycle < limit) begin
    @(env.sampled);
    foreach (returned[i]) begin
      node = env.model.shaper.subscriber_node(CrowdFirst + i);
      if (returned[i] >= 0 || env.model.shaper.sent_packets[node] == sent_mark[i]) continue;
      returned[i] = env.model.shaper.charged_at[node];
      left--;
    end
  end

  // Every record armed by the crowd counts once against the rewrite allowance.
  foreach (round.due[i]) if (round.due[i] >= 0) records++;

  foreach (returned[i]) begin
    longint due = written[i] ? written_due[i] : round.due[i];
    longint from;
    longint limit_cycle;
    if (returned[i] < 0) begin
      env.error($sformatf("subscriber %0d never sent its 64 B packet after the commit",
                          CrowdFirst + i));
      continue;
    end
    if (due < 0) continue;
    from = due > busy_fall ? due : busy_fall;
    limit_cycle = from + crowd_return_bound();
    if (written[i]) begin
      from = due > write_cycle ? due : write_cycle;
      limit_cycle = from + 8192 + crowd_return_bound() + records;
      if (returned[i] - from > worst_written) worst_written = returned[i] - from;
    end else if (returned[i] - from > worst) worst = returned[i] - from;
    if (returned[i] > limit_cycle)
      env.error($sformatf("subscriber %0d%s returned %0d cycles after %0d, limit %0d",
                          CrowdFirst + i, written[i] ? " (written)" : "", returned[i] - from,
                          from, limit_cycle - from));
  end
  $display("RESULT batch_shaper_crowded_returns worst %0d cycles after the later of the refill and the fall of busy (limit %0d), written nodes worst %0d after the later of the refill and the commit (limit %0d)", worst,
           crowd_return_bound(), worst_written, 8192 + crowd_return_bound() + records);
endtask

task automatic test_batch_shaper_crowded(tu_env env);
  int lengths[CrowdCount];
  int kinds[8] = '{0, 0, 1, 1, 2, 2, 3, 3};
  int written_index[8];
  bit written[CrowdCount];
  longint written_due[CrowdCount];
  crowd_round_t round;
  longint commit_cycle;
  longint bound = batch_length_bound(8, 8);
  // verilator lint_off UNUSEDSIGNAL
  bit [127:0] entry;  // the buckets and flags are read only
  // verilator lint_on UNUSEDSIGNAL
  bit slverr;
  int result;
  int position;
  int code;
  int node;
  bit crowded = 1'b0;

  shape_start(env, 900_000);
  env.model.expect_drain = 1'b1;
  for (int i = 0; i < CrowdCount; i++) begin
    shape_set(env, env.model.shaper.subscriber_node(CrowdFirst + i), tu_model_pkg::OpenRateBps,
              CrowdRate, tu_model_pkg::OpenBurstBytes, CrowdBurst);
    lengths[i] = CrowdLength;
  end
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));

  // TRIM ROUNDS
  // A wait that ends after the middle of the densest window gets a packet
  // shorter by the refill of the difference, and an earlier one a longer one.
  for (int r = 0; r < CrowdRounds && !crowded; r++) begin
    crowd_round(env, lengths, 1'b0, round);
    $display("RESULT batch_shaper_crowded_trial_%0d %0d of %0d waits end in one window", r,
             round.densest, CrowdCount);
    crowded = round.densest >= CrowdTarget;
    foreach (lengths[i])
      if (round.due[i] >= 0)
        lengths[i] -= int'(real'(round.due[i] - round.densest_start - CrowdWindow / 2) *
                           tu_model_pkg::bytes_per_cycle(CrowdRate));
    env.drain(20_000);
    env.wait_cycles(2000);
  end
  if (!crowded)
    env.error($sformatf("no round put %0d waits in one window", CrowdTarget));

  // CROWDED ROUND WITH THE BATCH
  // Entries 0 and 1 open the PIR, 2 and 3 raise it to 100 Gb/s, 4 and 5 lower
  // it to 1 Gb/s and 6 and 7 only double the burst. They are staged before
  // the round, and the commit starts shortly before the common refill.
  for (int k = 0; k < 8; k++) begin
    written_index[k] = 8 * k + 3;
    env.batch_stage(int'(TableShaper), CrowdFirst + written_index[k], crowd_entry(env, kinds[k]),
                    result);
    if (result != 0) env.error($sformatf("stage %0d ended with %0d", k, result));
  end
  crowd_round(env, lengths, 1'b1, round);
  $display("RESULT batch_shaper_crowded_window %0d of %0d waits end in one window",
           round.densest, CrowdCount);
  if (round.densest < CrowdTarget)
    env.error($sformatf("the crowded round put only %0d waits in one window", round.densest));
  if (env.cycle > round.densest_start - CrowdCommitLead)
    env.error($sformatf("the round ended %0d cycles before the window, too late",
                        round.densest_start - env.cycle));
  while (env.cycle < round.densest_start - CrowdCommitLead - 3) @(env.sampled);
  env.batch_commit(result, position, code, slverr);
  commit_cycle = env.model.stats.commit_span.first;
  $display("RESULT batch_shaper_crowded_length %0d cycles busy at the last read, %0d to the first free read (bound %0d), result %0d", env.batch_busy_last - commit_cycle,
           env.batch_free_first - commit_cycle, bound, result);
  if (slverr || result != 0)
    env.error($sformatf("commit: pslverr %0d result %0d entry %0d code %0d", slverr, result,
                        position, code));
  if (env.batch_busy_last - commit_cycle >= bound)
    env.error($sformatf("BATCH_STATUS busy %0d cycles after the commit, bound %0d",
                        env.batch_busy_last - commit_cycle, bound));

  // NEW DUE CYCLES OF THE WRITTEN NODES
  foreach (written[i]) begin
    written[i] = 1'b0;
    written_due[i] = -1;
  end
  for (int k = 0; k < 8; k++) begin
    node = env.model.shaper.subscriber_node(CrowdFirst + written_index[k]);
    written[written_index[k]] = 1'b1;
    written_due[written_index[k]] =
        env.model.shaper.pir_open[node] ? commit_cycle : env.model.shaper.pir_positive[node];
  end
  crowd_returns(env, round, env.batch_free_first, written, env.batch_free_first, written_due);

  // ENTRIES READ BACK
  for (int k = 0; k < 8; k++) begin
    bit [75:0] expected = crowd_entry(env, kinds[k])[75:0];
    env.table_read(int'(TableShaper), CrowdFirst + written_index[k], entry, result);
    if (result != 0 || entry[75:0] != expected)
      env.error($sformatf("subscriber %0d reads 0x%0h after the commit, written 0x%0h",
                          CrowdFirst + written_index[k], entry[75:0], expected));
  end

  env.traffic_stop();
  for (int i = 0; i < CrowdCount; i++)
    shape_open(env, env.model.shaper.subscriber_node(CrowdFirst + i));
  shape_finish(env);
endtask
