task automatic test_admit_release_race(tu_env env);
  localparam int Cases = 3;
  localparam int ReleaseQueue = 64;  // port 1, drained at the port rate
  localparam int Target[Cases] = '{64, 65, 128};  // same queue, same port, another port
  localparam string Names[Cases] = '{"same_queue", "same_port", "other_port"};
  localparam int Backlog = 20;
  localparam int BacklogBytes = 1000;
  localparam int Arrivals = 1200;
  localparam longint BufferBytes = longint'(Backlog) * longint'(BacklogBytes) +
      longint'(MaxPacketBytes);

  env.set_cycle_limit(400_000);
  env.set_pool(1, 2000);  // one 1,000 B release about every 31 cycles
  env.set_pool(2, 0);
  env.start();

  // ARRIVALS AT THE BUFFER LIMIT WHILE RELEASES COME IN
  // Each case starts from a 20,000 B backlog with dequeue stopped, then lets
  // it drain while small arrivals keep the buffer at its limit.
  for (int run = 0; run < Cases; run++) begin
    longint discards_before = env.discarded;
    env.set_control(1'b1, 1'b0);
    env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(UnlimitedBytes));
    repeat (Backlog) void'(env.post(ReleaseQueue, BacklogBytes, 0));
    env.wait_posted();
    env.wait_cycles(50);
    env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(BufferBytes));
    env.set_control(1'b1, 1'b1);
    for (int i = 0; i < Arrivals; i++) void'(env.post(Target[run], env.rand_range(1, 400), 0));
    env.wait_posted();
    env.wait_cycles(200);
    $display("RESULT admit_release_race %s_drops %0d of %0d", Names[run],
             env.discarded - discards_before, Arrivals);
    if (env.discarded == discards_before) env.error($sformatf("%s: nothing dropped", Names[run]));
    env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(UnlimitedBytes));
    if (run == Cases - 1) env.credit_return(2, 1_048_576);
    env.drain(100_000);
  end

  // NOTHING LEFT COUNTED
  // Port 1 has a 2,000 B pool, so the probes are 1,000 B and so are the
  // limits.
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(longint'(BacklogBytes)));
  env.set_table(ThresholdTable, PortLimitIndex + 1, limit_entry(longint'(BacklogBytes)));
  foreach (Target[run]) begin
    void'(env.post_expect(Target[run], BacklogBytes, 0, 0));
    env.wait_posted();
    env.drain(20_000);
  end
  env.check_expected();
endtask
