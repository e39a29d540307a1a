// A class of a strict group's subscriber paused and released. Port 3 has a
// MAC at 32 B per cycle, group 3 is strict and groups 19 and 35 keep the
// port busy with 1,500 B bulk packets. Class 2 of the port is paused, and
// subscriber 24 of group 3 gets twelve 1,500 B packets in class 2 and then
// four in class 0. No class 2 packet may leave during the pause, while the
// class 0 packets are unpaused strict work and must each leave within the
// strict wait. When the pause falls the class 2 packets are strict work again
// with no enqueue, so the last of them must leave within one maximum packet
// and their own 18,000 B at the port rate plus 48 cycles of the release.
task automatic test_strict_group_pause(tu_env env);
  localparam int PausedQueue = 8 * 24 + 2;
  localparam int FreeQueue = 8 * 24;
  localparam int FreePackets = 4;
  int groups_bulk[2] = '{8 * 152, 8 * 280};  // groups 19 and 35, class 0
  bit [31:0] paused_handles[$];
  bit [31:0] free_handles[$];
  release_round_t round;
  release_span_t span;
  longint released;
  longint free_worst = 0;
  longint free_bound;
  int between = 0;

  env.set_cycle_limit(300_000);
  env.set_pool(StrictNodePort, 32_768);
  env.set_drain(StrictNodePort, StrictNodeDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  env.set_table(int'(TableGroupNode), 3, strict_node_entry(1'b1));

  // PAUSED CLASS OF THE STRICT GROUP
  env.set_pause(StrictNodePort, 2, 1'b1);
  strict_node_wait(env, groups_bulk, StrictNodeBurstLength, 24, 0, 1000);
  for (int i = 0; i < ReleasePackets; i++)
    paused_handles.push_back(env.post(PausedQueue, ReleaseLength));
  strict_node_wait(env, groups_bulk, StrictNodeBurstLength, 24, 0, 2000);

  // UNPAUSED CLASS OF THE SAME SUBSCRIBER
  // Each free packet has the others ahead of it at most.
  for (int i = 0; i < FreePackets; i++) free_handles.push_back(env.post(FreeQueue, ReleaseLength));
  strict_node_wait(env, groups_bulk, StrictNodeBurstLength, 24, 0, 2000);
  free_bound = (longint'(MaxPacketBytes) + (longint'(FreePackets) - 1) * longint'(ReleaseLength) +
                longint'(StrictNodeDrainBytes) - 1) / longint'(StrictNodeDrainBytes) + 48;
  foreach (free_handles[i])
    if (env.outcomes.exists(free_handles[i])) begin
      longint waited = env.outcomes[free_handles[i]].cycle -
          env.outcomes[free_handles[i]].accept_cycle;
      if (waited > free_worst) free_worst = waited;
    end
  $display("RESULT strict_group_pause_free %0d of %0d unpaused packets out, worst wait %0d cycles (bound %0d), %0d of the paused class out during the pause",
           FreePackets - release_left(env, free_handles), FreePackets, free_worst, free_bound,
           ReleasePackets - release_left(env, paused_handles));
  if (release_left(env, free_handles) > 0 || free_worst > free_bound)
    env.error($sformatf("unpaused class of the strict group: %0d held, worst wait %0d, bound %0d",
                        release_left(env, free_handles), free_worst, free_bound));
  if (release_left(env, paused_handles) != ReleasePackets)
    env.error("a packet of the paused class left during the pause");

  // RELEASE
  env.set_pause(StrictNodePort, 2, 1'b0);
  while (env.pause_seen[StrictNodePort][2]) @(env.sampled);
  released = env.cycle;
  for (longint waited = 0; waited < 20_000; waited += 64) begin
    if (release_left(env, paused_handles) == 0) break;
    strict_node_wait(env, groups_bulk, StrictNodeBurstLength, 24, 0, 64);
  end

  round = '{commit: released, unpaused: released, busy_last: 0, free_first: released};
  release_span(env, paused_handles, round, span);
  foreach (env.outcomes[handle])
    if (env.outcomes[handle].port == StrictNodePort && !env.outcomes[handle].discard &&
        env.outcomes[handle].queue_id != PausedQueue && env.outcomes[handle].cycle > released &&
        env.outcomes[handle].cycle < span.last)
      between++;
  $display("RESULT strict_group_pause_released queue %0d %s (bound %0d), %0d bulk packets of the port between the release and the last",
           PausedQueue, release_span_text(span, released, "the release"), ReleaseStrictCycles,
           between);
  if (span.left > 0)
    env.error($sformatf("%0d of %0d packets of the strict group still held 20,000 cycles after the release",
                        span.left, ReleasePackets));
  else if (span.last - released > longint'(ReleaseStrictCycles))
    env.error($sformatf("last packet of the strict group %0d cycles after the release, bound %0d",
                        span.last - released, ReleaseStrictCycles));

  env.set_table(int'(TableGroupNode), 3, strict_node_entry(1'b0));
  env.set_drain(StrictNodePort, 2048, 1);
  env.drain(100_000);
endtask
