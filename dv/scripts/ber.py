#!/usr/bin/env python3
"""Uncoded bit-error rates of the model's LLRs against NumPy's hard decisions"""

import argparse
import struct
import sys

import numpy as np

from gen_groups import DIM_BITS
from mmse_ref import REF_MAGIC, read_groups, read_model

MOD_NAMES = ("QPSK", "16QAM", "64QAM", "256QAM")


def read_reference(path, groups):
    hard_bits = []
    with open(path, "rb") as src:
        if src.read(8) != REF_MAGIC:
            sys.exit(f"ber: {path} is not a reference file")
        (count,) = struct.unpack("<i", src.read(4))
        if count != len(groups):
            sys.exit(f"ber: {path} holds {count} groups, expected {len(groups)}")
        for group in groups:
            elements, layers = struct.unpack("<2i", src.read(8))
            src.read(elements * layers * 16)
            hard = np.frombuffer(src.read(elements * layers * 8), dtype=np.uint8).reshape(elements, layers, 8)
            src.read(elements * layers * 32)
            hard_bits.append(hard)
    return hard_bits


def main():
    parser = argparse.ArgumentParser(description="Uncoded BER of the model against NumPy.")
    parser.add_argument("groups")
    parser.add_argument("reference")
    parser.add_argument("model")
    parser.add_argument("--target", default="", help="make target named with the printed curves")
    parser.add_argument("--source", default="the model", help="what wrote the LLRs, for the printed title")
    args = parser.parse_args()

    groups = read_groups(args.groups)
    hard_bits = read_reference(args.reference, groups)
    results = read_model(args.model, groups)
    print(f"ber: {len(groups)} groups", flush=True)

    # Count per SNR and modulation. A zero LLR decides nothing, so it counts
    # as half an error.
    table = {}
    for group, hard, result in zip(groups, hard_bits, results):
        for layer, mod in enumerate(group["mods"]):
            q = 2 * DIM_BITS[mod]
            truth = group["bits"][:, layer, :q]
            llr = result["llr"][:, layer, :q]
            decided = llr != 0
            model_bits = (llr < 0).astype(np.uint8)
            entry = table.setdefault((group["snr"], mod), [0, 0.0, 0, 0, 0])
            entry[0] += truth.size
            entry[1] += np.count_nonzero(decided & (model_bits != truth)) + 0.5 * np.count_nonzero(~decided)
            entry[2] += int(np.count_nonzero(hard[:, layer, :q] != truth))
            entry[3] += int(np.count_nonzero(decided & (model_bits != hard[:, layer, :q])))
            entry[4] += int(np.count_nonzero(~decided))

    where = f" ({args.target})" if args.target else ""
    print(f"uncoded BER{where}, LLR signs of {args.source} against NumPy's double-precision MMSE decisions")
    print(f"  {'SNR dB':>8} {'mod':>7} {'bits':>10} {'model BER':>11} {'NumPy BER':>11} {'differ':>8} "
          f"{'zero LLR':>9}")
    for (snr, mod) in sorted(table):
        bits, model_errors, numpy_errors, differ, zeros = table[(snr, mod)]
        print(f"  {snr:8.1f} {MOD_NAMES[mod]:>7} {bits:10d} {model_errors / bits:11.3e} "
              f"{numpy_errors / bits:11.3e} {differ:8d} {zeros:9d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
