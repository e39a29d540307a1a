// The strict bit of a paused class written while its subscriber is parked,
// by a single table write with no batch. Port 3 has a MAC at 32 B per cycle,
// class 2 of the port is paused, and subscribers 24 and 26 get twelve
// 1,500 B packets each in class 2 only, so both park, while class 0 of
// subscriber 25 stays backlogged. Class 2 of subscriber 26 (queue 210) is
// then made strict, and the pause is released 1,000 cycles later. The class
// must be served again with no new enqueue, as strict work, so its last
// packet leaves within one maximum packet and its own 18,000 B at the port
// rate plus 48 cycles of the release. The test then writes the strict bit
// back and, if packets are still held, pauses and releases the class once
// more, and reports what freed them.
task automatic test_pause_strict_write(tu_env env);
  localparam longint WatchCycles = 20_000;
  bit [31:0] strict_handles[$];
  bit [31:0] bulk_handles[$];
  release_round_t round;
  release_span_t span;
  longint released;
  longint bound = longint'(ReleaseStrictCycles);

  env.set_cycle_limit(400_000);
  env.set_pool(ReleasePort, 32_768);
  env.set_drain(ReleasePort, ReleaseDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // PARK BOTH SUBSCRIBERS
  env.set_pause(ReleasePort, ReleaseClass, 1'b1);
  release_wait(env, 128);
  for (int i = 0; i < ReleasePackets; i++) begin
    strict_handles.push_back(env.post(8 * ReleaseStrictSubscriber + ReleaseClass, ReleaseLength));
    bulk_handles.push_back(env.post(8 * ReleaseBulkSubscriber + ReleaseClass, ReleaseLength));
  end
  release_wait(env, 2000);

  // STRICT WHILE PARKED, THEN THE RELEASE
  env.set_table(int'(TableClass), 8 * ReleaseStrictSubscriber + ReleaseClass,
                release_class_entry(1'b1));
  release_wait(env, 1000);
  env.set_pause(ReleasePort, ReleaseClass, 1'b0);
  while (env.pause_seen[ReleasePort][ReleaseClass]) @(env.sampled);
  released = env.cycle;
  for (longint waited = 0; waited < WatchCycles; waited += 64) begin
    if (release_left(env, strict_handles) + release_left(env, bulk_handles) == 0) break;
    release_wait(env, 64);
  end

  // No commit runs, so no packet can leave early against busy_last.
  round = '{commit: released, unpaused: released, busy_last: 0, free_first: released};
  release_span(env, bulk_handles, round, span);
  $display("RESULT pause_strict_write_bulk queue %0d %s", 8 * ReleaseBulkSubscriber + ReleaseClass,
           release_span_text(span, released, "the release"));
  release_span(env, strict_handles, round, span);
  $display("RESULT pause_strict_write_strict queue %0d %s (bound %0d)",
           8 * ReleaseStrictSubscriber + ReleaseClass, release_span_text(span, released, "the release"),
           bound);
  if (span.left > 0)
    env.error($sformatf("%0d of %0d strict packets still held %0d cycles after the release",
                        span.left, ReleasePackets, WatchCycles));
  else if (span.last - released > bound)
    env.error($sformatf("last strict packet %0d cycles after the release, bound %0d",
                        span.last - released, bound));

  // WHAT FREES THEM
  if (span.left > 0) begin
    env.set_table(int'(TableClass), 8 * ReleaseStrictSubscriber + ReleaseClass,
                  release_class_entry(1'b0));
    release_wait(env, WatchCycles);
    $display("RESULT pause_strict_write_cleared %0d still held %0d cycles after the strict bit was written back", release_left(env, strict_handles), WatchCycles);
    env.set_pause(ReleasePort, ReleaseClass, 1'b1);
    release_wait(env, 1000);
    env.set_pause(ReleasePort, ReleaseClass, 1'b0);
    release_wait(env, WatchCycles);
    $display("RESULT pause_strict_write_repaused %0d still held %0d cycles after a second pause and release", release_left(env, strict_handles), WatchCycles);
  end
  env.drain(100_000);
endtask
