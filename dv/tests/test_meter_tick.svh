task automatic test_meter_tick(tu_env env);
  localparam int QueueId = 640;  // port 10
  localparam int MeterId = 40;
  localparam int Probes = 400;
  localparam int ProbeGap = 23;  // cycles, prime to the tick lengths
  localparam int Ticks[2] = '{64, 37};
  int green[2] = '{0, 0};

  env.set_cycle_limit(200_000);
  env.start();

  // ONE BYTE PER TICK
  // Both buckets hold 1,500 B and refill 1 B per tick, so after the drain a
  // one-byte probe is green exactly when a tick has started since the last
  // green one. Every probe's color therefore shows where the ticks fall.
  for (int run = 0; run < 2; run++) begin
    bit [31:0] handles[$];
    if (run == 1) env.set_tick(Ticks[run]);
    env.set_table(MeterTable, MeterId, meter_entry(
                  longint'(1) << 20, longint'(1) << 20, 1500, 1500, 1'b0, 1'b0));
    env.set_table(int'(TableQueueProfile), QueueId, profile_entry(0, 0, MeterId, 1'b1));
    repeat (2) void'(env.post(QueueId, 1500, 0));
    env.wait_posted();
    for (int i = 0; i < Probes; i++) begin
      handles.push_back(env.post(QueueId, 1, 0));
      env.wait_cycles(ProbeGap);
    end
    env.drain(20_000);
    foreach (handles[i])
    if (env.outcomes.exists(handles[i]) && env.outcomes[handles[i]].color == 0) green[run]++;
    $display("RESULT meter_tick tick_%0d_green_probes %0d of %0d", Ticks[run], green[run], Probes);
    if (green[run] == 0) env.error($sformatf("no green probe at TICK %0d", Ticks[run]));
  end
endtask
