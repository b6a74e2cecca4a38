#!/usr/bin/env python3
"""K-best accuracy of the LLR port against double-precision K-best, MMSE and max-log ML"""

import argparse
import struct
import sys

import numpy as np

import kbest_ref
from gen_groups import DIM_BITS, HEADER_WORDS, NUM_ANT, make_group, write_groups
from mmse_ref import estimate, read_groups, read_model, reference

MOD_NAMES = ("QPSK", "16QAM", "64QAM", "256QAM")
SNRS = (10.0, 15.0, 20.0, 25.0, 30.0)
LLR_SCALE = 1024
LLR_LIMIT = 127
BER_FLOOR = 1e-4
BER_RATIO = 1.1
AGREE_LIMIT = 0.99
CONFIDENT_NATS = 2.0


def settings(count):
    """Two 8x8 groups of S=24 for each 8-antenna group of four layers at
    S=12, the modulations and SNRs cycling."""
    out = []
    wide = 0
    narrow = 0
    for index in range(count):
        if index % 3 == 2:
            mod = narrow % 2
            snr = SNRS[(narrow // 2) % len(SNRS)]
            out.append({"antennas": 8, "layers": 4, "mods": [mod] * 4, "gsize": 0, "snr": snr, "reg": "mmse",
                        "llr_scale": LLR_SCALE})
            narrow += 1
        else:
            mod = wide % 4
            snr = SNRS[(wide // 4) % len(SNRS)]
            out.append({"antennas": 8, "layers": 8, "mods": [mod] * 8, "gsize": 1, "snr": snr, "reg": "mmse",
                        "llr_scale": LLR_SCALE})
            wide += 1
    return out


def llr_scales(path, count):
    """D_LLR_SCALE of every group of a groups file."""
    scales = []
    with open(path, "rb") as src:
        src.seek(12)
        for _ in range(count):
            header = struct.unpack(f"<{HEADER_WORDS}i", src.read(4 * HEADER_WORDS))
            layers, elements = header[1], header[3]
            scales.append(header[6])
            src.seek(NUM_ANT * layers * 4 + elements * NUM_ANT * 4 + elements * layers * 8, 1)
    return scales


def sign_errors(llr, truth):
    """Errors of the LLR signs against the sent bits, a zero LLR counting half."""
    decided = llr != 0
    return float(np.count_nonzero(decided & ((llr < 0) != (truth != 0)))) + 0.5 * np.count_nonzero(~decided)


def compare(groups_path, port_path, target, ber_limits):
    groups = read_groups(groups_path)
    port = read_model(port_path, groups)
    scales = llr_scales(groups_path, len(groups))
    print(f"kbest_accuracy: {len(groups)} groups from {groups_path}, LLRs of the port from {port_path}", flush=True)

    table = {}
    for index, (group, result, scale) in enumerate(zip(groups, port, scales)):
        h, y = kbest_ref.enabled_part(group)
        layers = group["layers"]
        mods = group["mods"]
        sigma2 = float(group["reg"])
        kbest = kbest_ref.kbest_llrs(h, y, sigma2, mods)
        mmse_hard, _ = reference(group, estimate(group))
        nats = result["llr"].astype(float) * 256.0 / scale
        exhaustive = layers == 4 and max(mods) <= 1
        ml = kbest_ref.ml_llrs(h, y, sigma2, mods) if exhaustive else None
        limit = LLR_LIMIT * 256.0 / scale
        mod = mods[0]
        key = (f"{h.shape[0]}x{layers}", group["snr"], mod)
        entry = table.setdefault(key, {"bits": 0, "mmse": 0.0, "kbest": 0.0, "block": 0.0, "ml": 0.0,
                                       "confident": 0, "agree": 0, "kbest_agree": 0, "squared": 0.0,
                                       "ns": 0, "groups": 0})
        entry["groups"] += 1
        entry["ns"] += result["ns"]
        for layer in range(layers):
            q = 2 * DIM_BITS[mods[layer]]
            truth = group["bits"][:, layer, :q]
            entry["bits"] += truth.size
            entry["mmse"] += float(np.count_nonzero(mmse_hard[:, layer, :q] != truth))
            entry["kbest"] += sign_errors(kbest[:, layer, :q], truth)
            entry["block"] += sign_errors(nats[:, layer, :q], truth)
            if ml is None:
                continue
            reference_llr = ml[:, layer, :q]
            entry["ml"] += sign_errors(reference_llr, truth)
            confident = np.abs(reference_llr) > CONFIDENT_NATS
            entry["confident"] += int(np.count_nonzero(confident))
            entry["agree"] += int(np.count_nonzero(confident & (np.sign(nats[:, layer, :q]) == np.sign(reference_llr))))
            entry["kbest_agree"] += int(np.count_nonzero(confident & (np.sign(kbest[:, layer, :q]) ==
                                                                      np.sign(reference_llr))))
            clipped = np.clip(reference_llr, -limit, limit)
            entry["squared"] += float(np.sum((np.clip(nats[:, layer, :q], -limit, limit) - clipped) ** 2))
        if (index + 1) % max(1, len(groups) // 10) == 0:
            print(f"kbest_accuracy: {index + 1} of {len(groups)} groups compared", flush=True)

    where = f" ({target})" if target else ""
    failures = []
    notes = []
    print(f"LLR-sign BER of the LLR port in K-best mode{where}")
    print(f"  {'shape':>5} {'SNR dB':>7} {'mod':>7} {'groups':>6} {'bits':>9} {'MMSE':>10} {'K-best':>10} "
          f"{'block':>10} {'ML':>10} {'block/K-best':>12} {'flagged':>7}")
    for key in sorted(table):
        shape, snr, mod = key
        entry = table[key]
        bits = entry["bits"]
        rates = {name: entry[name] / bits for name in ("mmse", "kbest", "block", "ml")}
        ratio = rates["block"] / rates["kbest"] if rates["kbest"] > 0 else float("nan")
        ml_text = f"{rates['ml']:10.3e}" if entry["confident"] or shape.endswith("x4") else f"{'-':>10}"
        print(f"  {shape:>5} {snr:7.1f} {MOD_NAMES[mod]:>7} {entry['groups']:6d} {bits:9d} {rates['mmse']:10.3e} "
              f"{rates['kbest']:10.3e} {rates['block']:10.3e} {ml_text} {ratio:12.3f} {entry['ns']:7d}")
        if entry["ns"]:
            failures.append(f"{shape} {snr} dB {MOD_NAMES[mod]}: {entry['ns']} groups flagged near-singular")
        if shape == "8x8" and rates["kbest"] > BER_FLOOR:
            # The bit error limits are set on 2,000 groups, so a smaller run only prints them
            checks = failures if ber_limits else notes
            if rates["block"] > BER_RATIO * rates["kbest"]:
                checks.append(f"8x8 {snr} dB {MOD_NAMES[mod]}: block BER {rates['block']:.3e} above "
                              f"{BER_RATIO} times the double-precision K-best's {rates['kbest']:.3e}")
            if not rates["block"] < rates["mmse"]:
                checks.append(f"8x8 {snr} dB {MOD_NAMES[mod]}: block BER {rates['block']:.3e} not below "
                              f"MMSE's {rates['mmse']:.3e} (double-precision K-best {rates['kbest']:.3e})")

    print(f"LLR signs and error against exhaustive max-log ML at four layers{where}, both clipped to "
          f"+-{LLR_LIMIT} LSBs")
    print(f"  {'shape':>5} {'SNR dB':>7} {'mod':>7} {'|ML| > 2':>9} {'block agrees':>13} {'K-best agrees':>14} "
          f"{'MSE nats^2':>11}")
    agree_all = 0
    confident_all = 0
    for key in sorted(table):
        shape, snr, mod = key
        entry = table[key]
        if not shape.endswith("x4"):
            continue
        confident = entry["confident"]
        agree = entry["agree"] / confident if confident else float("nan")
        kbest_agree = entry["kbest_agree"] / confident if confident else float("nan")
        mse = entry["squared"] / entry["bits"]
        agree_all += entry["agree"]
        confident_all += confident
        print(f"  {shape:>5} {snr:7.1f} {MOD_NAMES[mod]:>7} {confident:9d} {100.0 * agree:12.3f}% "
              f"{100.0 * kbest_agree:13.3f}% {mse:11.4f}")
        if confident == 0 or agree < AGREE_LIMIT:
            failures.append(f"{shape} {snr} dB {MOD_NAMES[mod]}: block signs agree with ML on "
                            f"{100.0 * agree:.3f}% of {confident} bits with |ML LLR| > {CONFIDENT_NATS}")
    if confident_all == 0:
        failures.append("no four-layer group was compared with max-log ML")
    else:
        print(f"kbest_accuracy{where}: block signs agree with max-log ML on {100.0 * agree_all / confident_all:.3f}% "
              f"of {confident_all} bits with |ML LLR| > {CONFIDENT_NATS} nats, limit {100.0 * AGREE_LIMIT:.0f}%")

    for text in notes:
        print(f"kbest_accuracy: note {text}")
    for text in failures:
        print(f"kbest_accuracy: FAIL {text}")
    if failures:
        return 1
    print("kbest_accuracy: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description="K-best accuracy groups and their comparison.")
    parser.add_argument("--write", help="write this many groups to OUT", type=int)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", help="groups file to write")
    parser.add_argument("--compare", nargs=2, metavar=("GROUPS", "PORT"), help="groups and the port's LLRs")
    parser.add_argument("--target", default="", help="make target named with the printed figures")
    parser.add_argument("--ber-limits", action="store_true",
                        help="hold the 8x8 bit error rates to their limits, for runs of 2,000 groups")
    args = parser.parse_args()

    if args.write:
        rng = np.random.default_rng(args.seed)
        groups = []
        for index, setting in enumerate(settings(args.write)):
            groups.append(make_group(rng, setting))
            if (index + 1) % max(1, args.write // 10) == 0:
                print(f"kbest_accuracy: {index + 1} of {args.write} groups drawn", flush=True)
        write_groups(args.out, groups)
        print(f"kbest_accuracy: wrote {args.out}", flush=True)
        return 0
    if args.compare:
        return compare(args.compare[0], args.compare[1], args.target, args.ber_limits)
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
