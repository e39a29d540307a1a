// Returns of shaped subscribers while nearly every slot brings an activation. Eight
// subscribers, one on each of ports 0 to 7, are held by their PIR with a
// 1,500 B burst and 64 B packets, so each spends on almost every packet and
// comes back a few hundred cycles later. In the second phase one beat per
// slot goes to a queue of ports 8 to 15 that has not been used for 16,384
// beats, so nearly every beat takes an empty queue to backlogged. The node
// scheduler may hold intake for one slot in four to let returns in, so the
// flood must still reach three beats in four slots.
localparam int ReturnNodes = 8;
localparam int ReturnPreload = 1200;  // 64 B packets queued per shaped subscriber
localparam longint ReturnFloodQueues = 16384;  // every class queue of ports 8 to 15
localparam int ReturnFloodStride = 7919;  // odd, so the beats visit every queue in turn
localparam longint ReturnActivationLead = 32;  // beat taken to activation, upper bound

// Cycles that activations and table commands at the node scheduler may add
// to one return, 6 for the return itself, for each return counted due and for
// each table command of the level.
function automatic longint return_channel_allowance(int returns_due, int commands);
  return 6 * (1 + longint'(returns_due) + longint'(commands));
endfunction

typedef struct {
  longint checked;
  longint over_plain;
  longint over_stated;
  longint worst;
  longint worst_plain_bound;
  longint worst_stated_slack;
  longint beats;
  longint cycles;
} return_tally_t;

// Queue of the n-th flood beat, on ports 8 to 15 under the reset tree map.
function automatic int return_flood_queue(longint n);
  int index = int'((n * ReturnFloodStride) % ReturnFloodQueues);
  int block = index >> 6;
  return (((block >> 3) * 16 + 8 + (block & 7)) << 6) + (index & 63);
endfunction

// Watches every departure of the shaped subscribers for the given cycles. A
// departure that follows a charge which surely spent the node in the block
// ends a wait, and is judged against the return lateness from the cycle at
// which the model's bucket turned positive.
task automatic return_watch(tu_env env, int nodes[ReturnNodes], longint cycles, bit flood,
                            ref longint flood_count, output return_tally_t tally);
  longint start = env.cycle;
  longint accepted_at[$];
  longint last_sent[ReturnNodes];
  longint wait_due[ReturnNodes];
  longint ended_due[ReturnNodes];
  longint ended_at[ReturnNodes];
  longint accepted_start = env.accepted;

  tally = '{default: 0};
  tally.worst_stated_slack = 1 << 30;
  foreach (nodes[i]) begin
    last_sent[i] = env.model.shaper.sent_packets[nodes[i]];
    wait_due[i] = -1;
    ended_due[i] = -1;
    ended_at[i] = -1;
  end

  while (env.cycle < start + cycles) begin
    if (flood)
      while (env.directed.size() < 4) void'(env.post(return_flood_queue(flood_count++), 64));
    @(env.sampled);
    accepted_at.push_back(env.accepted);

    foreach (nodes[i]) begin
      int node = nodes[i];
      longint departure;
      if (env.model.shaper.sent_packets[node] == last_sent[i]) continue;
      last_sent[i] = env.model.shaper.sent_packets[node];
      departure = env.model.shaper.charged_at[node];

      if (wait_due[i] >= 0) begin
        longint due = wait_due[i];
        longint step_start = due - tu_model_pkg::StepCycles;
        longint lateness = departure - due;
        int pending = 1;
        longint first = step_start - ReturnActivationLead - start;
        longint activations;
        longint plain_bound;
        longint stated_bound;

        // Returns of the other nodes due by then and possibly not yet made.
        foreach (nodes[j]) begin
          if (j == i) continue;
          if (wait_due[j] >= 0 && wait_due[j] <= due) pending++;
          else if (ended_due[j] >= 0 && ended_due[j] <= due && ended_at[j] > step_start) pending++;
        end
        if (first < 0) first = 0;
        activations = accepted_at[accepted_at.size()-1] - accepted_at[first];
        plain_bound = shape_return_lateness(pending) + ShapePickCycles;
        stated_bound = plain_bound + return_channel_allowance(pending, 0);

        tally.checked++;
        if (lateness > tally.worst) begin
          tally.worst = lateness;
          tally.worst_plain_bound = plain_bound;
        end
        if (lateness > plain_bound) tally.over_plain++;
        if (stated_bound - lateness < tally.worst_stated_slack)
          tally.worst_stated_slack = stated_bound - lateness;
        if (lateness > stated_bound) begin
          tally.over_stated++;
          env.error($sformatf(
                    "%s left %0d cycles after its refill, limit %0d with %0d returns due and %0d beats taken",
                    env.model.shaper.node_name(node), lateness, stated_bound, pending,
                    activations));
        end
        ended_due[i] = due;
        ended_at[i] = departure;
      end

      wait_due[i] = -1;
      if (env.model.shaper.charged_to[node] <=
          -env.model.shaper.pir_rate[node] * real'(tu_model_pkg::StepCycles) &&
          env.model.shaper.written[node] + tu_model_pkg::RewriteCycles < departure)
        wait_due[i] = env.model.shaper.pir_positive[node];
    end
  end
  tally.beats = env.accepted - accepted_start;
  tally.cycles = env.cycle - start;
endtask

function automatic void return_report(string phase, return_tally_t tally);
  $display("RESULT shape_return_activations_%s %0d returns, worst %0d cycles after the refill (bound without the channel allowance %0d), %0d beyond that bound, %0d beyond the stated bound, least slack to it %0d, %.3f beats taken per slot", phase, tally.checked, tally.worst,
           tally.worst_plain_bound, tally.over_plain, tally.over_stated, tally.worst_stated_slack,
           2.0 * real'(tally.beats) / real'(tally.cycles));
endfunction

task automatic test_shape_return_activations(tu_env env);
  localparam longint QuietCycles = 16_000;
  localparam longint FloodCycles = 100_000;
  localparam longint MinReturns = 500;  // the stimulus made returns at all
  int nodes[ReturnNodes];
  return_tally_t quiet;
  return_tally_t flooded;
  longint flood_count = 0;

  shape_start(env, 500_000);
  env.model.expect_drain = 1'b1;
  foreach (nodes[i]) begin
    nodes[i] = env.model.shaper.subscriber_node(8 * i);
    shape_set(env, nodes[i], tu_model_pkg::OpenRateBps, 0.6e9 + 0.1e9 * real'(i),
              tu_model_pkg::OpenBurstBytes, 1500);
  end
  env.wait_cycles(int'(tu_model_pkg::RewriteCycles));

  // QUIET PHASE WHILE THE BACKLOG IS QUEUED
  for (int n = 0; n < ReturnPreload; n++)
    foreach (nodes[i]) void'(env.post(64 * i, MinPacketBytes));
  return_watch(env, nodes, QuietCycles, 1'b0, flood_count, quiet);
  env.wait_posted();
  return_report("quiet", quiet);

  // ONE ACTIVATION PER SLOT
  // Each subscriber stays backlogged, so over the flood it must also keep its
  // PIR within the 1% of the shaping target.
  foreach (nodes[i]) env.model.shaper.measure_node(nodes[i], env.cycle, ShapeSkip, 1'b1);
  return_watch(env, nodes, FloodCycles, 1'b1, flood_count, flooded);
  return_report("flood", flooded);
  foreach (nodes[i])
    void'(shape_judge(env, $sformatf("return_activations_subscriber_%0d", 8 * i), nodes[i],
                      0.6e9 + 0.1e9 * real'(i)));
  $display("RESULT shape_return_activations_backlog %0d descriptors held after %0d flood beats",
           env.model.queued(), flood_count);
  foreach (nodes[i])
    if (env.model.queue_backlog(64 * i) == 0)
      env.error($sformatf("shaped subscriber %0d ran dry during the flood", 8 * i));
  if (2.0 * real'(flooded.beats) / real'(flooded.cycles) < 0.75)
    env.error($sformatf("%0d beats over %0d cycles of flood, under three in four slots",
                        flooded.beats, flooded.cycles));
  if (flooded.checked < MinReturns)
    env.error($sformatf("only %0d returns during the flood, expected %0d or more",
                        flooded.checked, MinReturns));

  foreach (nodes[i]) shape_open(env, nodes[i]);
  shape_finish(env);
endtask
