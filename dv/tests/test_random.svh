task automatic test_random(tu_env env);
  localparam int Phases = 8;
  localparam int PhaseCycles = 15_000;
  localparam int QueueSpan = 2048;  // 256 subscribers over 32 groups and all ports
  longint dequeued_before;

  env.set_cycle_limit(600_000);
  for (int p = 0; p < NumPorts; p++) env.set_pool(p, env.rand_range(MaxPacketBytes, 65_536));
  env.start();

  env.gap_percent = 20;
  env.pause_random(300, 2_000);

  // PHASES
  // Each phase picks new port rates, credit latency and offered load. The rate
  // is scaled to the length mix so that the offered bytes stay near the drain.
  for (int phase = 0; phase < Phases; phase++) begin
    int len_kind = phase % 3;
    int rate_den;
    for (int p = 0; p < NumPorts; p++)
      env.set_drain(p, env.rand_range(4, 64), env.rand_range(1, 4));
    env.set_credit_latency(env.rand_range(4, 200));
    case (len_kind)
      LenFixed: rate_den = env.rand_range(2, 4);
      LenMix: rate_den = env.rand_range(6, 12);
      LenUniform: rate_den = env.rand_range(24, 48);
    endcase
    env.traffic(1, rate_den, 0, QueueSpan - 1, len_kind);
    env.wait_cycles(PhaseCycles);
  end

  // DRAIN
  env.traffic_stop();
  env.release_pauses();
  dequeued_before = env.dequeued;
  for (int p = 0; p < NumPorts; p++) env.set_drain(p, 64, 1);
  env.drain(300_000);

  if (env.dequeued == dequeued_before) env.error("nothing dequeued after the pauses were released");
  $display("random: %0d taken, %0d dequeued, %0d discarded", env.accepted, env.dequeued,
           env.discarded);
endtask
