// Commits of a group-map entry while the group's subscribers spend their PIR
// buckets and come back from the wheel, so that returns fall due inside the
// commits. Six subscribers of group 20 send 64 B packets under PIRs of 400 to
// 600 Mb/s with a 1,500 B burst, so that their returns do not fall in step,
// and the batch rewrites the group's map entry with a
// class entry ahead of it and a node entry behind it. The group keeps its
// port, since a move of a group that holds descriptors is the subject of
// group_move_waiting. A check that passes must be followed by its write, so
// every batch is written whole or not at all and result 2 never comes. The
// last commits add an activation of an idle subscriber of the group just
// before the commit.
localparam int GroupReturnsGroup = 20;
localparam int GroupReturnsFirstSubscriber = 160;
localparam int GroupReturnsShaped = 6;
localparam int GroupReturnsActivated = 166;  // idle subscriber of the group
localparam int GroupReturnsProbeQueue = 30_000;  // idle queue whose class entry is batched
localparam int GroupReturnsProbeNode = 170;  // idle subscriber whose node entry is batched

typedef struct {
  int committed;
  int applied;
  int refused;
  int partial;
  int decided_free;  // commits the model expected to be written whole
  int decided_busy;  // commits the model expected to be refused at the group map
  int returns_inside;  // commits with a return due between the write and the end
} group_returns_count_t;

task automatic test_batch_group_returns(tu_env env);
  localparam int Port = 4;  // of group 20 after reset
  localparam int ReturnCommits = 160;
  localparam int ActivationCommits = 40;
  localparam int MinReturnsInside = 40;
  localparam int MinDecidedFree = 20;
  localparam real ShapedRate = 400.0e6;  // and 40 Mb/s more for each next subscriber
  localparam real RateStep = 40.0e6;
  localparam int Burst = 1500;
  bit [127:0] current[3];
  group_returns_count_t count = '{default: 0};

  env.set_cycle_limit(3_000_000);
  env.set_pool(Port, 65_536);
  env.start();
  env.model.expect_drain = 1'b1;

  // SHAPED SUBSCRIBERS OF THE GROUP
  for (int i = 0; i < GroupReturnsShaped; i++)
    shape_set(env, env.model.shaper.subscriber_node(GroupReturnsFirstSubscriber + i),
              tu_model_pkg::OpenRateBps, ShapedRate + RateStep * real'(i),
              tu_model_pkg::OpenBurstBytes, Burst);
  current[0] = 128'd1536;
  current[1] = 128'(Port);
  current[2] = 128'd16384;

  // BACKGROUND LOAD ON EVERY PORT
  env.traffic(1, 6, 2048, 8191, LenMix);
  for (int round = 0; round < 40; round++) begin
    group_returns_top_up(env);
    env.wait_cycles(100);
  end

  // COMMITS WITH RETURNS DUE
  for (int i = 0; i < ReturnCommits; i++) begin
    group_returns_top_up(env);
    env.wait_cycles(env.rand_range(0, 400));
    group_returns_commit(env, i, -1, current, count);
  end

  // COMMITS WITH AN ACTIVATION JUST AHEAD
  for (int i = 0; i < ActivationCommits; i++) begin
    group_returns_top_up(env);
    env.wait_cycles(env.rand_range(0, 400));
    group_returns_commit(env, ReturnCommits + i, env.rand_range(0, 40), current, count);
  end

  $display("RESULT batch_group_returns %0d commits: %0d written, %0d refused, %0d with result 2 ",
           count.committed, count.applied, count.refused, count.partial, "(target 0)");
  $display("RESULT batch_group_returns_model %0d decided written, %0d decided refused, ",
           count.decided_free, count.decided_busy, "%0d open to both",
           count.committed - count.decided_free - count.decided_busy);
  $display("RESULT batch_group_returns_due %0d commits with a return due inside (target %0d or more)",
           count.returns_inside, MinReturnsInside);
  if (count.returns_inside < MinReturnsInside)
    env.error($sformatf("only %0d commits met a return due inside them", count.returns_inside));
  if (count.decided_free < MinDecidedFree)
    env.error($sformatf("only %0d commits found every backlogged subscriber on the wheel",
                        count.decided_free));

  env.traffic_stop();
  batch_expect_entry(env, int'(TableClass), GroupReturnsProbeQueue, current[0], "the last commit");
  batch_expect_entry(env, int'(TableSubscriberNode), GroupReturnsProbeNode, current[2],
                     "the last commit");
  for (int i = 0; i < GroupReturnsShaped; i++)
    shape_open(env, env.model.shaper.subscriber_node(GroupReturnsFirstSubscriber + i));
  env.drain(200_000);
endtask

task automatic group_returns_top_up(tu_env env);
  for (int i = 0; i < GroupReturnsShaped; i++)
    policy_top_up(env, 8 * (GroupReturnsFirstSubscriber + i), 4, MinPacketBytes);
endtask

// Stages the three entries, commits them and reads them back. With an
// activation delay of zero or more, one packet for the idle subscriber is
// taken that many cycles before the BATCH_CMD write.
task automatic group_returns_commit(tu_env env, int number, int activation_delay,
                                    ref bit [127:0] current[3], ref group_returns_count_t count);
  bit [127:0] wanted[3];
  int result;
  int position;
  int code;
  bit slverr;
  bit due_inside = 1'b0;
  int allowed;

  wanted[0] = current[0] == 128'd1536 ? 128'd3000 : 128'd1536;
  wanted[1] = current[1];
  wanted[2] = current[2] == 128'd16384 ? 128'd20000 : 128'd16384;
  env.batch_stage(int'(TableClass), GroupReturnsProbeQueue, wanted[0], result);
  env.batch_stage(int'(TableGroupMap), GroupReturnsGroup, wanted[1], result);
  env.batch_stage(int'(TableSubscriberNode), GroupReturnsProbeNode, wanted[2], result);
  if (activation_delay >= 0) begin
    env.send(8 * GroupReturnsActivated, MinPacketBytes);
    env.wait_cycles(activation_delay);
  end

  env.batch_commit(result, position, code, slverr);
  if (slverr) begin
    env.error($sformatf("commit %0d completed with an error", number));
    return;
  end
  count.committed++;
  allowed = env.model.stats.last_allowed.size();
  if (result == int'(tu_model_pkg::BatchApplied)) count.applied++;
  else if (result == int'(tu_model_pkg::BatchRefused)) count.refused++;
  else begin
    count.partial++;
    $display("commit %0d stopped at entry %0d with code %0d", number, position, code);
  end
  if (allowed == 1 && env.model.stats.last_allowed[0].result == int'(tu_model_pkg::BatchApplied))
    count.decided_free++;
  if (allowed == 1 && env.model.stats.last_allowed[0].result == int'(tu_model_pkg::BatchRefused))
    count.decided_busy++;
  for (int i = 0; i < GroupReturnsShaped; i++) begin
    longint due = env.model.shaper.pir_positive[GroupReturnsFirstSubscriber+i];
    if (due >= env.model.stats.commit_span.first && due <= env.model.stats.commit_span.last)
      due_inside = 1'b1;
  end
  if (due_inside) count.returns_inside++;

  // Dues of the subscribers from the BATCH_CMD write, for a commit that the
  // model had decided otherwise.
  if (allowed == 1 && result != env.model.stats.last_allowed[0].result) begin
    string dues = "";
    for (int i = 0; i < GroupReturnsShaped; i++)
      dues = {dues, $sformatf(" %0d", env.model.shaper.pir_positive[GroupReturnsFirstSubscriber+i] -
                              env.model.stats.commit_span.first)};
    $display("commit %0d ended with result %0d, %0d cycles long, subscriber dues at%s", number,
             result, env.model.stats.commit_span.last - env.model.stats.commit_span.first, dues);
  end

  // ALL OR NOTHING
  for (int i = 0; i < 3; i++)
    if (result == int'(tu_model_pkg::BatchApplied) ||
        result == int'(tu_model_pkg::BatchPartial) && i < position)
      current[i] = wanted[i];
  batch_expect_entry(env, int'(TableClass), GroupReturnsProbeQueue, current[0], $sformatf(
                     "commit %0d with result %0d", number, result));
  batch_expect_entry(env, int'(TableGroupMap), GroupReturnsGroup, current[1], $sformatf(
                     "commit %0d with result %0d", number, result));
  batch_expect_entry(env, int'(TableSubscriberNode), GroupReturnsProbeNode, current[2], $sformatf(
                     "commit %0d with result %0d", number, result));
endtask
