task automatic test_smoke(tu_env env);
  int queues[5] = '{5, 6, 70, 1029, 32767};
  bit [31:0] handles[$];
  int lengths[$];
  int expected_queue[$];

  env.set_cycle_limit(150_000);
  env.start();

  // FOUR PER QUEUE
  for (int round = 0; round < 4; round++) begin
    foreach (queues[i]) begin
      int length = 64 + 700 * round + 13 * i;
      handles.push_back(env.post(queues[i], length, round % 2));
      lengths.push_back(length);
      expected_queue.push_back(queues[i]);
    end
  end
  env.wait_posted();
  env.drain(5_000);

  // EVERY ONE DEQUEUED
  foreach (handles[i]) begin
    outcome_t out;
    if (!env.outcomes.exists(handles[i])) begin
      env.error($sformatf("handle %h never came out", handles[i]));
      continue;
    end
    out = env.outcomes[handles[i]];
    if (out.discard)
      env.error($sformatf("handle %h discarded with reason %0d", handles[i], out.reason));
    if (out.port != default_port(expected_queue[i]))
      env.error($sformatf("handle %h left on port %0d, queue %0d maps to port %0d", handles[i],
                          out.port, expected_queue[i], default_port(expected_queue[i])));
    if (out.color != precedence_color((i / $size(queues)) % 2))
      env.error($sformatf("handle %h left with color %0d", handles[i], out.color));
  end
  if (env.dequeued != longint'(handles.size()))
    env.error($sformatf("%0d dequeues for %0d descriptors", env.dequeued, handles.size()));
endtask
