#!/usr/bin/env python3
"""Staircase model check against galois"""

import ctypes
import inspect
import os
import subprocess
import sys
import time
from math import erfc, sqrt

import galois
import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, os.environ.get("BUILD_DIR", "build"), "model")
N, K = 256, 239
SIDE, INFO_COLS = 128, 111
BITS, INFO_BITS = SIDE * SIDE, SIDE * INFO_COLS
DECODES = 4
FLUSH_STEPS = 6

# Slot of each decode inside its step, and its step after the pair's own
SLOT_OF_DECODE = {3: 0, 2: 1, 1: 2, 4: 3}
STEP_OF_DECODE = {1: 0, 2: 2, 3: 4, 4: 5}

failures = []


def decode_with_counts(bch, words):
    """Corrected codewords and corrected-bit counts (-1 on failure) from galois.

    galois names the count switch return_errors from 0.5 and errors before."""
    params = inspect.signature(bch.decode).parameters
    switch = "return_errors" if "return_errors" in params else "errors"
    return bch.decode(words, output="codeword", **{switch: True})


def report(name, bad, total):
    status = "ok" if bad == 0 else "MISMATCH"
    print(f"  {name:<50} {total:>6} cases  {bad:>5} mismatches  {status}", flush=True)
    if bad:
        failures.append(name)


def load_model():
    subprocess.run(["make", "-s", "-C", os.path.join(ROOT, "dv", "model"), "lib", f"BUILD={BUILD}"], check=True)
    lib = ctypes.CDLL(os.path.join(BUILD, "libmgw_model.so"))
    int_p = ctypes.POINTER(ctypes.c_int)
    char_p = ctypes.c_char_p
    double_p = ctypes.POINTER(ctypes.c_double)
    lib.mgw_model_lane.argtypes = [int_p, char_p, char_p, char_p, int_p]
    lib.mgw_sc_reset.argtypes = []
    lib.mgw_sc_push.argtypes = [char_p, int_p, ctypes.c_int, ctypes.c_int]
    lib.mgw_sc_end_chain.argtypes = []
    lib.mgw_sc_pop.argtypes = [char_p, int_p]
    lib.mgw_sc_decisions.argtypes = [char_p]
    lib.mgw_sc_counters.argtypes = [int_p]
    lib.mgw_sc_encode_block.argtypes = [char_p, char_p, char_p]
    lib.mgw_sc_encode.argtypes = [char_p, ctypes.c_int, char_p]
    lib.mgw_sc_channel.argtypes = [char_p, ctypes.c_int, ctypes.c_int, char_p]
    lib.mgw_sc_chain.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, char_p, char_p, char_p]
    lib.mgw_sc_channel_float.argtypes = [char_p, ctypes.c_double, ctypes.c_int, double_p]
    lib.mgw_sc_float_decode.argtypes = [ctypes.c_int, int_p, ctypes.c_int, double_p, char_p, char_p]
    return lib


def buf(array):
    data = np.ascontiguousarray(array, dtype=np.int8).tobytes()
    return ctypes.create_string_buffer(data, len(data))


def ints(values):
    return (ctypes.c_int * len(values))(*[int(v) for v in values])


def to_np(buffer, size):
    return np.frombuffer(buffer.raw[:size], dtype=np.int8).copy()


class Codec:
    """galois's BCH(255,239) with the overall parity added in NumPy"""

    def __init__(self):
        field = galois.GF(2**8, irreducible_poly=0x11D)
        self.bch = galois.BCH(255, 239, extension_field=field, alpha=field(2), c=1)
        powers = field(2) ** np.arange(254, -1, -1)
        self.s1 = np.asarray(powers, dtype=np.int64)
        self.s3 = np.asarray(powers**3, dtype=np.int64)
        self.cache = {}
        self.calls = 0

    def encode(self, messages):
        words = np.asarray(self.bch.encode(galois.GF2(np.asarray(messages, dtype=np.uint8))), dtype=np.int8)
        parity = words.sum(axis=1, dtype=np.int64) % 2
        return np.hstack([words, parity[:, None].astype(np.int8)])

    def is_codeword(self, words):
        detected = np.atleast_1d(np.asarray(self.bch.detect(galois.GF2(words[:, :255].astype(np.uint8)))))
        return ~detected & (words.sum(axis=1) % 2 == 0)

    def keys(self, words):
        head = words[:, :255].astype(bool)
        s1 = np.bitwise_xor.reduce(np.where(head, self.s1, 0), axis=1)
        s3 = np.bitwise_xor.reduce(np.where(head, self.s3, 0), axis=1)
        return s1 * 256 + s3

    def decode(self, words):
        """Extended decode: ok flags and corrected words.

        galois decodes every syndrome once; a word with a syndrome seen before
        takes the same error pattern, which is what a syndrome decoder gives."""
        words = np.asarray(words, dtype=np.int8)
        keys = self.keys(words)
        todo = {}
        for i, key in enumerate(keys):
            if key not in self.cache and key not in todo:
                todo[key] = i
        if todo:
            batch = words[list(todo.values()), :255].astype(np.uint8)
            fixed, counts = decode_with_counts(self.bch, galois.GF2(batch))
            fixed = np.asarray(fixed, dtype=np.int8)
            counts = np.atleast_1d(np.asarray(counts))
            self.calls += len(batch)
            for (key, i), word, count in zip(todo.items(), fixed, counts):
                self.cache[key] = (int(count), word ^ words[i, :255])
        parity = words.sum(axis=1) % 2
        out = words.copy()
        ok = np.zeros(len(words), dtype=bool)
        for i, key in enumerate(keys):
            count, error = self.cache[key]
            if count < 0 or (parity[i] and count == 2):
                continue
            out[i, :255] ^= error
            if (parity[i] == 0 and count == 1) or (parity[i] == 1 and count == 0):
                out[i, 255] ^= 1
            ok[i] = True
        return ok, out


def lane_rule(codec, hard, first, weight, thresh, veto, force, sign, level, h, f, genie_truth=None):
    """Decode a batch of words by the lane rules; first is a per-position mask"""
    stored = np.where(first, sign, h).astype(np.int8)
    if hard:
        y = stored
        ok_a, word_a = codec.decode(y)
        ok_b, word_b = np.zeros(len(y), bool), y.copy()
        reliable = np.zeros(y.shape, bool)
        lr = np.zeros(len(y), int)
        veto = False
    else:
        mu = np.where(first | (f == 0), 0, np.where(h == 1, -1, 1))
        sr = weight * mu + level
        y = np.where(sr < 0, 1, np.where(sr > 0, 0, stored)).astype(np.int8)
        reliable = np.abs(sr) >= thresh
        lr = np.argmin(np.abs(sr), axis=1)
        ok_a, word_a = codec.decode(y)
        ok_b, word_b = np.zeros(len(y), bool), y.copy()
        retry = np.flatnonzero(~ok_a)
        if len(retry):
            flipped = y[retry].copy()
            flipped[np.arange(len(retry)), lr[retry]] ^= 1
            ok_b[retry], word_b[retry] = codec.decode(flipped)
    veto_a = ok_a & veto & ((word_a ^ y).astype(bool) & reliable).any(axis=1)
    veto_b = ok_b & veto & ((word_b ^ y).astype(bool) & reliable).any(axis=1)
    take_a = ok_a & ~veto_a
    take_b = ~ok_a & ok_b & ~veto_b
    new = np.where(take_a[:, None], word_a, np.where(take_b[:, None], word_b, y)).astype(np.int8)
    success = take_a | take_b
    vetoed = veto_a | (~ok_a & veto_b)
    if genie_truth is not None:
        wrong = (new != genie_truth).any(axis=1)
        new = np.where((success & wrong)[:, None], y, new)
        success = success & ~wrong
    if force:
        new, success, vetoed = y.copy(), np.zeros(len(y), bool), np.zeros(len(y), bool)
    return y, stored, new, success, vetoed, lr


def store_value(x, scale):
    return ((x < 0).astype(int) << 3) | np.minimum(7, (np.abs(x) * scale + 8) >> 4)


class Block:
    def __init__(self, llr, cfg, seq, hard, unit=None):
        self.cfg = list(cfg)
        self.seq = seq
        self.limit = min(max(cfg[1], 1), DECODES)
        self.window = min(cfg[2], DECODES)
        x = np.asarray(llr).reshape(SIDE, SIDE)
        if unit is not None:
            self.sign = (x < 0).astype(np.int8)
            self.level = x.astype(float)
            self.weights = [cfg[5 + d] * unit for d in range(DECODES)]
            self.thresholds = [cfg[9 + d] * unit for d in range(DECODES)]
        else:
            x = x.astype(int)
            if hard:
                self.sign = (x & 1).astype(np.int8)
                self.level = np.zeros((SIDE, SIDE), int)
            else:
                stored = store_value(x, cfg[4])
                self.sign = ((stored >> 3) & 1).astype(np.int8)
                self.level = np.where(self.sign == 1, -(stored & 7), stored & 7)
            self.weights = list(cfg[5:9])
            self.thresholds = list(cfg[9:13])
        self.h = np.zeros((SIDE, SIDE), np.int8)
        self.f = np.zeros((SIDE, SIDE), np.int8)
        self.fails = [0] * DECODES
        self.vetoes = [0] * DECODES
        self.runs = 0
        self.last_fails = 0
        self.forced = False


def chain_events(blocks):
    """Decode events of a chain as (step, slot, pair, decode), in the order they run"""
    events = []
    for pair in range(1, len(blocks)):
        for decode in range(1, blocks[pair].limit + 1):
            events.append((pair + STEP_OF_DECODE[decode], SLOT_OF_DECODE[decode], pair, decode))
    if len(blocks) == 1:
        events.append((1, SLOT_OF_DECODE[1], 1, 0))
    return sorted(events)


def decode_chain(codec, blocks, hard, genie=None):
    """Run a whole chain; returns the events with their fail and veto counts"""
    log = []
    for step, slot, pair, decode in chain_events(blocks):
        lo = blocks[pair - 1]
        force = decode == 0
        hi = None if force else blocks[pair]

        def join(name):
            left = getattr(lo, name).T
            right = getattr(hi, name) if hi else np.zeros((SIDE, SIDE), left.dtype)
            return np.hstack([left, right])

        first = np.zeros((SIDE, N), bool)
        first[:, SIDE:] = decode == 1 or force
        first[:, :SIDE] = (decode == 1 and pair == 1) or force
        owner = hi if hi else lo
        index = max(decode, 1) - 1
        truth = None if genie is None or force else np.hstack([genie[pair - 1].T, genie[pair]])
        _, _, new, success, vetoed, _ = lane_rule(
            codec, hard, first, owner.weights[index], owner.thresholds[index],
            (not hard) and decode <= owner.window and not force, force,
            join("sign"), join("level"), join("h"), join("f"), truth)
        flag = np.repeat(success[:, None], N, axis=1).astype(np.int8)

        lo.h, lo.f = new[:, :SIDE].T.copy(), flag[:, :SIDE].T.copy()
        if force:
            lo.forced = True
            log.append((step, decode, 0, 0))
            continue
        hi.h, hi.f = new[:, SIDE:].copy(), flag[:, SIDE:].copy()
        fails, vetoes = int((~success).sum()), int(vetoed.sum())
        hi.fails[decode - 1], hi.vetoes[decode - 1] = fails, vetoes
        hi.runs += 1
        hi.last_fails = fails
        log.append((step, decode, fails, vetoes))
    return log


def block_results(codec, blocks):
    """res[24] of every block of a decoded chain, by the status rules"""
    out = []
    last = len(blocks) - 1
    for j, block in enumerate(blocks):
        res = [0] * 24
        start, end = j == 0, j == last
        res[1], res[3], res[6], res[7], res[19] = block.seq & 0xFFFF, int(start), int(end), int(block.forced), j
        if not start:
            res[2] += block.runs
            res[20] = block.last_fails
            res[10:14], res[14:18] = block.fails, block.vetoes
            rows = np.hstack([blocks[j - 1].h.T, block.h])
            res[18] = int(not codec.is_codeword(rows).all())
        if not end:
            res[2] += blocks[j + 1].runs
            res[21] = blocks[j + 1].last_fails
        res[4] = res[20] + res[21]
        res[5] = int(res[4] != 0 or res[18] or block.forced)
        res[8] = int(((block.sign == 1) & (block.h == 0)).sum())
        res[9] = int(((block.sign == 0) & (block.h == 1)).sum())
        status = res[1] | (res[2] & 0xF) << 16 | res[3] << 20 | (res[4] & 0x1FF) << 21 | res[5] << 30 | res[6] << 31
        res[0] = status - (1 << 32) if status >= 1 << 31 else status
        out.append(res)
    return out


def make_cfg(rng, hard, decodes=None, window=None):
    """Configuration near the register reset values, with N and l drawn over their range"""
    cfg = [0] * 24
    cfg[0] = hard
    cfg[1] = int(rng.integers(1, 5)) if decodes is None else decodes
    cfg[2] = int(rng.integers(0, 5)) if window is None else window
    cfg[3] = int(rng.integers(0, 2))
    cfg[4] = int(rng.choice([0x06, 0x07, 0x08, 0x0A]))
    cfg[5:9] = [max(1, w + int(rng.integers(-2, 3))) for w in (5, 5, 6, 8)]
    cfg[9:13] = [max(1, t + int(rng.integers(-2, 3))) for t in (6, 7, 11, 13)]
    return cfg


# Encoder and channel

def galois_chain(codec, info):
    """Code blocks from information blocks, each row encoded by galois"""
    previous = np.zeros((SIDE, SIDE), np.int8)
    code = []
    for block in info.reshape(-1, SIDE, INFO_COLS):
        words = codec.encode(np.hstack([previous.T, block]))
        previous = words[:, SIDE:].copy()
        code.append(previous)
    return np.array(code)


def check_encoder(lib, codec, rng):
    cases = [rng.integers(0, 2, size=(4, SIDE, INFO_COLS)), np.zeros((2, SIDE, INFO_COLS)),
             np.ones((3, SIDE, INFO_COLS)), (rng.random((6, SIDE, INFO_COLS)) < 0.03)]
    cut = rng.integers(0, 2, size=(5, SIDE, INFO_COLS))
    cut[2, 37:] = 0
    cases.append(cut)
    bad_rows = bad_words = bad_block = total = 0
    for info in cases:
        info = info.astype(np.int8)
        blocks = len(info)
        code = ctypes.create_string_buffer(blocks * BITS)
        lib.mgw_sc_encode(buf(info.reshape(-1)), blocks, code)
        got = to_np(code, blocks * BITS).reshape(blocks, SIDE, SIDE)
        want = galois_chain(codec, info)
        bad_rows += int((got != want).any(axis=2).sum())
        previous = np.zeros((SIDE, SIDE), np.int8)
        for j in range(blocks):
            bad_words += int((~codec.is_codeword(np.hstack([previous.T, got[j]]))).sum())
            single = ctypes.create_string_buffer(BITS)
            lib.mgw_sc_encode_block(buf(previous.reshape(-1)), buf(info[j].reshape(-1)), single)
            bad_block += int(not np.array_equal(to_np(single, BITS).reshape(SIDE, SIDE), got[j]))
            previous = got[j]
        total += blocks
    report("staircase encoder rows against galois", bad_rows, total * SIDE)
    report("rows of [B_{j-1}^T | B_j] are codewords", bad_words, total * SIDE)
    report("block encoder agrees with the chain encoder", bad_block, total)


def check_channel(lib, codec):
    blocks = 6
    info = ctypes.create_string_buffer(blocks * INFO_BITS)
    code = ctypes.create_string_buffer(blocks * BITS)
    llr = ctypes.create_string_buffer(blocks * BITS)
    lib.mgw_sc_chain(blocks, 400, 17, info, code, llr)
    info_np = to_np(info, blocks * INFO_BITS)
    code_np = to_np(code, blocks * BITS).reshape(blocks, SIDE, SIDE)
    bad = int(not np.array_equal(galois_chain(codec, info_np), code_np))
    bad += int(not np.array_equal(code_np[:, :, :INFO_COLS].reshape(-1), info_np))
    report("chain generator code against galois", bad, 1)

    errors = 0
    for seed in range(8):
        one = ctypes.create_string_buffer(BITS)
        lib.mgw_sc_channel(buf(code_np[seed % blocks].reshape(-1)), 400, 50 + seed, one)
        errors += int(((to_np(one, BITS) < 0) != (code_np[seed % blocks].reshape(-1) == 1)).sum())
    measured = errors / (8 * BITS)
    expect = 0.5 * erfc(sqrt(INFO_COLS / SIDE * 10 ** 0.4))
    print(f"  (BI-AWGN 4.00 dB at rate 111/128: hard BER {measured:.3e}, expected {expect:.3e})", flush=True)
    report("block channel error rate", int(abs(measured / expect - 1) > 0.1), 1)
    return info_np, code_np


# Lane with the new controls

def check_lane(lib, codec, rng):
    cases = 600
    bad = 0
    forced = 0
    for hard in (0, 1):
        messages = rng.integers(0, 2, size=(cases, K), dtype=np.int8)
        words = codec.encode(messages)
        for i in range(cases):
            errors = rng.choice(N, size=int(rng.integers(0, 5)), replace=False)
            sent = words[i].copy()
            sent[errors] ^= 1
            lcfg = [hard, int(rng.random() < 0.1), int(rng.choice([0, 2, 4, 8, 12])), int(rng.integers(0, 12)),
                    int(rng.random() < 0.6), int(rng.integers(0, 2)), int(rng.integers(0, 2)), int(rng.random() < 0.2)]
            if hard:
                ch = sent.copy()
                st = rng.integers(0, 2, size=N).astype(np.int8)
                sign, level, h, f = ch, np.zeros(N, int), st, np.zeros(N, np.int8)
            else:
                mag = rng.integers(0, 8, size=N)
                mag[errors] = rng.integers(0, 4, size=len(errors))
                ch = ((sent.astype(int) << 3) | mag).astype(np.int8)
                st = rng.integers(0, 4, size=N).astype(np.int8)
                sign, level, h, f = sent, np.where(sent == 1, -mag, mag), st & 1, (st >> 1) & 1
            first = np.zeros(N, bool)
            first[:SIDE] = lcfg[1] or lcfg[5]
            first[SIDE:] = lcfg[1] or lcfg[6]
            y, stored, new, success, vetoed, lr = lane_rule(
                codec, hard, first[None, :], lcfg[2], lcfg[3], bool(lcfg[4]) and not hard, lcfg[7],
                sign[None, :], level[None, :], h[None, :], f[None, :])
            new, ok = new[0], bool(success[0])
            changed = bool((y[0] != stored[0]).any()) or (ok and bool((new != y[0]).any()))
            ones = (sign == 1) & (new == 0)
            zeros = (sign == 0) & (new == 1)
            want_flags = [int(ok), int(changed), int(vetoed[0]), int(ones.sum()), int(zeros.sum()),
                          0 if hard else int(lr[0]), int(ones[:SIDE].sum()), int(zeros[:SIDE].sum())]
            want_state = new if hard else new | (int(ok) << 1)
            out = ctypes.create_string_buffer(N)
            flags = (ctypes.c_int * 8)()
            lib.mgw_model_lane(ints(lcfg), buf(ch), buf(st), out, flags)
            bad += list(flags) != want_flags or not np.array_equal(to_np(out, N), want_state)
            forced += lcfg[7]
    print(f"  ({forced} forced)", flush=True)
    report("lane with per-half first flags and forced failure", bad, 2 * cases)


# Chains through the incremental model

def run_model_chain(lib, chains):
    """Push chains in order; returns per-block (info, res, h) and checks of the queue"""
    lib.mgw_sc_reset()
    results = []
    queue_bad = 0
    counters_after = []
    info = ctypes.create_string_buffer(INFO_BITS)
    res = (ctypes.c_int * 24)()
    h = ctypes.create_string_buffer(BITS)
    cnt = (ctypes.c_int * 16)()

    def drain():
        count = 0
        while lib.mgw_sc_pop(info, res):
            lib.mgw_sc_decisions(h)
            results.append((to_np(info, INFO_BITS), list(res), to_np(h, BITS)))
            count += 1
        return count

    for index, (llrs, cfgs, seqs, explicit_end) in enumerate(chains):
        for k, (llr, cfg, seq) in enumerate(zip(llrs, cfgs, seqs)):
            waiting = lib.mgw_sc_push(buf(llr.reshape(-1)), ints(cfg), seq, int(k == 0))
            expect = 1 if k >= FLUSH_STEPS else 0
            if k == 0 and index > 0 and not chains[index - 1][3]:
                expect += min(FLUSH_STEPS, len(chains[index - 1][0]))
            queue_bad += waiting != expect or drain() != expect
            lib.mgw_sc_counters(cnt)
            counters_after.append(list(cnt))
        if explicit_end:
            waiting = lib.mgw_sc_end_chain()
            expect = min(FLUSH_STEPS, len(llrs))
            queue_bad += waiting != expect or drain() != expect
            lib.mgw_sc_counters(cnt)
            counters_after.append(list(cnt))
    waiting = lib.mgw_sc_end_chain()
    queue_bad += drain() != waiting
    lib.mgw_sc_counters(cnt)
    counters_after.append(list(cnt))
    return results, queue_bad, counters_after


def reference_chains(codec, chains, hard):
    """Python decode of the same chains, with the expected counters after every model call"""
    decoded = []
    expected = []
    for llrs, cfgs, seqs, _ in chains:
        blocks = [Block(llr, cfg, seq, hard) for llr, cfg, seq in zip(llrs, cfgs, seqs)]
        log = decode_chain(codec, blocks, hard)
        results = block_results(codec, blocks)
        decoded.append((log, results))
        for res, block in zip(results, blocks):
            expected.append((block.h[:, :INFO_COLS].reshape(-1), res, block.h.reshape(-1)))

    # Count a decode when the call that runs its step returns, and a block with step j+6
    totals = [0] * 16

    def add(index, low, high):
        log, results = decoded[index]
        for step, decode, fails, vetoes in log:
            if low < step <= high and decode:
                totals[decode - 1] += fails
                totals[DECODES + decode - 1] += vetoes
        for j, res in enumerate(results):
            if low < j + FLUSH_STEPS <= high:
                totals[8] += res[8]
                totals[9] += res[9]
                totals[11] += 1
                totals[12] += res[5]
                totals[14] += res[7]

    def flush(index):
        last = len(chains[index][0]) - 1
        add(index, last, last + FLUSH_STEPS)
        totals[13] += 1

    snapshots = []
    for index, (llrs, _, _, explicit_end) in enumerate(chains):
        for k in range(len(llrs)):
            if k == 0 and index > 0 and not chains[index - 1][3]:
                flush(index - 1)
            add(index, k - 1, k)
            totals[10] += 1
            snapshots.append(list(totals))
        if explicit_end:
            flush(index)
            snapshots.append(list(totals))
    if chains and not chains[-1][3]:
        flush(len(chains) - 1)
    snapshots.append(list(totals))
    return expected, snapshots


RES_NAMES = ["status", "seq", "decodes", "chain start", "fails", "uncorrectable", "chain end", "forced",
             "ones", "zeros", "fail d1", "fail d2", "fail d3", "fail d4", "veto d1", "veto d2", "veto d3",
             "veto d4", "row check", "position", "pair j fails", "pair j+1 fails", "22", "23"]


def compare_chains(lib, codec, name, chains, hard, truth=None):
    got, queue_bad, counters = run_model_chain(lib, chains)
    want, snapshots = reference_chains(codec, chains, hard)
    bad = int(len(got) != len(want))
    shown = False
    for index, ((info, res, h), (want_info, want_res, want_h)) in enumerate(zip(got, want)):
        differs = [RES_NAMES[i] for i in range(24) if res[i] != want_res[i]]
        if not np.array_equal(h, want_h):
            differs.append(f"{int((h != want_h).sum())} decisions")
        if not np.array_equal(info, want_info):
            differs.append("information")
        if differs:
            bad += 1
            if not shown:
                print(f"    block {index}: {', '.join(differs)}; model {res[:22]}, galois {want_res[:22]}", flush=True)
                shown = True
    counter_bad = sum(int(a != b) for a, b in zip(counters, snapshots)) + int(len(counters) != len(snapshots))
    if counter_bad:
        for a, b in zip(counters, snapshots):
            if a != b:
                print(f"    counters: model {a}, galois {b}", flush=True)
                break
    blocks = sum(len(c[0]) for c in chains)
    uncorrectable = sum(r[5] for _, r, _ in want)
    row_only = sum(int(r[18] and not r[4]) for _, r, _ in want)
    errors = ""
    if truth is not None:
        errors = f", {sum(int((i != t).sum()) for (i, _, _), t in zip(want, truth))} information errors"
    print(f"  ({len(chains)} chains, {blocks} blocks, {uncorrectable} uncorrectable, {row_only} by the row check"
          f" alone{errors})", flush=True)
    report(name, bad + queue_bad + counter_bad, blocks)
    return want


def noisy_chain(lib, blocks, snr_cdb, seed, hard):
    info = ctypes.create_string_buffer(blocks * INFO_BITS)
    code = ctypes.create_string_buffer(blocks * BITS)
    llr = ctypes.create_string_buffer(blocks * BITS)
    lib.mgw_sc_chain(blocks, snr_cdb, seed, info, code, llr)
    values = to_np(llr, blocks * BITS).reshape(blocks, BITS)
    if hard:
        values = (values < 0).astype(np.int8)
    return values, to_np(info, blocks * INFO_BITS).reshape(blocks, INFO_BITS)


def clean_chain(lib, codec, rng, blocks, hard):
    _, info = noisy_chain(lib, blocks, 800, int(rng.integers(1, 1 << 30)), 0)
    code = galois_chain(codec, info.reshape(blocks, SIDE, INFO_COLS)).reshape(blocks, BITS)
    if hard:
        return code.astype(np.int8), info
    size = rng.integers(1, 33, size=code.shape)
    return np.where(code == 1, -size, np.minimum(size, 31)).astype(np.int8), info


def chain_of(values, cfgs, first_seq, explicit_end=True):
    return (list(values), cfgs, [(first_seq + j) & 0xFFFF for j in range(len(values))], explicit_end)


def check_clean(lib, codec, rng):
    for hard in (0, 1):
        chains, truth = [], []
        for length in (1, 2, 7, 12, 20):
            values, info = clean_chain(lib, codec, rng, length, hard)
            cfgs = [make_cfg(rng, hard) for _ in range(length)]
            chains.append(chain_of(values, cfgs, int(rng.integers(0, 1 << 16)), bool(rng.integers(0, 2))))
            truth += list(info)
        want = compare_chains(lib, codec, f"codeword chains, {'hard' if hard else 'soft'}", chains, hard, truth)
        bad = 0
        for (info, res, _), expect in zip(want, truth):
            bad += int(not np.array_equal(info, expect) or res[4] != 0 or res[5] != res[7] or res[8] or res[9])
        report(f"codeword chains leave unchanged, {'hard' if hard else 'soft'}", bad, len(truth))


def check_single(lib, codec, rng):
    for hard in (0, 1):
        chains = []
        for seed in range(3):
            values, _ = noisy_chain(lib, 1, 450, 700 + seed, hard)
            chains.append(chain_of(values, [make_cfg(rng, hard)], 40 + seed, seed != 1))
        want = compare_chains(lib, codec, f"chains of one block, {'hard' if hard else 'soft'}", chains, hard)
        bad = 0
        for (llr, _, _, _), (_, res, h) in zip(chains, want):
            sign = (llr[0] & 1) if hard else (llr[0] < 0)
            bad += int(not np.array_equal(h, sign.astype(np.int8)) or res[2] != 0 or res[5] != 1 or res[7] != 1)
        report(f"one-block chains give channel signs, {'hard' if hard else 'soft'}", bad, len(chains))


def check_noisy(lib, codec, rng):
    plans = [
        (0, [(5, 490, "block"), (12, 520, "chain"), (3, 540, "block"), (1, 470, "chain"), (8, 500, "block")]),
        (0, [(12, 480, "block"), (2, 500, "chain"), (6, 530, "block"), (20, 540, "chain")]),
        (1, [(12, 600, "block"), (4, 620, "chain"), (1, 560, "block"), (9, 640, "block")]),
    ]
    for hard, plan in plans:
        chains = []
        truth = []
        for length, snr_cdb, spread in plan:
            values, info = noisy_chain(lib, length, snr_cdb, int(rng.integers(1, 1 << 30)), hard)
            shared = make_cfg(rng, hard)
            cfgs = [make_cfg(rng, hard) if spread == "block" else shared for _ in range(length)]
            chains.append(chain_of(values, cfgs, int(rng.integers(0, 1 << 16)), bool(rng.integers(0, 2))))
            truth += list(info)
        compare_chains(lib, codec, f"noisy chains, {'hard' if hard else 'soft'}", chains, hard, truth)


def check_sweep(lib, codec, rng):
    values, info = noisy_chain(lib, 8, 510, 900, 0)
    chains = []
    base = make_cfg(rng, 0)
    for decodes in range(1, 5):
        for window in range(0, 5):
            cfg = list(base)
            cfg[1], cfg[2] = decodes, window
            chains.append(chain_of(values, [cfg] * len(values), 16 * decodes + window, window % 2 == 0))
    compare_chains(lib, codec, "N 1 to 4 and windows 0 to 4 on one chain", chains, 0, list(info) * 20)


def check_float(lib, codec, rng):
    blocks = 6
    _, info = noisy_chain(lib, blocks, 470, 1234, 0)
    code = galois_chain(codec, info.reshape(blocks, SIDE, INFO_COLS)).reshape(blocks, BITS).astype(np.int8)
    llr = np.zeros(blocks * BITS)
    for j in range(blocks):
        part = (ctypes.c_double * BITS)()
        lib.mgw_sc_channel_float(buf(code[j]), 4.7, 300 + j, part)
        llr[j * BITS:(j + 1) * BITS] = np.frombuffer(part, dtype=np.float64)
    cfg = make_cfg(rng, 0, decodes=4, window=2)
    unit = 16.0 / (2.0 * cfg[4])
    llr_c = (ctypes.c_double * len(llr))(*llr)
    bad = 0
    channel_errors = int(((llr < 0) != (code.reshape(-1) == 1)).sum())
    for algorithm, label in ((0, "SABM-SR"), (1, "iBDD"), (2, "genie iBDD")):
        out = ctypes.create_string_buffer(blocks * BITS)
        fails = lib.mgw_sc_float_decode(algorithm, ints(cfg), blocks, llr_c, buf(code.reshape(-1)), out)
        got = to_np(out, blocks * BITS)
        hard = algorithm != 0
        python_blocks = [Block(llr[j * BITS:(j + 1) * BITS], cfg, j, hard, unit) for j in range(blocks)]
        genie = code.reshape(blocks, SIDE, SIDE) if algorithm == 2 else None
        log = decode_chain(codec, python_blocks, hard, genie)
        want = np.concatenate([b.h.reshape(-1) for b in python_blocks])
        want_fails = sum(entry[2] for entry in log)
        errors = int((want != code.reshape(-1)).sum())
        print(f"  (float {label} at 4.70 dB: {errors} bit errors of {channel_errors} on the channel, "
              f"{want_fails} failed codewords)", flush=True)
        bad += int(not np.array_equal(got, want) or fails != want_fails)
        if algorithm == 1:
            lib.mgw_sc_reset()
            cfg_hard = list(cfg)
            cfg_hard[0] = 1
            hard_bits = (llr < 0).astype(np.int8).reshape(blocks, BITS)
            for j in range(blocks):
                lib.mgw_sc_push(buf(hard_bits[j]), ints(cfg_hard), j, int(j == 0))
            lib.mgw_sc_end_chain()
            one = ctypes.create_string_buffer(INFO_BITS)
            res = (ctypes.c_int * 24)()
            h = ctypes.create_string_buffer(BITS)
            exact = []
            while lib.mgw_sc_pop(one, res):
                lib.mgw_sc_decisions(h)
                exact.append(to_np(h, BITS))
            bad += int(not np.array_equal(np.concatenate(exact), got))
    report("floating-point decoders against galois and the hard model", bad, 3)


def main():
    began = time.time()
    rng = np.random.default_rng(2031)
    print("check_sc_model: building the model library", flush=True)
    lib = load_model()
    codec = Codec()
    print("check_sc_model: encoder and channel against galois", flush=True)
    check_encoder(lib, codec, rng)
    check_channel(lib, codec)
    print("check_sc_model: lane controls", flush=True)
    check_lane(lib, codec, rng)
    print("check_sc_model: chains", flush=True)
    check_clean(lib, codec, rng)
    check_single(lib, codec, rng)
    check_noisy(lib, codec, rng)
    check_sweep(lib, codec, rng)
    print("check_sc_model: floating-point decoders", flush=True)
    check_float(lib, codec, rng)
    print(f"check_sc_model: {codec.calls} galois decodes, {time.time() - began:.0f} s", flush=True)
    if failures:
        print("FAIL check_sc_model: " + ", ".join(failures))
        return 1
    print("PASS check_sc_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
