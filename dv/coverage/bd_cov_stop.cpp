// Coverage kept through $stop

#include "verilated.h"
#include "verilated_cov.h"

// Write the coverage data of a run that stops on a failed check, then fail as Verilator
// would. Without this the data of every failing test is lost, and with it the paths that
// the known issues exercise.
void vl_stop(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (contextp->gotFinish()) return;
    contextp->coveragep()->write();
    vl_fatal(filename, linenum, hier, "Verilog $stop");
}
