task automatic test_meter_fraction(tu_env env);
  localparam int QueueId = 704;  // port 11
  localparam int MeterId = 41;
  localparam int Probes = 3000;
  localparam longint Cir = 314_573;  // 0.3 B per tick
  localparam longint Pir = 629_146;  // 0.6 B per tick
  int count[3] = '{0, 0, 0};
  bit [31:0] handles[$];

  env.set_cycle_limit(200_000);
  env.start();

  // FRACTIONAL RATES ON EMPTY BUCKETS
  // One-byte probes come faster than the buckets refill, so every color
  // depends on the fraction bits that the refills and the sweep add up.
  env.set_table(MeterTable, MeterId, meter_entry(Cir, Pir, 1500, 1500, 1'b0, 1'b0));
  env.set_table(int'(TableQueueProfile), QueueId, profile_entry(0, 0, MeterId, 1'b1));
  repeat (2) void'(env.post(QueueId, 1500, 0));
  env.wait_posted();
  for (int i = 0; i < Probes; i++) begin
    handles.push_back(env.post(QueueId, 1, 0));
    env.wait_cycles(env.rand_range(19, 29));
  end
  env.drain(20_000);
  foreach (handles[i]) if (env.outcomes.exists(handles[i])) count[env.outcomes[handles[i]].color]++;
  $display("RESULT meter_fraction green %0d yellow %0d red %0d of %0d", count[0], count[1],
           count[2], Probes);
endtask
