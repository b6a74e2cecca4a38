// AXI4-Lite master

#ifndef TB_AXIL_MASTER_H
#define TB_AXIL_MASTER_H

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "stimulus.h"

namespace tb {

// Values on the register port for one cycle
struct AxilSignals {
  // Master to slave
  uint32_t awaddr = 0;
  bool awvalid = false;
  uint32_t wdata = 0;
  uint32_t wstrb = 0;
  bool wvalid = false;
  bool bready = false;
  uint32_t araddr = 0;
  bool arvalid = false;
  bool rready = false;

  // Slave to master
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  int bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  int rresp = 0;
};

// One register access and what became of it
struct AxilOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xF;

  int addr_delay = 0;
  int data_delay = 0;
  bool addr_done = false;
  bool data_done = false;
  bool accepted = false;        // write: AW and W taken; read: RVALID seen
  bool done = false;
  uint64_t accept_cycle = 0;
  int resp = -1;
  uint32_t rdata = 0;

  // Scoreboard side
  bool push = false;
  int push_reason = -1;
  int expected_resp = -1;
  bool resp_checked = false;
};

using OpPtr = std::shared_ptr<AxilOp>;

struct AxilTiming {
  int max_delay = 3;            // cycles before a channel's VALID, drawn per transfer
  double ready = 0.7;           // BREADY and RREADY
};

class AxilMaster {
 public:
  explicit AxilMaster(Rng* rng) : rng_(rng) {}

  void set_timing(const AxilTiming& timing) { timing_ = timing; }
  const AxilTiming& timing() const { return timing_; }

  OpPtr write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  OpPtr read(uint32_t addr);

  void drive(AxilSignals* pins);

  // Handshakes of this cycle. Writes whose address and data are both taken,
  // writes whose response was taken and reads whose data has appeared are
  // appended to the lists.
  void sample(const AxilSignals& pins, uint64_t cycle, std::vector<OpPtr>* writes,
              std::vector<OpPtr>* responses, std::vector<OpPtr>* reads,
              std::vector<std::string>* violations);

  void reset();
  bool idle() const { return writes_.empty() && reads_.empty(); }

 private:
  Rng* rng_;
  AxilTiming timing_;
  std::deque<OpPtr> writes_;
  std::deque<OpPtr> reads_;
  bool bready_ = false;
  bool rready_ = false;
  bool read_pending_ = false;   // RVALID seen and not yet taken
  uint32_t read_held_ = 0;
  int read_resp_held_ = 0;
};

}  // namespace tb

#endif
