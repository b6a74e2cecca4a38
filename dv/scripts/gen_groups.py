#!/usr/bin/env python3
"""Rayleigh test groups for the accuracy, corner, design-review and downlink tests

Every number is little-endian. An uplink file (presets accuracy, review and
rank) starts with the magic "HMDGRP1\0" and an int32 group count. Each group
has sixteen uint32 header words, then h, y and bits:

  0 antennas (64)       4 SNR in mdB         8 mask [31:0]     12 symbol output (0)
  1 layers L            5 D_REG              9 mask [63:32]    13 copy kind
  2 GSIZE code          6 D_LLR_SCALE       10 zero layer      14 copy source
  3 elements E          7 D_MOD             11 copied layer    15 copy factor, F=16
  h     int16 [64][L][I, Q]    estimate of antenna k and layer l
  y     int16 [E][64][I, Q]    samples, zero on disabled antennas
  bits  uint8 [E][L][8]        b0 .. b7 of each layer's symbol, zero past Q

Word 10 and 11 are -1 when no layer is zero or copied. The copy kind is 0 for
an exact copy, 1 scaled by the factor, 2 rotated by the factor times 2 pi (a
fraction of a turn) and 3 scaled by the factor and rotated by a quarter turn.

A downlink file (presets downlink and downlink_64x2, and the downlink half of
rank) starts with "HMDDLG1\0" and an int32 group count. Each group has 24
uint32 header words, then h, s and bits:

  0 to 15   as above, with word 5 holding D_REG (alpha) and word 6 zero
  16 to 23  D_POWER0 .. D_POWER7, layer 2i in [15:0] and 2i+1 in [31:16], F=14
  h     int16 [64][L][I, Q]    estimate of antenna k and layer l (lane k mod 16
                               of the CE beat of block k / 16 and layer l)
  s     int16 [E][16][I, Q]    SYM beat lanes at F=12, levels n * dK, zero at
                               and above L
  bits  uint8 [E][L][8]        b0 .. b7 of each layer's symbol, zero past Q
"""

import argparse
import os
import struct
import sys

# Keep BLAS on one thread, because the matrices are small and a thread pool
# per process starves on a shared machine
for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

NUM_ANT = 64
SYMBOLS = 14
CHANNEL_RMS = 2048.0
MAGIC = b"HMDGRP1\0"
HEADER_WORDS = 16
DL_MAGIC = b"HMDDLG1\0"
DL_HEADER_WORDS = 24
LANES = 16

# Per-dimension bits and normalization of QPSK, 16-, 64- and 256-QAM
DIM_BITS = (1, 2, 3, 4)
NORM = (2.0, 10.0, 42.0, 170.0)

# Level spacing at F=12, round(4096 / sqrt(K))
SPACING = (2896, 1295, 632, 314)
POWER_UNIT = 16384
POWER_SPREAD = 251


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


def draw_channel(rng, setting):
    """Mask and 16-bit channel of a group, with its zero or copied layer."""
    layers = setting["layers"]
    mask = pick_mask(rng, setting["antennas"])
    enabled = np.array([(mask >> ant) & 1 for ant in range(NUM_ANT)], dtype=bool)
    part = CHANNEL_RMS / np.sqrt(2.0)
    h = rng.normal(0.0, part, (NUM_ANT, layers)) + 1j * rng.normal(0.0, part, (NUM_ANT, layers))
    if setting.get("zero_layer", -1) >= 0:
        h[:, setting["zero_layer"]] = 0.0
    if setting.get("copy_layer", -1) >= 0:
        h[:, setting["copy_layer"]] = h[:, setting.get("copy_source", 0)] * copy_factor(setting)
    h_int = clamp16(h.real) + 1j * clamp16(h.imag)
    h_int[~enabled, :] = 0
    return mask, enabled, h_int


def mod_word_of(mods):
    """D_MOD word, the layer codes repeated over all 16 layers."""
    word = 0
    for layer in range(16):
        word |= (mods[layer % len(mods)] & 3) << (2 * layer)
    return word


def make_group(rng, setting):
    """One group of setting: antennas, layers, mods, gsize, snr, reg mode,
    zero and copied layer, LLR scale."""
    layers = setting["layers"]
    elements = SYMBOLS * (12 << setting["gsize"])
    mods = setting["mods"]
    mask, enabled, h_int = draw_channel(rng, setting)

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
    mod_word = mod_word_of(mods)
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
        "copy_kind": setting.get("copy_kind", 0),
        "copy_source": setting.get("copy_source", 0),
        "copy_value": setting.get("copy_value", 0.0),
        "h": h_int,
        "y": y_int,
        "bits": bits,
    }


def copy_factor(setting):
    """Complex factor of a copied layer."""
    kind = setting.get("copy_kind", 0)
    value = setting.get("copy_value", 0.0)
    if kind == 1:
        return value
    if kind == 2:
        return np.exp(2j * np.pi * value)
    if kind == 3:
        return 1j * value
    return 1.0


def spread_powers(rng, layers):
    """Layer powers at F=14, the strongest between -3 dB and +6 dB, the
    others down to 24 dB below it."""
    top = rng.uniform(0.5, 4.0) * POWER_UNIT
    values = top * 10.0 ** (-rng.uniform(0.0, 2.4, layers))
    values[rng.integers(0, layers)] = top
    powers = np.clip(np.rint(values), 1, 65535).astype(np.int64)
    floor = -(-int(powers.max()) // POWER_SPREAD)
    return [max(int(value), floor) for value in powers]


def widest_powers(rng, layers, strong):
    """Layer powers at F=14 with the strong layer at the largest power that
    the 24 dB spread allows above the others."""
    top = min(65535, int(round(rng.uniform(0.5, 4.0) * POWER_UNIT)))
    bottom = -(-top // POWER_SPREAD)
    return [top if layer == strong else bottom for layer in range(layers)]


def make_downlink_group(rng, setting):
    """One downlink group: channel, layer powers and unit-power QAM symbols."""
    layers = setting["layers"]
    elements = SYMBOLS * (12 << setting["gsize"])
    mods = setting["mods"]
    mask, enabled, h_int = draw_channel(rng, setting)

    # Symbols on the level spacing
    bits = np.zeros((elements, layers, 8), dtype=np.uint8)
    s = np.zeros((elements, LANES), dtype=complex)
    for layer in range(layers):
        mod = mods[layer]
        m = DIM_BITS[mod]
        bits[:, layer, :2 * m] = rng.integers(0, 2, (elements, 2 * m))
        table = level_table(mod)
        code_i = np.zeros(elements, dtype=np.int64)
        code_q = np.zeros(elements, dtype=np.int64)
        for i in range(m):
            code_i |= bits[:, layer, 2 * i].astype(np.int64) << i
            code_q |= bits[:, layer, 2 * i + 1].astype(np.int64) << i
        s[:, layer] = SPACING[mod] * (table[code_i] + 1j * table[code_q])

    if setting.get("strong") is not None:
        powers = widest_powers(rng, layers, setting["strong"])
    else:
        powers = setting.get("powers") or spread_powers(rng, layers)
    noise_var = CHANNEL_RMS**2 / 10.0 ** (setting["snr"] / 10.0)
    alpha = 0 if setting["reg"] == "zero" else int(round(noise_var))
    mod_word = mod_word_of(mods)
    return {
        "downlink": True,
        "layers": layers,
        "gsize": setting["gsize"],
        "elements": elements,
        "snr": setting["snr"],
        "reg": alpha,
        "mod": mod_word,
        "mask": mask,
        "zero_layer": setting.get("zero_layer", -1),
        "copy_layer": setting.get("copy_layer", -1),
        "copy_kind": setting.get("copy_kind", 0),
        "copy_source": setting.get("copy_source", 0),
        "copy_value": setting.get("copy_value", 0.0),
        "powers": powers,
        "h": h_int,
        "s": s,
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
    elif name in ("rank", "rank_downlink"):
        # The first ten groups are the original rank cases, and the copies of
        # every kind follow them
        cases = (
            {"antennas": 64, "layers": 8, "zero_layer": 3},
            {"antennas": 16, "layers": 4, "zero_layer": 1},
            {"antennas": 32, "layers": 16, "zero_layer": 15},
            {"antennas": 64, "layers": 8, "copy_layer": 5},
            {"antennas": 32, "layers": 4, "copy_layer": 2},
        )
        copies = (
            {"antennas": 64, "layers": 16, "copy_layer": 9, "copy_source": 4},
            {"antennas": 16, "layers": 8, "copy_layer": 7, "copy_source": 2},
            {"antennas": 64, "layers": 8, "copy_layer": 6, "copy_source": 1, "copy_kind": 1, "copy_value": 0.5},
            {"antennas": 32, "layers": 4, "copy_layer": 3, "copy_source": 0, "copy_kind": 1, "copy_value": 1.5},
            {"antennas": 64, "layers": 16, "copy_layer": 15, "copy_source": 3, "copy_kind": 1,
             "copy_value": 0.25},
            {"antennas": 64, "layers": 8, "copy_layer": 4, "copy_source": 2, "copy_kind": 2, "copy_value": 0.3},
            {"antennas": 16, "layers": 4, "copy_layer": 2, "copy_source": 1, "copy_kind": 2,
             "copy_value": 0.75},
            {"antennas": 48, "layers": 12, "copy_layer": 11, "copy_source": 0, "copy_kind": 2,
             "copy_value": 0.125},
            {"antennas": 64, "layers": 16, "copy_layer": 12, "copy_source": 5, "copy_kind": 3,
             "copy_value": 0.7},
            {"antennas": 64, "layers": 16, "zero_layer": 0},
            {"antennas": 8, "layers": 2, "zero_layer": 1},
        )
        for index in range(count):
            if index < 10:
                setting = dict(cases[index % len(cases)])
            else:
                setting = dict(copies[(index - 10) % len(copies)])
            setting.update({"mods": mixed_mods(setting["layers"]), "gsize": 0, "snr": 30.0,
                            "reg": "zero", "llr_scale": 1024})
            settings.append(setting)
    elif name == "downlink":
        snrs = (10.0, 15.0, 20.0, 25.0, 30.0)
        for index in range(count):
            settings.append(
                {"antennas": 64, "layers": 16, "mods": mixed_mods(16), "gsize": 0,
                 "snr": snrs[index % len(snrs)], "reg": "mmse"})
    elif name == "downlink_64x2":
        # Two layers 24 dB apart, so that both share the output sums at the
        # widest spread, on every group size
        snrs = (10.0, 15.0, 20.0, 25.0, 30.0)
        for index in range(count):
            settings.append(
                {"antennas": 64, "layers": 2, "mods": [index % 4, (index // 4) % 4], "gsize": index % 3,
                 "snr": snrs[index % len(snrs)], "reg": "mmse", "strong": (index // 3) % 2})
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
                group["zero_layer"], group["copy_layer"], 0, group["copy_kind"],
                group["copy_source"], int(round(group["copy_value"] * 65536)),
            ]
            out.write(struct.pack("<16I", *[value & 0xFFFFFFFF for value in header]))
            h = np.stack([group["h"].real, group["h"].imag], axis=-1).astype("<i2")
            y = np.stack([group["y"].real, group["y"].imag], axis=-1).astype("<i2")
            out.write(h.tobytes())
            out.write(y.tobytes())
            out.write(group["bits"].astype(np.uint8).tobytes())


def power_words(powers):
    padded = list(powers) + [0] * (16 - len(powers))
    return [padded[2 * i] | (padded[2 * i + 1] << 16) for i in range(8)]


def write_downlink_groups(path, groups):
    with open(path, "wb") as out:
        out.write(DL_MAGIC)
        out.write(struct.pack("<i", len(groups)))
        for group in groups:
            header = [
                NUM_ANT, group["layers"], group["gsize"], group["elements"],
                int(round(group["snr"] * 1000)), group["reg"], 0,
                group["mod"], group["mask"] & 0xFFFFFFFF, group["mask"] >> 32,
                group["zero_layer"], group["copy_layer"], 0, group["copy_kind"],
                group["copy_source"], int(round(group["copy_value"] * 65536)),
            ] + power_words(group["powers"])
            out.write(struct.pack(f"<{DL_HEADER_WORDS}I", *[value & 0xFFFFFFFF for value in header]))
            h = np.stack([group["h"].real, group["h"].imag], axis=-1).astype("<i2")
            s = np.stack([group["s"].real, group["s"].imag], axis=-1).astype("<i2")
            out.write(h.tobytes())
            out.write(s.tobytes())
            out.write(group["bits"].astype(np.uint8).tobytes())


def downlink_of(rng, group):
    """The downlink group on the channel of an uplink group."""
    setting = {"antennas": NUM_ANT, "layers": group["layers"], "gsize": group["gsize"],
               "snr": group["snr"], "reg": "zero" if group["reg"] == 0 else "mmse",
               "mods": [(group["mod"] >> (2 * layer)) & 3 for layer in range(group["layers"])]}
    downlink = make_downlink_group(rng, setting)
    for key in ("mask", "reg", "zero_layer", "copy_layer", "copy_kind", "copy_source", "copy_value", "h"):
        downlink[key] = group[key]
    return downlink


def main():
    parser = argparse.ArgumentParser(description="Write Rayleigh test groups for the testbenches.")
    parser.add_argument("--preset", required=True,
                        choices=("accuracy", "review", "rank", "rank_downlink", "downlink", "downlink_64x2"))
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    settings = preset_settings(args.preset, args.count)
    groups = []
    # The downlink rank groups reuse the uplink channels of the same seed and
    # draw their symbols and powers from a second stream
    symbols_rng = np.random.default_rng([args.seed, 1])
    for index, setting in enumerate(settings):
        if args.preset in ("downlink", "downlink_64x2"):
            groups.append(make_downlink_group(rng, setting))
        elif args.preset == "rank_downlink":
            groups.append(downlink_of(symbols_rng, make_group(rng, setting)))
        else:
            groups.append(make_group(rng, setting))
        if (index + 1) % max(1, args.count // 10) == 0 or index + 1 == args.count:
            print(f"gen_groups: {index + 1} of {args.count} {args.preset} groups", flush=True)
    if args.preset in ("downlink", "downlink_64x2", "rank_downlink"):
        write_downlink_groups(args.out, groups)
    else:
        write_groups(args.out, groups)
    print(f"gen_groups: wrote {args.out}", flush=True)


if __name__ == "__main__":
    main()
