task automatic test_empty_at_visit(tu_env env);
  int light = 320;  // subscriber 40 class 0, port 5
  int heavy = 321;
  int light_quantum = 2000;
  int heavy_quantum = 640;
  bit [31:0] single;
  bit [31:0] refill[3];
  int between;
  int position[3];
  int result;

  env.set_cycle_limit(200_000);
  env.set_pool(5, 65536);
  env.set_drain(5, 512, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  env.table_write(int'(TableClass), light, 128'(light_quantum), result);
  if (result != 0) env.error($sformatf("class write for queue %0d ended with %0d", light, result));
  env.table_write(int'(TableClass), heavy, 128'(heavy_quantum), result);
  if (result != 0) env.error($sformatf("class write for queue %0d ended with %0d", heavy, result));

  // EMPTY DURING ITS VISIT
  // The light class holds one 100 B packet, so its visit ends with it empty
  // and 1,900 B of deficit that must be cleared.
  env.set_control(1'b1, 1'b0);
  policy_top_up(env, heavy, 400, MinPacketBytes);
  single = env.post(light, 100);
  env.wait_posted();
  env.set_control(1'b1, 1'b1);
  while (!env.outcomes.exists(single)) env.wait_cycles(1);

  // REFILL SEEN AT ONCE
  // Three 1,000 B packets, all queued before decisions resume, so that the
  // class never looks empty between them. From a zero deficit the visit sends
  // two, the heavy class gets one whole visit of 640 / 64 packets, then the
  // third leaves. A kept deficit would send all three together.
  env.set_control(1'b1, 1'b0);
  policy_top_up(env, heavy, 400, MinPacketBytes);
  foreach (refill[i]) refill[i] = env.post(light, 1000);
  env.wait_posted();
  env.wait_cycles(40);
  env.model.trace.delete();
  env.model.trace_enable = 1'b1;
  env.set_control(1'b1, 1'b1);
  foreach (refill[i]) while (!env.outcomes.exists(refill[i])) env.wait_cycles(1);
  env.model.trace_enable = 1'b0;

  foreach (env.model.trace[n])
    foreach (refill[i]) if (env.model.trace[n].handle == refill[i]) position[i] = n;
  between = 0;
  for (int n = position[1] + 1; n < position[2]; n++)
    if (env.model.trace[n].queue_id == heavy) between++;
  $display("RESULT empty_at_visit_heavy_between %0d packets (target %0d)", between,
           heavy_quantum / MinPacketBytes);
  if (position[1] != position[0] + 1)
    env.error($sformatf(
              "the first two refill packets are %0d decisions apart", position[1] - position[0]));
  if (between != heavy_quantum / MinPacketBytes)
    env.error($sformatf(
              "%0d heavy packets between the second and third refill packets, expected %0d",
              between,
              heavy_quantum / MinPacketBytes
              ));

  env.drain(100_000);
endtask
