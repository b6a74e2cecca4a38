// Coverage file writer

// The writer runs when the model is deleted, while the counters still exist,
// or at process exit for a testbench that exits without deleting its model.
// It writes the file named by +verilator+coverage+file+ (coverage.dat in the
// run folder by default) and then drops the counters from the context, so
// that no later write reads a deleted model. The functions are inline in the
// header because Verilator splits the module into several C++ files.
module hmd_cov_dump;
  // verilator public_module
  /* verilator lint_off UNUSEDSIGNAL */
  bit alive;
  /* verilator lint_on UNUSEDSIGNAL */

  initial alive = 1'b1;

`systemc_header
#include <cstdlib>
#include <string>
#include "verilated_cov.h"

namespace hmd_coverage {

inline VerilatedContext*& context() {
  static VerilatedContext* value = nullptr;
  return value;
}

inline void write() {
  static int writes = 0;
  if (!context()) return;
  std::string name = context()->coverageFilename();
  if (writes++ > 0) name += "." + std::to_string(writes);
  context()->coveragep()->write(name);
  context()->coveragep()->clear();
  context() = nullptr;
}

inline void attach(VerilatedContext* contextp) {
  static bool registered = false;
  if (!registered) std::atexit(write);
  registered = true;
  context() = contextp;
}

}  // namespace hmd_coverage
`systemc_ctor
  hmd_coverage::attach(vlSymsp->_vm_contextp__);
`systemc_dtor
  hmd_coverage::write();
`verilog
endmodule
