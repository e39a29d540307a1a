// Pause releases that fall inside shadow-batch commits, on port 3 with a MAC
// at 32 B per cycle. In every round class 2 of the port is paused, and
// subscribers 24 and 26 get twelve 1,500 B packets each in class 2 only, so
// both park, while class 0 of subscriber 25 stays backlogged with 1,500 B
// packets. A batch of eight is then committed: the class entry of queue 210
// (subscriber 26, class 2), strict in even rounds and not in odd ones, the
// node quanta of subscribers 24 and 25 swapped between 16,384 and 49,152 B,
// and five shaper entries of idle subscribers 112 to 116. Class 2 is released
// a set number of cycles after the BATCH_CMD write, spread over the commit.
//
// The node scheduler holds the release with the commit and applies it once
// the hold drops. No decision starts during a commit, so no released packet
// may leave before BATCH_STATUS.busy falls. From the fall the batch is whole:
// in even rounds the class 2 backlog of subscriber 26 is strict work and must
// leave within the strict wait of a release, one maximum packet at the port
// rate, its own backlog at the port rate and 48 cycles. Every released
// packet must leave, once and in order, and the entries must read back as
// written.
localparam int ReleasePort = 3;
localparam int ReleaseClass = 2;
localparam int ReleaseStrictSubscriber = 26;
localparam int ReleaseBulkSubscriber = 24;
localparam int ReleaseBusySubscriber = 25;  // class 0 keeps the port busy
localparam int ReleaseIdleFirst = 112;  // shaper entries of idle subscribers
localparam int ReleaseShaperEntries = 5;
localparam int ReleaseRounds = 6;
localparam int ReleasePackets = 12;  // per parked subscriber and round
localparam int ReleaseLength = 1500;
localparam int ReleaseDrainBytes = 32;  // per cycle
localparam longint ReleaseMargin = longint'(PauseLimitCycles);  // a release reaches the scheduler within it
localparam longint ReleaseFirstOffset = 24;  // cycles from the BATCH_CMD write
localparam longint ReleaseDrainLimit = 100_000;
localparam int ReleaseLowQuantum = 16_384;

// One maximum packet and the strict backlog at the port rate, plus 48 cycles
localparam int ReleaseStrictCycles = (MaxPacketBytes + ReleaseDrainBytes - 1) / ReleaseDrainBytes +
    ReleasePackets * ReleaseLength / ReleaseDrainBytes + 48;
localparam int ReleaseHighQuantum = 49_152;

typedef struct {
  longint commit;  // BATCH_CMD write
  longint unpaused;  // pause_i low at the pins
  longint busy_last;  // last BATCH_STATUS read that showed busy
  longint free_first;  // first read that showed the commit ended
} release_round_t;

// Keeps the class 0 queue of subscriber 25 backlogged while time passes.
task automatic release_wait(tu_env env, longint cycles);
  longint stop_cycle = env.cycle + cycles;
  while (env.cycle < stop_cycle) begin
    for (longint n = env.model.queue_backlog(8 * ReleaseBusySubscriber); n < 24; n++)
      void'(env.post(8 * ReleaseBusySubscriber, ReleaseLength));
    env.wait_cycles(64);
  end
endtask

typedef struct {
  longint first;  // first and last departure
  longint last;
  int left;  // never out
  int early;  // out before busy fell
} release_span_t;

function automatic int release_left(tu_env env, bit [31:0] handles[$]);
  int left = 0;
  foreach (handles[i]) if (!env.outcomes.exists(handles[i])) left++;
  return left;
endfunction

function automatic void release_span(tu_env env, bit [31:0] handles[$], release_round_t round,
                                     output release_span_t span);
  span = '{first: -1, last: 0, left: 0, early: 0};
  foreach (handles[i]) begin
    longint out_cycle;
    if (!env.outcomes.exists(handles[i])) begin
      span.left++;
      continue;
    end
    out_cycle = env.outcomes[handles[i]].cycle;
    if (out_cycle <= round.busy_last) span.early++;
    if (span.first < 0 || out_cycle < span.first) span.first = out_cycle;
    if (out_cycle > span.last) span.last = out_cycle;
  end
endfunction

function automatic string release_span_text(release_span_t span, longint origin, string what);
  if (span.first < 0) return "none out";
  return $sformatf("out from %0d to %0d cycles after %s%s", span.first - origin,
                   span.last - origin, what, span.left > 0 ? $sformatf(", %0d never", span.left) :
                   "");
endfunction

function automatic bit [127:0] release_class_entry(bit strict);
  return (128'(strict) << 17) | 128'(1536);
endfunction

function automatic bit [127:0] release_shaper_entry(tu_env env, int round, int k);
  return env.shaper_entry(tu_model_pkg::OpenRateBps, 1.0e9 * real'(1 + round + k),
                          tu_model_pkg::OpenBurstBytes, 1500 + 100 * round);
endfunction

// Commits the staged batch and releases the given classes of the port (class
// 2 by default) the given number of cycles after the BATCH_CMD write has
// completed.
task automatic release_commit(tu_env env, int offset, output release_round_t round,
                              output int result, input bit [7:0] classes = 8'(1) << ReleaseClass);
  int position;
  int code;
  bit slverr;
  longint start = env.cycle;

  round.unpaused = -1;
  fork
    env.batch_commit(result, position, code, slverr);
    begin
      while (env.apb_done_cycle <= start) @(env.sampled);
      env.wait_cycles(offset);
      for (int c = 0; c < ClassSlots; c++) if (classes[c]) env.set_pause(ReleasePort, c, 1'b0);
      while ((env.pause_seen[ReleasePort] & classes) != 0) @(env.sampled);
      round.unpaused = env.cycle;
    end
  join
  round.commit = env.model.stats.commit_span.first;
  round.busy_last = env.batch_busy_last;
  round.free_first = env.batch_free_first;
  if (slverr || result != 0)
    env.error($sformatf("commit: pslverr %0d result %0d entry %0d code %0d", slverr, result,
                        position, code));
endtask

task automatic test_batch_pause_release(tu_env env);
  longint bound = batch_length_bound(8, ReleaseShaperEntries);
  longint strict_bound = longint'(ReleaseStrictCycles);
  longint offset = ReleaseFirstOffset;
  longint first_length = 0;
  longint worst_strict = 0;
  longint worst_first = 0;
  int within_commit = 0;
  int stuck = 0;  // strict rounds with a released packet that never left
  release_round_t round;
  int result;
  int parked_queues[2] = '{8 * ReleaseBulkSubscriber + ReleaseClass,
                           8 * ReleaseStrictSubscriber + ReleaseClass};

  env.set_cycle_limit(2_000_000);
  env.set_pool(ReleasePort, 32_768);
  env.set_drain(ReleasePort, ReleaseDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  for (int r = 0; r < ReleaseRounds; r++) begin
    bit strict = (r % 2) == 0;
    string kind = strict ? "strict" : "bulk";
    bit [31:0] handles[2][$];
    bit [127:0] expected[8];
    int tables[8];
    int indices[8];
    release_span_t spans[2];

    // PARK BOTH SUBSCRIBERS
    env.set_pause(ReleasePort, ReleaseClass, 1'b1);
    release_wait(env, 128);
    for (int i = 0; i < ReleasePackets; i++)
      foreach (parked_queues[k]) handles[k].push_back(env.post(parked_queues[k], ReleaseLength));
    release_wait(env, 2000);

    // STAGE
    tables[0] = int'(TableClass);
    indices[0] = parked_queues[1];
    expected[0] = release_class_entry(strict);
    tables[1] = int'(TableSubscriberNode);
    indices[1] = ReleaseBulkSubscriber;
    expected[1] = 128'(strict ? ReleaseHighQuantum : ReleaseLowQuantum);
    tables[2] = int'(TableSubscriberNode);
    indices[2] = ReleaseBusySubscriber;
    expected[2] = 128'(strict ? ReleaseLowQuantum : ReleaseHighQuantum);
    for (int k = 0; k < ReleaseShaperEntries; k++) begin
      tables[3+k] = int'(TableShaper);
      indices[3+k] = ReleaseIdleFirst + k;
      expected[3+k] = release_shaper_entry(env, r, k);
    end
    foreach (tables[k]) begin
      env.batch_stage(tables[k], indices[k], expected[k], result);
      if (result != 0) env.error($sformatf("stage %0d ended with %0d", k, result));
    end

    // COMMIT WITH THE RELEASE INSIDE
    release_commit(env, int'(offset), round, result);
    $display("RESULT batch_pause_release_round_%0d %s, release %0d cycles after the BATCH_CMD write, busy %0d cycles at the last read (bound %0d)", r, kind, round.unpaused - round.commit,
             round.busy_last - round.commit, bound);
    if (round.busy_last - round.commit >= bound)
      env.error($sformatf("BATCH_STATUS busy %0d cycles after the commit, bound %0d",
                          round.busy_last - round.commit, bound));
    if (round.unpaused <= round.commit || round.unpaused + ReleaseMargin > round.busy_last)
      env.error($sformatf("round %0d: release %0d cycles after the BATCH_CMD write, busy seen until %0d, not surely inside the commit", r, round.unpaused - round.commit,
                          round.busy_last - round.commit));
    else within_commit++;

    // RELEASED WORK
    for (longint waited = 0; waited < ReleaseDrainLimit; waited += 64) begin
      if (release_left(env, handles[0]) + release_left(env, handles[1]) == 0) break;
      release_wait(env, 64);
    end
    for (int k = 0; k < 2; k++) begin
      release_span(env, handles[k], round, spans[k]);
      if (spans[k].left > 0)
        env.error($sformatf("round %0d: %0d packets of queue %0d never left after the release", r,
                            spans[k].left, parked_queues[k]));
      if (spans[k].early > 0)
        env.error($sformatf("round %0d: %0d packets of queue %0d left before busy fell", r,
                            spans[k].early, parked_queues[k]));
    end
    for (int k = 0; k < 2; k++)
      if (spans[k].first >= 0 && spans[k].first - round.free_first > worst_first)
        worst_first = spans[k].first - round.free_first;
    if (strict && spans[1].left > 0) stuck++;
    else if (strict) begin
      if (spans[1].last - round.free_first > worst_strict) worst_strict = spans[1].last - round.free_first;
      if (spans[1].last - round.free_first > strict_bound)
        env.error($sformatf("round %0d: last strict packet %0d cycles after the first free read, bound %0d",
                            r, spans[1].last - round.free_first, strict_bound));
    end
    $display("RESULT batch_pause_release_drain_%0d queue %0d %s, queue %0d (%s) %s", r,
             parked_queues[0], release_span_text(spans[0], round.free_first, "the first free read"),
             parked_queues[1], kind,
             release_span_text(spans[1], round.free_first, "the first free read"));

    // ENTRIES READ BACK
    foreach (tables[k]) begin
      bit [127:0] data;
      bit [127:0] mask = tables[k] == int'(TableShaper) ? (128'(1) << 76) - 1 :
          tables[k] == int'(TableClass) ? (128'(1) << 18) - 1 : (128'(1) << 21) - 1;
      env.table_read(tables[k], indices[k], data, result);
      if (result != 0 || (data & mask) != (expected[k] & mask))
        env.error($sformatf("round %0d: table %0d entry %0d reads 0x%0h, written 0x%0h", r,
                            tables[k], indices[k], data & mask, expected[k] & mask));
    end

    // The first commit sets the spread of the release offsets over the others.
    if (r == 0) first_length = round.busy_last - round.commit;
    offset = ReleaseFirstOffset + (first_length - ReleaseFirstOffset - 2 * ReleaseMargin) *
        (longint'(r) + 1) / (longint'(ReleaseRounds) - 1);
    if (offset < ReleaseFirstOffset) offset = ReleaseFirstOffset;
    release_wait(env, 1000);
  end

  $display("RESULT batch_pause_release %0d of %0d releases inside the commit, %0d strict rounds with packets that never left, last strict packet at worst %0d cycles after the first free read (bound %0d), first departure of a released queue at worst %0d cycles", within_commit, ReleaseRounds, stuck, worst_strict, strict_bound, worst_first);
  env.drain(200_000);
endtask
