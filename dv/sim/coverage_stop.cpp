// ============================================================================
// coverage_stop.cpp : write coverage before a failing run stops
// ============================================================================

#include "verilated.h"
#include "verilated_cov.h"

// The runtime's own $stop and $fatal handler aborts without writing the
// coverage file, so a run that fails would count for nothing. Coverage builds
// define VL_USER_STOP and take this handler, which writes the file and then
// stops the run as the runtime does.
void vl_stop(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (contextp->gotFinish() && !contextp->executingFinal()) return;
    contextp->coveragep()->write();
    vl_fatal(filename, linenum, hier, "Verilog $stop");
}
