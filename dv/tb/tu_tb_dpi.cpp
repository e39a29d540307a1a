#include <cstdio>
#include <cstdlib>

#include "verilated.h"

// Assertion failures and $error calls counted by the simulator.
extern "C" int tu_tb_error_count() { return Verilated::threadContextp()->errorCount(); }

// The generated main() always returns 0, so a failing run leaves through here.
extern "C" void tu_tb_exit(int status) {
  std::fflush(stdout);
  Verilated::runFlushCallbacks();
  std::exit(status);
}
