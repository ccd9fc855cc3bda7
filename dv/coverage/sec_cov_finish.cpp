// $finish hook for coverage builds

#include <cstdlib>

#include "verilated.h"

// The generated main writes coverage.dat into the working directory, where
// tests running side by side would overwrite each other. We take the file
// name from SEC_COVERAGE_FILE at $finish, before the main loop writes it.
void vl_finish(const char* filename, int linenum, const char* hier) VL_MT_UNSAFE {
    (void)hier;
    VL_PRINTF("- %s:%d: Verilog $finish\n", filename, linenum);
    VerilatedContext* const contextp = Verilated::threadContextp();
    const char* const coverage_file = std::getenv("SEC_COVERAGE_FILE");
    if (coverage_file && *coverage_file) contextp->coverageFilename(coverage_file);
    contextp->gotFinish(true);
}
