// Transaction model test bench

#pragma once

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "hmd_model.h"

namespace bench {

using hmd::Beat;
using hmd::InFate;
using hmd::Model;

extern int failures;

void check(bool ok, const std::string& what);

// Job settings for the staging registers
struct Job {
    int tag = 1;
    bool downlink = false;
    bool jacobi = false;
    bool kbest = false;
    int iterations = 1;
    int copy_layer = -1;   // this layer's channel copies layer 0
    int gsize = 0;
    bool symbols = false;
    int layers = 2;
    int groups = 1;
    uint64_t mask = 0xFF;
    uint32_t mod = 0;
    uint32_t reg = 4000;
    uint32_t weight = 16384;
    uint32_t llr_scale = 64;
    uint32_t power = 0x40004000;
    double symbol_rms = 2896.0;   // downlink layer symbols per part

    int subcarriers() const { return 12 << gsize; }
    std::vector<int> block_list() const {
        std::vector<int> list;
        for (int b = 0; b < 4; b++) {
            if ((mask >> (16 * b)) & 0xFFFF) {
                list.push_back(b);
            }
        }
        return list;
    }
    int blocks() const { return int(block_list().size()); }
    int rx_per_group() const { return 14 * subcarriers() * blocks(); }
    int mod_of(int layer) const { return int((mod >> (2 * layer)) & 3); }
};

// Random channel and samples of one job, kept for the reference packing
struct JobData {
    Job job;
    std::vector<std::vector<std::vector<hmd::Cx>>> h;   // [group][ant][layer]
    std::vector<std::vector<std::vector<hmd::Cx>>> y;   // [group][element][ant]
    std::vector<std::vector<Beat>> ce;
    std::vector<std::vector<Beat>> rx;
    std::vector<std::vector<std::vector<hmd::Cx>>> s;   // [group][element][lane]
    std::vector<std::vector<Beat>> sym;
};

uint32_t pack_iq(const hmd::Cx& v);

// Random channel and samples, or layer symbols on the downlink
JobData make_data(const Job& job, std::mt19937_64& rng);

// Random channel, and samples from random constellation points plus noise
JobData make_kbest_data(const Job& job, std::mt19937_64& rng);

// Output beats of a job, packed here from the arithmetic entry points
struct Reference {
    std::vector<Beat> beats;
    std::vector<bool> element_end;
    uint32_t saturated = 0;
    int ns_groups = 0;
};

// LLR port beats of an uplink job, one per element for K-best
Reference reference(const JobData& data);

// TX beats of a downlink job
Reference reference_tx(const JobData& data);

// Drives the model the way a testbench would, one transfer per cycle
struct Host {
    Model model;
    uint64_t cycle = 10;
    int expected_errors = 0;
    bool enabled = false;
    bool auto_admit = true;   // show a job admitted as soon as the rules allow

    explicit Host(hmd::ModelConfig config = hmd::ModelConfig()) : model(config) {}

    // The ports show TREADY high unless two beats wait for a head
    void tick(int n = 1) {
        cycle += uint64_t(n);
        for (int port = 0; port < hmd::kInPorts; port++) {
            if (model.waiting(port) < 2) {
                model.ready(cycle, port);
            }
        }
    }

    int write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
        tick();
        if (addr == hmd::kRegCtrl) {
            enabled = data & 1;
        }
        return model.write(cycle, addr, data, strb);
    }

    bool read(uint32_t addr, uint32_t data, int resp = hmd::kRespOkay) {
        tick();
        return model.read(cycle, addr, data, resp);
    }

    void stage(const Job& job) {
        uint32_t control = uint32_t(job.tag) | (uint32_t(job.downlink) << 8) |
                           (uint32_t(job.jacobi) << 9) | (uint32_t(job.iterations - 1) << 10) |
                           (uint32_t(job.gsize) << 12) |
                           (uint32_t(job.symbols) << 14) | (uint32_t(job.kbest) << 15) |
                           (uint32_t(job.layers) << 16);
        write(hmd::kRegDControl, control);
        write(hmd::kRegDGroups, uint32_t(job.groups));
        write(hmd::kRegDMaskLo, uint32_t(job.mask));
        write(hmd::kRegDMaskHi, uint32_t(job.mask >> 32));
        write(hmd::kRegDMod, job.mod);
        write(hmd::kRegDReg, job.reg);
        write(hmd::kRegDJacobi, job.weight);
        write(hmd::kRegDLlrScale, job.llr_scale);
        for (int i = 0; i < 8; i++) {
            write(hmd::kRegDPower0 + 4 * uint32_t(i), job.power);
        }
    }

    // Push with the reason the block would report. The block then shows the
    // job admitted in the next cycle, as a block with a free bank and context
    // would, so that a beat waiting for it is judged at once.
    void push(const Job& job, int reason) {
        stage(job);
        tick();
        model.write(cycle, hmd::kRegPush, 1, 0xF, reason);
        if (reason == hmd::kRsnNone && auto_admit && enabled) {
            tick();
            if (model.admissible(job.tag)) {
                model.note_admitted(cycle, job.tag);
            }
        }
    }

    // TREADY in the next cycle lets a beat behind an accepted one be judged
    hmd::InResult send(int port, const Beat& beat) {
        tick();
        model.input(cycle, port, beat);

        // Show the beat's job admitted once the rules allow it
        const int tag = int(beat.user & 0xFF);
        if (auto_admit && model.result(port).fate == InFate::kWaiting && model.waiting(port) == 0 &&
            model.admissible(tag)) {
            model.note_admitted(cycle, tag);
        }
        if (model.waiting(port) < 2) {
            model.ready(cycle + 1, port);
        }
        return model.result(port);
    }

    int send_all(int port, const std::vector<Beat>& beats, size_t count = ~size_t(0)) {
        int accepted = 0;
        for (size_t i = 0; i < beats.size() && i < count; i++) {
            accepted += send(port, beats[i]).fate == InFate::kAccepted;
        }
        return accepted;
    }

    int send_job(const JobData& data) {
        int accepted = 0;
        for (int g = 0; g < data.job.groups; g++) {
            accepted += send_all(hmd::kPortCe, data.ce[g]);
            if (data.job.downlink) {
                accepted += send_all(hmd::kPortSym, data.sym[g]);
            } else {
                accepted += send_all(hmd::kPortRx, data.rx[g]);
            }
        }
        return accepted;
    }

    // Play the expected beats of an output port back as the block's output
    int drain_port(int port, int limit = 1 << 30) {
        int count = 0;
        for (const hmd::ExpectedBeat& exp : model.expected(port)) {
            if (count == limit) {
                break;
            }
            tick();
            model.output(cycle, port, exp.beat);
            count++;
        }
        quiet();
        return count;
    }

    int drain(int limit = 1 << 30) { return drain_port(hmd::kOutLlr, limit); }
    int drain_tx(int limit = 1 << 30) { return drain_port(hmd::kOutTx, limit); }
    int drain_both() { return drain_tx() + drain(); }

    // Let every race window close before the next check
    void quiet() { tick(20); }

    void pop() {
        write(hmd::kRegCmpPop, 1);
        quiet();
    }

    bool eoj(int tag, int status, int port = hmd::kOutLlr) {
        Beat beat;
        beat.last = true;
        beat.user = uint32_t(tag) | (1u << hmd::kUserEojBit) | (uint32_t(status) << hmd::kUserStatusLsb);
        tick();
        bool ok = model.output(cycle, port, beat);
        quiet();
        return ok;
    }

    // Checks that no error was raised since the last call
    bool clean() {
        bool ok = model.error_count() == expected_errors;
        if (!ok) {
            std::printf("    model: %s\n", model.last_error().c_str());
        }
        expected_errors = model.error_count();
        return ok;
    }

    // Checks that the last step raised at least one error
    bool flagged() {
        bool ok = model.error_count() > expected_errors;
        expected_errors = model.error_count();
        return ok;
    }
};

// Job with the default settings
Job base_job(int tag);

// K-best job on one antenna block
Job kbest_job(int tag);

}  // namespace bench
