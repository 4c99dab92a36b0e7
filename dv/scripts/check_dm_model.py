#!/usr/bin/env python3
"""Demapper model check against NumPy"""

import argparse
import ctypes
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
DIMS, MAGS, POINTS, BITS, SLOTS = 4, 8, 64, 6, 8
LLR_MAX = 31
LABEL_BITS = (np.arange(POINTS)[:, None] >> np.arange(BITS)[None, :]) & 1

failures = []


class Table(ctypes.Structure):
    _fields_ = [("mag", (ctypes.c_int * MAGS) * DIMS),
                ("point", ctypes.c_int * POINTS),
                ("shift", ctypes.c_int)]


def report(name, bad, total):
    status = "ok" if bad == 0 and total > 0 else "MISMATCH" if bad else "NOT RUN"
    print(f"  {name:<48} {total:>8} cases  {bad:>6} mismatches  {status}", flush=True)
    if bad or total == 0:
        failures.append(name)


def load_model(build):
    subprocess.run(["make", "-s", "-C", os.path.join(ROOT, "dv", "model"), "lib", f"BUILD={build}"],
                   check=True)
    lib = ctypes.CDLL(os.path.join(build, "libmgw_model.so"))
    double_p = ctypes.POINTER(ctypes.c_double)
    lib.mgw_dm_load.argtypes = [ctypes.POINTER(Table), ctypes.c_int, ctypes.c_int]
    lib.mgw_dm_maxlog.argtypes = [ctypes.POINTER(Table), double_p, ctypes.c_double, double_p]
    lib.mgw_dm_noise_var.argtypes = [ctypes.POINTER(Table), ctypes.c_double]
    lib.mgw_dm_noise_var.restype = ctypes.c_double
    return lib


def keep_ones(value):
    value &= 0x3F
    kept = 0
    for bit in reversed(range(6)):
        if value >> bit & 1 and bin(kept).count("1") < 3:
            kept |= 1 << bit
    return kept


def pack(y):
    return int(sum((int(v) & 0xFF) << (8 * d) for d, v in enumerate(y)) - (1 << 32) * (y[3] < 0))


def read_table(lib, slot):
    mags = np.array([[lib.mgw_dm_dpi_get_mag(slot, d, j) for j in range(MAGS)] for d in range(DIMS)])
    entries = np.array([lib.mgw_dm_dpi_get_point(slot, i) for i in range(POINTS)])
    return mags, entries, lib.mgw_dm_dpi_get_shift(slot)


def coordinates(mags, entries):
    """Point coordinates x[i, d] from magnitudes and entries"""
    x = np.zeros((POINTS, DIMS), dtype=np.int64)
    for d in range(DIMS):
        index = (entries >> (4 * d)) & 7
        sign = (entries >> (4 * d + 3)) & 1
        x[:, d] = np.where(sign == 1, -1, 1) * mags[d, index]
    return x


def cut_metrics(x, y):
    """Metrics of each symbol row of y from the products and energies cut as the specification gives"""
    y = y.astype(np.int64)
    cut = (np.abs(y)[:, None, :] * np.abs(x)[None, :, :]) // 32
    product = np.where(y[:, None, :] < 0, -cut, cut)
    energy = (x ** 2).sum(axis=1) // 64
    return energy[None, :] - (np.sign(x)[None, :, :] * product).sum(axis=2)


def expect(x, y, shift):
    """Cut metrics, LLRs, saturation mask and argmin label of each symbol row of y"""
    dist = cut_metrics(x, y)
    diff = np.stack([64 * (dist[:, LABEL_BITS[:, b] == 1].min(axis=1) - dist[:, LABEL_BITS[:, b] == 0].min(axis=1))
                     for b in range(BITS)], axis=1)
    rounded = np.floor(np.abs(diff) / 2.0 ** shift + 0.5).astype(np.int64)
    sat = rounded > LLR_MAX
    llr = np.where(diff >= 0, 1, -1) * np.minimum(rounded, LLR_MAX)
    mask = (sat * (1 << np.arange(BITS))).sum(axis=1)
    return dist, llr, mask, dist.argmin(axis=1)


def write_random_table(lib, rng, slot, mag_limit):
    lib.mgw_dm_dpi_clear(slot)
    written = rng.integers(0, mag_limit, size=(DIMS, MAGS))
    for d in range(DIMS):
        for j in range(MAGS):
            lib.mgw_dm_dpi_set_mag(slot, d, j, int(written[d, j]))
    for i in range(POINTS):
        lib.mgw_dm_dpi_set_point(slot, i, int(rng.integers(0, 1 << 16)))
    return written


def check_keep_ones(lib):
    bad = sum(lib.mgw_dm_dpi_keep_ones(v) != keep_ones(v) for v in range(256))
    report("three most significant one bits", bad, 256)


def check_registers(lib, rng):
    bad = total = 0
    for slot in range(SLOTS):
        written = write_random_table(lib, rng, slot, 256)
        shift = int(rng.integers(0, 256))
        lib.mgw_dm_dpi_set_shift(slot, shift)
        mags, _, kept_shift = read_table(lib, slot)
        bad += int((mags != np.vectorize(keep_ones)(written)).sum()) + (kept_shift != shift & 15)
        total += DIMS * MAGS + 1
    lib.mgw_dm_dpi_copy(2, 5)
    bad += any(not np.array_equal(a, b) for a, b in zip(read_table(lib, 2)[:2], read_table(lib, 5)[:2]))
    lib.mgw_dm_dpi_clear(2)
    mags, entries, shift = read_table(lib, 2)
    bad += int(mags.any() or entries.any() or shift != 0)
    total += 2
    report("table writes, copy and clear", bad, total)


def check_symbols(lib, rng, name, tables, mag_limit, comp_limit, symbols, shifts):
    """Compare every LLR, mask, metric, energy and label with the NumPy results"""
    counts = {"energies": [0, 0], "metrics": [0, 0], "LLRs": [0, 0], "saturation masks": [0, 0],
              "labels": [0, 0]}
    saturated = 0
    for t in range(tables):
        slot = t % SLOTS
        write_random_table(lib, rng, slot, mag_limit)
        mags, entries, _ = read_table(lib, slot)
        x = coordinates(mags, entries)
        energy = (x ** 2).sum(axis=1)
        got = np.array([lib.mgw_dm_dpi_energy(slot, i) for i in range(POINTS)])
        counts["energies"][0] += int((got != energy).sum())
        counts["energies"][1] += POINTS

        y = rng.integers(-comp_limit, comp_limit, size=(symbols, DIMS))
        if comp_limit == 128:
            y[: symbols // 8] = rng.choice([-128, 127], size=(symbols // 8, DIMS))
        syms = [pack(row) for row in y]
        for shift in shifts:
            lib.mgw_dm_dpi_set_shift(slot, shift)
            dist, llr, mask, label = expect(x, y, shift)
            saturated += int(mask.astype(bool).sum())
            for s, sym in enumerate(syms):
                got_llr = [lib.mgw_dm_dpi_llr(slot, sym, b) for b in range(BITS)]
                counts["LLRs"][0] += int((np.array(got_llr) != llr[s]).sum())
                counts["LLRs"][1] += BITS
                counts["saturation masks"][0] += lib.mgw_dm_dpi_sat(slot, sym) != mask[s]
                counts["saturation masks"][1] += 1
            if shift == shifts[0]:
                for s, sym in enumerate(syms):
                    got = np.array([lib.mgw_dm_dpi_metric(slot, sym, i) for i in range(POINTS)])
                    counts["metrics"][0] += int((got != dist[s]).sum())
                    counts["metrics"][1] += POINTS
                    counts["labels"][0] += lib.mgw_dm_dpi_label(slot, sym) != label[s]
                    counts["labels"][1] += 1
    for what, (bad, total) in counts.items():
        report(f"{name}: {what}", bad, total)
    print(f"  ({name}: {saturated} symbol-shift pairs with a saturated LLR)", flush=True)


def format_points(fmt):
    """Coordinates of the two formats as doc/ber.rst defines them"""
    x = np.zeros((POINTS, DIMS), dtype=np.int64)
    for i in range(POINTS):
        b = LABEL_BITS[i]
        if fmt == 0:
            for pol in range(2):
                level = {(0, 0): 48, (0, 1): 16, (1, 1): -16, (1, 0): -48}[(b[3 * pol], b[3 * pol + 1])]
                x[i, 2 * pol] = level
                x[i, 2 * pol + 1] = -16 if b[3 * pol + 2] else 16
        else:
            large = b[4] + 2 * b[5]
            for d in range(DIMS):
                x[i, d] = (-1 if b[d] else 1) * (41 if d == large else 17)
    return x


def check_formats(lib):
    bad = total = 0
    for fmt, shift in ((0, 6), (1, 6)):
        lib.mgw_dm_dpi_format(0, fmt, 0)
        mags, entries, got_shift = read_table(lib, 0)
        x = format_points(fmt)
        got = np.array([[(lib.mgw_dm_dpi_map(0, i) >> (8 * d) & 0xFF) for d in range(DIMS)]
                        for i in range(POINTS)])
        got = np.where(got >= 128, got - 256, got)
        bad += int((got != x).sum()) + int((coordinates(mags, entries) != x).sum()) + (got_shift != shift)
        total += 2 * POINTS * DIMS + 1
        bad += len(set(map(tuple, x))) != POINTS
        total += 1

        # Check the nearest neighbours' label distance
        dist = ((x[:, None, :] - x[None, :, :]) ** 2).sum(axis=2)
        np.fill_diagonal(dist, 1 << 30)
        near = dist == dist.min()
        flips = np.array([[bin(i ^ k).count("1") for k in range(POINTS)] for i in range(POINTS)])
        one_bit = int((near & (flips == 1)).sum())
        print(f"  (format {fmt}: minimum squared distance {dist.min()}, {near.sum() // 2} nearest pairs, "
              f"{one_bit // 2} of them one bit apart)", flush=True)
        if fmt == 0:
            bad += int((near & (flips != 1)).sum())
        else:
            energy = (x ** 2).sum(axis=1)
            bad += int((energy != energy[0]).sum())
    report("PM-8QAM and ring-switched tables", bad, total)


def check_random_format(lib):
    bad = total = 0
    shifts = set()
    for seed in range(20):
        lib.mgw_dm_dpi_format(1, 2, seed)
        lib.mgw_dm_dpi_format(2, 2, seed)
        mags, entries, shift = read_table(lib, 1)
        again = read_table(lib, 2)
        bad += int(not (np.array_equal(mags, again[0]) and np.array_equal(entries, again[1]) and shift == again[2]))
        bad += int((mags != np.vectorize(keep_ones)(mags)).sum())
        bad += int(((entries < 0) | (entries > 0xFFFF)).any())
        shifts.add(shift)
        total += 1
    lib.mgw_dm_dpi_format(2, 2, 21)
    bad += np.array_equal(read_table(lib, 1)[1], read_table(lib, 2)[1])
    bad += len(shifts) < 4
    report("random tables from a seed", bad, total + 2)


def check_maxlog(lib, rng):
    bad = total = 0
    table = Table()
    for fmt in (0, 1):
        lib.mgw_dm_load(ctypes.byref(table), fmt, 0)
        x = format_points(fmt).astype(float)
        for _ in range(300):
            y = rng.normal(0.0, 30.0, size=DIMS)
            var = float(rng.uniform(10.0, 200.0))
            out = (ctypes.c_double * BITS)()
            lib.mgw_dm_maxlog(ctypes.byref(table), (ctypes.c_double * DIMS)(*y), var, out)
            dist = ((y[None, :] - x) ** 2).sum(axis=1)
            llr = [(dist[LABEL_BITS[:, b] == 1].min() - dist[LABEL_BITS[:, b] == 0].min()) / (2 * var)
                   for b in range(BITS)]
            bad += int(not np.allclose(list(out), llr, rtol=1e-12, atol=1e-12))
            total += 1
    report("floating-point max-log LLRs", bad, total)


def check_channel(lib):
    bad = total = 0
    for fmt, snr_cdb in ((0, 1450), (1, 1350), (1, -500)):
        lib.mgw_dm_dpi_format(0, fmt, 0)
        table = Table()
        lib.mgw_dm_load(ctypes.byref(table), fmt, 0)
        var = lib.mgw_dm_noise_var(ctypes.byref(table), snr_cdb / 100.0)
        es = (format_points(fmt) ** 2).sum(axis=1).mean()
        count = 20000
        noise = np.zeros((count, DIMS))
        clipped = 0
        for k in range(count):
            label = k % POINTS
            sym = lib.mgw_dm_dpi_channel(0, label, snr_cdb, 3, k)
            y = np.array([(sym >> (8 * d)) & 0xFF for d in range(DIMS)])
            y = np.where(y >= 128, y - 256, y)
            clipped += int(((y == -128) | (y == 127)).sum())
            noise[k] = y - format_points(fmt)[label]
        measured = noise.var()
        wanted = es / (2 * 10 ** (snr_cdb / 1000)) + 1 / 12
        repeat = lib.mgw_dm_dpi_channel(0, 5, snr_cdb, 3, 17) == lib.mgw_dm_dpi_channel(0, 5, snr_cdb, 3, 17)
        other = lib.mgw_dm_dpi_channel(0, 5, snr_cdb, 3, 17) != lib.mgw_dm_dpi_channel(0, 5, snr_cdb, 4, 17)
        print(f"  format {fmt} at {snr_cdb / 100:.2f} dB: noise variance {measured:.2f}, expected {wanted:.2f}"
              f" (model {var:.2f}), mean {noise.mean():+.3f}, {clipped} clipped components", flush=True)
        ok = abs(var - es / (2 * 10 ** (snr_cdb / 1000))) < 1e-9 * es and repeat and other
        if clipped == 0:
            ok = ok and abs(measured / wanted - 1) < 0.03 and abs(noise.mean()) < 0.05 * np.sqrt(wanted)
        else:
            ok = ok and measured < wanted
        bad += int(not ok)
        total += 1
    report("4D AWGN channel", bad, total)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "model"))
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    print("check_dm_model: building the model library", flush=True)
    lib = load_model(os.path.abspath(args.build))
    print("check_dm_model: registers", flush=True)
    check_keep_ones(lib)
    check_registers(lib, rng)
    print("check_dm_model: demapping of random tables", flush=True)
    check_symbols(lib, rng, "full range", tables=16, mag_limit=64, comp_limit=128, symbols=200,
                  shifts=list(range(16)))
    check_symbols(lib, rng, "small values at shift 0", tables=16, mag_limit=4, comp_limit=4, symbols=300,
                  shifts=[0])
    check_symbols(lib, rng, "mid range", tables=8, mag_limit=16, comp_limit=24, symbols=200,
                  shifts=[0, 1, 2, 3, 5])
    print("check_dm_model: formats and channel", flush=True)
    check_formats(lib)
    check_random_format(lib)
    check_maxlog(lib, rng)
    check_channel(lib)
    if failures:
        print("FAIL check_dm_model: " + ", ".join(failures))
        return 1
    print("PASS check_dm_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
