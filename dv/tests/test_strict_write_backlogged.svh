// The strict bit written on a backlogged class with no pause at all. Port 3
// has a MAC at 32 B per cycle, class 0 of subscribers 25 and 26 stays
// backlogged with 1,500 B packets, and queue 210 (subscriber 26, class 2)
// gets twelve 1,500 B packets as bulk work. 300 cycles later a single write
// makes queue 210 strict. From the end of that command its queued packets
// are strict work of the port, served ahead of every bulk child, so the last
// of them must leave within one maximum packet and the bytes still queued in
// it at the port rate plus 48 cycles, the strict wait of the interface with
// the write in place of the arrival.
localparam int StrictWriteMaxPacketCycles = (MaxPacketBytes + ReleaseDrainBytes - 1) /
    ReleaseDrainBytes;
localparam int StrictWritePacketCycles = ReleaseLength / ReleaseDrainBytes;

task automatic test_strict_write_backlogged(tu_env env);
  localparam longint WatchCycles = 20_000;
  localparam int StrictQueue = 8 * ReleaseStrictSubscriber + ReleaseClass;
  bit [31:0] strict_handles[$];
  release_round_t round;
  release_span_t span;
  longint written;
  longint bound;
  int queued;
  int between = 0;

  env.set_cycle_limit(300_000);
  env.set_pool(ReleasePort, 32_768);
  env.set_drain(ReleasePort, ReleaseDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // BULK BACKLOG
  active_wait(env, 8 * ReleaseStrictSubscriber, 2000);
  for (int i = 0; i < ReleasePackets; i++)
    strict_handles.push_back(env.post(StrictQueue, ReleaseLength));
  active_wait(env, 8 * ReleaseStrictSubscriber, 300);

  // STRICT BY A SINGLE WRITE
  env.set_table(int'(TableClass), StrictQueue, release_class_entry(1'b1));
  written = env.cycle;
  queued = release_left(env, strict_handles);
  bound = longint'(StrictWriteMaxPacketCycles) +
      longint'(queued) * longint'(StrictWritePacketCycles) + 48;
  for (longint waited = 0; waited < WatchCycles; waited += 64) begin
    if (release_left(env, strict_handles) == 0) break;
    active_wait(env, 8 * ReleaseStrictSubscriber, 64);
  end

  // Only the packets still queued at the write are judged.
  round = '{commit: written, unpaused: written, busy_last: 0, free_first: written};
  release_span(env, strict_handles, round, span);
  foreach (env.outcomes[handle])
    if (env.outcomes[handle].port == ReleasePort && !env.outcomes[handle].discard &&
        env.outcomes[handle].queue_id != StrictQueue && env.outcomes[handle].cycle > written &&
        env.outcomes[handle].cycle < span.last)
      between++;
  $display("RESULT strict_write_backlogged %0d of %0d packets queued at the write, the last %0d cycles after it (bound %0d), %0d bulk packets of the port between the write and the last", queued, ReleasePackets, span.last - written, bound, between);
  if (span.left > 0)
    env.error($sformatf("%0d strict packets still held %0d cycles after the write", span.left,
                        WatchCycles));
  else if (span.last - written > bound)
    env.error($sformatf("last strict packet %0d cycles after the write, bound %0d, with %0d bulk packets of the port before it", span.last - written, bound, between));

  env.set_table(int'(TableClass), StrictQueue, release_class_entry(1'b0));
  env.drain(100_000);
endtask
