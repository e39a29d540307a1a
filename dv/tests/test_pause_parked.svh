// Pauses that park subscribers, on port 3 with a MAC at 32 B per cycle.
// Subscribers 24 and 26 hold only class 2 when it is paused, so both park.
// New class 0 and strict class 7 work for subscriber 24 must then leave
// during the pause, and both must drain their class 2 at the release. Then
// class 7 is paused while subscribers 24 and 25 stay backlogged in class 0
// with equal node quanta. Subscriber 24 must not keep the port for its
// paused strict work, so the two share 1:1, and its strict packets must leave
// within the strict bound of the release.
localparam int ParkPort = 3;
localparam int ParkFirst = 24;  // holds the strict class 7
localparam int ParkSibling = 25;
localparam int ParkSecond = 26;
localparam int ParkDrainBytes = 32;
localparam int ParkMaxPacketCycles = (MaxPacketBytes + ParkDrainBytes - 1) / ParkDrainBytes;

task automatic test_pause_parked(tu_env env);
  localparam int PausedClass = 2;
  localparam int StrictClass = 7;
  localparam int ParkedPackets = 20;
  localparam int PauseCycles = 20_000;
  localparam int StrictPackets = 10;
  localparam int ShareCycles = 300_000;
  localparam real ShareTolerance = 0.01;
  localparam bit [127:0] StrictClassEntry = (128'(1) << 17) | 128'(1536);
  bit [31:0] parked[$];
  bit [31:0] strict[$];
  bit [31:0] bulk_handle;
  bit [31:0] strict_handle;
  longint post_cycle;
  longint release_cycle;
  longint bound;
  longint latest = 0;
  longint first_bytes;
  longint sibling_bytes;
  real ratio;
  int result;

  env.set_cycle_limit(1_000_000);
  env.set_pool(ParkPort, 32_768);
  env.set_drain(ParkPort, ParkDrainBytes, 1);
  env.start();
  env.model.expect_drain = 1'b1;
  env.table_write(int'(TableClass), 8 * ParkFirst + StrictClass, StrictClassEntry, result);
  if (result != 0) env.error($sformatf("class write ended with result %0d", result));

  // TWO SUBSCRIBERS PARKED
  env.set_pause(ParkPort, PausedClass, 1'b1);
  env.wait_cycles(100);
  for (int i = 0; i < ParkedPackets; i++) begin
    parked.push_back(env.post(8 * ParkFirst + PausedClass, 1500));
    parked.push_back(env.post(8 * ParkSecond + PausedClass, 1500));
  end
  env.wait_posted();
  env.wait_cycles(2000);

  // NEW WORK IN UNPAUSED CLASSES
  // A bulk packet has no bound of its own, so it must leave before the
  // release, while the strict one has the strict bound.
  post_cycle = env.cycle;
  bulk_handle = env.post(8 * ParkFirst, MinPacketBytes);
  strict_handle = env.post(8 * ParkFirst + StrictClass, MinPacketBytes);
  env.wait_cycles(PauseCycles);
  release_cycle = env.cycle;
  if (!env.outcomes.exists(bulk_handle))
    env.error("class 0 packet of a parked subscriber waited for the release");
  else
    $display("RESULT pause_parked_bulk class 0 packet left %0d cycles after its post",
             env.outcomes[bulk_handle].cycle - post_cycle);
  bound = longint'(ParkMaxPacketCycles) + 48;
  if (!env.outcomes.exists(strict_handle)) begin
    env.error("strict packet of a parked subscriber waited for the release");
  end else begin
    $display("RESULT pause_parked_strict strict packet left %0d cycles after its post (bound %0d)",
             env.outcomes[strict_handle].cycle - post_cycle, bound);
    if (env.outcomes[strict_handle].cycle - post_cycle > bound)
      env.error($sformatf("strict packet waited %0d cycles",
                          env.outcomes[strict_handle].cycle - post_cycle));
  end

  // RELEASE DRAINS BOTH
  env.set_pause(ParkPort, PausedClass, 1'b0);
  env.drain(100_000);
  foreach (parked[i])
    if (env.outcomes.exists(parked[i]) && env.outcomes[parked[i]].cycle > latest)
      latest = env.outcomes[parked[i]].cycle;
  $display("RESULT pause_parked_release both parked subscribers drained %0d cycles after it",
           latest - release_cycle);

  // PAUSED STRICT CLASS WITH BULK BACKLOG
  env.set_pause(ParkPort, StrictClass, 1'b1);
  env.wait_cycles(100);
  for (int i = 0; i < StrictPackets; i++)
    strict.push_back(env.post(8 * ParkFirst + StrictClass, MinPacketBytes));
  park_top_up(env);
  env.wait_cycles(2000);
  env.model.window_start();
  for (int n = 0; n < ShareCycles / 64; n++) begin
    park_top_up(env);
    env.wait_cycles(64);
  end
  first_bytes = env.model.bytes_out(8 * ParkFirst);
  sibling_bytes = env.model.bytes_out(8 * ParkSibling);
  ratio = sibling_bytes == 0 ? 0.0 : real'(first_bytes) / real'(sibling_bytes);
  $display("RESULT pause_parked_share %.4f (target 1.00 within 1%%), %0d and %0d B", ratio,
           first_bytes, sibling_bytes);
  if (ratio < 1.0 - ShareTolerance || ratio > 1.0 + ShareTolerance)
    env.error($sformatf("bulk share %.4f while the strict class is paused", ratio));
  if (env.model.empties(8 * ParkFirst) + env.model.empties(8 * ParkSibling) != 0)
    env.error("a bulk queue emptied in the share window");

  // STRICT RELEASE
  // Bound: one maximum packet at the port rate, the strict backlog itself
  // and 48 cycles.
  env.set_pause(ParkPort, StrictClass, 1'b0);
  release_cycle = env.cycle;
  bound = longint'(ParkMaxPacketCycles) + longint'(StrictPackets * MinPacketBytes) /
      longint'(ParkDrainBytes) + 48;
  env.wait_cycles(int'(bound) + 16);
  latest = 0;
  foreach (strict[i]) begin
    if (!env.outcomes.exists(strict[i])) latest = -1;
    else if (latest >= 0 && env.outcomes[strict[i]].cycle > latest)
      latest = env.outcomes[strict[i]].cycle;
  end
  if (latest < 0) env.error("strict packets left after the strict bound of the release");
  else
    $display("RESULT pause_parked_strict_release last strict packet %0d cycles after the release",
             latest - release_cycle, " (bound %0d)", bound);
  if (latest - release_cycle > bound)
    env.error($sformatf("last strict packet %0d cycles after the release, bound %0d",
                        latest - release_cycle, bound));
  env.drain(200_000);
endtask

// Keeps the class 0 queues of subscribers 24 and 25 backlogged with 1,500 B.
task automatic park_top_up(tu_env env);
  int queues[2] = '{8 * ParkFirst, 8 * ParkSibling};
  foreach (queues[i])
    for (longint n = env.model.queue_backlog(queues[i]); n < 24; n++)
      void'(env.post(queues[i], 1500));
endtask
