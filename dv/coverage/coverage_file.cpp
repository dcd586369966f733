#include "verilated.h"
#include "verilated_cov.h"

#include <cstdlib>
#include <string>
#include <unistd.h>

// Each run writes its own file under DMI_COVERAGE_DIR, unless +verilator+coverage+file+ names one
static void name_coverage_file() {
    const char* const dir = std::getenv("DMI_COVERAGE_DIR");
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (dir && *dir && contextp->coverageFilename() == "coverage.dat") {
        contextp->coverageFilename(std::string{dir} + "/" + std::to_string(::getpid()) + ".dat");
    }
}

void vl_finish(const char* filename, int linenum, const char* hier) {
    (void)hier;
    VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
    name_coverage_file();
    Verilated::threadContextp()->gotFinish(true);
}

// A failing test stops on $fatal, and vl_fatal exits before main() writes the coverage data.
// Write it here first, so that failing tests are measured too.
void vl_stop(const char* filename, int linenum, const char* hier) {
    VerilatedContext* const contextp = Verilated::threadContextp();
    if (contextp->gotFinish() && !contextp->executingFinal()) return;
    name_coverage_file();
    contextp->coveragep()->write();
    contextp->gotError(true);
    contextp->gotFinish(true);
    if (contextp->fatalOnError()) vl_fatal(filename, linenum, hier, "Verilog $stop");
    VL_PRINTF("%%Error: %s:%d: Verilog $stop\n", filename, linenum);
    Verilated::runFlushCallbacks();
}
