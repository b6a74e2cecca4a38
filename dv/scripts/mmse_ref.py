#!/usr/bin/env python3
"""Double-precision unbiased MMSE reference and the equalized-symbol error"""

import argparse
import struct
import sys

import numpy as np

from gen_groups import DIM_BITS, HEADER_WORDS, MAGIC, NORM, NUM_ANT, level_table

REF_MAGIC = b"HMDREF1\0"
MODEL_MAGIC = b"HMDMDL1\0"
UNIT = 4096.0


def read_groups(path):
    """Groups of dv/scripts/gen_groups.py, with complex h and y."""
    groups = []
    with open(path, "rb") as src:
        if src.read(8) != MAGIC:
            sys.exit(f"mmse_ref: {path} is not a groups file")
        (count,) = struct.unpack("<i", src.read(4))
        for _ in range(count):
            header = struct.unpack(f"<{HEADER_WORDS}i", src.read(4 * HEADER_WORDS))
            num_ant, layers, gsize, elements = header[0:4]
            if num_ant != NUM_ANT:
                sys.exit(f"mmse_ref: {path} holds groups for {num_ant} antennas")
            h = np.frombuffer(src.read(num_ant * layers * 4), dtype="<i2").reshape(num_ant, layers, 2)
            y = np.frombuffer(src.read(elements * num_ant * 4), dtype="<i2").reshape(elements, num_ant, 2)
            bits = np.frombuffer(src.read(elements * layers * 8), dtype=np.uint8).reshape(elements, layers, 8)
            mod_word = header[7] & 0xFFFFFFFF
            mask = (header[8] & 0xFFFFFFFF) | ((header[9] & 0xFFFFFFFF) << 32)
            groups.append({
                "layers": layers,
                "gsize": gsize,
                "elements": elements,
                "snr": header[4] / 1000.0,
                "reg": header[5] & 0xFFFFFFFF,
                "mods": [(mod_word >> (2 * layer)) & 3 for layer in range(layers)],
                "mask": mask,
                "h": h[..., 0].astype(float) + 1j * h[..., 1].astype(float),
                "y": y[..., 0].astype(float) + 1j * y[..., 1].astype(float),
                "bits": bits,
            })
    return groups


def read_model(path, groups):
    """Equalized symbols and LLRs that dv/harness/accuracy.cpp wrote."""
    results = []
    with open(path, "rb") as src:
        if src.read(8) != MODEL_MAGIC:
            sys.exit(f"mmse_ref: {path} is not a model output file")
        (count,) = struct.unpack("<i", src.read(4))
        if count != len(groups):
            sys.exit(f"mmse_ref: {path} holds {count} groups, expected {len(groups)}")
        for group in groups:
            elements, layers, exponent, near_singular = struct.unpack("<4i", src.read(16))
            if elements != group["elements"] or layers != group["layers"]:
                sys.exit(f"mmse_ref: {path} does not match the groups")
            z = np.frombuffer(src.read(elements * layers * 4), dtype="<i2").reshape(elements, layers, 2)
            llr = np.frombuffer(src.read(elements * layers * 8), dtype=np.int8).reshape(elements, layers, 8)
            results.append({
                "z": (z[..., 0].astype(float) + 1j * z[..., 1].astype(float)) / UNIT,
                "llr": llr,
                "f": exponent,
                "ns": near_singular,
            })
    return results


def estimate(group):
    """Unbiased MMSE estimate of every element and layer. With zero
    regularization the pseudo-inverse stands in, and a layer with no gain
    estimates zero."""
    enabled = np.array([(group["mask"] >> ant) & 1 for ant in range(NUM_ANT)], dtype=bool)
    h = group["h"][enabled, :]
    y = group["y"][:, enabled]
    layers = group["layers"]
    if group["reg"] > 0:
        gram = h.conj().T @ h + group["reg"] * np.eye(layers)
        weights = np.linalg.solve(gram, h.conj().T)
    else:
        weights = np.linalg.pinv(h)
    gain = np.real(np.diag(weights @ h))
    biased = y @ weights.T
    unbiased = np.zeros_like(biased)
    alive = gain > 1e-9
    unbiased[:, alive] = biased[:, alive] / gain[alive]
    return unbiased


def decide(mod, values):
    """Hard bits of one dimension and their distance to the nearest point
    where the bit flips, in units of half the level spacing."""
    m = DIM_BITS[mod]
    table = level_table(mod)
    scaled = values * np.sqrt(NORM[mod])
    top = (1 << m) - 1
    nearest = np.clip(2 * np.floor(scaled / 2.0) + 1, -top, top)
    code_of = {int(level): code for code, level in enumerate(table)}
    codes = np.array([code_of[int(level)] for level in nearest.ravel()]).reshape(values.shape)
    hard = np.zeros(values.shape + (m,), dtype=np.uint8)
    margin = np.zeros(values.shape + (m,), dtype=np.float32)
    levels = np.arange(-top, top + 1, 2)
    for bit in range(m):
        hard[..., bit] = (codes >> bit) & 1
        flips = [level + 1 for level in levels[:-1]
                 if ((code_of[int(level)] >> bit) & 1) != ((code_of[int(level + 2)] >> bit) & 1)]
        distance = np.min(np.abs(scaled[..., None] - np.array(flips)[None, :]), axis=-1)
        margin[..., bit] = distance
    return hard, margin


def reference(group, xhat):
    """Hard bits and margins per element, layer and bit b0 .. b7."""
    elements, layers = xhat.shape
    hard = np.zeros((elements, layers, 8), dtype=np.uint8)
    margin = np.zeros((elements, layers, 8), dtype=np.float32)
    for layer, mod in enumerate(group["mods"]):
        m = DIM_BITS[mod]
        hard_i, margin_i = decide(mod, xhat[:, layer].real)
        hard_q, margin_q = decide(mod, xhat[:, layer].imag)
        for i in range(m):
            hard[:, layer, 2 * i] = hard_i[:, i]
            hard[:, layer, 2 * i + 1] = hard_q[:, i]
            margin[:, layer, 2 * i] = margin_i[:, i]
            margin[:, layer, 2 * i + 1] = margin_q[:, i]
    return hard, margin


def write_reference(path, groups, estimates):
    with open(path, "wb") as out:
        out.write(REF_MAGIC)
        out.write(struct.pack("<i", len(groups)))
        for group, xhat in zip(groups, estimates):
            hard, margin = reference(group, xhat)
            out.write(struct.pack("<2i", *xhat.shape))
            out.write(np.stack([xhat.real, xhat.imag], axis=-1).astype("<f8").tobytes())
            out.write(hard.tobytes())
            out.write(margin.astype("<f4").tobytes())


def db(value):
    return 10.0 * np.log10(max(value, 1e-30))


def compare(groups, estimates, results, limit_db, source):
    """Equalized-symbol error per SNR and over the set."""
    bins = {}
    worst = (-1e9, -1)
    for index, (group, xhat, result) in enumerate(zip(groups, estimates, results)):
        error = float(np.sum(np.abs(result["z"] - xhat) ** 2))
        power = float(np.sum(np.abs(xhat) ** 2))
        entry = bins.setdefault(group["snr"], [0.0, 0.0, 0])
        entry[0] += error
        entry[1] += power
        entry[2] += 1
        worst = max(worst, (db(error / power), index))

    print(f"equalized-symbol error of {source} against NumPy's unbiased MMSE estimate")
    print(f"  {'SNR dB':>8} {'groups':>8} {'error dB':>10}")
    failed = False
    total_error = 0.0
    total_power = 0.0
    for snr in sorted(bins):
        error, power, count = bins[snr]
        total_error += error
        total_power += power
        value = db(error / power)
        failed = failed or value > limit_db
        print(f"  {snr:8.1f} {count:8d} {value:10.2f}")
    overall = db(total_error / total_power)
    failed = failed or overall > limit_db
    print(f"  {'all':>8} {len(groups):8d} {overall:10.2f}")
    print(f"  worst group {worst[1]}: {worst[0]:.2f} dB")
    return overall, failed


def main():
    parser = argparse.ArgumentParser(description="NumPy MMSE reference of test groups.")
    parser.add_argument("groups")
    parser.add_argument("--out", required=True, help="reference file for the testbenches and ber.py")
    parser.add_argument("--model", help="model or port output to hold to the reference")
    parser.add_argument("--source", default="the model", help="what wrote the output, for the printed title")
    parser.add_argument("--limit-db", type=float, default=-40.0)
    parser.add_argument("--target", default="", help="make target named with the printed figure")
    args = parser.parse_args()

    groups = read_groups(args.groups)
    print(f"mmse_ref: {len(groups)} groups from {args.groups}", flush=True)
    estimates = []
    for index, group in enumerate(groups):
        estimates.append(estimate(group))
        if (index + 1) % max(1, len(groups) // 10) == 0:
            print(f"mmse_ref: {index + 1} of {len(groups)} groups estimated", flush=True)
    write_reference(args.out, groups, estimates)
    print(f"mmse_ref: wrote {args.out}", flush=True)

    if args.model:
        results = read_model(args.model, groups)
        overall, failed = compare(groups, estimates, results, args.limit_db, args.source)
        where = f" ({args.target})" if args.target else ""
        print(f"accuracy{where}: {overall:.2f} dB over {len(groups)} groups, limit {args.limit_db:.1f} dB")
        if failed:
            print(f"mmse_ref: FAIL, error above {args.limit_db:.1f} dB")
            return 1
        print("mmse_ref: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
