// Strict and bulk traffic on one shaped subscriber. Subscriber 24 on port 3
// sends 1,500 B bulk packets under a 1 Gb/s PIR with a 1,500 B burst, so
// every bulk packet spends its bucket for about 4,900 cycles, and has a
// strict class 7.
//
// The first sweep posts a 64 B strict packet at offsets around the time the
// bucket turns positive again, while subscribers 25 and 26 of the same group
// keep the port held for credit. Where it lands against the bulk packet that
// spends the bucket again depends on those holds.
//
// The second sweep places the strict packets against the spending bulk packet
// by construction. The subscriber's CIR is opened, so its group is the only
// committed one of the port and its bulk packet is picked at its return, and
// group 19 loads the port in the excess tier below the port rate. The cycles
// from the refill to the bulk departure are measured first, and the strict
// packets are then posted at every cycle from 64 before to 8 after the
// predicted departure. A strict packet that reaches its subscriber after the
// bulk packet was picked leaves after it, one that arrives earlier leaves
// first, so the last cycles before that flip are the ones in which the
// strict packet meets the bulk decision between its pick and its list apply.
localparam int StrictBulkPort = 3;
localparam int StrictBulkSubscriber = 24;
localparam int StrictBulkQueue = 8 * StrictBulkSubscriber;  // bulk, class 0
localparam int StrictBulkStrictQueue = 8 * StrictBulkSubscriber + 7;
localparam int StrictBulkDrainBytes = 32;  // per cycle, about 100 Gb/s
localparam int StrictBulkMaxPacketCycles =
    (MaxPacketBytes + StrictBulkDrainBytes - 1) / StrictBulkDrainBytes;
localparam longint StrictBulkGapLimit = 2 * StrictBulkMaxPacketCycles + 48;

typedef struct {
  int strict_sent;
  int hits;  // a bulk packet of the subscriber left between the post and the strict packet
  longint worst_wait;
  longint worst_excess;
  longint longest_gap;
} strict_bulk_stats_t;

typedef struct {
  longint accepted;
  longint strict_out;
  longint bulk_out;  // first bulk departure after the post, or -1
  bit sent;
} strict_bulk_try_t;

task automatic test_shape_strict_bulk(tu_env env);
  localparam real ShapedRate = 1.0e9;
  localparam int Burst = 1500;
  localparam int FirstOffset = -48;
  localparam int LastOffset = 144;
  localparam int OffsetStep = 2;
  localparam int Rounds = 2;
  localparam int Calibrations = 8;
  localparam int MinHits = 4;  // strict packets of the first sweep that met a bulk packet
  localparam int EarliestLead = 64;  // cycles before the predicted bulk departure
  localparam int LatestLag = 8;
  localparam int PlacedRounds = 2;
  localparam int MinPlaced = 8;  // strict packets in the last cycles before the flip
  localparam int FlipCycles = 8;  // a decision's pick to its list apply, four slots
  localparam real GroupExcessRate = 40.0e9;
  localparam int GroupFeedDepth = 64;
  int siblings[2] = '{8 * 25, 8 * 26};
  int sibling_lengths[2] = '{MaxPacketBytes, 1500};
  int loaders[2] = '{8 * 152, 8 * 153};
  int loader_lengths[2] = '{MinPacketBytes, MinPacketBytes};
  int node;
  strict_bulk_stats_t stats = '{default: 0};
  strict_bulk_try_t attempt;
  longint window_start_cycle;
  longint delays[$];
  longint predicted;
  longint flip = -1_000_000;
  longint leads[$];
  int placed = 0;
  int bulk_first = 0;
  real port_rate;

  env.set_cycle_limit(3_500_000);
  env.set_pool(StrictBulkPort, 32768);
  env.set_drain(StrictBulkPort, StrictBulkDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  node = env.model.shaper.subscriber_node(StrictBulkSubscriber);
  stats.worst_excess = -1_000_000;

  // SHAPED SUBSCRIBER WITH A STRICT CLASS
  strict_bulk_strict_class(env);
  shape_set(env, node, ShapedRate, ShapedRate, Burst, Burst);

  // SWEEP AROUND THE REFILL
  strict_bulk_top_up(env, sibling_lengths, siblings);
  env.wait_cycles(20_000);
  env.model.window_start();
  window_start_cycle = env.cycle;
  for (int round = 0; round < Rounds; round++) begin
    for (int offset = FirstOffset; offset <= LastOffset; offset += OffsetStep) begin
      strict_bulk_await_spend(env, node, siblings, sibling_lengths, 1'b0);
      strict_bulk_try(env, node, env.model.shaper.pir_positive[node] + longint'(offset), siblings,
                      sibling_lengths, 1'b0, stats, attempt);
    end
  end
  port_rate = real'(env.model.port_bytes(StrictBulkPort)) / real'(env.cycle - window_start_cycle);
  $display("RESULT shape_strict_bulk_hits %0d of %0d strict packets ", stats.hits,
           stats.strict_sent, "met a bulk packet of their subscriber in flight (target %0d or more)",
           MinHits);
  if (stats.hits < MinHits)
    env.error($sformatf("only %0d strict packets met a spending bulk packet", stats.hits));
  $display("RESULT shape_strict_bulk_port_rate %.3f B per cycle of %0d", port_rate,
           StrictBulkDrainBytes);

  // COMMITTED SUBSCRIBER ABOVE AN EXCESS GROUP
  // The calibration starts more than 8,192 cycles after the writes, because a
  // wait that begins sooner may return late.
  while (env.model.queue_backlog(siblings[0]) + env.model.queue_backlog(siblings[1]) > 0)
    env.wait_cycles(256);
  shape_set(env, node, tu_model_pkg::OpenRateBps, ShapedRate, tu_model_pkg::OpenBurstBytes, Burst);
  shape_set(env, env.model.shaper.group_node(19), 100.0e3, GroupExcessRate, Burst, 16_384);
  strict_bulk_feed(env, loaders, GroupFeedDepth);
  for (int i = 0; i < 80; i++) begin
    strict_bulk_top_up(env, loader_lengths, loaders);
    strict_bulk_feed(env, loaders, GroupFeedDepth);
    env.wait_cycles(128);
  end

  // REFILL TO BULK DEPARTURE
  for (int i = 0; i < Calibrations; i++) begin
    longint positive;
    longint bulk_before;
    strict_bulk_await_spend(env, node, loaders, loader_lengths, 1'b1);
    positive = env.model.shaper.pir_positive[node];
    bulk_before = env.model.packets_out(StrictBulkQueue);
    while (env.model.packets_out(StrictBulkQueue) == bulk_before) begin
      if (env.cycle % 128 == 0) strict_bulk_feed(env, loaders, GroupFeedDepth);
      @(env.sampled);
    end
    delays.push_back(env.cycle - positive);
  end
  delays.sort();
  predicted = delays[Calibrations/2];
  $display("RESULT shape_strict_bulk_refill_to_bulk %0d to %0d cycles, median %0d", delays[0],
           delays[Calibrations-1], predicted);

  // STRICT PACKETS PLACED AGAINST THE BULK DEPARTURE
  for (int round = 0; round < PlacedRounds; round++) begin
    for (int lead = EarliestLead; lead >= -LatestLag; lead--) begin
      strict_bulk_await_spend(env, node, loaders, loader_lengths, 1'b1);
      strict_bulk_try(env, node, env.model.shaper.pir_positive[node] + predicted - longint'(lead),
                      loaders, loader_lengths, 1'b1, stats, attempt);
      if (!attempt.sent || attempt.bulk_out < 0 || attempt.bulk_out > attempt.strict_out) continue;
      bulk_first++;
      leads.push_back(attempt.bulk_out - attempt.accepted);
      if (attempt.bulk_out - attempt.accepted > flip) flip = attempt.bulk_out - attempt.accepted;
    end
  end
  foreach (leads[i]) if (leads[i] > flip - longint'(FlipCycles)) placed++;
  $display("RESULT shape_strict_bulk_placed %0d strict packets taken %0d to %0d cycles ", placed,
           flip - longint'(FlipCycles) + 1, flip,
           "before the bulk packet that left ahead of them (target %0d or more)", MinPlaced);
  $display("RESULT shape_strict_bulk_bulk_first %0d of %0d placed strict packets", bulk_first,
           PlacedRounds * (EarliestLead + LatestLag + 1));

  // STRICT BOUND OVER BOTH SWEEPS
  $display("RESULT shape_strict_bulk_wait_max %0d cycles", stats.worst_wait);
  $display("RESULT shape_strict_bulk_margin %0d cycles (target 0 or less)", stats.worst_excess);
  $display("RESULT shape_strict_bulk_longest_gap %0d cycles between dequeues of the port ",
           stats.longest_gap, "while a strict packet waited (target %0d or less)",
           StrictBulkGapLimit);
  if (placed < MinPlaced)
    env.error($sformatf("only %0d strict packets were placed in the last %0d cycles before the flip",
                        placed, FlipCycles));
  if (stats.longest_gap > StrictBulkGapLimit)
    env.error($sformatf("port sent nothing for %0d cycles while a strict packet waited",
                        stats.longest_gap));

  shape_open(env, node);
  shape_open(env, env.model.shaper.group_node(19));
  env.set_drain(StrictBulkPort, 2048, 1);
  env.drain(200_000);
endtask

task automatic strict_bulk_strict_class(tu_env env);
  int result;
  env.table_write(int'(TableClass), StrictBulkStrictQueue, 128'(1536) | (128'(1) << 17), result);
  if (result != 0) env.error($sformatf("class write ended with %0d", result));
endtask

// Waits for a bulk packet that spends the bucket.
task automatic strict_bulk_await_spend(tu_env env, int node, int others[2], int other_lengths[2],
                                       bit feed);
  longint bulk_before = env.model.packets_out(StrictBulkQueue);
  while (env.model.packets_out(StrictBulkQueue) == bulk_before ||
         env.model.shaper.pir_now(node, env.cycle) > 0.0) begin
    strict_bulk_top_up(env, other_lengths, others);
    if (feed && env.cycle % 128 < 8) strict_bulk_feed(env, others, 64);
    env.wait_cycles(8);
  end
endtask

// Posts one strict packet at the target cycle and follows it out, checking
// its wait against the bound from the bucket and the port's gaps. With feed
// set, the excess group is fed as well and top-ups stop 64 cycles ahead of
// the post, so the beat finds the intake empty.
task automatic strict_bulk_try(tu_env env, int node, longint target, int others[2],
                               int other_lengths[2], bit feed, ref strict_bulk_stats_t stats,
                               output strict_bulk_try_t attempt);
  longint bulk_before;
  longint post_cycle;
  longint positive;
  longint bound;
  longint wait_cycles;
  longint last_out;
  longint port_packets;
  bit [31:0] handle;

  attempt = '{accepted: -1, strict_out: -1, bulk_out: -1, sent: 1'b0};
  while (env.cycle < target) begin
    if (env.cycle % 64 == 0 && !(feed && env.cycle + 64 >= target)) begin
      strict_bulk_top_up(env, other_lengths, others);
      if (feed) strict_bulk_feed(env, others, 64);
    end
    @(env.sampled);
  end

  // STRICT PACKET
  bulk_before = env.model.packets_out(StrictBulkQueue);
  handle = env.post(StrictBulkStrictQueue, MinPacketBytes);
  env.wait_posted();
  post_cycle = env.outstanding.exists(handle) ? env.outstanding[handle].cycle : env.cycle;
  attempt.accepted = post_cycle;
  positive = env.model.shaper.pir_positive[node];
  last_out = env.cycle;
  port_packets = env.model.port_packets(StrictBulkPort);
  while (!env.outcomes.exists(handle)) begin
    if (env.model.port_packets(StrictBulkPort) != port_packets) begin
      if (env.cycle - last_out > stats.longest_gap) stats.longest_gap = env.cycle - last_out;
      last_out = env.cycle;
      port_packets = env.model.port_packets(StrictBulkPort);
    end
    if (attempt.bulk_out < 0 && env.model.packets_out(StrictBulkQueue) != bulk_before)
      attempt.bulk_out = env.cycle;
    if (env.cycle - post_cycle > 200_000) begin
      env.error($sformatf("strict packet posted at cycle %0d never left", post_cycle));
      return;
    end
    if (env.cycle % 64 == 0) begin
      strict_bulk_top_up(env, other_lengths, others);
      if (feed) strict_bulk_feed(env, others, 64);
    end
    @(env.sampled);
    if (!env.outcomes.exists(handle)) positive = env.model.shaper.pir_positive[node];
  end
  attempt.sent = 1'b1;
  attempt.strict_out = env.outcomes[handle].cycle;
  if (attempt.bulk_out < 0 && env.model.packets_out(StrictBulkQueue) != bulk_before)
    attempt.bulk_out = env.cycle;
  stats.strict_sent++;
  if (env.model.packets_out(StrictBulkQueue) > bulk_before) stats.hits++;

  // BOUND FROM THE BUCKET
  wait_cycles = attempt.strict_out - post_cycle;
  bound = (positive > post_cycle ? positive - post_cycle + shape_return_lateness(2) : 0) +
      longint'(StrictBulkMaxPacketCycles) + 48;
  if (wait_cycles > stats.worst_wait) stats.worst_wait = wait_cycles;
  if (wait_cycles - bound > stats.worst_excess) stats.worst_excess = wait_cycles - bound;
  if (wait_cycles > bound)
    env.error($sformatf("strict packet posted at cycle %0d waited %0d cycles, bound %0d",
                        post_cycle, wait_cycles, bound));
endtask

task automatic strict_bulk_top_up(tu_env env, int other_lengths[2], int others[2]);
  if (env.directed.size() != 0) return;
  if (env.model.queue_backlog(StrictBulkQueue) < 4) void'(env.post(StrictBulkQueue, 1500));
  foreach (others[i])
    if (env.model.queue_backlog(others[i]) < 8) void'(env.post(others[i], other_lengths[i]));
endtask

// Keeps the loading queues of the excess group at the given depth.
task automatic strict_bulk_feed(tu_env env, int queues[2], int depth);
  foreach (queues[i]) begin
    longint missing = longint'(depth) - env.model.queue_backlog(queues[i]);
    for (longint n = 0; n < missing; n++) void'(env.post(queues[i], MinPacketBytes));
  end
endtask
