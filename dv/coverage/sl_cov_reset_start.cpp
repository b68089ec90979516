// Coverage counts from the last clock of the first reset

#include <cstdio>

#include "verilated.h"
#include "verilated_cov.h"

namespace {
bool released = false;
unsigned long held_edges = 0;
}  // namespace

// A unit whose reset comes from a register leaves reset after the top level does, so the
// first release of any hooked reset ends the clearing for the whole model. Clearing after
// it could hide a point that the top level reached after its reset.
extern "C" void sl_cov_reset_held() {
  if (released) return;
  Verilated::threadContextp()->coveragep()->zero();
  held_edges++;
}

extern "C" void sl_cov_reset_released() {
  if (released) return;
  released = true;
  std::printf("coverage counted from time %llu, after %lu cleared edges of the first reset\n",
              static_cast<unsigned long long>(Verilated::threadContextp()->time()), held_edges);
}
