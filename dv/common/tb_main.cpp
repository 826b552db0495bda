#include <memory>

#include "verilated.h"

#define WBL_QUOTE(name) #name
#define WBL_HEADER(name) WBL_QUOTE(name.h)
#include WBL_HEADER(WBL_MODEL)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);
    const std::unique_ptr<WBL_MODEL> topp{new WBL_MODEL{contextp.get(), ""}};

    // time slots of the run, the scale for a plausible count
    uint64_t slots = 0;
#if VM_COVERAGE
    VL_COVER_INSERT(contextp->coveragep(), "main", &slots, "filename", "dv/common/tb_main.cpp",
                    "page", "v_run/main", "comment", "time slots");
#endif

    while (!contextp->gotFinish()) {
        ++slots;
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    // The counters of a hierarchical block live in its own model, which the final block of
    // its wrapper deletes, so the coverage is written before the final blocks run.
#if VM_COVERAGE
    contextp->coveragep()->write();
#endif
    topp->final();

    contextp->statsPrintSummary();
    return 0;
}
