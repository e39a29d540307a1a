task automatic test_credit(tu_env env);
  localparam int StarvedPort = 3;
  localparam int StarvedQueue = 192;  // subscriber 24 class 0, port 3
  localparam int OtherQueue = 256;  // port 4
  localparam int SaturatedPort = 5;
  localparam int Latency = 40;
  localparam int Jumbos = 8;
  localparam int Minimums = 40;
  localparam int JumboGap = MaxPacketBytes / 32 + Latency;  // drain time plus return latency
  bit [31:0] jumbo[$];
  bit [31:0] minimum[$];
  bit [31:0] data;
  bit slverr;
  longint last_small = 0;

  env.set_cycle_limit(200_000);
  env.set_pool(StarvedPort, MaxPacketBytes);
  env.set_drain(StarvedPort, 32, 1);
  env.set_credit_latency(Latency);
  env.start();

  // RETURN IN THE FIRST READY CYCLE
  if (env.first_ready_cycle < 0 || env.first_return_cycle != env.first_ready_cycle)
    env.error($sformatf("first credit return taken in cycle %0d, credit_ready_o first high in %0d",
                        env.first_return_cycle, env.first_ready_cycle));

  // STARVATION AND RETURN
  // The pool covers one jumbo, so each waits for the return of the one before.
  for (int i = 0; i < Jumbos; i++) jumbo.push_back(env.post(StarvedQueue, MaxPacketBytes));
  for (int i = 0; i < Minimums; i++) minimum.push_back(env.post(OtherQueue, MinPacketBytes));
  env.wait_posted();
  env.drain(50_000);

  foreach (minimum[i]) begin
    if (env.outcomes.exists(minimum[i]) && env.outcomes[minimum[i]].cycle > last_small)
      last_small = env.outcomes[minimum[i]].cycle;
  end
  for (int i = 1; i < Jumbos; i++) begin
    longint gap;
    if (!env.outcomes.exists(jumbo[i]) || !env.outcomes.exists(jumbo[i-1])) continue;
    gap = env.outcomes[jumbo[i]].cycle - env.outcomes[jumbo[i-1]].cycle;
    if (gap < longint'(JumboGap))
      env.error($sformatf("jumbo %0d left %0d cycles after the one before", i, gap));
  end
  if (env.outcomes.exists(jumbo[1]) && last_small > env.outcomes[jumbo[1]].cycle)
    env.error("port 4 waited behind the credit of port 3");

  // SATURATION AND W1C
  env.reg_read(env.reg_error, data, slverr);
  if (slverr || data != 0) env.error($sformatf("ERROR reads %h before saturation", data));
  for (int i = 0; i < 16; i++) env.credit_return(SaturatedPort, CreditReturnMax);
  env.wait_cycles(100);
  if (!env.credit_saturated[SaturatedPort]) env.error("returns did not reach the counter limit");
  env.reg_read(env.reg_error, data, slverr);
  if (slverr || data != 32'(1) << SaturatedPort)
    env.error($sformatf("ERROR reads %h after saturating port %0d", data, SaturatedPort));
  env.reg_write(env.reg_error, 32'h0, slverr);
  env.reg_read(env.reg_error, data, slverr);
  if (data != 32'(1) << SaturatedPort) env.error($sformatf("ERROR reads %h after writing 0", data));
  env.reg_write(env.reg_error, 32'(1) << SaturatedPort, slverr);
  env.reg_read(env.reg_error, data, slverr);
  if (data != 0) env.error($sformatf("ERROR reads %h after the W1C write", data));

  // SATURATED PORT STILL SENDS
  for (int i = 0; i < 4; i++) void'(env.post(SaturatedPort * 64, 1500));
  env.wait_posted();
  env.drain(10_000);
endtask
