#!/usr/bin/env python3
"""Double-precision K-best, MMSE and exhaustive max-log ML references"""

import argparse
import os
import sys

for _name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

from gen_groups import DIM_BITS, NORM, NUM_ANT, level_table, modulate  # noqa: E402

K_BEST = 10
MAX_LAYERS = 8

# Children of one survivor, as (I neighbour, Q neighbour) flags in table order
FOUR_CHILDREN = ((0, 0), (1, 0), (0, 1), (1, 1))


def code_of_level(mod):
    """Gray code c0 + 2 c1 + ... of each level, indexed by (level + N - 1) / 2."""
    table = level_table(mod)
    top = (1 << DIM_BITS[mod]) - 1
    codes = np.zeros(top + 1, dtype=np.int64)
    for code, level in enumerate(table):
        codes[(int(level) + top) // 2] = code
    return codes


def level_bits(mod, levels):
    """Bits c0 .. c(m-1) of each level, shape levels.shape + (m,)."""
    top = (1 << DIM_BITS[mod]) - 1
    codes = code_of_level(mod)[((levels.astype(np.int64) + top) // 2)]
    return np.stack([(codes >> i) & 1 for i in range(DIM_BITS[mod])], axis=-1)


def sorted_cholesky(gram):
    """Sorted factorization of gram: the layer chosen at each position (the
    smallest updated diagonal first, the lowest layer on a tie), the pivots
    and L by position, so that gram[p][:, p] = L L^H with diagonal sqrt(d)."""
    layers = gram.shape[0]
    lc = np.zeros((layers, layers), dtype=complex)
    perm = []
    pivots = np.zeros(layers)
    left = list(range(layers))
    for j in range(layers):
        updated = [np.real(gram[u, u]) - np.sum(np.abs(lc[u, :j]) ** 2) for u in left]
        choice = left[int(np.argmin(updated))]
        pivot = updated[left.index(choice)]
        perm.append(choice)
        pivots[j] = pivot
        left.remove(choice)
        root = np.sqrt(max(pivot, 0.0))
        for u in left:
            value = gram[u, choice] - np.sum(lc[u, :j] * np.conj(lc[choice, :j]))
            lc[u, j] = value / root if root > 0.0 else 0.0
    lower = np.zeros((layers, layers), dtype=complex)
    for i in range(layers):
        lower[i, :i] = lc[perm[i], :i]
        lower[i, i] = np.sqrt(max(pivots[i], 0.0))
    return perm, pivots, lower


class KbestGroup:
    """Factorization and search constants of one group in value terms. h is
    [antenna][layer] with the disabled antennas removed, sigma2 the
    regularization in the same squared units and mods the codes of the
    job's layers."""

    def __init__(self, h, sigma2, mods):
        self.layers = h.shape[1]
        if not 1 <= self.layers <= MAX_LAYERS:
            raise ValueError(f"K-best takes 1 to {MAX_LAYERS} layers, not {self.layers}")
        self.h = h
        self.sigma2 = float(sigma2)
        gram = h.conj().T @ h + self.sigma2 * np.eye(self.layers)
        self.perm, self.d, self.lower = sorted_cholesky(gram)
        self.mods = [mods[layer] for layer in self.perm]
        self.scale = np.array([np.sqrt(NORM[mod]) for mod in self.mods])
        self.top = np.array([(1 << DIM_BITS[mod]) - 1 for mod in self.mods])

    def rotate(self, y):
        """ỹ = L^-1 P^T H^H y of every element, [element][position]."""
        rhs = (y @ self.h.conj())[:, self.perm]
        return np.linalg.solve(self.lower, rhs.T).T

    def increment(self, position, b, n_i, n_q):
        """R_ll^2 |b - s|^2 - sigma^2 |s|^2 with b and the levels in level units."""
        k = self.scale[position] ** 2
        error = (b.real - n_i) ** 2 + (b.imag - n_q) ** 2
        return (self.d[position] * error - self.sigma2 * (n_i ** 2 + n_q ** 2)) / k


def nearest_pair(b, top):
    """Nearest level and its neighbour on one axis, in level units."""
    c = np.clip(2.0 * np.floor(b / 2.0) + 1.0, -top, top)
    other = np.where(b >= c, c + 2.0, c - 2.0)
    other = np.where(other > top, c - 2.0, other)
    other = np.where(other < -top, c + 2.0, other)
    return c, other


def search(group, yt):
    """K-best search of every element. Returns the final list's PEDs
    [element][candidate], its levels [element][candidate][position] as
    complex nI + j nQ, and the estimates b [element][candidate][position]."""
    elements = yt.shape[0]
    layers = group.layers
    ped = np.zeros((elements, 1))
    levels = np.zeros((elements, 1, layers), dtype=complex)
    estimates = np.zeros((elements, 1, layers), dtype=complex)
    rows = np.conj(group.lower.T)

    for v in range(layers):
        l = layers - 1 - v
        last = v == layers - 1

        # Target and estimate of every survivor, in level units
        target = yt[:, None, l] - np.sum(rows[l, l + 1:][None, None, :] * levels[:, :, l + 1:] /
                                         group.scale[None, None, l + 1:], axis=2)
        b = target / rows[l, l] * group.scale[l]
        c_i, o_i = nearest_pair(b.real, group.top[l])
        c_q, o_q = nearest_pair(b.imag, group.top[l])

        # Children in number order
        survivors = ped.shape[1]
        picks = []
        if last and v > 0:
            picks = [(s, np.zeros(elements, bool), np.zeros(elements, bool)) for s in range(survivors)]
        else:
            for s in range(survivors):
                if s == 0:
                    for flag_i, flag_q in FOUR_CHILDREN:
                        picks.append((s, np.full(elements, bool(flag_i)), np.full(elements, bool(flag_q))))
                    continue
                picks.append((s, np.zeros(elements, bool), np.zeros(elements, bool)))
                cost_i = (b[:, s].real - o_i[:, s]) ** 2 - (b[:, s].real - c_i[:, s]) ** 2
                cost_q = (b[:, s].imag - o_q[:, s]) ** 2 - (b[:, s].imag - c_q[:, s]) ** 2
                take_i = cost_i <= cost_q
                picks.append((s, take_i, ~take_i))

        child_ped = np.zeros((elements, len(picks)))
        child_levels = np.zeros((elements, len(picks), layers), dtype=complex)
        child_estimates = np.zeros((elements, len(picks), layers), dtype=complex)
        for number, (s, flag_i, flag_q) in enumerate(picks):
            n_i = np.where(flag_i, o_i[:, s], c_i[:, s])
            n_q = np.where(flag_q, o_q[:, s], c_q[:, s])
            child_ped[:, number] = ped[:, s] + group.increment(l, b[:, s], n_i, n_q)
            child_levels[:, number] = levels[:, s]
            child_levels[:, number, l] = n_i + 1j * n_q
            child_estimates[:, number] = estimates[:, s]
            child_estimates[:, number, l] = b[:, s]

        # Keep the smallest PEDs, a lower child number first on a tie
        if last and layers > 1:
            ped, levels, estimates = child_ped, child_levels, child_estimates
            continue
        order = np.argsort(child_ped, axis=1, kind="stable")[:, :K_BEST]
        ped = np.take_along_axis(child_ped, order, axis=1)
        levels = np.take_along_axis(child_levels, order[:, :, None], axis=1)
        estimates = np.take_along_axis(child_estimates, order[:, :, None], axis=1)
    return ped, levels, estimates


def counter_level(mod, bit, flipped, b):
    """Level nearest to b whose bit has the value flipped, the smaller
    magnitude on a tie."""
    top = (1 << DIM_BITS[mod]) - 1
    candidates = np.arange(-top, top + 1, 2, dtype=float)
    candidates = candidates[np.argsort(np.abs(candidates), kind="stable")]
    keep = level_bits(mod, candidates)[:, bit]
    best = np.zeros(b.shape)
    for value in (0, 1):
        chosen = flipped == value
        allowed = candidates[keep == value]
        distance = np.abs(b[chosen][:, None] - allowed[None, :])
        best[chosen] = allowed[np.argmin(distance, axis=1)]
    return best


def list_llrs(group, ped, levels, estimates, counters=None):
    """List LLRs in nats, [element][layer][bit], zero past each layer's Q.
    counters, when given, gets the counter-hypothesis level of every bit
    that the list left without one (NaN elsewhere) and the best candidate's
    estimate on the bit's axis."""
    elements = ped.shape[0]
    llr = np.zeros((elements, group.layers, 8))
    if counters is not None:
        counters["level"] = np.full((elements, group.layers, 8), np.nan)
        counters["b"] = np.zeros((elements, group.layers, 8))
    best = np.argmin(ped, axis=1)
    rows = np.arange(elements)
    best_ped = ped[rows, best]
    for l in range(group.layers):
        mod = group.mods[l]
        m = DIM_BITS[mod]
        bits_i = level_bits(mod, levels[:, :, l].real)
        bits_q = level_bits(mod, levels[:, :, l].imag)
        best_levels = levels[rows, best, l]
        best_b = estimates[rows, best, l]
        for bit in range(2 * m):
            axis_bits = bits_i if bit % 2 == 0 else bits_q
            ci = bit // 2
            x = axis_bits[rows, best, ci]
            differs = axis_bits[:, :, ci] != x[:, None]
            other = np.where(differs, ped, np.inf).min(axis=1)

            # Counter hypothesis from the best candidate where the list has none
            missing = ~np.isfinite(other)
            if np.any(missing):
                b = best_b[missing]
                n_i = best_levels[missing].real
                n_q = best_levels[missing].imag
                if bit % 2 == 0:
                    n_new = counter_level(mod, ci, 1 - x[missing], b.real)
                    swapped = group.increment(l, b, n_new, n_q)
                else:
                    n_new = counter_level(mod, ci, 1 - x[missing], b.imag)
                    swapped = group.increment(l, b, n_i, n_new)
                other[missing] = best_ped[missing] - group.increment(l, b, n_i, n_q) + swapped
                if counters is not None:
                    counters["level"][missing, group.perm[l], bit] = n_new
                    counters["b"][missing, group.perm[l], bit] = b.real if bit % 2 == 0 else b.imag
            m_one = np.where(x == 1, best_ped, other)
            m_zero = np.where(x == 1, other, best_ped)
            llr[:, group.perm[l], bit] = (m_one - m_zero) / group.sigma2
    return llr


def kbest_llrs(h, y, sigma2, mods, counters=None):
    """Double-precision K-best list LLRs of a group, in nats, [element][layer][bit]."""
    group = KbestGroup(h, sigma2, mods)
    ped, levels, estimates = search(group, group.rotate(y))
    if counters is not None:
        counters["group"] = group
    return list_llrs(group, ped, levels, estimates, counters)


def ml_llrs(h, y, sigma2, mods, chunk=64):
    """Exhaustive max-log ML LLRs of a group in nats, [element][layer][bit]."""
    layers = h.shape[1]
    sizes = [1 << (2 * DIM_BITS[mod]) for mod in mods]
    count = int(np.prod(sizes))
    if count > 1 << 16:
        raise ValueError(f"{count} hypotheses are too many for the exhaustive search")

    # Every hypothesis as symbols and bits
    index = np.arange(count)
    symbols = np.zeros((count, layers), dtype=complex)
    bits = []
    stride = 1
    for layer, mod in enumerate(mods):
        q = 2 * DIM_BITS[mod]
        word = (index // stride) % sizes[layer]
        stride *= sizes[layer]
        layer_bits = np.stack([(word >> i) & 1 for i in range(q)], axis=-1)
        symbols[:, layer] = modulate(mod, layer_bits)
        bits.append(layer_bits.astype(bool))

    gram = h.conj().T @ h
    quadratic = np.real(np.sum(np.conj(symbols) * (symbols @ gram.T), axis=1))
    matched = y @ h.conj()
    llr = np.zeros((y.shape[0], layers, 8))
    for start in range(0, y.shape[0], chunk):
        part = matched[start:start + chunk]
        metric = quadratic[:, None] - 2.0 * np.real(np.conj(symbols) @ part.T)
        for layer, mod in enumerate(mods):
            for bit in range(2 * DIM_BITS[mod]):
                ones = bits[layer][:, bit]
                llr[start:start + chunk, layer, bit] = (metric[ones].min(axis=0) -
                                                        metric[~ones].min(axis=0)) / sigma2
    return llr


def hard_of_llr(llr):
    return (llr < 0).astype(np.uint8)


def enabled_part(group):
    """h and y of a groups-file group on its enabled antennas."""
    enabled = np.array([(group["mask"] >> ant) & 1 for ant in range(NUM_ANT)], dtype=bool)
    return group["h"][enabled, :], group["y"][:, enabled]


# Self-test
def draw(rng, antennas, layers, mods, snr, elements):
    """Unit-variance Rayleigh channel, bits and samples at a per-antenna SNR."""
    h = (rng.normal(size=(antennas, layers)) + 1j * rng.normal(size=(antennas, layers))) / np.sqrt(2.0)
    bits = np.zeros((elements, layers, 8), dtype=np.uint8)
    x = np.zeros((elements, layers), dtype=complex)
    for layer, mod in enumerate(mods):
        q = 2 * DIM_BITS[mod]
        bits[:, layer, :q] = rng.integers(0, 2, (elements, q))
        x[:, layer] = modulate(mod, bits[:, layer, :q])
    sigma2 = 10.0 ** (-snr / 10.0)
    noise = (rng.normal(size=(elements, antennas)) + 1j * rng.normal(size=(elements, antennas))) * np.sqrt(sigma2 / 2)
    return h, x @ h.T + noise, sigma2, bits


def used_bits(mods, layers):
    mask = np.zeros((layers, 8), dtype=bool)
    for layer, mod in enumerate(mods):
        mask[layer, :2 * DIM_BITS[mod]] = True
    return mask


def self_test(seed):
    rng = np.random.default_rng(seed)
    failures = []

    # One layer: the list LLRs are the max-log ML LLRs, except where the
    # counter-hypothesis level nearest to b is not the one nearest to the
    # vertex of the increment, b d / (d - sigma^2), which the ML search takes
    print("kbest_ref: one layer, K-best list LLRs against exhaustive max-log ML", flush=True)
    print(f"  {'mod':>7} {'SNR dB':>7} {'bits':>8} {'equal':>8} {'counter':>8} {'worst rel':>10}")
    for mod in range(4):
        for snr in (0.0, 10.0, 20.0, 30.0):
            h, y, sigma2, _ = draw(rng, 16, 1, [mod], snr, 400)
            counters = {}
            kb = kbest_llrs(h, y, sigma2, [mod], counters)
            ml = ml_llrs(h, y, sigma2, [mod])
            used = np.broadcast_to(used_bits([mod], 1), kb.shape)
            rel = np.abs(kb - ml) / np.maximum(1.0, np.abs(ml))
            equal = (rel <= 1e-9) & used
            d = counters["group"].d[0]
            top = (1 << DIM_BITS[mod]) - 1
            vertex = counters["b"] * d / (d - sigma2)
            level = counters["level"]
            explained = np.zeros(kb.shape, dtype=bool)
            for index in zip(*np.nonzero(used & ~equal)):
                if np.isnan(level[index]):
                    continue
                bit = index[2] // 2
                flipped = level_bits(mod, np.array([level[index]]))[0, bit]
                levels = np.arange(-top, top + 1, 2, dtype=float)
                allowed = levels[level_bits(mod, levels)[:, bit] == flipped]
                explained[index] = allowed[np.argmin(np.abs(allowed - vertex[index]))] != level[index]
            unexplained = int(np.count_nonzero(used & ~equal & ~explained))
            print(f"  {('QPSK', '16QAM', '64QAM', '256QAM')[mod]:>7} {snr:7.1f} {int(np.count_nonzero(used)):8d} "
                  f"{int(np.count_nonzero(equal)):8d} {int(np.count_nonzero(explained)):8d} "
                  f"{rel[used].max():10.3e}", flush=True)
            if unexplained or (mod < 2 and np.count_nonzero(explained)):
                failures.append(f"one layer, mod {mod}, {snr} dB: {unexplained} K-best LLRs differ from ML "
                                f"without a counter-hypothesis level off the vertex")

    # High SNR: K-best decides as ML does
    print("kbest_ref: high SNR, K-best hard decisions against exhaustive max-log ML", flush=True)
    print(f"  {'shape':>6} {'mods':>12} {'SNR dB':>7} {'bits':>8} {'differ':>7} {'ML errors':>10}")
    for antennas, layers, mods, snr in ((8, 4, [0] * 4, 20.0), (8, 4, [1] * 4, 25.0), (16, 4, [1, 0, 1, 0], 25.0),
                                        (8, 8, [0] * 8, 20.0), (4, 4, [1] * 4, 35.0)):
        h, y, sigma2, bits = draw(rng, antennas, layers, mods, snr, 300)
        kb = kbest_llrs(h, y, sigma2, mods)
        ml = ml_llrs(h, y, sigma2, mods)
        used = used_bits(mods, layers)
        differ = int(np.count_nonzero((hard_of_llr(kb) != hard_of_llr(ml))[:, used]))
        errors = int(np.count_nonzero((hard_of_llr(ml) != bits)[:, used]))
        print(f"  {antennas:3d}x{layers:<2d} {','.join(str(m) for m in mods):>12} {snr:7.1f} "
              f"{int(np.count_nonzero(used)) * y.shape[0]:8d} {differ:7d} {errors:10d}", flush=True)
        if differ:
            failures.append(f"{antennas}x{layers} at {snr} dB: {differ} K-best hard decisions differ from ML")

    # Four layers: signs agree with ML on nearly every confident bit
    print("kbest_ref: four layers, K-best LLR signs against max-log ML where |ML LLR| > 2", flush=True)
    print(f"  {'mod':>7} {'SNR dB':>7} {'bits':>8} {'confident':>10} {'differ':>7} {'agree':>9}")
    for mod in (0, 1):
        for snr in (5.0, 10.0, 15.0, 20.0):
            h, y, sigma2, _ = draw(rng, 8, 4, [mod] * 4, snr, 200)
            kb = kbest_llrs(h, y, sigma2, [mod] * 4)
            ml = ml_llrs(h, y, sigma2, [mod] * 4)
            used = used_bits([mod] * 4, 4)
            confident = (np.abs(ml) > 2.0) & used[None]
            differ = int(np.count_nonzero((np.sign(kb) != np.sign(ml)) & confident))
            total = int(np.count_nonzero(confident))
            agree = 1.0 - differ / max(1, total)
            print(f"  {('QPSK', '16QAM')[mod]:>7} {snr:7.1f} {int(np.count_nonzero(used)) * 200:8d} {total:10d} "
                  f"{differ:7d} {100.0 * agree:8.3f}%", flush=True)
            if total == 0 or agree < 0.99:
                failures.append(f"4 layers, mod {mod}, {snr} dB: signs agree on {100.0 * agree:.3f}% of {total}")

    # The sorted order: the smallest updated diagonal first
    gram = np.diag([4.0, 1.0, 9.0, 1.0]).astype(complex)
    perm, _, _ = sorted_cholesky(gram)
    print(f"kbest_ref: order of diag(4, 1, 9, 1) is {perm}, expected [1, 3, 0, 2]")
    if perm != [1, 3, 0, 2]:
        failures.append(f"sorted order {perm}, expected [1, 3, 0, 2]")

    for text in failures:
        print(f"kbest_ref: FAIL {text}")
    if failures:
        return 1
    print("kbest_ref: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Double-precision K-best, MMSE and ML references.")
    parser.add_argument("--self-test", action="store_true", help="check the references against each other")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    if args.self_test:
        return self_test(args.seed)
    parser.print_help()
    return 2


if __name__ == "__main__":
    sys.exit(main())
