// =============================================================================
// prt_cov_hook.cpp : coverage writer called from prt_cov_hook
// =============================================================================

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void prt_cov_write(const char* path) {
  Verilated::threadContextp()->coveragep()->write(path);
}
