task automatic test_meter_accuracy(tu_env env);
  localparam int Meters = 4;
  localparam int FirstMeter = 10;
  localparam int BeatGap = 12;  // cycles between beats, so 48 between beats of one queue
  localparam longint WarmCycles = 40_000;
  localparam longint WindowCycles = 640_000;
  localparam real Tolerance = 0.01;
  localparam int Tick = 64;
  // blind police, blind mark, aware police, aware mark
  localparam longint Cir[Meters] = '{1000, 1000, 800, 800};  // bytes per tick
  localparam longint Pir[Meters] = '{2000, 2000, 1600, 1600};
  localparam string Names[Meters] = '{"blind_police", "blind_mark", "aware_police", "aware_mark"};
  localparam string Colors[3] = '{"green", "yellow", "red"};
  longint start_cycle;
  longint bytes[Meters][3];
  longint offered[Meters];
  real expected[3];
  real measured;

  env.set_cycle_limit(WarmCycles + WindowCycles + 400_000);
  for (int p = 1; p <= Meters; p++) begin
    env.set_pool(p, 262_144);
    env.set_drain(p, 128, 1);
  end
  env.start();

  // FOUR METERS, ONE QUEUE AND PORT EACH
  for (int m = 0; m < Meters; m++) begin
    env.set_table(MeterTable, FirstMeter + m, meter_entry(
                  Cir[m] << 20, Pir[m] << 20, 20_000, 20_000, m >= 2, m % 2 == 0));
    env.set_table(int'(TableQueueProfile), (m + 1) * 64, profile_entry(0, 0, FirstMeter + m, 1'b1));
  end

  // OFFERED ABOVE PIR
  // Uniform lengths from 64 B to 9,216 B, about three times PIR. The aware
  // meters see 80% green, 15% yellow and 5% red precedence.
  start_cycle = env.cycle;
  while (env.cycle < start_cycle + WarmCycles + WindowCycles) begin
    for (int m = 0; m < Meters; m++) begin
      int pick = env.rand_range(0, 99);
      int precedence = m < 2 ? 0 : pick < 80 ? 0 : pick < 95 ? 1 : 2;
      void'(env.post((m + 1) * 64, env.rand_range(MinPacketBytes, MaxPacketBytes), precedence));
      env.wait_cycles(BeatGap);
    end
  end
  env.wait_posted();
  env.drain(300_000);

  // BYTES BY COLOR OVER THE WINDOW
  foreach (env.outcomes[handle]) begin
    outcome_t out = env.outcomes[handle];
    int m = out.queue_id / 64 - 1;
    if (m < 0 || m >= Meters || out.accept_cycle < start_cycle + WarmCycles ||
        out.accept_cycle >= start_cycle + WarmCycles + WindowCycles)
      continue;
    bytes[m][out.color] += longint'(out.length);
    offered[m] += longint'(out.length);
  end
  for (int m = 0; m < Meters; m++) begin
    expected[0] = real'(Cir[m]) / real'(Tick);
    expected[1] = real'(Pir[m] - Cir[m]) / real'(Tick);
    expected[2] = real'(offered[m]) / real'(WindowCycles) - real'(Pir[m]) / real'(Tick);
    for (int c = 0; c < 3; c++) begin
      measured = real'(bytes[m][c]) / real'(WindowCycles);
      $display("RESULT meter_accuracy %s_%s %.4f B/cycle %.4f", Names[m], Colors[c], measured,
               expected[c]);
      if (measured < expected[c] * (1.0 - Tolerance) || measured > expected[c] * (1.0 + Tolerance))
        env.error($sformatf(
                  "meter %s %s: %.4f B/cycle, expected %.4f within 1%%",
                  Names[m],
                  Colors[c],
                  measured,
                  expected[c]
                  ));
    end
  end
endtask
