task automatic test_admit_dynamic_limit(tu_env env);
  localparam int Runs = 2;
  localparam int Exponent[Runs] = '{8, 6};  // alpha 1 and 1/4
  localparam int FirstQueue[Runs] = '{64, 128};  // two queues of one port per run
  localparam longint BufferBytes = 1_000_000;
  localparam int PacketBytes = 1500;
  localparam int DropsToStop = 10;  // drops in a row on both queues
  localparam real Tolerance = 0.01;

  env.set_cycle_limit(600_000);
  env.start();
  env.set_table(ThresholdTable, BufferSizeIndex, limit_entry(BufferBytes));

  for (int run = 0; run < Runs; run++) begin
    real alpha = real'(longint'(1) << Exponent[run]) / 256.0;
    real share = alpha / (1.0 + 2.0 * alpha);
    bit [31:0] handles[2][$];
    int in_row[2] = '{0, 0};
    longint held[2] = '{0, 0};

    env.set_control(1'b1, 1'b0);
    env.set_table(ThresholdTable, 1 + run, threshold_entry(UnlimitedBytes, Exponent[run], 1'b1));
    for (int q = 0; q < 2; q++) begin
      env.set_table(int'(TableQueueProfile), FirstQueue[run] + q, profile_entry(1 + run, 0, 0, 1'b0
                    ));
    end

    // ALTERNATE UNTIL BOTH ARE HELD AT THE LIMIT
    while (in_row[0] < DropsToStop || in_row[1] < DropsToStop) begin
      for (int q = 0; q < 2; q++) begin
        bit [31:0] handle = env.post(FirstQueue[run] + q, PacketBytes, 0);
        handles[q].push_back(handle);
        env.wait_posted();
        env.wait_cycles(30);
        if (env.outcomes.exists(handle) && env.outcomes[handle].discard) in_row[q]++;
        else in_row[q] = 0;
      end
    end

    // SHARE OF THE BUFFER
    env.set_control(1'b1, 1'b1);
    env.drain(200_000);
    for (int q = 0; q < 2; q++) begin
      real measured;
      foreach (handles[q][i]) begin
        outcome_t out = env.outcomes[handles[q][i]];
        if (out.discard && out.reason != 8)
          env.error($sformatf("queue %0d: drop with reason %0d", FirstQueue[run] + q, out.reason));
        if (!out.discard) held[q] += longint'(out.length);
      end
      measured = real'(held[q]) / real'(BufferBytes);
      $display("RESULT admit_dynamic_limit alpha_%0d_256_queue_%0d %.4f %.4f",
               longint'(1) << Exponent[run], q, measured, share);
      if (measured < share * (1.0 - Tolerance) || measured > share * (1.0 + Tolerance))
        env.error($sformatf(
                  "alpha %.4f queue %0d holds %.4f of the buffer, expected %.4f",
                  alpha,
                  q,
                  measured,
                  share
                  ));
    end
  end
endtask
