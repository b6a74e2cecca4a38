#!/usr/bin/env python3
"""Double-precision regularized zero-forcing reference of downlink groups

Every number is little-endian. The input is a downlink groups file of
dv/scripts/gen_groups.py ("HMDDLG1\\0", described there).

The reference file written by --out starts with "HMDRZF1\\0" and an int32
group count. Each group has two int32 words, the elements E and the layers L,
then:

  power  float64 [L]              programmed power of each layer, pw / 2^14
  p      float64 [64][L][re, im]  precoder H^H (H H^H + alpha I)^-1 with each
                                  column scaled to the squared norm power[l],
                                  zero rows on disabled antennas
  tx     float64 [E][64][re, im]  p s, in the F=12 units of the symbols

With alpha zero the pseudo-inverse stands in, and a layer whose column is zero
keeps a zero column.

The antenna samples checked by --tx start with "HMDTXO1\\0" and an int32 group
count. Each group has two int32 words, the elements E and the group's
near-singular flag (the NS bit of its TX beats), then:

  tx     int16 [E][64][I, Q]      TX lanes at F=12, antenna 16b + k in lane k
                                  of block b, zero on disabled antennas

The check reports the error of tx against p s per SNR and per group, and each
layer's delivered power estimated from tx by least squares over the group's
elements, against the programmed power.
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

from gen_groups import DL_HEADER_WORDS, DL_MAGIC, LANES, NUM_ANT, POWER_UNIT  # noqa: E402

REF_MAGIC = b"HMDRZF1\0"
TX_MAGIC = b"HMDTXO1\0"


def read_groups(path):
    """Downlink groups with complex h and s."""
    groups = []
    with open(path, "rb") as src:
        if src.read(8) != DL_MAGIC:
            sys.exit(f"rzf_ref: {path} is not a downlink groups file")
        (count,) = struct.unpack("<i", src.read(4))
        for index in range(count):
            raw = src.read(4 * DL_HEADER_WORDS)
            if len(raw) != 4 * DL_HEADER_WORDS:
                sys.exit(f"rzf_ref: {path} ends inside the header of group {index}")
            header = struct.unpack(f"<{DL_HEADER_WORDS}i", raw)
            num_ant, layers, gsize, elements = header[0:4]
            if num_ant != NUM_ANT or not 1 <= layers <= LANES:
                sys.exit(f"rzf_ref: {path} group {index} has {num_ant} antennas and {layers} layers")
            sizes = (num_ant * layers * 4, elements * LANES * 4, elements * layers * 8)
            blobs = [src.read(size) for size in sizes]
            if any(len(blob) != size for blob, size in zip(blobs, sizes)):
                sys.exit(f"rzf_ref: {path} ends inside group {index}")
            h = np.frombuffer(blobs[0], dtype="<i2").reshape(num_ant, layers, 2)
            s = np.frombuffer(blobs[1], dtype="<i2").reshape(elements, LANES, 2)
            words = [value & 0xFFFFFFFF for value in header[16:24]]
            powers = [(words[layer // 2] >> (16 * (layer % 2))) & 0xFFFF for layer in range(layers)]
            groups.append({
                "layers": layers,
                "gsize": gsize,
                "elements": elements,
                "snr": header[4] / 1000.0,
                "alpha": header[5] & 0xFFFFFFFF,
                "mask": (header[8] & 0xFFFFFFFF) | ((header[9] & 0xFFFFFFFF) << 32),
                "zero_layer": header[10],
                "copy_layer": header[11],
                "powers": np.array(powers, dtype=float) / POWER_UNIT,
                "h": h[..., 0].astype(float) + 1j * h[..., 1].astype(float),
                "s": s[:, :layers, 0].astype(float) + 1j * s[:, :layers, 1].astype(float),
            })
    return groups


def precoder(group):
    """Normalized RZF precoder, 64 x L, zero rows on disabled antennas."""
    enabled = np.array([(group["mask"] >> ant) & 1 for ant in range(NUM_ANT)], dtype=bool)
    layers = group["layers"]
    channel = group["h"][enabled, :].T
    if group["alpha"] > 0:
        gram = channel @ channel.conj().T + group["alpha"] * np.eye(layers)
        columns = np.linalg.solve(gram, channel).conj().T
    else:
        columns = np.linalg.pinv(channel)
    norms = np.sum(np.abs(columns) ** 2, axis=0)
    scale = np.zeros(layers)
    alive = norms > 1e-30
    scale[alive] = np.sqrt(group["powers"][alive] / norms[alive])
    full = np.zeros((NUM_ANT, layers), dtype=complex)
    full[enabled, :] = columns * scale[None, :]
    return full


def write_reference(path, groups, precoders):
    with open(path, "wb") as out:
        out.write(REF_MAGIC)
        out.write(struct.pack("<i", len(groups)))
        for group, p in zip(groups, precoders):
            tx = group["s"] @ p.T
            out.write(struct.pack("<2i", group["elements"], group["layers"]))
            out.write(group["powers"].astype("<f8").tobytes())
            out.write(np.stack([p.real, p.imag], axis=-1).astype("<f8").tobytes())
            out.write(np.stack([tx.real, tx.imag], axis=-1).astype("<f8").tobytes())


def read_tx(path, groups):
    """Antenna samples of every group, as complex F=12 values."""
    results = []
    with open(path, "rb") as src:
        if src.read(8) != TX_MAGIC:
            sys.exit(f"rzf_ref: {path} is not a TX output file")
        (count,) = struct.unpack("<i", src.read(4))
        if count != len(groups):
            sys.exit(f"rzf_ref: {path} holds {count} groups, expected {len(groups)}")
        for index, group in enumerate(groups):
            elements, near_singular = struct.unpack("<2i", src.read(8))
            if elements != group["elements"]:
                sys.exit(f"rzf_ref: {path} group {index} has {elements} elements, expected {group['elements']}")
            blob = src.read(elements * NUM_ANT * 4)
            if len(blob) != elements * NUM_ANT * 4:
                sys.exit(f"rzf_ref: {path} ends inside group {index}")
            tx = np.frombuffer(blob, dtype="<i2").reshape(elements, NUM_ANT, 2)
            results.append({"tx": tx[..., 0].astype(float) + 1j * tx[..., 1].astype(float),
                            "ns": near_singular})
    return results


def db(value):
    return 10.0 * np.log10(max(value, 1e-30))


def delivered_power(group, tx):
    """Least-squares fit of tx = s p^T over the group's elements, and the
    squared norm of each fitted column."""
    fitted, _, rank, _ = np.linalg.lstsq(group["s"], tx, rcond=None)
    if rank < group["layers"]:
        return None
    return np.sum(np.abs(fitted) ** 2, axis=1)


def compare(groups, precoders, results, limit_db, power_db):
    bins = {}
    worst = (-1e9, -1)
    power_worst = (0.0, -1, -1)
    flagged = 0
    for index, (group, p, result) in enumerate(zip(groups, precoders, results)):
        want = group["s"] @ p.T
        error = float(np.sum(np.abs(result["tx"] - want) ** 2))
        power = float(np.sum(np.abs(want) ** 2))
        entry = bins.setdefault(group["snr"], [0.0, 0.0, 0])
        entry[0] += error
        entry[1] += power
        entry[2] += 1
        worst = max(worst, (db(error / power), index))
        flagged += 1 if result["ns"] else 0

        delivered = delivered_power(group, result["tx"])
        if delivered is None:
            sys.exit(f"rzf_ref: the symbols of group {index} do not determine every layer")
        for layer in range(group["layers"]):
            deviation = db(delivered[layer] / group["powers"][layer])
            if abs(deviation) > abs(power_worst[0]):
                power_worst = (deviation, index, layer)

    print("TX error against NumPy's normalized RZF precoder times the symbols")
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
    failed = failed or overall > limit_db or worst[0] > limit_db
    print(f"  {'all':>8} {len(groups):8d} {overall:10.2f}")
    print(f"  worst group {worst[1]}: {worst[0]:.2f} dB")
    print(f"  delivered power by least squares: worst layer {power_worst[2]} of group {power_worst[1]} "
          f"off by {power_worst[0]:+.4f} dB, limit {power_db:.2f} dB")
    print(f"  near-singular groups: {flagged}")
    failed = failed or abs(power_worst[0]) > power_db
    return overall, abs(power_worst[0]), failed


def main():
    parser = argparse.ArgumentParser(description="NumPy RZF reference of downlink groups.")
    parser.add_argument("groups")
    parser.add_argument("--out", required=True, help="reference file")
    parser.add_argument("--tx", help="antenna samples to hold to the reference")
    parser.add_argument("--limit-db", type=float, default=-40.0)
    parser.add_argument("--power-db", type=float, default=0.1, help="limit on the delivered power error")
    parser.add_argument("--target", default="", help="make target named with the printed figure")
    args = parser.parse_args()

    groups = read_groups(args.groups)
    print(f"rzf_ref: {len(groups)} groups from {args.groups}", flush=True)
    precoders = []
    for index, group in enumerate(groups):
        precoders.append(precoder(group))
        if (index + 1) % max(1, len(groups) // 10) == 0:
            print(f"rzf_ref: {index + 1} of {len(groups)} precoders", flush=True)
    write_reference(args.out, groups, precoders)
    print(f"rzf_ref: wrote {args.out}", flush=True)

    if args.tx:
        results = read_tx(args.tx, groups)
        overall, power_error, failed = compare(groups, precoders, results, args.limit_db, args.power_db)
        where = f" ({args.target})" if args.target else ""
        print(f"downlink accuracy{where}: {overall:.2f} dB over {len(groups)} groups, limit {args.limit_db:.1f} dB; "
              f"delivered power within {power_error:.4f} dB, limit {args.power_db:.2f} dB")
        if failed:
            print("rzf_ref: FAIL")
            return 1
        print("rzf_ref: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
