// Simulation loop of the instrumented top-level build, as Verilator writes it with --main,
// except that a run whose command line names no coverage file writes coverage.dat beside the
// binary. Verilator's own default is the working folder, which left data files in the tree.
#include <memory>
#include <string>

#include "Vtvn_tb_top.h"
#include "verilated.h"

int main(int argc, char** argv, char**) {
    Verilated::debug(0);
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);
    contextp->commandArgs(argc, argv);

    // default data file
    if (std::string{contextp->commandArgsPlusMatch("verilator+coverage+file+")}.empty()) {
        const std::string binary{argv[0]};
        const std::string::size_type slash = binary.rfind('/');
        const std::string folder = slash == std::string::npos ? "." : binary.substr(0, slash);
        contextp->coverageFilename(folder + "/coverage.dat");
    }

    const std::unique_ptr<Vtvn_tb_top> topp{new Vtvn_tb_top{contextp.get(), ""}};

    while (VL_LIKELY(!contextp->gotFinish())) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    topp->final();
    contextp->coveragep()->write();
    contextp->statsPrintSummary();
    return 0;
}
