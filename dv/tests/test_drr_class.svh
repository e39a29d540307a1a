task automatic test_drr_class(tu_env env);
  int queues[2] = '{8, 9};
  int quanta[2] = '{1500, 4500};
  longint target_bytes = 3_000_000;  // of the lighter class
  int result;
  real ratio;

  env.set_cycle_limit(400_000);
  env.set_pool(0, 65536);
  env.set_drain(0, 256, 1);
  env.start();
  env.model.expect_drain = 1'b1;

  // CLASS QUANTA
  foreach (queues[i]) begin
    env.table_write(int'(TableClass), queues[i], 128'(quanta[i]), result);
    if (result != 0)
      env.error($sformatf("class write for queue %0d ended with %0d", queues[i], result));
  end

  // BACKLOG, SETTLING AND WINDOW
  policy_share_window(env, queues, '{PolicyMixed, PolicyMixed}, target_bytes, ratio);
  $display("RESULT drr_class_ratio %.4f (target 3.00 within 1%%)", ratio);
  if (ratio < 2.97 || ratio > 3.03)
    env.error($sformatf("class share %.4f is not within 1%% of 3", ratio));

  env.set_drain(0, 2048, 1);
  env.drain(100_000);
endtask

// A share is only meaningful while both sides stay backlogged.
function automatic void policy_expect_backlogged(tu_env env, int queue_id);
  if (env.model.empties(queue_id) != 0)
    env.error(
        $sformatf(
        "queue %0d ran dry %0d times during the measurement", queue_id, env.model.empties(queue_id)
        ));
endfunction

// Keeps the backlog of one queue at the given depth, with packets of one length
// or, for PolicyMixed, of the 64, 500, 1,500 and 9,216 B mix.
localparam int PolicyMixed = -1;

task automatic policy_top_up(tu_env env, int queue_id, int depth, int length);
  longint missing = longint'(depth) - env.model.queue_backlog(queue_id);
  for (longint i = 0; i < missing; i++)
    void'(env.post(queue_id, length == PolicyMixed ? env.packet_length(LenMix) : length));
  env.wait_posted();
endtask

// Bytes of the second queue over the first, measured after a settling time
// with both kept backlogged.
//
// The bytes are counted over whole DRR rounds only, from the first packet of
// a turn of the first queue to the first packet of its last turn, in the
// order the two queues leave the port. Both queues are then cut at the same
// point of the round, and only the deficit each carries across the edges is
// left. Edges at arbitrary points would add up to a turn of either queue and
// its packets in flight, which at node quanta is about 1% of a few megabytes.
task automatic policy_share_window(tu_env env, int queues[2], int lengths[2],
                                   longint target_bytes, output real ratio);
  longint opened;
  int sender[longint];  // by dequeue cycle, index into queues
  int length[longint];
  longint running[2] = '{0, 0};
  longint whole[2] = '{0, 0};
  int turns = 0;
  int previous = -1;

  // SETTLING
  for (int round = 0; round < 30; round++) begin
    foreach (queues[i]) policy_top_up(env, queues[i], 192, lengths[i]);
    env.wait_cycles(64);
  end

  // WINDOW
  env.model.window_start();
  opened = env.now();
  while (env.model.bytes_out(queues[0]) < target_bytes &&
         env.model.bytes_out(queues[1]) < 3 * target_bytes) begin
    foreach (queues[i]) policy_top_up(env, queues[i], 192, lengths[i]);
    env.wait_cycles(64);
  end
  foreach (queues[i]) policy_expect_backlogged(env, queues[i]);

  // DEQUEUES IN PORT ORDER
  foreach (env.outcomes[handle]) begin
    if (env.outcomes[handle].discard || env.outcomes[handle].cycle < opened) continue;
    foreach (queues[i])
    if (env.outcomes[handle].queue_id == queues[i]) begin
      sender[env.outcomes[handle].cycle] = i;
      length[env.outcomes[handle].cycle] = env.outcomes[handle].length;
    end
  end

  // WHOLE ROUNDS
  foreach (sender[cycle]) begin
    if (sender[cycle] == 0 && previous == 1) begin
      whole = running;
      turns++;
    end
    if (turns > 0) running[sender[cycle]] += longint'(length[cycle]);
    previous = sender[cycle];
  end
  if (turns < 2 || whole[0] == 0) begin
    env.error($sformatf("share window of queues %0d and %0d holds %0d whole turns", queues[0],
                        queues[1], turns - 1));
    ratio = 0.0;
  end else ratio = real'(whole[1]) / real'(whole[0]);
  $display("RESULT share_window_%0d_%0d %0d B and %0d B over %0d turns of queue %0d", queues[0],
           queues[1], whole[0], whole[1], turns - 1, queues[0]);
endtask
