task automatic test_pause_burst(tu_env env);
  localparam int Port = 2;
  localparam int BulkQueue = 128;  // subscriber 16 class 0
  localparam int PausedClass = 2;
  localparam int PausedQueue = BulkQueue + PausedClass;
  localparam int StrictQueue = BulkQueue + 6;
  localparam int PoolBytes = 20_480;
  localparam int PauseCycles = 3_000;
  localparam bit [127:0] StrictClassEntry = (128'(1) << 17) | 128'(1536);
  bit [31:0] paused[$];
  bit [31:0] bulk[$];
  bit [31:0] strict_handle;
  longint rise_cycle;
  longint release_cycle;
  longint strict_sent;
  int paused_out = 0;
  int bulk_during = 0;
  int paused_late = 0;
  int result;

  env.set_cycle_limit(200_000);
  env.set_pool(Port, PoolBytes);
  env.set_drain(Port, 32, 1);
  env.set_credit_latency(20);
  env.start();
  env.table_write(int'(TableClass), StrictQueue, StrictClassEntry, result);
  if (result != 0) env.error($sformatf("class write ended with result %0d", result));

  // BURST ON TWO CLASSES
  for (int i = 0; i < 100; i++) paused.push_back(env.post(PausedQueue, 1500));
  for (int i = 0; i < 400; i++) bulk.push_back(env.post(BulkQueue, 500));
  env.wait_posted();
  while (paused_out < 30) begin
    @(env.sampled);
    paused_out = 0;
    foreach (paused[i]) if (env.outcomes.exists(paused[i])) paused_out++;
  end

  // PAUSE IN THE MIDDLE
  env.set_pause(Port, PausedClass, 1'b1);
  env.wait_cycles(2);
  rise_cycle = env.pause_rise[Port][PausedClass];
  env.wait_cycles(200);
  strict_sent = env.cycle;
  strict_handle = env.post(StrictQueue, MinPacketBytes);
  env.wait_cycles(PauseCycles);

  // RELEASE WITHOUT NEW WORK
  env.set_pause(Port, PausedClass, 1'b0);
  release_cycle = env.cycle;
  env.drain(100_000);

  foreach (bulk[i]) begin
    if (!env.outcomes.exists(bulk[i])) continue;
    if (env.outcomes[bulk[i]].cycle > rise_cycle + longint'(PauseLimitCycles) &&
        env.outcomes[bulk[i]].cycle < release_cycle)
      bulk_during++;
  end
  foreach (paused[i]) begin
    if (env.outcomes.exists(paused[i]) && env.outcomes[paused[i]].cycle > release_cycle)
      paused_late++;
  end
  if (bulk_during == 0) env.error("class 0 stopped while class 2 was paused");
  if (paused_late == 0) env.error("class 2 did not resume after the release");
  if (!env.outcomes.exists(strict_handle)) begin
    env.error("strict packet never left");
  end else begin
    if (env.outcomes[strict_handle].cycle > release_cycle)
      env.error("strict packet waited for the pause release");
    $display("pause_burst: strict packet waited %0d cycles",
             env.outcomes[strict_handle].cycle - strict_sent);
  end
  $display("pause_burst: %0d bulk dequeues during the pause, %0d paused-class dequeues after it",
           bulk_during, paused_late);
endtask
