// Table writes that meet a node while it waits on the wheel. A spent
// subscriber with nothing queued is moved to another group, a spent group
// with packets queued is moved to another port, the group's rate is raised
// while it waits, and the subscriber's rate is lowered while it waits with a
// packet queued, when a move of it must be refused. Each wait is made by one
// 9,216 B packet against a 1,500 B burst.
localparam int SpentSubscriber = 40;  // group 5 on port 5 after reset
localparam int SpentSubscriberGroup = 6;  // on port 6
localparam int SpentGroup = 7;  // port 7 after reset, subscribers 56 to 63
localparam int SpentGroupSubscriber = 56;
localparam int SpentGroupPort = 8;

// Waits until the node has sent the given packets since the count was taken,
// and gives the cycle of the last of them, or -1 past the limit.
task automatic spent_wait_departures(tu_env env, int node, longint sent_mark, int packets,
                                     longint limit_cycle, output longint departure_cycle);
  departure_cycle = -1;
  while (env.model.shaper.sent_packets[node] < sent_mark + longint'(packets)) begin
    if (env.cycle > limit_cycle) return;
    @(env.sampled);
  end
  departure_cycle = env.model.shaper.charged_at[node];
endtask

// Checks the departure that ends a wait against the latest cycle the
// specification allows for it.
function automatic void spent_judge(tu_env env, string name, longint departure_cycle,
                                    longint due_cycle, longint limit_cycle);
  $display("RESULT shape_spent_writes_%s left %0d cycles after the bucket refilled (limit %0d)",
           name, departure_cycle - due_cycle, limit_cycle - due_cycle);
  if (departure_cycle < 0)
    env.error($sformatf("%s: no departure by %0d cycles after the refill", name,
                        limit_cycle - due_cycle));
  else if (departure_cycle > limit_cycle)
    env.error($sformatf("%s: left %0d cycles after the refill, limit %0d", name,
                        departure_cycle - due_cycle, limit_cycle - due_cycle));
endfunction

function automatic void spent_port_check(tu_env env, string name, int port, longint port_mark,
                                         longint packets);
  longint seen = env.model.port_packets(port) - port_mark;
  $display("RESULT shape_spent_writes_%s_port %0d of %0d packets on port %0d", name, seen,
           packets, port);
  if (seen != packets)
    env.error($sformatf("%s: %0d of %0d packets left on port %0d", name, seen, packets, port));
endfunction

// Return lateness with the given entries due, each also taking the node
// scheduler's 6 cycles for activations and table commands, and the pick.
function automatic longint spent_return_bound(int entries_due);
  return shape_return_lateness(entries_due) + 6 * (1 + longint'(entries_due)) + ShapePickCycles;
endfunction

// Offsets of a race trial's TABLE_CMD or BATCH_CMD write from the refill, in
// cycles. A command takes effect at some point of its first 80 cycles.
localparam int RaceOffsets[26] = '{
    -96, -90, -84, -78, -72, -66, -60, -54, -48, -42, -36, -30, -24, -18, -12, -6, 0, 6, 12, 18,
    24, 30, 36, 42, 48, 60
};

// One move of group 7 between ports 7 and 8 timed against its return. Before
// the return the group must move. Once it has returned it may have a list
// entry, so either result is allowed, and the departure after the command
// must then leave on the port that the result names.
task automatic spent_race_trial(tu_env env, bit batch, int offset, int group_node,
                                int group_queue, int entries_due);
  string name = $sformatf("%s_race_%0d", batch ? "batch" : "single", offset);
  int old_port = env.model.group_port[SpentGroup];
  int target = old_port == SpentGroupPort ? SpentGroup : SpentGroupPort;
  int result;
  int position;
  int code;
  bit slverr;
  bit moved;
  bit must_move;
  longint sent_mark;
  longint due_cycle;
  longint command_cycle;
  longint done_cycle;
  longint hold_drop;
  longint limit_cycle;
  longint departure_cycle;
  longint port_mark[2];
  int seen_port;
  bit same_wait;

  // SPEND
  // The first packet after a rate write can leave the bucket just short of a
  // sure spend, so the trial takes the first departure that does spend it.
  if (env.model.queue_backlog(group_queue) < 4)
    for (int n = 0; n < 6; n++) void'(env.post(group_queue, 1500));
  for (int tries = 0; tries < 4; tries++) begin
    sent_mark = env.model.shaper.sent_packets[group_node];
    spent_wait_departures(env, group_node, sent_mark, 1, env.cycle + 5000, departure_cycle);
    due_cycle = env.model.shaper.pir_positive[group_node];
    if (departure_cycle >= 0 && env.model.shaper.surely_waiting(group_node, env.cycle + 120) &&
        due_cycle + longint'(offset) >= env.cycle + 60)
      break;
  end
  if (departure_cycle < 0 || !env.model.shaper.surely_waiting(group_node, env.cycle + 120) ||
      due_cycle + longint'(offset) < env.cycle + 60) begin
    env.error($sformatf("%s: the group did not wait long enough for the trial", name));
    return;
  end
  sent_mark = env.model.shaper.sent_packets[group_node];

  // MOVE
  if (batch) begin
    env.batch_stage(int'(TableGroupMap), SpentGroup, 128'(target), result);
    while (env.cycle < due_cycle + longint'(offset) - 3) @(env.sampled);
    env.batch_commit(result, position, code, slverr);
    command_cycle = env.model.stats.commit_span.first;
    done_cycle = env.batch_free_first;
    moved = !slverr && result == 0;
    if (!slverr && result == 1 && (code != 2 || position != 0))
      env.error($sformatf("%s: commit refused entry %0d with code %0d", name, position, code));
  end else begin
    env.write_table_data(128'(target));
    env.reg_write(env.reg_table_index, SpentGroup, slverr);
    while (env.cycle < due_cycle + longint'(offset) - 3) @(env.sampled);
    env.reg_write(env.reg_table_cmd, (32'(TableGroupMap) & 32'hf) | env.table_cmd_write, slverr);
    command_cycle = env.apb_done_cycle;
    result = TableCmdRefused;
    if (!slverr) env.table_wait(int'(TableGroupMap), SpentGroup, result);
    done_cycle = env.apb_done_cycle;
    moved = result == 0;
    if (moved) begin
      env.model.settle(env.cycle);
      env.model.table_write(int'(TableGroupMap), SpentGroup, 128'(target));
    end
    if (result != 0 && result != 2)
      env.error($sformatf("%s: move ended with %0d", name, result));
  end

  // The group surely waited through the command when it sent nothing since
  // its spend and its due step starts after the command ended, less the
  // cycles in which a commit's hold reaches the insertion channel.
  must_move = env.model.shaper.sent_packets[group_node] == sent_mark &&
      due_cycle - tu_model_pkg::StepCycles > (batch ? command_cycle + 16 : done_cycle);
  if (must_move && !moved)
    env.error($sformatf("%s: the waiting group was not moved (result %0d)", name, result));

  // PORT OF THE NEXT DEPARTURE
  // When the group sent nothing during the command, its next departure ends
  // the wait of the trial and is timed against the return lateness, from the
  // fall of busy for a commit, which holds returns.
  while (env.cycle < done_cycle + tu_model_pkg::SettleCycles) @(env.sampled);
  port_mark[0] = env.model.port_packets(SpentGroup);
  port_mark[1] = env.model.port_packets(SpentGroupPort);
  same_wait = env.model.shaper.sent_packets[group_node] == sent_mark;
  sent_mark = env.model.shaper.sent_packets[group_node];
  hold_drop = batch && done_cycle > due_cycle ? done_cycle : due_cycle;
  limit_cycle = hold_drop + spent_return_bound(entries_due);
  spent_wait_departures(env, group_node, sent_mark, 1, env.cycle + 5000, departure_cycle);
  seen_port = env.model.port_packets(SpentGroup) > port_mark[0] ? SpentGroup :
      env.model.port_packets(SpentGroupPort) > port_mark[1] ? SpentGroupPort : -1;
  $display("RESULT shape_spent_writes_%s command %0d, done %0d cycles from the refill, result %0d, must move %0d, next departure on port %0d at %0d (limit %0d%s)", name,
           command_cycle - due_cycle, done_cycle - due_cycle, result, must_move, seen_port,
           departure_cycle - due_cycle, limit_cycle - due_cycle,
           same_wait ? "" : ", a later wait");
  if (departure_cycle < 0) env.error($sformatf("%s: no departure after the move", name));
  else if (seen_port != env.model.group_port[SpentGroup])
    env.error($sformatf("%s: departure on port %0d after result %0d, map names port %0d", name,
                        seen_port, result, env.model.group_port[SpentGroup]));
  else if (same_wait && departure_cycle > limit_cycle)
    env.error($sformatf("%s: left %0d cycles after the refill, limit %0d", name,
                        departure_cycle - due_cycle, limit_cycle - due_cycle));
endtask

// Writes a map entry of a node that waits on the wheel and must take it.
// After a refusal the write is tried again every 1,000 cycles while the node
// still surely waits, to show whether the refusal lasts the whole wait.
task automatic spent_move(tu_env env, string name, int table_id, int index, int target,
                          int node, output int result);
  localparam int RetryCycles = 1000;
  int refusals = 0;
  // verilator lint_off UNUSEDSIGNAL
  bit [127:0] entry;  // only the PIR bucket and the wait flag are printed
  // verilator lint_on UNUSEDSIGNAL
  logic signed [21:0] pir_bucket;
  env.table_read(int'(TableShaper), node, entry, result);
  pir_bucket = entry[119:98];
  $display("RESULT shape_spent_writes_%s_shaper reads waiting %0d, PIR bucket %0d B", name,
           entry[120], pir_bucket);
  env.table_write(table_id, index, 128'(target), result);
  $display("RESULT shape_spent_writes_%s result %0d (target 0)", name, result);
  if (result == 0) return;
  env.error($sformatf("%s: write of a node waiting on the wheel ended with %0d", name, result));
  while (result != 0 && env.model.shaper.surely_waiting(node, env.cycle + 2 * RetryCycles)) begin
    refusals++;
    env.wait_cycles(RetryCycles);
    env.table_write(table_id, index, 128'(target), result);
  end
  $display("RESULT shape_spent_writes_%s_retries %0d refused, then result %0d, %0d cycles %s",
           name, refusals, result, env.model.shaper.pir_positive[node] - env.cycle,
           "before the refill");
endtask

task automatic test_shape_spent_writes(tu_env env);
  localparam real Rate = 1.0e9;
  localparam real FastRate = 10.0e9;
  localparam real SlowRate = 500.0e6;
  localparam int Burst = 1500;
  localparam int Probes = 4;  // 64 B packets after the move
  // An activation and a table command each take a slot of the insertion
  // channel, so a return can meet both on top of the node and its parent.
  localparam int EntriesDue = 4;
  int subscriber_node;
  int group_node;
  int queue_id = 8 * SpentSubscriber;
  int group_queue = 8 * SpentGroupSubscriber;
  int result;
  int port;
  longint sent_before;
  longint port_before;
  longint due_cycle;
  longint limit_cycle;
  longint change_cycle;
  longint departure_cycle;
  real shortfall;
  int target;
  int position;
  int code;
  bit slverr;

  shape_start(env, 1_500_000);
  env.model.expect_drain = 1'b1;
  subscriber_node = env.model.shaper.subscriber_node(SpentSubscriber);
  group_node = env.model.shaper.group_node(SpentGroup);
  shape_set(env, subscriber_node, tu_model_pkg::OpenRateBps, Rate, tu_model_pkg::OpenBurstBytes,
            Burst);
  shape_set(env, group_node, tu_model_pkg::OpenRateBps, Rate, tu_model_pkg::OpenBurstBytes,
            Burst);
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));

  // SPENT SUBSCRIBER MOVED
  // The spend takes the subscriber out of every list and its queue is empty,
  // so the move must pass. The probes then wait for the refill and leave on
  // the new group's port.
  sent_before = env.model.shaper.sent_packets[subscriber_node];
  void'(env.post(queue_id, MaxPacketBytes));
  spent_wait_departures(env, subscriber_node, sent_before, 1, env.cycle + 10_000,
                        departure_cycle);
  if (departure_cycle < 0) env.error("the 9,216 B packet of the subscriber never left");
  env.wait_cycles(200);
  if (!env.model.shaper.surely_waiting(subscriber_node, env.cycle + 600))
    env.error("the subscriber does not wait on the wheel before its move");
  spent_move(env, "subscriber_move", int'(TableSubscriberMap), SpentSubscriber,
             SpentSubscriberGroup, subscriber_node, result);
  port = result == 0 ? SpentSubscriberGroup : SpentSubscriber / 8;
  port_before = env.model.port_packets(port);
  sent_before = env.model.shaper.sent_packets[subscriber_node];
  for (int n = 0; n < Probes; n++) void'(env.post(queue_id + 1, MinPacketBytes));
  due_cycle = env.model.shaper.pir_positive[subscriber_node];
  limit_cycle = due_cycle + spent_return_bound(EntriesDue);
  spent_wait_departures(env, subscriber_node, sent_before, 1, limit_cycle + 1000,
                        departure_cycle);
  spent_judge(env, "subscriber_return", departure_cycle, due_cycle, limit_cycle);
  env.drain(20_000);
  spent_port_check(env, "subscriber", port, port_before, longint'(Probes));

  // SPENT GROUP MOVED WITH PACKETS QUEUED
  // The group waits with two jumbo packets queued below it. A group on the
  // wheel has no entry in its port's lists, so the move must pass.
  sent_before = env.model.shaper.sent_packets[group_node];
  for (int n = 0; n < 3; n++) void'(env.post(group_queue, MaxPacketBytes));
  spent_wait_departures(env, group_node, sent_before, 1, env.cycle + 10_000, departure_cycle);
  if (departure_cycle < 0) env.error("the first packet of the group never left");
  env.wait_cycles(200);
  if (!env.model.shaper.surely_waiting(group_node, env.cycle + 600))
    env.error("the group does not wait on the wheel before its move");
  spent_move(env, "group_move", int'(TableGroupMap), SpentGroup, SpentGroupPort, group_node,
             result);
  port = result == 0 ? SpentGroupPort : SpentGroup;
  port_before = env.model.port_packets(port);
  due_cycle = env.model.shaper.pir_positive[group_node];
  limit_cycle = due_cycle + spent_return_bound(EntriesDue);
  spent_wait_departures(env, group_node, sent_before, 2, limit_cycle + 1000, departure_cycle);
  spent_judge(env, "group_return", departure_cycle, due_cycle, limit_cycle);

  // GROUP RATE RAISED WHILE IT WAITS
  // The second packet spent the group again. At the new rate the shortfall
  // refills in about 3,000 cycles, and a node written while it waits may
  // return up to 8,192 cycles later than the bound.
  env.wait_cycles(200);
  if (!env.model.shaper.surely_waiting(group_node, env.cycle + 600))
    env.error("the group does not wait on the wheel before its rate change");
  shortfall = -env.model.shaper.pir_now(group_node, env.cycle);
  shape_set(env, group_node, tu_model_pkg::OpenRateBps, FastRate, tu_model_pkg::OpenBurstBytes,
            Burst);
  change_cycle = env.cycle;
  due_cycle = change_cycle + longint'(shortfall / tu_model_pkg::bytes_per_cycle(FastRate));
  limit_cycle = due_cycle + 8192 + spent_return_bound(EntriesDue);
  spent_wait_departures(env, group_node, sent_before, 3, limit_cycle + 1000, departure_cycle);
  spent_judge(env, "group_raised", departure_cycle, due_cycle, limit_cycle);
  env.drain(20_000);
  spent_port_check(env, "group", port, port_before, 2);

  // SUBSCRIBER RATE LOWERED WHILE IT WAITS
  // With a packet queued the subscriber is backlogged, so a move of it must
  // be refused although it waits on the wheel. The model's overdraw check
  // catches a return at the old rate.
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));
  sent_before = env.model.shaper.sent_packets[subscriber_node];
  void'(env.post(queue_id, MaxPacketBytes));
  void'(env.post(queue_id, MinPacketBytes));
  spent_wait_departures(env, subscriber_node, sent_before, 1, env.cycle + 10_000,
                        departure_cycle);
  if (departure_cycle < 0) env.error("the second 9,216 B packet of the subscriber never left");
  env.wait_cycles(200);
  env.table_write(int'(TableSubscriberMap), SpentSubscriber, 128'(SpentSubscriber / 8), result);
  $display("RESULT shape_spent_writes_backlogged_move result %0d (target 2)", result);
  if (result != 2)
    env.error($sformatf("move of the spent backlogged subscriber ended with %0d", result));
  // The block settles the bucket at the old rate up to its write, so the
  // refill can end no later than the shortfall at the new rate from the
  // start of the command.
  shortfall = -env.model.shaper.pir_now(subscriber_node, env.cycle);
  change_cycle = env.cycle;
  shape_set(env, subscriber_node, tu_model_pkg::OpenRateBps, SlowRate,
            tu_model_pkg::OpenBurstBytes, Burst);
  due_cycle = change_cycle + longint'(shortfall / tu_model_pkg::bytes_per_cycle(SlowRate));
  limit_cycle = due_cycle + 8192 + spent_return_bound(EntriesDue);
  spent_wait_departures(env, subscriber_node, sent_before, 2, limit_cycle + 1000,
                        departure_cycle);
  spent_judge(env, "subscriber_lowered", departure_cycle, due_cycle, limit_cycle);

  env.drain(20_000);

  // SUBSCRIBER MOVED BY A BATCH WHILE IT WAITS
  // Idle and on the wheel, it has no list entry, so the commit must write it.
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));
  sent_before = env.model.shaper.sent_packets[subscriber_node];
  void'(env.post(queue_id, MaxPacketBytes));
  spent_wait_departures(env, subscriber_node, sent_before, 1, env.cycle + 10_000,
                        departure_cycle);
  env.wait_cycles(200);
  if (!env.model.shaper.surely_waiting(subscriber_node, env.cycle + 2000))
    env.error("the subscriber does not wait on the wheel before its batch move");
  target = env.model.subscriber_group[SpentSubscriber] == SpentSubscriberGroup ?
      SpentSubscriber / 8 : SpentSubscriberGroup;
  env.batch_stage(int'(TableSubscriberMap), SpentSubscriber, 128'(target), result);
  env.batch_commit(result, position, code, slverr);
  $display("RESULT shape_spent_writes_batch_subscriber_move result %0d entry %0d code %0d (target 0)",
           result, position, code);
  if (slverr || result != 0)
    env.error($sformatf("batch move of the idle waiting subscriber ended with %0d, code %0d",
                        result, code));
  port = env.model.group_port[env.model.subscriber_group[SpentSubscriber]];
  port_before = env.model.port_packets(port);
  sent_before = env.model.shaper.sent_packets[subscriber_node];
  for (int n = 0; n < Probes; n++) void'(env.post(queue_id + 2, MinPacketBytes));
  due_cycle = env.model.shaper.pir_positive[subscriber_node];
  limit_cycle = due_cycle + spent_return_bound(EntriesDue);
  spent_wait_departures(env, subscriber_node, sent_before, 1, limit_cycle + 1000,
                        departure_cycle);
  spent_judge(env, "batch_subscriber_return", departure_cycle, due_cycle, limit_cycle);
  env.drain(20_000);
  spent_port_check(env, "batch_subscriber", port, port_before, longint'(Probes));

  // GROUP WITH A LIST ENTRY
  // With its shaper open and subscriber 56 deep in 1,500 B packets, group 7 is
  // in a list of its port for the whole command, so both moves are refused.
  shape_open(env, group_node);
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));
  for (int n = 0; n < 200; n++) void'(env.post(group_queue, 1500));
  env.wait_cycles(600);
  port = env.model.group_port[SpentGroup];
  target = port == SpentGroupPort ? SpentGroup : SpentGroupPort;
  env.table_write(int'(TableGroupMap), SpentGroup, 128'(target), result);
  $display("RESULT shape_spent_writes_listed_group_move result %0d (target 2)", result);
  if (result != 2) env.error($sformatf("move of a listed group ended with %0d", result));
  env.batch_stage(int'(TableGroupMap), SpentGroup, 128'(target), result);
  env.batch_commit(result, position, code, slverr);
  $display("RESULT shape_spent_writes_listed_group_batch result %0d code %0d (target 1 and 2)",
           result, code);
  if (slverr || result != 1 || code != 2)
    env.error($sformatf("batch move of a listed group ended with %0d, code %0d", result, code));
  env.drain(40_000);

  // MOVES THAT MEET THE RETURN
  // The group at 10 Gb/s with 1,500 B packets spends on every packet and waits
  // about 490 cycles. Each trial sends the move at an offset from the cycle at
  // which the model's bucket turns positive, so the command meets the return.
  shape_set(env, group_node, tu_model_pkg::OpenRateBps, FastRate, tu_model_pkg::OpenBurstBytes,
            Burst);
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));
  for (int n = 0; n < $size(RaceOffsets); n++)
    spent_race_trial(env, 1'b0, RaceOffsets[n], group_node, group_queue, EntriesDue);
  for (int n = 0; n < $size(RaceOffsets); n++)
    spent_race_trial(env, 1'b1, RaceOffsets[n], group_node, group_queue, EntriesDue);

  shape_open(env, subscriber_node);
  shape_open(env, group_node);
  shape_finish(env);
endtask
