#!/usr/bin/env python3
"""Staircase encoder model check against galois"""

import argparse
import ctypes
import math
import os
import subprocess
import sys

import galois
import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
ROWS, INFO = 128, 111
BLOCK = ROWS * ROWS

failures = []


def report(name, bad, total):
    status = "ok" if bad == 0 and total > 0 else "MISMATCH" if bad else "NOT RUN"
    print(f"  {name:<48} {total:>8} cases  {bad:>6} mismatches  {status}", flush=True)
    if bad or total == 0:
        failures.append(name)


def load_model(build):
    subprocess.run(["make", "-s", "-C", os.path.join(ROOT, "dv", "model"), "lib", f"BUILD={build}"],
                   check=True)
    lib = ctypes.CDLL(os.path.join(build, "libmgw_model.so"))
    char_p = ctypes.c_char_p
    word_p = ctypes.POINTER(ctypes.c_uint32)
    lib.mgw_enc_sc_block.argtypes = [char_p, char_p, char_p]
    lib.mgw_enc_sc_chain.argtypes = [ctypes.c_int, char_p, char_p]
    lib.mgw_enc_sc_block_packed.argtypes = [word_p, word_p, word_p]
    lib.mgw_enc_sc_awgn.argtypes = [char_p, ctypes.c_int, ctypes.c_int, char_p]
    lib.mgw_sc_encode.argtypes = [char_p, ctypes.c_int, char_p]
    return lib


def buf(array):
    data = np.ascontiguousarray(array, dtype=np.int8).tobytes()
    return ctypes.create_string_buffer(data, len(data))


def to_np(buffer, shape):
    size = int(np.prod(shape))
    return np.frombuffer(buffer.raw[:size], dtype=np.int8).reshape(shape).copy()


class Reference:
    def __init__(self):
        field = galois.GF(2**8, irreducible_poly=0x11D)
        self.bch = galois.BCH(255, 239, extension_field=field, alpha=field(2), c=1)

    def encode_words(self, messages):
        words = np.asarray(self.bch.encode(galois.GF2(messages.astype(np.uint8))), dtype=np.int8)
        parity = words.sum(axis=1, dtype=np.int64) % 2
        return np.hstack([words, parity[:, None].astype(np.int8)])

    def are_codewords(self, words):
        head = galois.GF2(words[:, :255].astype(np.uint8))
        detected = np.atleast_1d(np.asarray(self.bch.detect(head)))
        return ~detected & (words.sum(axis=1) % 2 == 0)

    def chain(self, info):
        """Encode a chain from B_{-1} = 0, one block of 128 rows at a time"""
        code = np.zeros((len(info), ROWS, ROWS), dtype=np.int8)
        previous = np.zeros((ROWS, ROWS), dtype=np.int8)
        for j, block in enumerate(info):
            messages = np.hstack([previous.T, block])
            code[j] = self.encode_words(messages)[:, ROWS:]
            previous = code[j]
        return code


def model_chain(lib, info):
    code = ctypes.create_string_buffer(len(info) * BLOCK)
    lib.mgw_enc_sc_chain(len(info), buf(info), code)
    return to_np(code, (len(info), ROWS, ROWS))


def pairs_bad(ref, code):
    """Count rows of [B_{j-1}^T | B_j] that are not codewords, B_{-1} = 0"""
    bad = 0
    previous = np.zeros((ROWS, ROWS), dtype=np.int8)
    for block in code:
        bad += int((~ref.are_codewords(np.hstack([previous.T, block]))).sum())
        previous = block
    return bad


def draw_info(rng, blocks, kind):
    shape = (blocks, ROWS, INFO)
    if kind == "zero":
        return np.zeros(shape, dtype=np.int8)
    if kind == "one":
        return np.ones(shape, dtype=np.int8)
    if kind == "sparse":
        return (rng.random(shape) < 0.02).astype(np.int8)
    if kind == "dense":
        return (rng.random(shape) < 0.98).astype(np.int8)
    return rng.integers(0, 2, shape, dtype=np.int8)


def check_chains(lib, ref, rng):
    cases = [("zero", 3), ("one", 4), ("sparse", 5), ("dense", 5)]
    cases += [("random", int(rng.integers(1, 13))) for _ in range(16)]
    bad_code = bad_rows = bad_info = rows = 0
    for kind, blocks in cases:
        info = draw_info(rng, blocks, kind)
        code = model_chain(lib, info)
        expected = ref.chain(info)
        bad_code += int((code != expected).any(axis=(1, 2)).sum())
        bad_rows += pairs_bad(ref, code)
        bad_info += int((code[:, :, :INFO] != info).any(axis=(1, 2)).sum())
        rows += blocks * ROWS
    blocks = sum(count for _, count in cases)
    report("chains against galois encoding", bad_code, blocks)
    report("rows of [B_{j-1}^T | B_j] as codewords", bad_rows, rows)
    report("information columns carried through", bad_info, blocks)


def check_cut_blocks(lib, ref, rng):
    """Cut blocks keep their zero rows in the chain"""
    bad = total = 0
    for cut_row in (0, 4, 40, 124):
        info = draw_info(rng, 6, "random")
        info[2, cut_row:, :] = 0
        code = model_chain(lib, info)
        if (code != ref.chain(info)).any() or pairs_bad(ref, code):
            bad += 1
        total += 1
    report("chains with a cut block", bad, total)


def check_single_bits(lib, ref):
    """A single information bit reaches the next block through its row's ones"""
    bad = total = 0
    for row, column in ((0, 0), (5, 110), (127, 57), (64, 0)):
        info = np.zeros((2, ROWS, INFO), dtype=np.int8)
        info[0, row, column] = 1
        code = model_chain(lib, info)
        expected = ref.chain(info)
        touched = set(np.flatnonzero(code[1].any(axis=1)))
        lit = set(np.flatnonzero(code[0].any(axis=1)))
        if (code != expected).any() or lit != {row} or touched != set(np.flatnonzero(code[0][row])):
            bad += 1
        total += 1
    report("single bits and the next block's rows", bad, total)


def check_block_forms(lib, rng):
    """Block, chain and packed forms agree"""
    bad = total = 0
    for _ in range(6):
        info = draw_info(rng, 3, "random")
        code = model_chain(lib, info)
        for j in range(3):
            previous = code[j - 1] if j else np.zeros((ROWS, ROWS), dtype=np.int8)
            out = ctypes.create_string_buffer(BLOCK)
            lib.mgw_enc_sc_block(buf(previous) if j else None, buf(info[j]), out)
            single = to_np(out, (ROWS, ROWS))

            packed_previous = (ctypes.c_uint32 * (4 * ROWS))(*pack_rows(previous))
            packed_info = (ctypes.c_uint32 * (4 * ROWS))(*pack_rows(info[j]))
            packed_code = (ctypes.c_uint32 * (4 * ROWS))()
            lib.mgw_enc_sc_block_packed(packed_previous, packed_info, packed_code)
            unpacked = unpack_rows(list(packed_code), ROWS)

            bad += int((single != code[j]).any() or (unpacked != code[j]).any())
            total += 1
    report("block, chain and packed forms", bad, total)


def pack_rows(rows):
    words = []
    for row in rows:
        value = int("".join(str(int(b)) for b in reversed(row)), 2)
        words += [(value >> (32 * w)) & 0xFFFFFFFF for w in range(4)]
    return words


def unpack_rows(words, width):
    rows = []
    for r in range(len(words) // 4):
        value = sum(words[4 * r + w] << (32 * w) for w in range(4))
        rows.append([(value >> c) & 1 for c in range(width)])
    return np.array(rows, dtype=np.int8)


def check_decoder_model(lib, rng):
    """The decoder model's own staircase encoder gives the same chains"""
    bad = total = 0
    for kind in ("random", "sparse", "dense", "one"):
        for blocks in (1, 5):
            info = draw_info(rng, blocks, kind)
            code = ctypes.create_string_buffer(blocks * BLOCK)
            lib.mgw_sc_encode(buf(info), blocks, code)
            other = to_np(code, (blocks, ROWS, ROWS))
            bad += int((other != model_chain(lib, info)).any())
            total += 1
    report("decoder model's encoder", bad, total)


def check_channel(lib, rng):
    """Sign errors follow the AWGN rate at the mode's code rate, and a seed repeats"""
    bad = total = 0
    block = np.zeros((ROWS, ROWS), dtype=np.int8)
    block[:, :INFO] = draw_info(rng, 1, "random")[0]
    for snr in (300, 500, 700):
        first = ctypes.create_string_buffer(BLOCK)
        second = ctypes.create_string_buffer(BLOCK)
        lib.mgw_enc_sc_awgn(buf(block), snr, 7, first)
        lib.mgw_enc_sc_awgn(buf(block), snr, 7, second)
        llr = to_np(first, (ROWS, ROWS)).astype(int)
        errors = int(((llr < 0) != (block == 1)).sum())
        sigma = np.sqrt(1.0 / (2.0 * INFO / ROWS * 10 ** (snr / 1000.0)))
        expected = BLOCK * 0.5 * math.erfc(1.0 / sigma / math.sqrt(2.0))
        ok = first.raw == second.raw and abs(errors - expected) <= 0.3 * expected + 6
        ok = ok and llr.min() >= -32 and llr.max() <= 31
        print(f"    {snr / 100:.2f} dB: {errors} sign errors, {expected:.0f} expected", flush=True)
        bad += int(not ok)
        total += 1
    report("block channel", bad, total)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "model"))
    parser.add_argument("--seed", type=int, default=2101)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    print("check_enc_sc: building the model library", flush=True)
    lib = load_model(os.path.abspath(args.build))
    ref = Reference()
    print("check_enc_sc: chains", flush=True)
    check_chains(lib, ref, rng)
    check_cut_blocks(lib, ref, rng)
    check_single_bits(lib, ref)
    print("check_enc_sc: forms and channel", flush=True)
    check_block_forms(lib, rng)
    check_decoder_model(lib, rng)
    check_channel(lib, rng)
    if failures:
        print("FAIL check_enc_sc: " + ", ".join(failures))
        return 1
    print("PASS check_enc_sc")
    return 0


if __name__ == "__main__":
    sys.exit(main())
