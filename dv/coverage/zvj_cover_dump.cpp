#include "verilated.h"
#include "verilated_cov.h"

// Several units may carry the dump module in one model, and all their final
// blocks run in the same final() call, so the first one writes the file.
extern "C" void zvj_cover_dump_write() {
  static bool written = false;
  if (written) return;
  written = true;
  Verilated::threadContextp()->coveragep()->write();
}
