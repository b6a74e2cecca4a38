// Coverage file writer

// The writer runs when the model is deleted, while the counters still exist,
// or at process exit for a testbench that exits without deleting its model.
// It writes the file named by +verilator+coverage+file+ (coverage.dat in the
// run folder by default) and then drops the counters from the context, so
// that no later write reads a deleted model.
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
`systemc_implementation
namespace {
VerilatedContext* hmd_cov_context = nullptr;
int hmd_cov_writes = 0;

void hmd_cov_write() {
  if (!hmd_cov_context) return;
  std::string name = hmd_cov_context->coverageFilename();
  if (hmd_cov_writes++ > 0) name += "." + std::to_string(hmd_cov_writes);
  hmd_cov_context->coveragep()->write(name);
  hmd_cov_context->coveragep()->clear();
  hmd_cov_context = nullptr;
}
}  // namespace
`systemc_ctor
  static bool hmd_cov_registered = false;
  if (!hmd_cov_registered) std::atexit(hmd_cov_write);
  hmd_cov_registered = true;
  hmd_cov_context = vlSymsp->_vm_contextp__;
`systemc_dtor
  hmd_cov_write();
`verilog
endmodule
