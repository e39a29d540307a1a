// Pause releases inside shadow-batch commits, with strict work that was
// strict before the pause. Port 3 has a MAC at 32 B per cycle and class 7 of
// subscriber 24 is strict from the start. In every round classes 2 and 7 of
// the port are paused, subscriber 24 gets ten 64 B packets in class 7 and
// twelve 1,500 B packets in class 2, subscriber 26 twelve in class 2, so both
// park, and class 0 of subscriber 25 stays backlogged. A batch of eight is
// then committed: class entries of the three paused queues with new quanta
// (queue 199 keeps its strict bit), the node quanta of subscribers 24 and 25
// swapped, and three shaper entries of idle subscribers. Both classes are
// released at a set offset inside the commit, spread over six rounds.
//
// No released packet may leave before busy falls. The strict packets must
// leave within the strict wait of a release counted from the end of the
// commit, one maximum packet at the port rate, their own 640 B and 48
// cycles, and every other released packet must leave once and in order.
localparam int ReleaseStrictClass = 7;
localparam int ReleaseStrictPackets = 10;  // 64 B each
localparam int ReleaseKeptShaperEntries = 3;
localparam int ReleaseKeptStrictCycles = (MaxPacketBytes + ReleaseDrainBytes - 1) /
    ReleaseDrainBytes + ReleaseStrictPackets * MinPacketBytes / ReleaseDrainBytes + 48;

task automatic test_batch_pause_release_strict(tu_env env);
  longint bound = batch_length_bound(8, ReleaseKeptShaperEntries);
  longint strict_bound = longint'(ReleaseKeptStrictCycles);
  bit [7:0] classes = (8'(1) << ReleaseClass) | (8'(1) << ReleaseStrictClass);
  int queues[3] = '{8 * ReleaseBulkSubscriber + ReleaseStrictClass,
                    8 * ReleaseBulkSubscriber + ReleaseClass,
                    8 * ReleaseStrictSubscriber + ReleaseClass};
  longint offset = ReleaseFirstOffset;
  longint first_length = 0;
  longint worst_strict = 0;
  int within_commit = 0;
  release_round_t round;
  int result;

  env.set_cycle_limit(1_500_000);
  env.set_pool(ReleasePort, 32_768);
  env.set_drain(ReleasePort, ReleaseDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  env.set_table(int'(TableClass), queues[0], release_class_entry(1'b1));

  for (int r = 0; r < ReleaseRounds; r++) begin
    bit [31:0] handles[3][$];
    bit [127:0] expected[8];
    int tables[8];
    int indices[8];
    int quantum = (r % 2) == 0 ? 3072 : 1536;
    release_span_t spans[3];

    // PARK BOTH SUBSCRIBERS
    for (int c = 0; c < ClassSlots; c++) if (classes[c]) env.set_pause(ReleasePort, c, 1'b1);
    release_wait(env, 128);
    for (int i = 0; i < ReleaseStrictPackets; i++)
      handles[0].push_back(env.post(queues[0], MinPacketBytes));
    for (int i = 0; i < ReleasePackets; i++) begin
      handles[1].push_back(env.post(queues[1], ReleaseLength));
      handles[2].push_back(env.post(queues[2], ReleaseLength));
    end
    release_wait(env, 2000);

    // STAGE
    foreach (queues[k]) begin
      tables[k] = int'(TableClass);
      indices[k] = queues[k];
      expected[k] = (128'(k == 0) << 17) | 128'(quantum);
    end
    tables[3] = int'(TableSubscriberNode);
    indices[3] = ReleaseBulkSubscriber;
    expected[3] = 128'((r % 2) == 0 ? ReleaseHighQuantum : ReleaseLowQuantum);
    tables[4] = int'(TableSubscriberNode);
    indices[4] = ReleaseBusySubscriber;
    expected[4] = 128'((r % 2) == 0 ? ReleaseLowQuantum : ReleaseHighQuantum);
    for (int k = 0; k < ReleaseKeptShaperEntries; k++) begin
      tables[5+k] = int'(TableShaper);
      indices[5+k] = ReleaseIdleFirst + k;
      expected[5+k] = release_shaper_entry(env, r, k);
    end
    foreach (tables[k]) begin
      env.batch_stage(tables[k], indices[k], expected[k], result);
      if (result != 0) env.error($sformatf("stage %0d ended with %0d", k, result));
    end

    // COMMIT WITH THE RELEASE INSIDE
    release_commit(env, int'(offset), round, result, classes);
    $display("RESULT batch_pause_release_strict_round_%0d release %0d cycles after the BATCH_CMD write, busy %0d cycles at the last read (bound %0d)", r, round.unpaused - round.commit,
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
      if (release_left(env, handles[0]) + release_left(env, handles[1]) +
          release_left(env, handles[2]) == 0)
        break;
      release_wait(env, 64);
    end
    foreach (queues[k]) begin
      release_span(env, handles[k], round, spans[k]);
      if (spans[k].left > 0)
        env.error($sformatf("round %0d: %0d packets of queue %0d never left after the release", r,
                            spans[k].left, queues[k]));
      if (spans[k].early > 0)
        env.error($sformatf("round %0d: %0d packets of queue %0d left before busy fell", r,
                            spans[k].early, queues[k]));
    end
    if (spans[0].left == 0) begin
      if (spans[0].last - round.free_first > worst_strict)
        worst_strict = spans[0].last - round.free_first;
      if (spans[0].last - round.free_first > strict_bound)
        env.error($sformatf("round %0d: last strict packet %0d cycles after the first free read, bound %0d",
                            r, spans[0].last - round.free_first, strict_bound));
    end
    $display("RESULT batch_pause_release_strict_drain_%0d strict queue %0d %s, queue %0d %s, queue %0d %s", r, queues[0],
             release_span_text(spans[0], round.free_first, "the first free read"), queues[1],
             release_span_text(spans[1], round.free_first, "it"), queues[2],
             release_span_text(spans[2], round.free_first, "it"));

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

    if (r == 0) first_length = round.busy_last - round.commit;
    offset = ReleaseFirstOffset + (first_length - ReleaseFirstOffset - 2 * ReleaseMargin) *
        (longint'(r) + 1) / (longint'(ReleaseRounds) - 1);
    if (offset < ReleaseFirstOffset) offset = ReleaseFirstOffset;
    release_wait(env, 1000);
  end

  $display("RESULT batch_pause_release_strict %0d of %0d releases inside the commit, last strict packet at worst %0d cycles after the first free read (bound %0d)", within_commit, ReleaseRounds, worst_strict, strict_bound);
  env.drain(200_000);
endtask
