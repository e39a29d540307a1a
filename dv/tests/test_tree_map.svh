task automatic test_tree_map(tu_env env);
  int backlogged = 56;  // group 7, port 7
  int idle = 57;  // group 7, port 7
  int idle_group = 10;  // subscribers 80 to 87, port 10
  bit [31:0] handles[$];
  bit [127:0] entry;
  int result;
  int tries;

  env.set_cycle_limit(200_000);
  env.start();
  env.model.expect_drain = 1'b1;

  // REFUSED WHILE BACKLOGGED
  env.set_control(1'b1, 1'b0);
  for (int i = 0; i < 10; i++) void'(env.post(backlogged * 8 + i % 8, 200 + i));
  env.wait_posted();
  env.wait_cycles(40);
  env.table_write(int'(TableSubscriberMap), backlogged, 128'd8, result);
  policy_expect(
      env, result == int'(TableBusy), $sformatf(
      "map write for backlogged subscriber %0d ended with %0d, expected 2", backlogged, result));
  env.table_read(int'(TableSubscriberMap), backlogged, entry, result);
  policy_expect(env, entry == 128'd7, $sformatf(
                "subscriber %0d maps to group %0d after a refused write", backlogged, entry[8:0]));
  env.table_write(int'(TableGroupMap), 7, 128'd11, result);
  policy_expect(env, result == int'(TableBusy), $sformatf(
                "map write for backlogged group 7 ended with %0d, expected 2", result));

  // TAKES EFFECT WHILE IDLE
  env.table_write(int'(TableSubscriberMap), idle, 128'd9, result);
  policy_expect(env, result == 0, $sformatf(
                "map write for idle subscriber %0d ended with %0d", idle, result));
  env.table_write(int'(TableGroupMap), idle_group, 128'd11, result);
  policy_expect(env, result == 0, $sformatf(
                "map write for idle group %0d ended with %0d", idle_group, result));
  env.set_control(1'b1, 1'b1);
  env.drain(20_000);

  for (int i = 0; i < 16; i++) handles.push_back(env.post(idle * 8 + i % 8, 64 + 100 * i));
  for (int i = 0; i < 16; i++) handles.push_back(env.post(idle_group * 64 + (i % 8) * 8, 1500));
  for (int i = 0; i < 8; i++) handles.push_back(env.post(backlogged * 8 + i, 300));
  env.drain(20_000);
  foreach (handles[i]) begin
    int expected = i < 16 ? 9 : i < 32 ? 11 : 7;
    if (!env.outcomes.exists(handles[i])) continue;
    policy_expect(env,
                  env.outcomes[handles[i]].port == expected && !env.outcomes[handles[i]].discard,
                  $sformatf(
                  "handle %h of queue %0d left on port %0d, expected port %0d",
                  handles[i],
                  env.outcomes[handles[i]].queue_id,
                  env.outcomes[handles[i]].port,
                  expected
                  ));
  end

  // RETRY ONCE DRAINED
  // The drained subscriber may keep a list entry until its group passes over
  // it, so the write is retried a few times.
  tries = 0;
  do begin
    env.table_write(int'(TableSubscriberMap), backlogged, 128'd8, result);
    tries++;
    if (result != 0) begin
      void'(env.post((backlogged + 2) * 8, 64));
      env.wait_cycles(200);
    end
  end while (result != 0 && tries < 10);
  policy_expect(env, result == 0, $sformatf(
                "map write for drained subscriber %0d still refused", backlogged));
  env.drain(20_000);
  handles.delete();
  for (int i = 0; i < 8; i++) handles.push_back(env.post(backlogged * 8 + i, 300));
  env.drain(20_000);
  foreach (handles[i])
    if (env.outcomes.exists(handles[i]))
      policy_expect(env, env.outcomes[handles[i]].port == 8, $sformatf(
                    "moved subscriber %0d left on port %0d, expected 8",
                    backlogged,
                    env.outcomes[handles[i]].port
                    ));
  $display("RESULT tree_map_retries %0d (target at most 10)", tries);
endtask
