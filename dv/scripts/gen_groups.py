#!/usr/bin/env python3
"""Rayleigh test groups for the accuracy, corner and design-review tests"""

import argparse
import struct
import sys

import numpy as np

NUM_ANT = 64
SYMBOLS = 14
CHANNEL_RMS = 2048.0
MAGIC = b"HMDGRP1\0"
HEADER_WORDS = 16

# Per-dimension bits and normalization of QPSK, 16-, 64- and 256-QAM
DIM_BITS = (1, 2, 3, 4)
NORM = (2.0, 10.0, 42.0, 170.0)


def gray_level(bits):
    """Level of the bits c0 .. c(m-1) of one dimension, c0 first."""
    level = 1 - 2 * bits[-1]
    for i in range(len(bits) - 2, -1, -1):
        level = (1 - 2 * bits[i]) * ((1 << (len(bits) - 1 - i)) - level)
    return level


def level_table(mod):
    """Levels indexed by the code c0 + 2 c1 + ..."""
    m = DIM_BITS[mod]
    return np.array([gray_level([(code >> i) & 1 for i in range(m)]) for code in range(1 << m)])


def modulate(mod, bits):
    """Unit-power points of bits[..., 0:2m], even bits on I and odd bits on Q."""
    m = DIM_BITS[mod]
    table = level_table(mod)
    code_i = np.zeros(bits.shape[:-1], dtype=np.int64)
    code_q = np.zeros(bits.shape[:-1], dtype=np.int64)
    for i in range(m):
        code_i |= bits[..., 2 * i].astype(np.int64) << i
        code_q |= bits[..., 2 * i + 1].astype(np.int64) << i
    return (table[code_i] + 1j * table[code_q]) / np.sqrt(NORM[mod])


def clamp16(values):
    return np.clip(np.rint(values), -32768, 32767).astype(np.int16)


def pick_mask(rng, antennas):
    if antennas >= NUM_ANT:
        return (1 << NUM_ANT) - 1
    mask = 0
    for ant in rng.choice(NUM_ANT, size=antennas, replace=False):
        mask |= 1 << int(ant)
    return mask


def make_group(rng, setting):
    """One group of setting: antennas, layers, mods, gsize, snr, reg mode,
    zero and copied layer, LLR scale."""
    layers = setting["layers"]
    elements = SYMBOLS * (12 << setting["gsize"])
    mask = pick_mask(rng, setting["antennas"])
    enabled = np.array([(mask >> ant) & 1 for ant in range(NUM_ANT)], dtype=bool)
    mods = setting["mods"]

    # Channel
    part = CHANNEL_RMS / np.sqrt(2.0)
    h = rng.normal(0.0, part, (NUM_ANT, layers)) + 1j * rng.normal(0.0, part, (NUM_ANT, layers))
    if setting.get("zero_layer", -1) >= 0:
        h[:, setting["zero_layer"]] = 0.0
    if setting.get("copy_layer", -1) >= 0:
        h[:, setting["copy_layer"]] = h[:, 0]
    h_int = clamp16(h.real) + 1j * clamp16(h.imag)
    h_int[~enabled, :] = 0

    # Symbols and samples
    bits = np.zeros((elements, layers, 8), dtype=np.uint8)
    x = np.zeros((elements, layers), dtype=complex)
    for layer in range(layers):
        q = 2 * DIM_BITS[mods[layer]]
        bits[:, layer, :q] = rng.integers(0, 2, (elements, q))
        x[:, layer] = modulate(mods[layer], bits[:, layer, :q])
    noise_var = CHANNEL_RMS**2 / 10.0 ** (setting["snr"] / 10.0)
    noise = rng.normal(0.0, np.sqrt(noise_var / 2), (elements, NUM_ANT)) + 1j * rng.normal(
        0.0, np.sqrt(noise_var / 2), (elements, NUM_ANT)
    )
    y = x @ h_int.T + noise
    y_int = clamp16(y.real) + 1j * clamp16(y.imag)
    y_int[:, ~enabled] = 0

    reg = 0 if setting["reg"] == "zero" else int(round(noise_var))
    mod_word = 0
    for layer in range(16):
        mod_word |= (mods[layer % len(mods)] & 3) << (2 * layer)
    return {
        "layers": layers,
        "gsize": setting["gsize"],
        "elements": elements,
        "snr": setting["snr"],
        "reg": reg,
        "llr_scale": setting.get("llr_scale", 1024),
        "mod": mod_word,
        "mask": mask,
        "zero_layer": setting.get("zero_layer", -1),
        "copy_layer": setting.get("copy_layer", -1),
        "h": h_int,
        "y": y_int,
        "bits": bits,
    }


def mixed_mods(layers):
    return [layer % 4 for layer in range(layers)]


def preset_settings(name, count):
    """Settings of the groups, one per group."""
    settings = []
    if name == "accuracy":
        snrs = (10.0, 15.0, 20.0, 25.0, 30.0)
        for index in range(count):
            settings.append(
                {"antennas": 64, "layers": 16, "mods": mixed_mods(16), "gsize": 0,
                 "snr": snrs[index % len(snrs)], "reg": "mmse", "llr_scale": 1024})
    elif name == "review":
        shapes = ((64, 16), (32, 8), (16, 4))
        for index in range(count):
            antennas, layers = shapes[(index // 2) % len(shapes)]
            settings.append(
                {"antennas": antennas, "layers": layers, "mods": mixed_mods(layers), "gsize": 0,
                 "snr": 30.0, "reg": "mmse" if index % 2 == 0 else "zero", "llr_scale": 1024})
    elif name == "rank":
        cases = (
            {"antennas": 64, "layers": 8, "zero_layer": 3},
            {"antennas": 16, "layers": 4, "zero_layer": 1},
            {"antennas": 32, "layers": 16, "zero_layer": 15},
            {"antennas": 64, "layers": 8, "copy_layer": 5},
            {"antennas": 32, "layers": 4, "copy_layer": 2},
        )
        for index in range(count):
            setting = dict(cases[index % len(cases)])
            setting.update({"mods": mixed_mods(setting["layers"]), "gsize": 0, "snr": 30.0,
                            "reg": "zero", "llr_scale": 1024})
            settings.append(setting)
    else:
        sys.exit(f"gen_groups: unknown preset {name}")
    return settings


def write_groups(path, groups):
    with open(path, "wb") as out:
        out.write(MAGIC)
        out.write(struct.pack("<i", len(groups)))
        for group in groups:
            header = [
                NUM_ANT, group["layers"], group["gsize"], group["elements"],
                int(round(group["snr"] * 1000)), group["reg"], group["llr_scale"],
                group["mod"], group["mask"] & 0xFFFFFFFF, group["mask"] >> 32,
                group["zero_layer"], group["copy_layer"], 0, 0, 0, 0,
            ]
            out.write(struct.pack("<16I", *[value & 0xFFFFFFFF for value in header]))
            h = np.stack([group["h"].real, group["h"].imag], axis=-1).astype("<i2")
            y = np.stack([group["y"].real, group["y"].imag], axis=-1).astype("<i2")
            out.write(h.tobytes())
            out.write(y.tobytes())
            out.write(group["bits"].astype(np.uint8).tobytes())


def main():
    parser = argparse.ArgumentParser(description="Write Rayleigh test groups for the testbenches.")
    parser.add_argument("--preset", required=True, choices=("accuracy", "review", "rank"))
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    settings = preset_settings(args.preset, args.count)
    groups = []
    for index, setting in enumerate(settings):
        groups.append(make_group(rng, setting))
        if (index + 1) % max(1, args.count // 10) == 0 or index + 1 == args.count:
            print(f"gen_groups: {index + 1} of {args.count} {args.preset} groups", flush=True)
    write_groups(args.out, groups)
    print(f"gen_groups: wrote {args.out}", flush=True)


if __name__ == "__main__":
    main()
