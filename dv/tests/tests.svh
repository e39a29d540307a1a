`include "test_smoke.svh"
`include "test_random.svh"
`include "test_throughput.svh"
`include "test_drops.svh"
`include "test_one_queue_line_rate.svh"
`include "test_credit.svh"
`include "test_pause_burst.svh"
`include "test_reset_mid_traffic.svh"
`include "test_first_cycle.svh"

task automatic run_test(string name, tu_env env);
  case (name)
    "smoke": test_smoke(env);
    "random": test_random(env);
    "throughput": test_throughput(env);
    "drops": test_drops(env);
    "one_queue_line_rate": test_one_queue_line_rate(env);
    "credit": test_credit(env);
    "pause_burst": test_pause_burst(env);
    "reset_mid_traffic": test_reset_mid_traffic(env);
    "first_cycle": test_first_cycle(env);
    default: env.error($sformatf("no test named %s", name));
  endcase
endtask
