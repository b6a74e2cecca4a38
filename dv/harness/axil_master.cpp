// AXI4-Lite master

#include "axil_master.h"

#include <cstdio>

namespace tb {

OpPtr AxilMaster::write(uint32_t addr, uint32_t data, uint32_t strb) {
  OpPtr op = std::make_shared<AxilOp>();
  op->write = true;
  op->addr = addr;
  op->data = data;
  op->strb = strb;
  op->addr_delay = uniform_int(*rng_, 0, timing_.max_delay);
  op->data_delay = uniform_int(*rng_, 0, timing_.max_delay);
  writes_.push_back(op);
  return op;
}

OpPtr AxilMaster::read(uint32_t addr) {
  OpPtr op = std::make_shared<AxilOp>();
  op->addr = addr;
  op->addr_delay = uniform_int(*rng_, 0, timing_.max_delay);
  reads_.push_back(op);
  return op;
}

void AxilMaster::drive(AxilSignals* pins) {
  // Write address and data, each after its own delay
  pins->awvalid = false;
  pins->wvalid = false;
  if (!writes_.empty()) {
    AxilOp& op = *writes_.front();
    pins->awaddr = op.addr;
    pins->wdata = op.data;
    pins->wstrb = op.strb;
    pins->awvalid = !op.addr_done && op.addr_delay == 0;
    pins->wvalid = !op.data_done && op.data_delay == 0;
  }
  bready_ = chance(*rng_, timing_.ready);
  pins->bready = bready_;

  // Read address
  pins->arvalid = false;
  if (!reads_.empty()) {
    AxilOp& op = *reads_.front();
    pins->araddr = op.addr;
    pins->arvalid = !op.addr_done && op.addr_delay == 0;
  }
  rready_ = chance(*rng_, timing_.ready);
  pins->rready = rready_;
}

void AxilMaster::sample(const AxilSignals& pins, uint64_t cycle, std::vector<OpPtr>* writes,
                        std::vector<OpPtr>* responses, std::vector<OpPtr>* reads,
                        std::vector<std::string>* violations) {
  // Write channels
  if (!writes_.empty()) {
    OpPtr op = writes_.front();
    if (pins.awvalid && pins.awready) op->addr_done = true;
    if (pins.wvalid && pins.wready) op->data_done = true;
    if (!op->addr_done && op->addr_delay > 0) op->addr_delay--;
    if (!op->data_done && op->data_delay > 0) op->data_delay--;
    if (op->addr_done && op->data_done && !op->accepted) {
      op->accepted = true;
      op->accept_cycle = cycle;
      writes->push_back(op);
    }
  }
  if (pins.bvalid) {
    if (writes_.empty() || !writes_.front()->accepted) {
      violations->push_back("BVALID with no write accepted");
    } else if (bready_) {
      OpPtr op = writes_.front();
      op->resp = pins.bresp;
      op->done = true;
      responses->push_back(op);
      writes_.pop_front();
    }
  }

  // Read channels
  if (!reads_.empty()) {
    OpPtr op = reads_.front();
    if (pins.arvalid && pins.arready) {
      op->addr_done = true;
    } else if (!op->addr_done && op->addr_delay > 0) {
      op->addr_delay--;
    }
  }
  if (pins.rvalid) {
    if (reads_.empty() || !reads_.front()->addr_done) {
      violations->push_back("RVALID with no read address taken");
      return;
    }
    OpPtr op = reads_.front();
    if (!read_pending_) {
      read_pending_ = true;
      read_held_ = pins.rdata;
      read_resp_held_ = pins.rresp;
      op->accepted = true;
      op->accept_cycle = cycle;
      op->rdata = pins.rdata;
      op->resp = pins.rresp;
      reads->push_back(op);
    } else if (pins.rdata != read_held_ || pins.rresp != read_resp_held_) {
      violations->push_back("RDATA or RRESP changed while RVALID waited for RREADY");
    }
    if (rready_) {
      read_pending_ = false;
      op->done = true;
      reads_.pop_front();
    }
  } else if (read_pending_) {
    violations->push_back("RVALID dropped before RREADY");
    read_pending_ = false;
  }
}

void AxilMaster::reset() {
  writes_.clear();
  reads_.clear();
  read_pending_ = false;
}

}  // namespace tb
