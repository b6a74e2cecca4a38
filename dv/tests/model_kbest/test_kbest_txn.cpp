// K-best jobs in the transaction model

#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "hmd_model.h"

namespace {

using hmd::Beat;
using hmd::InFate;
using hmd::Model;

int failures = 0;

void check(bool ok, const std::string& what) {
    std::printf("  %-66s %s\n", what.c_str(), ok ? "ok" : "FAIL");
    if (!ok) {
        failures++;
    }
}

struct Job {
    int tag = 1;
    bool downlink = false;
    bool jacobi = false;
    bool kbest = true;
    int gsize = 0;
    bool symbols = false;
    int layers = 2;
    int groups = 1;
    int copy_layer = -1;   // this layer's channel copies layer 0
    uint64_t mask = 0xFFFF;
    uint32_t mod = 0;
    uint32_t reg = 40000;
    uint32_t weight = 16384;
    uint32_t llr_scale = 64;
    uint32_t power = 0x40004000;

    int subcarriers() const { return 12 << gsize; }
    std::vector<int> blocks() const {
        std::vector<int> list;
        for (int b = 0; b < 4; b++) {
            if ((mask >> (16 * b)) & 0xFFFF) {
                list.push_back(b);
            }
        }
        return list;
    }
    int mod_of(int layer) const { return int((mod >> (2 * layer)) & 3); }
};

struct JobData {
    Job job;
    std::vector<std::vector<std::vector<hmd::Cx>>> h;   // [group][ant][layer]
    std::vector<std::vector<std::vector<hmd::Cx>>> y;   // [group][element][ant]
    std::vector<std::vector<Beat>> ce;
    std::vector<std::vector<Beat>> rx;
};

uint32_t pack_iq(const hmd::Cx& v) {
    return (uint32_t(v.re) & 0xFFFF) | (uint32_t(v.im) << 16);
}

// Random channel, and samples from random constellation points plus noise
JobData make_data(const Job& job, std::mt19937_64& rng) {
    std::normal_distribution<double> normal(0.0, 1.0);
    auto clip = [](double v) { return int64_t(std::max(-32768.0, std::min(32767.0, std::round(v)))); };
    const int spacing[4] = {2896, 1295, 632, 314};
    JobData data;
    data.job = job;
    const std::vector<int> blocks = job.blocks();
    const int elements = 14 * job.subcarriers();
    for (int g = 0; g < job.groups; g++) {
        std::vector<std::vector<hmd::Cx>> h(64, std::vector<hmd::Cx>(job.layers));
        for (auto& row : h) {
            for (auto& v : row) {
                v = hmd::Cx{clip(900.0 * normal(rng)), clip(900.0 * normal(rng))};
            }
            if (job.copy_layer > 0) {
                row[job.copy_layer] = row[0];
            }
        }
        std::vector<Beat> ce;
        for (int b : blocks) {
            for (int l = 0; l < job.layers; l++) {
                Beat beat;
                for (int k = 0; k < 16; k++) {
                    beat.data[k] = pack_iq(h[16 * b + k][l]);
                }
                beat.user = uint32_t(job.tag) | (uint32_t(g) << 8);
                ce.push_back(beat);
            }
        }
        ce.back().last = true;

        std::vector<std::vector<hmd::Cx>> y(elements, std::vector<hmd::Cx>(64));
        std::vector<Beat> rx;
        for (int e = 0; e < elements; e++) {
            std::vector<double> sre(job.layers);
            std::vector<double> sim(job.layers);
            for (int l = 0; l < job.layers; l++) {
                const int n = 1 << (job.mod_of(l) + 1);
                sre[l] = double(2 * int(rng() % n) - (n - 1)) * spacing[job.mod_of(l)] / 4096.0;
                sim[l] = double(2 * int(rng() % n) - (n - 1)) * spacing[job.mod_of(l)] / 4096.0;
            }
            for (int b : blocks) {
                Beat beat;
                for (int k = 0; k < 16; k++) {
                    const int ant = 16 * b + k;
                    double re = 200.0 * normal(rng);
                    double im = 200.0 * normal(rng);
                    for (int l = 0; l < job.layers; l++) {
                        re += double(h[ant][l].re) * sre[l] - double(h[ant][l].im) * sim[l];
                        im += double(h[ant][l].re) * sim[l] + double(h[ant][l].im) * sre[l];
                    }
                    y[e][ant] = hmd::Cx{clip(re), clip(im)};
                    beat.data[k] = pack_iq(y[e][ant]);
                }
                beat.user = uint32_t(job.tag) | (uint32_t(g) << 8) | (uint32_t(e / job.subcarriers()) << 18);
                rx.push_back(beat);
            }
        }
        rx.back().last = true;
        data.h.push_back(h);
        data.ce.push_back(ce);
        data.y.push_back(y);
        data.rx.push_back(rx);
    }
    return data;
}

// Output beats of a K-best job, one per element, packed here
struct Reference {
    std::vector<Beat> beats;
    uint32_t saturated = 0;
    int ns_groups = 0;
};

Reference reference(const JobData& data) {
    const Job& job = data.job;
    Reference ref;
    std::vector<int> mods;
    int bytes = 0;
    for (int l = 0; l < job.layers; l++) {
        mods.push_back(job.mod_of(l));
        bytes += 2 * (job.mod_of(l) + 1);
    }
    for (int g = 0; g < job.groups; g++) {
        hmd::GroupIn in{job.layers, job.mask, job.reg, 64, data.h[g]};
        hmd::KbestOut k = hmd::kbest_build(in, mods, job.llr_scale);
        hmd::KbestConst c = hmd::kbest_constants(k);
        ref.ns_groups += k.w.near_singular;
        const int elements = 14 * job.subcarriers();
        for (int e = 0; e < elements; e++) {
            hmd::KbestReOut out = hmd::kbest_apply_re(k, c, data.y[g][e]);
            ref.saturated += uint32_t(out.saturated);
            Beat beat;
            for (int n = 0; n < int(out.llr.size()); n++) {
                beat.data[n / 4] |= (uint32_t(out.llr[n]) & 0xFF) << (8 * (n % 4));
            }
            beat.keep = bytes == 64 ? ~uint64_t(0) : (uint64_t(1) << bytes) - 1;
            beat.user = uint32_t(job.tag) | (uint32_t(g) << 8) | (uint32_t(e / job.subcarriers()) << 18) |
                        (uint32_t(k.w.near_singular) << 23);
            beat.last = e == elements - 1;
            ref.beats.push_back(beat);
        }
    }
    return ref;
}

// Drives the model one transfer per cycle, as the testbench does
struct Host {
    Model model;
    uint64_t cycle = 10;
    int expected_errors = 0;
    bool enabled = false;

    explicit Host(hmd::ModelConfig config) : model(config) {}

    void tick(int n = 1) {
        cycle += uint64_t(n);
        for (int port = 0; port < hmd::kInPorts; port++) {
            if (model.waiting(port) < 2) {
                model.ready(cycle, port);
            }
        }
    }

    void write(uint32_t addr, uint32_t data) {
        tick();
        if (addr == hmd::kRegCtrl) {
            enabled = data & 1;
        }
        model.write(cycle, addr, data);
    }

    bool read(uint32_t addr, uint32_t data) {
        tick();
        return model.read(cycle, addr, data, hmd::kRespOkay);
    }

    void push(const Job& job, int reason) {
        uint32_t control = uint32_t(job.tag) | (uint32_t(job.downlink) << 8) | (uint32_t(job.jacobi) << 9) |
                           (uint32_t(job.gsize) << 12) | (uint32_t(job.symbols) << 14) |
                           (uint32_t(job.kbest) << 15) | (uint32_t(job.layers) << 16);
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
        tick();
        model.write(cycle, hmd::kRegPush, 1, 0xF, reason);
        if (reason == hmd::kRsnNone && enabled) {
            tick();
            if (model.admissible(job.tag)) {
                model.note_admitted(cycle, job.tag);
            }
        }
    }

    hmd::InResult send(int port, const Beat& beat) {
        tick();
        model.input(cycle, port, beat);
        const int tag = int(beat.user & 0xFF);
        if (model.result(port).fate == InFate::kWaiting && model.waiting(port) == 0 && model.admissible(tag)) {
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
            accepted += send_all(hmd::kPortRx, data.rx[g]);
        }
        return accepted;
    }

    int drain(int limit = 1 << 30) {
        int count = 0;
        for (const hmd::ExpectedBeat& exp : model.expected(hmd::kOutLlr)) {
            if (count == limit) {
                break;
            }
            tick();
            model.output(cycle, hmd::kOutLlr, exp.beat);
            count++;
        }
        tick(20);
        return count;
    }

    bool eoj(int tag, int status) {
        Beat beat;
        beat.last = true;
        beat.user = uint32_t(tag) | (1u << hmd::kUserEojBit) | (uint32_t(status) << hmd::kUserStatusLsb);
        tick();
        bool ok = model.output(cycle, hmd::kOutLlr, beat);
        tick(20);
        return ok;
    }

    void pop() {
        write(hmd::kRegCmpPop, 1);
        tick(20);
    }

    bool clean() {
        bool ok = model.error_count() == expected_errors;
        if (!ok) {
            std::printf("    model: %s\n", model.last_error().c_str());
        }
        expected_errors = model.error_count();
        return ok;
    }

    bool flagged() {
        bool ok = model.error_count() > expected_errors;
        expected_errors = model.error_count();
        return ok;
    }
};

hmd::ModelConfig config_of(bool built) {
    hmd::ModelConfig config;
    config.kbest_built = built;
    return config;
}

Job base_job(int tag) {
    Job job;
    job.tag = tag;
    return job;
}

struct Refusal {
    const char* name;
    Job job;
    int reason;
};

void run_refusals(Host& host, const std::vector<Refusal>& cases) {
    for (const Refusal& c : cases) {
        host.push(c.job, c.reason);
        check(host.clean() && host.read(hmd::kRegPush, uint32_t(c.reason) | 0x100) &&
                  host.read(hmd::kRegError, uint32_t(c.reason) | 0x100) && host.clean(),
              std::string(c.name) + " refused with " + std::to_string(c.reason));
    }
}

void test_refusals() {
    std::printf("K-best push refusals\n");

    // Build without the K-best path
    {
        Host host(config_of(false));
        Job kb = base_job(1);
        Job kb_mode = kb;
        kb_mode.jacobi = true;
        Job kb_few = kb;
        kb_few.mask = 0x7F;
        Job kb_dl = kb;
        kb_dl.downlink = true;
        Job kb_zero = kb;
        kb_zero.groups = 0;
        run_refusals(host, {
            {"K-best without the path", kb, hmd::kRsnNotBuilt},
            {"K-best with MODE 1", kb_mode, hmd::kRsnRange},
            {"K-best, group count 0", kb_zero, hmd::kRsnRange},
            {"K-best, seven antennas, NOT_BUILT first", kb_few, hmd::kRsnNotBuilt},
            {"downlink K-best, NOT_BUILT first", kb_dl, hmd::kRsnNotBuilt},
        });
        check(host.read(hmd::kRegConfig, 0x07081040) && host.clean(), "CONFIG[27] clear");
        host.push(kb, hmd::kRsnNone);
        check(host.flagged(), "accepted K-best push flagged in a build without it");
    }

    // Build with the K-best path
    Host host(config_of(true));
    Job dl = base_job(1);
    dl.downlink = true;
    Job dl_mode = dl;
    dl_mode.jacobi = true;
    Job dl_power = dl;
    dl_power.power = 100 | (25101u << 16);
    Job dl_nine = dl;
    dl_nine.layers = 9;
    Job nine = base_job(1);
    nine.layers = 9;
    Job nine_sym = nine;
    nine_sym.symbols = true;
    Job sym = base_job(1);
    sym.symbols = true;
    Job nine_few = nine;
    nine_few.mask = 0xFF;
    Job few = base_job(1);
    few.mask = 0x7F;
    run_refusals(host, {
        {"downlink K-best", dl, hmd::kRsnKbDl},
        {"downlink K-best with MODE 1, RANGE first", dl_mode, hmd::kRsnRange},
        {"downlink K-best with a power spread, POWER first", dl_power, hmd::kRsnPower},
        {"downlink K-best with nine layers, KB_DL first", dl_nine, hmd::kRsnKbDl},
        {"K-best with nine layers", nine, hmd::kRsnKbLayers},
        {"K-best with nine layers and symbols, KB_LAYERS first", nine_sym, hmd::kRsnKbLayers},
        {"K-best with symbol output", sym, hmd::kRsnKbOutsel},
        {"K-best, nine layers on eight antennas, LAYERS first", nine_few, hmd::kRsnLayers},
        {"K-best, seven antennas, FEW_ANT first", few, hmd::kRsnFewAnt},
    });
    check(host.read(hmd::kRegConfig, 0x0F081040) && host.clean(), "CONFIG[27] set");

    // Tag checks rank above the K-best checks
    host.push(base_job(1), hmd::kRsnNone);
    host.push(sym, hmd::kRsnTagUsed);
    check(host.clean(), "K-best symbol output on a queued tag refused with TAG_USED");
    Job eight = base_job(2);
    eight.layers = 8;
    eight.mask = 0xFF;
    host.push(eight, hmd::kRsnNone);
    check(host.clean(), "K-best with eight layers on eight antennas accepted");
    host.push(sym, hmd::kRsnKbLayers);
    check(host.flagged(), "wrong K-best reason flagged");
}

// Push, send and drain each job, then check its output and record
void run_jobs(Host& host, const std::vector<Job>& jobs, std::mt19937_64& rng) {
    for (const Job& job : jobs) {
        JobData data = make_data(job, rng);
        host.push(job, hmd::kRsnNone);
        int accepted = host.send_job(data);
        int total = 0;
        for (int g = 0; g < job.groups; g++) {
            total += int(data.ce[g].size() + data.rx[g].size());
        }
        const std::string name = "tag " + std::to_string(job.tag) + " (" + std::to_string(job.layers) + " layers)";
        check(accepted == total && host.clean(), name + ": every input beat accepted");

        Reference ref = reference(data);
        std::vector<hmd::ExpectedBeat> exp = host.model.expected(hmd::kOutLlr);
        bool same = exp.size() == ref.beats.size() + 1 && exp.back().end_of_job;
        for (size_t i = 0; same && i < ref.beats.size(); i++) {
            same = exp[i].beat == ref.beats[i] && exp[i].element_end;
        }
        check(same, name + ": " + std::to_string(ref.beats.size()) + " beats, one per element");

        host.drain();
        uint32_t head = uint32_t(job.tag) | (1u << 31);
        check(host.clean() && host.read(hmd::kRegCmpHead, head) && host.read(hmd::kRegCmpSat, ref.saturated) &&
                  host.read(hmd::kRegCmpGroups, uint32_t(ref.ns_groups) | (uint32_t(job.groups) << 16)) &&
                  host.clean(),
              name + ": record with " + std::to_string(ref.saturated) + " saturated, " +
                  std::to_string(ref.ns_groups) + " near-singular");
        host.pop();
    }
}

void test_data(std::mt19937_64& rng) {
    std::printf("K-best data path\n");
    Host host(config_of(true));
    host.write(hmd::kRegCtrl, 1);
    std::vector<Job> jobs;
    Job a = base_job(10);
    a.layers = 1;
    a.mod = 3;
    a.groups = 2;
    jobs.push_back(a);
    Job b = base_job(11);
    b.layers = 3;
    b.mod = 0x1 | (0x3 << 2) | (0x0 << 4);
    b.mask = 0x0000FFFF0000FFFFull;
    jobs.push_back(b);
    Job c = base_job(12);
    c.layers = 8;
    c.mod = 0xFFFF;
    c.mask = ~0ull;
    c.gsize = 1;
    jobs.push_back(c);
    Job d = base_job(13);
    d.layers = 4;
    d.mod = 0xE4;
    d.copy_layer = 2;
    jobs.push_back(d);
    Job e = base_job(14);
    e.layers = 2;
    e.mod = 0x5;
    e.llr_scale = 4096;
    jobs.push_back(e);
    run_jobs(host, jobs, rng);

    // A wrong LLR byte is caught
    Job f = base_job(15);
    f.layers = 2;
    JobData data = make_data(f, rng);
    host.push(f, hmd::kRsnNone);
    host.send_job(data);
    std::vector<hmd::ExpectedBeat> exp = host.model.expected(hmd::kOutLlr);
    Beat wrong = exp[3].beat;
    wrong.data[0] ^= 0x1;
    host.drain(3);
    host.tick();
    host.model.output(host.cycle, hmd::kOutLlr, wrong);
    check(host.flagged(), "flipped K-best LLR bit flagged");
    Beat keep = exp[4].beat;
    keep.keep = (keep.keep << 1) | 1;
    host.tick();
    host.model.output(host.cycle, hmd::kOutLlr, keep);
    check(host.flagged(), "wrong K-best TKEEP flagged");
}

// K-best jobs between exact and Jacobi jobs, and job-level endings
void test_mix_and_endings(std::mt19937_64& rng) {
    std::printf("K-best jobs among other jobs\n");
    Host host(config_of(true));
    host.write(hmd::kRegCtrl, 1);

    // Queue order holds across modes
    Job exact = base_job(20);
    exact.kbest = false;
    Job kb = base_job(21);
    kb.layers = 4;
    kb.mod = 0x5A;
    Job jac = base_job(22);
    jac.kbest = false;
    jac.jacobi = true;
    std::vector<JobData> data = {make_data(exact, rng), make_data(kb, rng), make_data(jac, rng)};
    for (const JobData& d : data) {
        host.push(d.job, hmd::kRsnNone);
    }
    for (const JobData& d : data) {
        host.send_job(d);
    }
    std::vector<hmd::ExpectedBeat> exp = host.model.expected(hmd::kOutLlr);
    Reference ref = reference(data[1]);
    size_t first = 0;
    while (first < exp.size() && exp[first].tag != 21) {
        first++;
    }
    bool order = first > 0 && exp[first - 1].end_of_job && exp[first - 1].tag == 20;
    for (size_t i = 0; order && i < ref.beats.size(); i++) {
        order = first + i < exp.size() && exp[first + i].beat == ref.beats[i];
    }
    order = order && exp[first + ref.beats.size()].end_of_job && exp[first + ref.beats.size()].tag == 21 &&
            exp[first + ref.beats.size() + 1].tag == 22;
    check(order && host.clean(), "exact, K-best and Jacobi jobs output in queue order");
    host.drain();
    check(host.clean() && host.read(hmd::kRegCmpLevel, 3) && host.clean(), "three records");
    for (int i = 0; i < 3; i++) {
        host.pop();
    }

    // Kill in the middle of the output
    Job k = base_job(23);
    k.layers = 3;
    k.groups = 2;
    k.mod = 0x2A;
    JobData dk = make_data(k, rng);
    host.push(k, hmd::kRsnNone);
    host.send_all(hmd::kPortCe, dk.ce[0]);
    host.send_all(hmd::kPortRx, dk.rx[0]);
    host.send_all(hmd::kPortCe, dk.ce[1]);
    host.send_all(hmd::kPortRx, dk.rx[1], 30);
    host.drain(100);
    host.write(hmd::kRegAbort, 23);
    host.tick(20);
    hmd::InResult r = host.send(hmd::kPortRx, dk.rx[1][30]);
    check(r.fate == InFate::kDropped && host.clean(), "killed K-best job's later beat dropped");
    host.drain(80);
    check(host.eoj(23, hmd::kStAbort) && host.clean(), "prefix of K-best elements then ABORT accepted");
    check(host.read(hmd::kRegCmpGroups, 1u << 16) && host.clean(), "killed job counts one group output");
    host.pop();

    // Short group on the RX port
    Job s = base_job(24);
    s.layers = 2;
    JobData ds = make_data(s, rng);
    host.push(s, hmd::kRsnNone);
    host.send_all(hmd::kPortCe, ds.ce[0]);
    host.send_all(hmd::kPortRx, ds.rx[0], 20);
    Beat early = ds.rx[0][20];
    early.last = true;
    hmd::InResult e = host.send(hmd::kPortRx, early);
    check(e.fate == InFate::kEnded && e.ended_status == hmd::kStShort && host.clean(),
          "TLAST before the count ends the K-best job with SHORT");
    host.drain();
    check(host.clean() && host.read(hmd::kRegCmpHead, 24 | (hmd::kStShort << 8) | (1u << 31)) && host.clean(),
          "SHORT record after the prefix");
    host.pop();

    // A partial element is never output
    Job p = base_job(25);
    p.layers = 2;
    p.mask = ~0ull;
    JobData dp = make_data(p, rng);
    host.push(p, hmd::kRsnNone);
    host.send_all(hmd::kPortCe, dp.ce[0]);
    host.send_all(hmd::kPortRx, dp.rx[0], 4 * 5 + 2);
    exp = host.model.expected(hmd::kOutLlr);
    check(exp.size() == 5 && host.clean(), "five whole elements of four blocks expected, none partial");
    host.drain();
    host.write(hmd::kRegAbort, 25);
    host.tick(20);
    check(host.eoj(25, hmd::kStAbort) && host.clean(), "ABORT after five elements accepted");
    host.pop();

    host.model.settle(host.cycle + 1000);
    check(host.model.outstanding().empty() && host.clean(), "nothing owed");
}

}  // namespace

int main() {
    std::mt19937_64 rng(2718);
    test_refusals();
    test_data(rng);
    test_mix_and_endings(rng);
    std::printf("%s: %d failure(s)\n", failures ? "FAILED" : "passed", failures);
    return failures ? 1 : 0;
}
