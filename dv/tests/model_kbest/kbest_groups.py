#!/usr/bin/env python3
"""K-best groups for the stand-alone model run, and the check of its LLR file

  kbest_groups.py write --seed N --out GROUPS
  kbest_groups.py check GROUPS LLRS

The LLR file of kbest_run starts with "HMDKBL1\\0" and an int32 group count.
Each group has sixteen int32 words (elements, layers, LLRs per element,
near-singular flag, saturated LLRs, f, s2 and the layer of positions 0 to 7,
-1 past L), then int8 LLRs [E][B] in the packing order of the LLR port.
"""

import argparse
import os
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "scripts"))

import numpy as np  # noqa: E402

import gen_groups  # noqa: E402

SHAPES = ((64, 8), (32, 4), (16, 2), (64, 1), (16, 8))
SNRS = (10.0, 20.0, 30.0)

# Bit error rate from the LLR signs that each SNR must stay below
BER_LIMIT = {10.0: 0.03, 20.0: 1e-3, 30.0: 1e-4}


def settings():
    result = []
    for index in range(30):
        antennas, layers = SHAPES[index % len(SHAPES)]
        mods = [(layer + index) % 4 for layer in range(layers)]
        result.append({"antennas": antennas, "layers": layers, "mods": mods, "gsize": 0,
                       "snr": SNRS[(index // len(SHAPES)) % len(SNRS)], "reg": "mmse", "llr_scale": 256})
    return result


def write(args):
    rng = np.random.default_rng(args.seed)
    groups = [gen_groups.make_group(rng, setting) for setting in settings()]
    gen_groups.write_groups(args.out, groups)
    print(f"kbest_groups: wrote {len(groups)} groups to {args.out}", flush=True)
    return 0


def read_groups(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:8] != gen_groups.MAGIC:
        sys.exit(f"kbest_groups: {path} is not an uplink groups file")
    count = struct.unpack_from("<i", data, 8)[0]
    offset = 12
    groups = []
    for _ in range(count):
        header = struct.unpack_from("<16I", data, offset)
        offset += 64
        layers, elements = header[1], header[3]
        offset += 64 * layers * 4 + elements * 64 * 4
        bits = np.frombuffer(data, dtype=np.uint8, count=elements * layers * 8, offset=offset)
        offset += elements * layers * 8
        groups.append((header, bits.reshape(elements, layers, 8)))
    return groups


def check(args):
    groups = read_groups(args.groups)
    with open(args.llrs, "rb") as handle:
        data = handle.read()
    failures = 0
    if data[:8] != b"HMDKBL1\0" or struct.unpack_from("<i", data, 8)[0] != len(groups):
        print("kbest_groups: LLR file has the wrong magic or group count")
        return 1
    offset = 12
    errors = {snr: 0 for snr in SNRS}
    totals = {snr: 0 for snr in SNRS}
    for index, (header, bits) in enumerate(groups):
        record = struct.unpack_from("<16i", data, offset)
        offset += 64
        elements, layers, per_element, _, saturated = record[:5]
        mods = [(header[7] >> (2 * layer)) & 3 for layer in range(header[1])]
        expected = sum(2 * (mod + 1) for mod in mods)
        perm = sorted(record[7:7 + layers])
        if (elements, layers, per_element) != (header[3], header[1], expected) or perm != list(range(layers)):
            print(f"kbest_groups: group {index} has a wrong record {record}")
            failures += 1
            offset += elements * per_element
            continue
        llr = np.frombuffer(data, dtype=np.int8, count=elements * per_element, offset=offset)
        llr = llr.reshape(elements, per_element).astype(int)
        offset += elements * per_element
        if saturated > int(np.sum(np.abs(llr) == 127)):
            print(f"kbest_groups: group {index} counts {saturated} saturated LLRs above those at 127")
            failures += 1

        # Hard decisions in the job's layer order, LLR > 0 for a zero bit
        column = 0
        snr = header[4] / 1000.0
        for layer, mod in enumerate(mods):
            q = 2 * (mod + 1)
            decided = (llr[:, column:column + q] < 0).astype(np.uint8)
            errors[snr] += int(np.sum(decided != bits[:, layer, :q]))
            totals[snr] += elements * q
            column += q
    if offset != len(data):
        print("kbest_groups: LLR file has trailing or missing bytes")
        failures += 1
    for snr in SNRS:
        ber = errors[snr] / max(1, totals[snr])
        ok = totals[snr] > 0 and ber <= BER_LIMIT[snr]
        print(f"kbest_groups: {snr:4.1f} dB, bit error rate {ber:.2e} over {totals[snr]} bits"
              f" (limit {BER_LIMIT[snr]:.0e}) {'ok' if ok else 'FAIL'}")
        failures += 0 if ok else 1
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Write K-best groups or check the LLRs of kbest_run.")
    commands = parser.add_subparsers(dest="command", required=True)
    writer = commands.add_parser("write")
    writer.add_argument("--seed", type=int, required=True)
    writer.add_argument("--out", required=True)
    checker = commands.add_parser("check")
    checker.add_argument("groups")
    checker.add_argument("llrs")
    args = parser.parse_args()
    return write(args) if args.command == "write" else check(args)


if __name__ == "__main__":
    sys.exit(main())
