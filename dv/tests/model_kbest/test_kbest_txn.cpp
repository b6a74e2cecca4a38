// K-best jobs in the transaction model

#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../model_txn/txn_bench.h"

using namespace bench;

namespace {

hmd::ModelConfig config_of(bool built) {
    hmd::ModelConfig config;
    config.kbest_built = built;
    return config;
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
        Job kb = kbest_job(1);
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
    Job dl = kbest_job(1);
    dl.downlink = true;
    Job dl_mode = dl;
    dl_mode.jacobi = true;
    Job dl_power = dl;
    dl_power.power = 100 | (25101u << 16);
    Job dl_nine = dl;
    dl_nine.layers = 9;
    Job nine = kbest_job(1);
    nine.layers = 9;
    Job nine_sym = nine;
    nine_sym.symbols = true;
    Job sym = kbest_job(1);
    sym.symbols = true;
    Job nine_few = nine;
    nine_few.mask = 0xFF;
    Job few = kbest_job(1);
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
    host.push(kbest_job(1), hmd::kRsnNone);
    host.push(sym, hmd::kRsnTagUsed);
    check(host.clean(), "K-best symbol output on a queued tag refused with TAG_USED");
    Job eight = kbest_job(2);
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
        JobData data = make_kbest_data(job, rng);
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
    Job a = kbest_job(10);
    a.layers = 1;
    a.mod = 3;
    a.groups = 2;
    jobs.push_back(a);
    Job b = kbest_job(11);
    b.layers = 3;
    b.mod = 0x1 | (0x3 << 2) | (0x0 << 4);
    b.mask = 0x0000FFFF0000FFFFull;
    jobs.push_back(b);
    Job c = kbest_job(12);
    c.layers = 8;
    c.mod = 0xFFFF;
    c.mask = ~0ull;
    c.gsize = 1;
    jobs.push_back(c);
    Job d = kbest_job(13);
    d.layers = 4;
    d.mod = 0xE4;
    d.copy_layer = 2;
    jobs.push_back(d);
    Job e = kbest_job(14);
    e.layers = 2;
    e.mod = 0x5;
    e.llr_scale = 4096;
    jobs.push_back(e);
    run_jobs(host, jobs, rng);

    // A wrong LLR byte is caught
    Job f = kbest_job(15);
    f.layers = 2;
    JobData data = make_kbest_data(f, rng);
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
    Job exact = kbest_job(20);
    exact.kbest = false;
    Job kb = kbest_job(21);
    kb.layers = 4;
    kb.mod = 0x5A;
    Job jac = kbest_job(22);
    jac.kbest = false;
    jac.jacobi = true;
    std::vector<JobData> data = {make_kbest_data(exact, rng), make_kbest_data(kb, rng), make_kbest_data(jac, rng)};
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
    Job k = kbest_job(23);
    k.layers = 3;
    k.groups = 2;
    k.mod = 0x2A;
    JobData dk = make_kbest_data(k, rng);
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
    Job s = kbest_job(24);
    s.layers = 2;
    JobData ds = make_kbest_data(s, rng);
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
    Job p = kbest_job(25);
    p.layers = 2;
    p.mask = ~0ull;
    JobData dp = make_kbest_data(p, rng);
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
