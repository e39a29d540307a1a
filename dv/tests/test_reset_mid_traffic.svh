task automatic test_reset_mid_traffic(tu_env env);
  localparam int TrafficCycles = 20_000;
  localparam int InitCutCycles = 5_000;  // well inside the initialization sweep
  longint dequeued_before;

  env.set_cycle_limit(400_000);
  env.start();
  env.gap_percent = 10;

  // RESET UNDER TRAFFIC
  env.traffic(1, 4, 0, 4095, LenMix);
  env.wait_cycles(TrafficCycles);
  if (env.outstanding.num() == 0) env.error("no descriptor held when the reset came");
  env.reset(20);

  // RESET DURING INITIALIZATION
  env.wait_cycles(InitCutCycles);
  env.reset(10);
  env.wait_ready();

  // WORKS AGAIN
  dequeued_before = env.dequeued;
  env.wait_cycles(TrafficCycles);
  env.traffic_stop();
  env.drain(100_000);
  if (env.dequeued == dequeued_before) env.error("nothing dequeued after the reset");
  $display("reset_mid_traffic: %0d dequeued after the reset", env.dequeued - dequeued_before);
endtask
