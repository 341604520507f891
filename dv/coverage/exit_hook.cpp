// Coverage write ahead of the C library exit()

#include "verilated.h"
#include "verilated_cov.h"

extern "C" void __real_exit(int status);

// Some testbenches end through exit() imported by DPI, which skips the write
// that the generated main makes after $finish. Linked with --wrap=exit, so we
// write the data here and then leave as asked.
extern "C" void __wrap_exit(int status) {
    if (VerilatedContext* context = Verilated::threadContextp()) {
        context->coveragep()->write();
    }
    __real_exit(status);
}
