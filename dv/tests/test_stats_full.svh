task automatic test_stats_full(tu_env env);
  localparam int FillQueues = 16;  // one per port
  localparam int Overflow = 200;
  int rows[$];

  env.set_cycle_limit(500_000);
  for (int p = 0; p < NumPorts; p++) env.set_pool(p, 0);
  env.start();
  env.model.expect_drain = 1'b1;

  // FILL EVERY DESCRIPTOR
  // With no credit nothing leaves, so the beats past 65,536 are dropped for
  // no descriptor, and reads with clear of the reason row run meanwhile.
  for (int i = 0; i < NumDescriptors + Overflow; i++)
    void'(env.post((i % FillQueues) * 64 + i % 3, env.rand_range(1, 256)));
  while (env.directed.size() > 0) begin
    stats_probe(env, int'(TableDropCounter), int'(DropNoDescriptor), 1'b1);
    env.wait_cycles(env.rand_range(100, 2_000));
  end
  env.wait_posted();
  env.wait_cycles(100);
  stats_probe(env, int'(TableDropCounter), int'(DropNoDescriptor), 1'b1);

  // RELEASE AND DRAIN
  for (int p = 0; p < NumPorts; p++) env.credit_return(p, 4_000_000);
  env.drain(300_000);

  // EXACT COUNTS
  env.model.stats.touched_rows(int'(TableQueueCounter), rows);
  foreach (rows[i]) begin
    stats_probe(env, int'(TableQueueCounter), rows[i], 1'b0);
    env.model.stats.check_row(int'(TableQueueCounter), rows[i]);
  end
  stats_probe(env, int'(TableDropCounter), int'(DropNoDescriptor), 1'b0);
  env.model.stats.check_row(int'(TableDropCounter), int'(DropNoDescriptor));
  $display("RESULT stats_full_discards %0d (no descriptor, target %0d or more)", env.discarded,
           Overflow);
  if (env.discarded < longint'(Overflow))
    env.error($sformatf("%0d discards for %0d beats past the descriptors", env.discarded, Overflow
              ));
endtask
