task automatic test_wred_fraction(tu_env env);
  localparam int Levels = 3;
  localparam int Probes = 2000;  // per level and color
  localparam int WredProfile = 2;
  localparam int LevelQueue[Levels] = '{64, 128, 192};  // ports 1 to 3
  localparam longint LevelBytes[Levels] = '{20_000, 30_000, 40_000};
  localparam longint Min[3] = '{10_000, 15_000, 0};
  localparam longint Max[3] = '{100_000, 100_000, 45_000};
  localparam longint Span[3] = '{40_000, 30_000, 60_000};
  localparam string Colors[3] = '{"green", "yellow", "red"};
  bit [31:0] probe[Levels][3][$];
  longint held[Levels];

  env.set_cycle_limit(400_000);
  env.start();
  env.set_control(1'b1, 1'b0);

  // FILL EACH QUEUE TO ITS LEVEL
  // The WRED entries are still the reset ones, which never drop.
  for (int l = 0; l < Levels; l++) begin
    longint left = LevelBytes[l];
    env.set_table(int'(TableQueueProfile), LevelQueue[l], profile_entry(0, WredProfile, 0, 1'b0));
    while (left > 0) begin
      int length = left > longint'(MaxPacketBytes) ? MaxPacketBytes : int'(left);
      void'(env.post_expect(LevelQueue[l], length, 0, 0));
      left -= longint'(length);
    end
    held[l] = LevelBytes[l];
  end
  env.wait_posted();
  env.wait_cycles(50);

  // WRED WITH WEIGHT 0, SO THE AVERAGE IS THE BYTES HELD
  for (int c = 0; c < 3; c++)
    env.set_table(WredTable, WredProfile * 4 + c, wred_entry(Min[c], Max[c], Span[c]));
  env.set_table(WredTable, WredProfile * 4 + WredWeightSlot, wred_weight_entry(0));

  // ONE-BYTE PROBES, INTERLEAVED OVER LEVELS AND COLORS
  for (int i = 0; i < Probes; i++)
    for (int l = 0; l < Levels; l++)
      for (int c = 0; c < 3; c++) probe[l][c].push_back(env.post(LevelQueue[l], 1, c));
  env.wait_posted();
  env.wait_cycles(100);
  env.set_control(1'b1, 1'b1);
  env.drain(200_000);
  env.check_expected();

  // DROPS AGAINST (A - MIN) / SPAN
  // The probes of one queue are replayed in order, so each sees the bytes
  // held after the probes admitted before it.
  for (int l = 0; l < Levels; l++) begin
    real expected[3] = '{0.0, 0.0, 0.0};
    real variance[3] = '{0.0, 0.0, 0.0};
    int drops[3] = '{0, 0, 0};
    for (int i = 0; i < Probes; i++) begin
      for (int c = 0; c < 3; c++) begin
        bit [31:0] handle = probe[l][c][i];
        real p;
        if (held[l] >= Max[c]) p = 1.0;
        else if (held[l] <= Min[c]) p = 0.0;
        else p = real'(held[l] - Min[c]) / real'(Span[c]);
        if (p > 1.0) p = 1.0;
        expected[c] += p;
        variance[c] += p * (1.0 - p);
        if (!env.outcomes.exists(handle)) continue;
        if (env.outcomes[handle].discard) begin
          drops[c]++;
          if (env.outcomes[handle].reason != 9)
            env.error($sformatf(
                      "probe %h dropped with reason %0d", handle, env.outcomes[handle].reason));
        end else begin
          held[l]++;
        end
      end
    end
    for (int c = 0; c < 3; c++) begin
      real bound = 4.0 * $sqrt(variance[c]) + 1.0;
      $display("RESULT wred_fraction %s_at_%0d %.4f %.4f", Colors[c], LevelBytes[l],
               real'(drops[c]) / real'(Probes), expected[c] / real'(Probes));
      if (real'(drops[c]) < expected[c] - bound || real'(drops[c]) > expected[c] + bound)
        env.error($sformatf(
                  "%s at %0d B: %0d drops, expected %.1f within %.1f",
                  Colors[c],
                  LevelBytes[l],
                  drops[c],
                  expected[c],
                  bound
                  ));
    end
  end
endtask
