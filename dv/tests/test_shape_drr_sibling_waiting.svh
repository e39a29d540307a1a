// Two unshaped DRR siblings of a subscriber that waits for its PIR bucket,
// all three in the committed list of group 6 on port 6. Subscriber 48 sends
// 9,216 B packets under a 15 Gb/s PIR, and subscribers 49 and 50 send 64 B
// packets with node quanta of 10,000 and 30,000 B. The MAC of port 6 takes
// 16 B per cycle, half of what the intake can feed, so every queue stays
// backlogged.
//
// In the first phase subscriber 48 has a node quantum of 60,000 B and a
// 32,768 B burst. By quanta it would take 60% of the port, so its PIR holds
// it back, and the shaping rule sets its rate. The DRR rule sets only the
// 1:3 of the two backlogged siblings. The interface fixes no other share, so
// the share of the light sibling is recorded and held to its quantum share
// as a floor. In the second phase its quantum is 10,000 B, which gives it a
// fifth of the charged bytes, below its PIR, and its burst is 10,000 B, just
// above the refill over both siblings' turns. Each packet still leaves its
// bucket below one packet, so it keeps waiting for the bucket in its turns,
// but the DRR rule now sets all three shares, 1:1:3.
localparam int SiblingPort = 6;
localparam int SiblingDrainBytes = 16;  // per cycle
localparam int SiblingPool = 32_768;  // close to the MAC, so the bytes out follow its rate
localparam int SiblingShaped = 48;
localparam int SiblingLight = 49;
localparam int SiblingHeavy = 50;
localparam real SiblingShapedRate = 15.0e9;
localparam int SiblingLightQuantum = 10_000;
localparam int SiblingHeavyQuantum = 30_000;
localparam longint SiblingWindowBytes = 2_000_000;  // of the light sibling

typedef struct {
  real shaped;  // shares of the charged bytes
  real light;
  real heavy;
  real ratio;  // heavy over light
  real rate;  // shaped node over its PIR
} sibling_figures_t;

function automatic longint sibling_charged(tu_env env, int queue_id);
  return env.model.bytes_out(queue_id) + env.model.overhead * env.model.packets_out(queue_id);
endfunction

// Sets the shaped node's quantum and burst, lets the change settle and
// measures one window of the light sibling's bytes.
task automatic sibling_phase(tu_env env, string name, int shaped_quantum, int shaped_burst,
                             output sibling_figures_t figures);
  int shaped_node = env.model.shaper.subscriber_node(SiblingShaped);
  int queues[3] = '{8 * SiblingShaped, 8 * SiblingLight, 8 * SiblingHeavy};
  shape_feed_q_t feeds;
  longint charged[3];
  longint total = 0;
  real turns_cycles;
  real burst_cycles;
  real port_load;

  shape_node_quantum(env, SiblingShaped, shaped_quantum);
  shape_set(env, shaped_node, tu_model_pkg::OpenRateBps, SiblingShapedRate,
            tu_model_pkg::OpenBurstBytes, shaped_burst);
  feeds.push_back(shape_feed_of(queues[0], ShapeLenJumbo, SiblingShapedRate));
  feeds.push_back(shape_feed_of(queues[1], ShapeLen64, 100.0e9));
  feeds.push_back(shape_feed_of(queues[2], ShapeLen64, 100.0e9));

  // The burst must outlast the turns of both siblings at the port rate, or
  // the shaped node loses refill at its cap while it waits.
  turns_cycles = real'(SiblingLightQuantum + SiblingHeavyQuantum) /
      real'(longint'(MinPacketBytes) + env.model.overhead) * real'(MinPacketBytes) /
      real'(SiblingDrainBytes);
  burst_cycles = real'(shaped_burst) / tu_model_pkg::bytes_per_cycle(SiblingShapedRate);
  $display("RESULT shape_drr_sibling_waiting_%s_turns sibling turns %.0f cycles at the port rate, burst %.0f cycles at the PIR", name, turns_cycles, burst_cycles);
  if (burst_cycles < turns_cycles)
    env.error($sformatf("%s: the burst lasts %.0f cycles, under the siblings' turns", name,
                        burst_cycles));

  // WINDOW
  shape_keep(env, feeds, tu_model_pkg::RewriteCycles + 20_000);
  env.model.window_start();
  env.model.shaper.measure_node(shaped_node, env.cycle, ShapeSkip, 1'b1);
  while (env.model.bytes_out(queues[1]) < SiblingWindowBytes) shape_keep(env, feeds, 1024);
  foreach (queues[i]) policy_expect_backlogged(env, queues[i]);

  // FIGURES
  // Shares are taken in charged bytes, length plus overhead, as DRR counts them.
  foreach (queues[i]) begin
    charged[i] = sibling_charged(env, queues[i]);
    total += charged[i];
  end
  figures.shaped = real'(charged[0]) / real'(total);
  figures.light = real'(charged[1]) / real'(total);
  figures.heavy = real'(charged[2]) / real'(total);
  figures.ratio = real'(charged[2]) / real'(charged[1]);
  figures.rate = env.model.shaper.rate(shaped_node) /
      tu_model_pkg::bytes_per_cycle(SiblingShapedRate);
  port_load = real'(env.model.port_bytes(SiblingPort)) / real'(env.model.window_cycles()) /
      real'(SiblingDrainBytes);
  $display("RESULT shape_drr_sibling_waiting_%s shares of the charged bytes: shaped %.4f, light %.4f, heavy %.4f, heavy over light %.4f (target 3.00 within 1%%), shaped at %.4f of its PIR, port at %.4f of its MAC over %0d cycles", name, figures.shaped, figures.light, figures.heavy, figures.ratio,
           figures.rate, port_load, env.model.window_cycles());
  if (figures.ratio < 2.97 || figures.ratio > 3.03)
    env.error($sformatf("%s: sibling share %.4f is not within 1%% of 3", name, figures.ratio));
endtask

task automatic test_shape_drr_sibling_waiting(tu_env env);
  sibling_figures_t held;
  sibling_figures_t shared;
  real quantum_share;

  env.set_cycle_limit(3_000_000);
  for (int p = 0; p < NumPorts; p++) begin
    env.set_pool(p, 262_144);
    env.set_drain(p, 64, 1);
  end
  env.set_pool(SiblingPort, SiblingPool);
  env.set_drain(SiblingPort, SiblingDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  shape_node_quantum(env, SiblingLight, SiblingLightQuantum);
  shape_node_quantum(env, SiblingHeavy, SiblingHeavyQuantum);

  // HELD BY ITS PIR
  sibling_phase(env, "held", 60_000, 32_768, held);
  quantum_share = real'(SiblingLightQuantum) / real'(60_000 + SiblingLightQuantum +
                                                     SiblingHeavyQuantum);
  if (held.rate < 1.0 - ShapeTolerance || held.rate > 1.0 + ShapeTolerance)
    env.error($sformatf("held: shaped node at %.4f of its PIR", held.rate));
  if (held.light < quantum_share)
    env.error($sformatf("held: light sibling got %.4f of the port, under its quantum share %.4f",
                        held.light, quantum_share));

  // HELD BY DRR
  // A fifth of the charged bytes is about 12.7 Gb/s here, under the PIR.
  sibling_phase(env, "shared", SiblingLightQuantum, 10_000, shared);
  quantum_share = real'(SiblingLightQuantum) / real'(3 * SiblingLightQuantum +
                                                     SiblingHeavyQuantum);
  if (shared.rate > 1.0 + ShapeTolerance)
    env.error($sformatf("shared: shaped node at %.4f of its PIR", shared.rate));
  if (shared.shaped / shared.light < 1.0 - ShapeTolerance ||
      shared.shaped / shared.light > 1.0 + ShapeTolerance)
    env.error($sformatf("shared: shaped node over light sibling %.4f, not within 1%% of 1",
                        shared.shaped / shared.light));
  $display("RESULT shape_drr_sibling_waiting_shared_ratio shaped over light %.4f (target 1.00 within 1%%), quantum share %.4f", shared.shaped / shared.light, quantum_share);

  env.traffic_stop();
  shape_open(env, env.model.shaper.subscriber_node(SiblingShaped));
  env.drain(400_000);
endtask
