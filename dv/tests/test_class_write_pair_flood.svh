// Two class writes of backlogged classes, back to back, while nearly every
// slot brings an activation. Port 3 has a MAC at 32 B per cycle and class 0
// of subscribers 25 and 26 stays backlogged with 1,500 B packets. Intake
// brings one beat per slot to a queue of ports 8 to 15 unused for 16,384
// beats, as in shape_return_activations. Queues 210 (subscriber 26, class 2)
// and 197 (subscriber 24, class 5) get twelve 1,500 B packets each as bulk
// work, and 300 cycles later the first write sets the strict bit of queue 210
// and the second, sent as soon as TABLE_STATUS shows the first done, that of
// queue 197. From 100 cycles before the writes until the strict packets have
// left, every beat is a flood beat. From the end of each write the packets
// still queued in the written class are strict work of the port, so the last
// of them must leave within one maximum packet, the strict bytes of both
// classes at the port rate, and 48 cycles. The second round repeats this
// with seven subscribers of ports 0 to 7 held by their PIR, so that shaper
// returns compete with the activations as well.
localparam int PairPort = 3;
localparam int PairPackets = 12;
localparam int PairLength = 1500;
localparam int PairDrainBytes = 32;
localparam int PairShapedPreload = 200;  // 64 B packets per shaped subscriber
localparam longint PairWatchCycles = 20_000;

// Shared by the feeding process and the writes.
bit pair_running;
bit pair_top_up;
longint pair_flood_beats;

function automatic longint pair_queued_bytes(tu_env env, bit [31:0] handles[$]);
  return longint'(release_left(env, handles)) * longint'(PairLength);
endfunction

task automatic test_class_write_pair_flood(tu_env env);
  int strict_queues[2] = '{8 * 26 + 2, 8 * 24 + 5};
  int busy_queues[2] = '{8 * 25, 8 * 26};
  int shaped[7] = '{0, 8, 16, 32, 40, 48, 56};  // one subscriber on each of ports 0 to 7 but 3
  string round_names[2] = '{"flood", "returns"};
  bit [31:0] handles[2][$];
  longint command[2];
  longint done[2];
  longint queued[2][2];  // bytes of each class at the end of each write
  longint bound[2];
  int result[2];
  bit [31:0] status;
  bit slverr;
  longint accepted_start;
  longint accepted_end;
  longint cycle_start;
  release_round_t round;
  release_span_t span[2];
  int between;

  env.set_cycle_limit(600_000);
  env.set_pool(PairPort, 32_768);
  env.set_drain(PairPort, PairDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  active_wait(env, busy_queues[1], 2000);
  pair_running = 1'b1;
  pair_top_up = 1'b1;
  pair_flood_beats = 0;

  fork
    // FLOOD AND BULK BACKLOG
    while (pair_running) begin
      if (pair_top_up && env.cycle % 64 == 0)
        foreach (busy_queues[i])
          for (longint n = env.model.queue_backlog(busy_queues[i]); n < 24; n++)
            void'(env.post(busy_queues[i], PairLength));
      while (env.directed.size() < 4) void'(env.post(return_flood_queue(pair_flood_beats++), 64));
      @(env.sampled);
    end

    for (int r = 0; r < 2; r++) begin
      // SHAPED RETURNS
      if (r == 1) begin
        foreach (shaped[i]) begin
          shape_set(env, env.model.shaper.subscriber_node(shaped[i]), tu_model_pkg::OpenRateBps,
                    0.6e9 + 0.1e9 * real'(i), tu_model_pkg::OpenBurstBytes, 1500);
          for (int n = 0; n < PairShapedPreload; n++) void'(env.post(8 * shaped[i], MinPacketBytes));
        end
        env.wait_cycles(4000);
      end

      // BULK WORK IN BOTH CLASSES
      env.wait_cycles(2000);
      foreach (strict_queues[k]) begin
        handles[k].delete();
        for (int i = 0; i < PairPackets; i++)
          handles[k].push_back(env.post(strict_queues[k], PairLength));
      end
      env.write_table_data(release_class_entry(1'b1));
      env.wait_cycles(200);
      pair_top_up = 1'b0;
      env.wait_cycles(100);
      accepted_start = env.accepted;
      cycle_start = env.cycle;

      // TWO WRITES BACK TO BACK
      // The entries differ only in the index, so the data registers are
      // written once and the second index is set while the first command runs.
      env.reg_write(env.reg_table_index, strict_queues[0], slverr);
      env.reg_write(env.reg_table_cmd, 32'(TableClass) | env.table_cmd_write, slverr);
      if (slverr) env.error("first TABLE_CMD write refused");
      command[0] = env.apb_done_cycle;
      env.reg_write(env.reg_table_index, strict_queues[1], slverr);
      for (int k = 0; k < 2; k++) begin
        forever begin
          env.reg_read(env.reg_table_status, status, slverr);
          if ((status & env.table_status_busy) == 0 && (status & env.table_status_done) != 0) break;
          if (env.cycle - command[k] > TableLimitCycles) begin
            env.error($sformatf("class write %0d never finished", k));
            break;
          end
        end
        done[k] = env.apb_done_cycle;
        result[k] = int'((status & env.table_status_result_mask) >> env.table_status_result_shift);
        if (result[k] == 0) begin
          env.model.settle(env.cycle);
          env.model.table_write(int'(TableClass), strict_queues[k], release_class_entry(1'b1));
        end else
          env.error($sformatf("class write of queue %0d ended with %0d", strict_queues[k],
                              result[k]));
        foreach (strict_queues[j]) queued[k][j] = pair_queued_bytes(env, handles[j]);
        if (k == 1) accepted_end = env.accepted;
        if (k == 0) begin
          env.reg_write(env.reg_table_cmd, 32'(TableClass) | env.table_cmd_write, slverr);
          if (slverr) env.error("second TABLE_CMD write refused");
          command[1] = env.apb_done_cycle;
        end
      end

      for (longint waited = 0; waited < PairWatchCycles; waited += 64) begin
        if (release_left(env, handles[0]) + release_left(env, handles[1]) == 0) break;
        env.wait_cycles(64);
      end

      // A class is judged from the end of its own write, with the strict
      // bytes of both classes queued at the end of the second.
      bound[0] = (longint'(MaxPacketBytes) + queued[0][0] + queued[1][1] +
                  longint'(PairDrainBytes) - 1) / longint'(PairDrainBytes) + 48;
      bound[1] = (longint'(MaxPacketBytes) + queued[1][0] + queued[1][1] +
                  longint'(PairDrainBytes) - 1) / longint'(PairDrainBytes) + 48;
      foreach (strict_queues[k]) begin
        round = '{commit: done[k], unpaused: done[k], busy_last: 0, free_first: done[k]};
        release_span(env, handles[k], round, span[k]);
      end
      between = 0;
      foreach (env.outcomes[handle])
        if (env.outcomes[handle].port == PairPort && !env.outcomes[handle].discard &&
            env.outcomes[handle].queue_id != strict_queues[0] &&
            env.outcomes[handle].queue_id != strict_queues[1] &&
            env.outcomes[handle].cycle > done[1] &&
            env.outcomes[handle].cycle < (span[0].last > span[1].last ? span[0].last : span[1].last))
          between++;

      $display("RESULT class_write_pair_flood_%s_commands %0d and %0d cycles from TABLE_CMD to the status read that showed done, the second TABLE_CMD %0d cycles after the first was seen done, %.3f beats taken per slot",
               round_names[r], done[0] - command[0], done[1] - command[1], command[1] - done[0],
               2.0 * real'(accepted_end - accepted_start) / real'(done[1] - cycle_start));
      foreach (strict_queues[k]) begin
        $display("RESULT class_write_pair_flood_%s_queue_%0d %0d B queued at the end of its write, %s (bound %0d)",
                 round_names[r], strict_queues[k], queued[k][k],
                 release_span_text(span[k], done[k], "its write"), bound[k]);
        if (span[k].left > 0)
          env.error($sformatf("%s: queue %0d: %0d strict packets still held %0d cycles after the writes",
                              round_names[r], strict_queues[k], span[k].left, PairWatchCycles));
        else if (queued[k][k] > 0 && span[k].last - done[k] > bound[k])
          env.error($sformatf("%s: queue %0d: last strict packet %0d cycles after its write, bound %0d",
                              round_names[r], strict_queues[k], span[k].last - done[k], bound[k]));
      end
      $display("RESULT class_write_pair_flood_%s_between %0d bulk packets of the port between the end of the second write and the last strict packet",
               round_names[r], between);

      foreach (strict_queues[k])
        env.set_table(int'(TableClass), strict_queues[k], release_class_entry(1'b0));
      pair_top_up = 1'b1;
    end
  join_any
  pair_running = 1'b0;
  $display("RESULT class_write_pair_flood_beats %0d flood beats", pair_flood_beats);

  foreach (shaped[i]) shape_open(env, env.model.shaper.subscriber_node(shaped[i]));
  for (int p = 0; p < NumPorts; p++) env.set_drain(p, 2048, 1);
  env.drain(200_000);
endtask
