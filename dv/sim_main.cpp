// Testbench main program

#include <memory>
#include <string>

#include "verilated.h"

#define RBH_QUOTE(name) #name
#define RBH_HEADER(name) RBH_QUOTE(name.h)
#include RBH_HEADER(RBH_MODEL)

int main(int argc, char** argv) {
    const std::unique_ptr<VerilatedContext> contextp{new VerilatedContext};
    contextp->threads(1);

    // Keep coverage beside the binary
    // Verilator writes coverage.dat into the working folder unless
    // +verilator+coverage+file+ names the file, and a hand run usually
    // starts in the tree root. The plusarg still takes precedence.
    const std::string binary{argv[0]};
    const std::string::size_type slash = binary.rfind('/');
    const std::string folder = slash == std::string::npos ? "." : binary.substr(0, slash);
    contextp->coverageFilename(folder + "/coverage.dat");
    contextp->commandArgs(argc, argv);

    const std::unique_ptr<RBH_MODEL> topp{new RBH_MODEL{contextp.get(), ""}};

    // Simulate until $finish
    while (!contextp->gotFinish()) {
        topp->eval();
        if (!topp->eventsPending()) break;
        contextp->time(topp->nextTimeSlot());
    }

    topp->final();
#if VM_COVERAGE
    contextp->coveragep()->write();
#endif
    contextp->statsPrintSummary();
    return 0;
}
