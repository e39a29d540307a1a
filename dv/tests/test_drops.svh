task automatic test_drops(tu_env env);
  localparam int DisabledQueue = 777;
  localparam int FillStride = 67;  // spreads the fill over every port
  localparam bit [127:0] ProfileEnabled = 128'(1) << 21;
  localparam bit [127:0] ProfileDisabled = '0;
  bit [31:0] handles[$];
  drop_reason_e expected_reason[$];
  color_e expected_color[$];
  int expected_port[$];
  int result;

  env.set_cycle_limit(400_000);

  // NO CREDIT, SO NOTHING LEAVES
  for (int p = 0; p < NumPorts; p++) env.set_pool(p, 0);
  env.start();

  // FILL EVERY DESCRIPTOR
  for (int i = 0; i < NumDescriptors; i++)
    void'(env.post((i * FillStride) % NumQueues, MinPacketBytes));
  env.wait_posted();
  env.wait_cycles(50);
  if (env.discarded != 0 || env.dequeued != 0)
    env.error($sformatf("%0d dequeues and %0d discards while filling", env.dequeued,
                        env.discarded));
  env.table_write(int'(TableQueueProfile), DisabledQueue, ProfileDisabled, result);
  if (result != 0) env.error($sformatf("queue profile write ended with result %0d", result));

  // DROPS WHILE FULL
  // Bad format and a disabled queue are tested ahead of the descriptor count.
  handles.push_back(env.post(100, MinPacketBytes, 1));
  expected_reason.push_back(DropNoDescriptor);
  expected_color.push_back(ColorYellow);
  expected_port.push_back(default_port(100));
  handles.push_back(env.post(101, 0, 2));
  expected_reason.push_back(DropBadFormat);
  expected_color.push_back(ColorRed);
  expected_port.push_back(default_port(101));
  handles.push_back(env.post(DisabledQueue, MinPacketBytes, 0));
  expected_reason.push_back(DropQueueOff);
  expected_color.push_back(ColorGreen);
  expected_port.push_back(default_port(DisabledQueue));
  env.wait_posted();
  env.wait_cycles(50);

  // RELEASE THE FILL
  for (int p = 0; p < NumPorts; p++) env.credit_return(p, 65_536);
  env.drain(300_000);

  // DROPS WITH ROOM
  handles.push_back(env.post(200, 0, 1));
  expected_reason.push_back(DropBadFormat);
  expected_color.push_back(ColorYellow);
  expected_port.push_back(default_port(200));
  handles.push_back(env.post(201, MaxPacketBytes + 1, 3));
  expected_reason.push_back(DropBadFormat);
  expected_color.push_back(ColorRed);
  expected_port.push_back(default_port(201));
  handles.push_back(env.post(NumQueues, MinPacketBytes, 0));
  expected_reason.push_back(DropBadFormat);
  expected_color.push_back(ColorGreen);
  expected_port.push_back(0);
  handles.push_back(env.post(65_535, MinPacketBytes, 2));
  expected_reason.push_back(DropBadFormat);
  expected_color.push_back(ColorRed);
  expected_port.push_back(0);
  handles.push_back(env.post(40_000 + 64 * 5, 1500, 1));
  expected_reason.push_back(DropBadFormat);
  expected_color.push_back(ColorYellow);
  expected_port.push_back(0);
  handles.push_back(env.post(DisabledQueue, 1500, 1));
  expected_reason.push_back(DropQueueOff);
  expected_color.push_back(ColorYellow);
  expected_port.push_back(default_port(DisabledQueue));

  // LIMITS THAT PASS
  handles.push_back(env.post(300, MaxPacketBytes, 0));
  expected_reason.push_back(DropNone);
  expected_color.push_back(ColorGreen);
  expected_port.push_back(default_port(300));
  handles.push_back(env.post(NumQueues - 1, 1, 1));
  expected_reason.push_back(DropNone);
  expected_color.push_back(ColorYellow);
  expected_port.push_back(default_port(NumQueues - 1));
  handles.push_back(env.post(DisabledQueue + 1, MinPacketBytes, 0));
  expected_reason.push_back(DropNone);
  expected_color.push_back(ColorGreen);
  expected_port.push_back(default_port(DisabledQueue + 1));
  env.wait_posted();
  env.drain(20_000);

  // QUEUE ENABLED AGAIN
  env.table_write(int'(TableQueueProfile), DisabledQueue, ProfileEnabled, result);
  if (result != 0) env.error($sformatf("queue profile write ended with result %0d", result));
  handles.push_back(env.post(DisabledQueue, MinPacketBytes, 0));
  expected_reason.push_back(DropNone);
  expected_color.push_back(ColorGreen);
  expected_port.push_back(default_port(DisabledQueue));
  env.wait_posted();
  env.drain(20_000);

  // CHECK EACH OUTCOME
  foreach (handles[i]) begin
    outcome_t out;
    if (!env.outcomes.exists(handles[i])) begin
      env.error($sformatf("case %0d: handle %h never came out", i, handles[i]));
      continue;
    end
    out = env.outcomes[handles[i]];
    if (out.discard != (expected_reason[i] != DropNone) || out.reason != int'(expected_reason[i]) ||
        out.color != int'(expected_color[i]) || out.port != expected_port[i])
      env.error($sformatf("case %0d: reason %0d color %0d port %0d, expected %0d, %0d and %0d", i,
                          out.reason, out.color, out.port, expected_reason[i], expected_color[i],
                          expected_port[i]));
  end
  if (env.discarded != 9) env.error($sformatf("%0d discards, expected 9", env.discarded));
endtask
