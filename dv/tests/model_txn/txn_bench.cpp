// Transaction model test bench

#include "txn_bench.h"

#include <algorithm>
#include <cmath>

namespace bench {

int failures = 0;

void check(bool ok, const std::string& what) {
    std::printf("  %-66s %s\n", what.c_str(), ok ? "ok" : "FAIL");
    if (!ok) {
        failures++;
    }
}

uint32_t pack_iq(const hmd::Cx& v) {
    return (uint32_t(v.re) & 0xFFFF) | (uint32_t(v.im) << 16);
}

namespace {

// Estimate beats of one group
std::vector<Beat> channel_beats(const Job& job, int g, const std::vector<std::vector<hmd::Cx>>& h) {
    std::vector<Beat> ce;
    for (int b : job.block_list()) {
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
    return ce;
}

// Layer symbols of one downlink group, with random data in lanes at or above L
std::vector<std::vector<hmd::Cx>> make_symbols(const Job& job, int g, std::mt19937_64& rng,
                                               std::vector<Beat>* beats) {
    std::normal_distribution<double> normal(0.0, job.symbol_rms);
    auto part = [&]() { return int64_t(std::max(-32768.0, std::min(32767.0, std::round(normal(rng))))); };
    const int elements = 14 * job.subcarriers();
    std::vector<std::vector<hmd::Cx>> s(elements, std::vector<hmd::Cx>(16));
    for (int e = 0; e < elements; e++) {
        Beat beat;
        for (int l = 0; l < 16; l++) {
            s[e][l] = hmd::Cx{part(), part()};
            beat.data[l] = l < job.layers ? pack_iq(s[e][l]) : uint32_t(rng());
        }
        beat.user = uint32_t(job.tag) | (uint32_t(g) << 8) | (uint32_t(e / job.subcarriers()) << 18);
        beat.last = e == elements - 1;
        beats->push_back(beat);
    }
    return s;
}

}  // namespace

JobData make_data(const Job& job, std::mt19937_64& rng) {
    std::normal_distribution<double> normal(0.0, 1400.0);
    auto sample = [&]() {
        double v = std::round(normal(rng));
        return int64_t(std::max(-32768.0, std::min(32767.0, v)));
    };
    JobData data;
    data.job = job;
    const std::vector<int> blocks = job.block_list();
    const int elements = 14 * job.subcarriers();
    for (int g = 0; g < job.groups; g++) {
        std::vector<std::vector<hmd::Cx>> h(64, std::vector<hmd::Cx>(job.layers));
        for (auto& row : h) {
            for (auto& v : row) {
                v = hmd::Cx{sample(), sample()};
            }
            if (job.copy_layer > 0) {
                row[job.copy_layer] = row[0];
            }
        }
        std::vector<Beat> ce = channel_beats(job, g, h);

        std::vector<std::vector<hmd::Cx>> y(elements, std::vector<hmd::Cx>(64));
        std::vector<Beat> rx;
        std::vector<Beat> sym_beats;
        for (int e = 0; e < elements && !job.downlink; e++) {
            for (int b : blocks) {
                Beat beat;
                for (int k = 0; k < 16; k++) {
                    y[e][16 * b + k] = hmd::Cx{sample() * 3, sample() * 3};
                    beat.data[k] = pack_iq(y[e][16 * b + k]);
                }
                beat.user = uint32_t(job.tag) | (uint32_t(g) << 8) |
                            (uint32_t(e / job.subcarriers()) << 18);
                rx.push_back(beat);
            }
        }
        data.h.push_back(h);
        data.ce.push_back(ce);
        if (job.downlink) {
            data.s.push_back(make_symbols(job, g, rng, &sym_beats));
            data.sym.push_back(sym_beats);
            continue;
        }
        rx.back().last = true;
        data.y.push_back(y);
        data.rx.push_back(rx);
    }
    return data;
}

JobData make_kbest_data(const Job& job, std::mt19937_64& rng) {
    std::normal_distribution<double> normal(0.0, 1.0);
    auto clip = [](double v) { return int64_t(std::max(-32768.0, std::min(32767.0, std::round(v)))); };
    const int spacing[4] = {2896, 1295, 632, 314};
    JobData data;
    data.job = job;
    const std::vector<int> blocks = job.block_list();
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
        std::vector<Beat> ce = channel_beats(job, g, h);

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

namespace {

// Output beats of a K-best job, one per element
Reference kbest_reference(const JobData& data) {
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
            ref.element_end.push_back(true);
        }
    }
    return ref;
}

}  // namespace

Reference reference(const JobData& data) {
    const Job& job = data.job;
    if (job.kbest) {
        return kbest_reference(data);
    }
    Reference ref;
    std::vector<int> mods;
    for (int l = 0; l < job.layers; l++) {
        mods.push_back(int((job.mod >> (2 * l)) & 3));
    }
    for (int g = 0; g < job.groups; g++) {
        hmd::GroupIn in{job.layers, job.mask, job.reg, 64, data.h[g]};
        // A near-singular group of a Jacobi job runs in exact mode
        hmd::WeightOut w = hmd::weight_build(in);
        hmd::JacobiOut jacobi = hmd::jacobi_build(in);
        const bool use_jacobi = job.jacobi && !jacobi.near_singular;
        if (use_jacobi) {
            w.dd = jacobi.dd;
            w.f = jacobi.w.f;
        }
        std::vector<hmd::LayerParams> params;
        for (int l = 0; l < job.layers; l++) {
            params.push_back(hmd::layer_params(w.dd[l], w.f, job.reg, job.llr_scale));
        }
        ref.ns_groups += w.near_singular;
        const int elements = 14 * job.subcarriers();
        for (int e = 0; e < elements; e++) {
            hmd::ReOut out = use_jacobi ? hmd::jacobi_apply_re(jacobi, job.iterations, job.weight, params, mods,
                                                               job.symbols, data.y[g][e])
                                        : hmd::apply_re(w, params, mods, job.symbols, data.y[g][e]);
            ref.saturated += out.saturated;
            uint32_t user = uint32_t(job.tag) | (uint32_t(g) << 8) |
                            (uint32_t(e / job.subcarriers()) << 18) | (uint32_t(w.near_singular) << 23);
            std::vector<Beat> beats;
            if (job.symbols) {
                Beat beat;
                for (int l = 0; l < job.layers; l++) {
                    beat.data[l] = pack_iq(out.z[l]);
                    beat.keep |= uint64_t(0xF) << (4 * l);
                }
                beats.push_back(beat);
            } else {
                std::vector<uint8_t> bytes;
                for (int v : out.llr) {
                    bytes.push_back(uint8_t(int8_t(v)));
                }
                for (size_t first = 0; first < bytes.size(); first += 64) {
                    Beat beat;
                    for (size_t n = first; n < bytes.size() && n < first + 64; n++) {
                        size_t byte = n - first;
                        beat.data[byte / 4] |= uint32_t(bytes[n]) << (8 * (byte % 4));
                        beat.keep |= uint64_t(1) << byte;
                    }
                    beats.push_back(beat);
                }
            }
            for (size_t i = 0; i < beats.size(); i++) {
                beats[i].user = user;
                beats[i].last = e == elements - 1 && i + 1 == beats.size();
                ref.beats.push_back(beats[i]);
                ref.element_end.push_back(i + 1 == beats.size());
            }
        }
    }
    return ref;
}

Reference reference_tx(const JobData& data) {
    const Job& job = data.job;
    Reference ref;
    std::vector<uint32_t> power;
    for (int l = 0; l < job.layers; l++) {
        power.push_back(l % 2 == 0 ? job.power & 0xFFFF : job.power >> 16);
    }
    const std::vector<int> blocks = job.block_list();
    for (int g = 0; g < job.groups; g++) {
        hmd::GroupIn in{job.layers, job.mask, job.reg, 64, data.h[g]};
        hmd::PrecodeOut p = hmd::precode_build(in, power);
        ref.ns_groups += p.near_singular;
        const int elements = 14 * job.subcarriers();
        for (int e = 0; e < elements; e++) {
            hmd::TxOut out = hmd::apply_tx(p, data.s[g][e]);
            ref.saturated += out.saturated;
            for (size_t i = 0; i < blocks.size(); i++) {
                Beat beat;
                for (int k = 0; k < 16; k++) {
                    beat.data[k] = pack_iq(out.tx[16 * blocks[i] + k]);
                }
                beat.keep = ~uint64_t(0);
                beat.user = uint32_t(job.tag) | (uint32_t(g) << 8) | (uint32_t(e / job.subcarriers()) << 18) |
                            (uint32_t(p.near_singular) << 23);
                beat.last = e == elements - 1 && i + 1 == blocks.size();
                ref.beats.push_back(beat);
                ref.element_end.push_back(i + 1 == blocks.size());
            }
        }
    }
    return ref;
}

Job base_job(int tag) {
    Job job;
    job.tag = tag;
    return job;
}

Job kbest_job(int tag) {
    Job job = base_job(tag);
    job.kbest = true;
    job.mask = 0xFFFF;
    job.reg = 40000;
    return job;
}

}  // namespace bench
