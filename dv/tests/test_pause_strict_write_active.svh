// The strict bit of a paused class written while its subscriber stays active
// in another class. As in pause_strict_write, port 3 has a MAC at 32 B per
// cycle, class 2 is paused with twelve 1,500 B packets in queue 210
// (subscriber 26) and twelve in queue 194 (subscriber 24, which parks), and
// class 0 of subscriber 25 stays backlogged. Here class 0 of subscriber 26
// (queue 208) stays backlogged as well, so subscriber 26 never parks. Queue
// 210 is made strict by a single write and the pause is released 1,000
// cycles later. Queue 210 is then strict work of the port, so its last packet
// must leave within one maximum packet and its own 18,000 B at the port rate
// plus 48 cycles of the release. The test also counts the bulk packets of the
// port that leave between its first and its last packet.
task automatic test_pause_strict_write_active(tu_env env);
  localparam longint WatchCycles = 20_000;
  localparam int ActiveQueue = 8 * ReleaseStrictSubscriber;
  bit [31:0] strict_handles[$];
  bit [31:0] bulk_handles[$];
  release_round_t round;
  release_span_t span;
  longint released;
  longint bound = longint'(ReleaseStrictCycles);
  int between = 0;

  env.set_cycle_limit(400_000);
  env.set_pool(ReleasePort, 32_768);
  env.set_drain(ReleasePort, ReleaseDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // ONE PARKED AND ONE ACTIVE SUBSCRIBER
  env.set_pause(ReleasePort, ReleaseClass, 1'b1);
  active_wait(env, ActiveQueue, 128);
  for (int i = 0; i < ReleasePackets; i++) begin
    strict_handles.push_back(env.post(8 * ReleaseStrictSubscriber + ReleaseClass, ReleaseLength));
    bulk_handles.push_back(env.post(8 * ReleaseBulkSubscriber + ReleaseClass, ReleaseLength));
  end
  active_wait(env, ActiveQueue, 2000);

  // STRICT WHILE PAUSED, THEN THE RELEASE
  env.set_table(int'(TableClass), 8 * ReleaseStrictSubscriber + ReleaseClass,
                release_class_entry(1'b1));
  active_wait(env, ActiveQueue, 1000);
  env.set_pause(ReleasePort, ReleaseClass, 1'b0);
  while (env.pause_seen[ReleasePort][ReleaseClass]) @(env.sampled);
  released = env.cycle;
  for (longint waited = 0; waited < WatchCycles; waited += 64) begin
    if (release_left(env, strict_handles) == 0) break;
    active_wait(env, ActiveQueue, 64);
  end

  // No commit runs, so no packet can leave early against busy_last.
  round = '{commit: released, unpaused: released, busy_last: 0, free_first: released};
  release_span(env, strict_handles, round, span);
  foreach (env.outcomes[handle])
    if (env.outcomes[handle].port == ReleasePort && !env.outcomes[handle].discard &&
        env.outcomes[handle].queue_id != 8 * ReleaseStrictSubscriber + ReleaseClass &&
        env.outcomes[handle].cycle > span.first && env.outcomes[handle].cycle < span.last)
      between++;
  $display("RESULT pause_strict_write_active_strict queue %0d %s (bound %0d), %0d bulk packets of the port between its first and last",
           8 * ReleaseStrictSubscriber + ReleaseClass, release_span_text(span, released,
                                                                           "the release"),
           bound, between);
  if (span.left > 0)
    env.error($sformatf("%0d of %0d strict packets still held %0d cycles after the release",
                        span.left, ReleasePackets, WatchCycles));
  else if (span.last - released > bound)
    env.error($sformatf("last strict packet %0d cycles after the release, bound %0d, with %0d bulk packets of the port between the first and the last", span.last - released, bound, between));

  env.set_table(int'(TableClass), 8 * ReleaseStrictSubscriber + ReleaseClass,
                release_class_entry(1'b0));
  env.drain(100_000);
endtask

// Keeps class 0 of subscribers 25 and 26 backlogged while time passes.
task automatic active_wait(tu_env env, int queue_id, longint cycles);
  longint stop_cycle = env.cycle + cycles;
  while (env.cycle < stop_cycle) begin
    for (longint n = env.model.queue_backlog(queue_id); n < 24; n++)
      void'(env.post(queue_id, ReleaseLength));
    release_wait(env, 64);
  end
endtask
