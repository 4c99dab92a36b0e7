#!/usr/bin/env python3
"""Model check against galois"""

import ctypes
import inspect
import os
import subprocess
import sys

import galois
import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, os.environ.get("BUILD_DIR", "build"), "model")
N, K, FRAME, INFO = 256, 239, 256 * 256, 239 * 239
PATTERNS = 800

failures = []


def decode_with_counts(bch, words):
    """Corrected codewords and corrected-bit counts (-1 on failure) from galois.

    galois names the count switch return_errors from 0.5 and errors before."""
    params = inspect.signature(bch.decode).parameters
    switch = "return_errors" if "return_errors" in params else "errors"
    return bch.decode(words, output="codeword", **{switch: True})


def report(name, bad, total):
    status = "ok" if bad == 0 else "MISMATCH"
    print(f"  {name:<44} {total:>7} cases  {bad:>5} mismatches  {status}", flush=True)
    if bad:
        failures.append(name)


def load_model():
    subprocess.run(["make", "-s", "-C", os.path.join(ROOT, "dv", "model"), "lib", f"BUILD={BUILD}"], check=True)
    lib = ctypes.CDLL(os.path.join(BUILD, "libmgw_model.so"))
    int_p = ctypes.POINTER(ctypes.c_int)
    char_p = ctypes.c_char_p
    lib.mgw_model_store_llr.argtypes = [ctypes.c_int, ctypes.c_int]
    lib.mgw_model_lane.argtypes = [int_p, char_p, char_p, char_p, int_p]
    lib.mgw_model_decode.argtypes = [int_p, char_p, char_p, int_p]
    lib.mgw_model_status.argtypes = [int_p, ctypes.c_int]
    lib.mgw_model_encode.argtypes = [char_p, char_p]
    lib.mgw_model_channel.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, char_p, char_p]
    lib.mgw_enc_model_generator.restype = ctypes.c_uint
    lib.mgw_enc_model_line.argtypes = [char_p, char_p]
    lib.mgw_enc_model_frame.argtypes = [char_p, char_p]
    lib.mgw_enc_model_awgn.argtypes = [char_p, ctypes.c_int, ctypes.c_int, char_p]
    return lib


def buf(array):
    return ctypes.create_string_buffer(np.ascontiguousarray(array, dtype=np.int8).tobytes(), len(array))


def ints(values):
    return (ctypes.c_int * len(values))(*values)


def to_np(buffer, size):
    return np.frombuffer(buffer.raw[:size], dtype=np.int8).copy()


class Reference:
    def __init__(self):
        field = galois.GF(2**8, irreducible_poly=0x11D)
        self.bch = galois.BCH(255, 239, extension_field=field, alpha=field(2), c=1)

    def encode_words(self, messages):
        words = np.asarray(self.bch.encode(galois.GF2(messages)), dtype=np.int8)
        parity = words.sum(axis=1, dtype=np.int64) % 2
        return np.hstack([words, parity[:, None].astype(np.int8)])

    def ext_decode(self, words):
        """Extended decode: ok flags and corrected 256-bit words"""
        head = galois.GF2(words[:, :255].astype(np.uint8))
        fixed, errors = decode_with_counts(self.bch, head)
        fixed = np.asarray(fixed, dtype=np.int8)
        errors = np.atleast_1d(np.asarray(errors))
        parity = words.sum(axis=1) % 2
        out = words.copy()
        ok = np.zeros(len(words), dtype=bool)
        for i, (word, count) in enumerate(zip(words, errors)):
            if count < 0 or (parity[i] and count == 2):
                continue
            out[i, :255] = fixed[i]
            if (parity[i] == 0 and count == 1) or (parity[i] == 1 and count == 0):
                out[i, 255] ^= 1
            ok[i] = True
        return ok, out


def random_errors(rng, count, weight):
    patterns = np.zeros((count, N), dtype=np.int8)
    for row in patterns:
        positions = rng.choice(N, size=weight, replace=False)
        if weight and rng.random() < 0.25 and 255 not in positions:
            positions[0] = 255
        row[positions] = 1
    return patterns


def check_store_llr(lib):
    bad = total = 0
    for scale in (0x01, 0x04, 0x07, 0x0B, 0x10, 0x13, 0x1C, 0x38, 0x70, 0xE0):
        for x in range(-32, 32):
            mag = min(7, (abs(x) * scale + 8) >> 4)
            expect = (int(x < 0) << 3) | mag
            bad += lib.mgw_model_store_llr(x, scale) != expect
            total += 1
    report("stored channel value", bad, total)


def check_encoder(lib, ref, rng):
    bad = 0
    for _ in range(3):
        info = rng.integers(0, 2, size=(K, K), dtype=np.int8)
        rows = ref.encode_words(info)
        expect = ref.encode_words(rows.T[:, :K]).T
        code = ctypes.create_string_buffer(FRAME)
        lib.mgw_model_encode(buf(info.reshape(-1)), code)
        bad += int(not np.array_equal(to_np(code, FRAME).reshape(N, N), expect))
    report("product encoder", bad, 3)


def is_codeword(ref, words):
    """Zero BCH syndromes and even overall parity, one flag a word"""
    detected = np.atleast_1d(np.asarray(ref.bch.detect(galois.GF2(words[:, :255].astype(np.uint8)))))
    return ~detected & (words.sum(axis=1) % 2 == 0)


def enc_frame(lib, info):
    code = ctypes.create_string_buffer(FRAME)
    lib.mgw_enc_model_frame(buf(info.reshape(-1)), code)
    return to_np(code, FRAME).reshape(N, N)


def check_enc_model(lib, ref, rng):
    generator = int(ref.bch.generator_poly)
    print(f"  (g(x) = 0x{generator:05X})", flush=True)
    report("encoder generator polynomial", int(lib.mgw_enc_model_generator() != generator), 1)

    # Encode single rows, unit vectors first
    messages = np.vstack([np.eye(K, dtype=np.int8), rng.integers(0, 2, size=(PATTERNS, K), dtype=np.int8)])
    expect = ref.encode_words(messages)
    bad = 0
    for message, want in zip(messages, expect):
        word = ctypes.create_string_buffer(N)
        lib.mgw_enc_model_line(buf(message), word)
        bad += int(not np.array_equal(to_np(word, N), want))
    report("encoder line against galois", bad, len(messages))

    # Encode whole frames with corner patterns and random densities
    frames = [np.zeros((K, K), np.int8), np.ones((K, K), np.int8), np.eye(K, dtype=np.int8)]
    frames += [(rng.random((K, K)) < density).astype(np.int8) for density in (0.5, 0.5, 0.5, 0.02, 0.98)]
    row_bad = column_bad = word_bad = same_bad = 0
    for info in frames:
        code = enc_frame(lib, info)
        rows = ref.encode_words(info)
        columns = ref.encode_words(code[:K, :].T)
        row_bad += int((code[:K] != rows).any(axis=1).sum())
        column_bad += int((code.T != columns).any(axis=1).sum())
        word_bad += int((~is_codeword(ref, code)).sum() + (~is_codeword(ref, code.T)).sum())
        other = ctypes.create_string_buffer(FRAME)
        lib.mgw_model_encode(buf(info.reshape(-1)), other)
        same_bad += int(not np.array_equal(to_np(other, FRAME).reshape(N, N), code))
    report("encoder rows against galois", row_bad, K * len(frames))
    report("encoder columns against galois", column_bad, N * len(frames))
    report("encoder rows and columns are codewords", word_bad, 2 * N * len(frames))
    report("encoder agrees with the stimulus encoder", same_bad, len(frames))

    # Check the channel on a given frame against the hard-decision error rate
    from math import erfc, sqrt

    rate = INFO / FRAME
    code = enc_frame(lib, rng.integers(0, 2, size=(K, K), dtype=np.int8))
    errors = 0
    for seed in range(4):
        llr = ctypes.create_string_buffer(FRAME)
        lib.mgw_enc_model_awgn(buf(code.reshape(-1)), 450, seed, llr)
        errors += int(((to_np(llr, FRAME) < 0) != (code.reshape(-1) == 1)).sum())
    measured = errors / (4 * FRAME)
    expect = 0.5 * erfc(sqrt(rate * 10 ** 0.45))
    print(f"  encoder frame on BI-AWGN 4.50 dB: hard BER {measured:.3e}, expected {expect:.3e}", flush=True)
    report("encoder frame channel error rate", int(abs(measured / expect - 1) > 0.1), 1)


def run_lane(lib, lcfg, ch, st):
    out = ctypes.create_string_buffer(N)
    flags = (ctypes.c_int * 8)()
    lib.mgw_model_lane(ints(lcfg), buf(ch), buf(st), out, flags)
    return to_np(out, N), list(flags)


def check_hard_bdd(lib, ref, rng):
    for weight in range(5):
        messages = rng.integers(0, 2, size=(PATTERNS, K), dtype=np.int8)
        words = ref.encode_words(messages) ^ random_errors(rng, PATTERNS, weight)
        ok, expect = ref.ext_decode(words)
        bad = 0
        for i in range(PATTERNS):
            out, flags = run_lane(lib, [1, 1, 0, 0, 0, 0, 0, 0], words[i], np.zeros(N, np.int8))
            want = expect[i] if ok[i] else words[i]
            bad += flags[0] != int(ok[i]) or not np.array_equal(out, want)
        print(f"  ({int(ok.sum())} of {PATTERNS} decoded)", flush=True)
        report(f"bounded-distance decode, weight {weight}", bad, PATTERNS)


def soft_lane_inputs(first, weight, thresh, ch, st):
    """Hard input, marks and least reliable position from the rules"""
    sign = (ch >> 3) & 1
    level = np.where(sign == 1, -(ch & 7), ch & 7).astype(int)
    stored = sign if first else st & 1
    mu = np.zeros(N, int) if first else np.where(st & 2, np.where(st & 1, -1, 1), 0)
    sr = weight * mu + level
    y = np.where(sr < 0, 1, np.where(sr > 0, 0, stored)).astype(np.int8)
    return sign, stored, y, np.abs(sr) >= thresh, int(np.argmin(np.abs(sr)))


def soft_lane_expect(veto, sign, stored, y, reliable, lr, decoded):
    """Choice between the two galois decodes"""
    (ok_a, word_a), (ok_b, word_b) = decoded
    flips_a = word_a ^ y
    flips_b = word_b ^ y
    veto_a = ok_a and veto and bool((flips_a & reliable).any())
    veto_b = ok_b and veto and bool((flips_b & reliable).any())
    if ok_a and not veto_a:
        new_h, success = word_a, True
    elif not ok_a and ok_b and not veto_b:
        new_h, success = word_b, True
    else:
        new_h, success = y, False
    vetoed = veto_a or (not ok_a and veto_b)
    changed = bool((y != stored).any()) or (success and bool((new_h != y).any()))
    ones = (sign == 1) & (new_h == 0)
    zeros = (sign == 0) & (new_h == 1)
    state = (new_h | (int(success) << 1)).astype(np.int8)
    return state, [int(success), int(changed), int(vetoed), int(ones.sum()), int(zeros.sum()), lr,
                   int(ones[:N // 2].sum()), int(zeros[:N // 2].sum())]


def check_soft_lane(lib, ref, rng):
    for weight_errors in range(5):
        messages = rng.integers(0, 2, size=(PATTERNS, K), dtype=np.int8)
        words = ref.encode_words(messages)
        errors = random_errors(rng, PATTERNS, weight_errors)
        cases = []
        for i in range(PATTERNS):
            first = int(rng.random() < 0.5)
            weight = int(rng.choice([0, 1, 2, 3, 4, 6, 8, 12, 14, 28]))
            thresh = int(rng.integers(0, 12))
            veto = int(rng.random() < 0.6)
            sent = words[i] ^ errors[i]
            mag = rng.integers(0, 8, size=N)
            mag[errors[i] == 1] = rng.integers(0, 4, size=int(errors[i].sum()))
            if i % 10 == 0:
                # Make the parity position least reliable
                first = 1
                mag = np.maximum(mag, 1)
                mag[255] = 0
            ch = ((sent.astype(int) << 3) | mag).astype(np.int8)
            st = rng.integers(0, 4, size=N).astype(np.int8)
            cases.append(([0, first, weight, thresh, veto, 0, 0, 0], ch, st, soft_lane_inputs(first, weight, thresh, ch, st)))

        # Decode both attempts in one batch
        attempts = []
        for _, _, _, (_, _, y, _, lr) in cases:
            flipped = y.copy()
            flipped[lr] ^= 1
            attempts += [y, flipped]
        ok, fixed = ref.ext_decode(np.vstack(attempts))

        bad = chosen = vetoed = 0
        for i, (lcfg, ch, st, inputs) in enumerate(cases):
            decoded = ((ok[2 * i], fixed[2 * i]), (ok[2 * i + 1], fixed[2 * i + 1]))
            want_state, want_flags = soft_lane_expect(lcfg[4], *inputs, decoded)
            out, flags = run_lane(lib, lcfg, ch, st)
            bad += flags != want_flags or not np.array_equal(out, want_state)
            chosen += want_flags[0]
            vetoed += want_flags[2]
        print(f"  ({chosen} successful, {vetoed} vetoed)", flush=True)
        report(f"soft lane, {weight_errors} channel errors", bad, PATTERNS)


def check_frames(lib, ref, rng):
    cfg = ints([0, 4, 2, 1, 0x04, 4, 6, 8, 12, 6, 8, 10, 12, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0])
    info = rng.integers(0, 2, size=INFO, dtype=np.int8)
    code = ctypes.create_string_buffer(FRAME)
    lib.mgw_model_encode(buf(info), code)
    bits = to_np(code, FRAME)
    size = rng.integers(1, 33, size=FRAME)
    llr = np.where(bits == 1, -size, np.minimum(size, 31)).astype(np.int8)
    out = ctypes.create_string_buffer(INFO)
    res = (ctypes.c_int * 24)()
    lib.mgw_model_decode(cfg, buf(llr), out, res)
    clean = np.array_equal(to_np(out, INFO), info) and list(res)[:6] == [2, 1, 0, 0, 0, 0]
    report("codeword frame leaves unchanged", int(not clean), 1)

    bad = 0
    for kind in (0, 1):
        code = ctypes.create_string_buffer(FRAME)
        llr = ctypes.create_string_buffer(FRAME)
        lib.mgw_model_channel(kind, 450, 7 + kind, code, llr)
        frame = to_np(code, FRAME).reshape(N, N)
        rows = ref.encode_words(frame[:K, :K])
        bad += int(not np.array_equal(frame, ref.encode_words(rows.T[:, :K]).T))
    report("channel frames are product codewords", bad, 2)


def check_status(lib, rng):
    fields = {}
    with open(os.path.join(ROOT, "rtl", "mgw_defs.vh")) as header:
        for line in header:
            parts = line.split()
            if len(parts) == 3 and parts[1].startswith("MGW_STS_"):
                high, _, low = parts[2].partition(":")
                fields[parts[1][8:]] = (int(high), int(low or high))
    bad = 0
    for _ in range(500):
        res = [int(rng.integers(1, 13)), int(rng.integers(0, 2)), int(rng.integers(0, 257)), int(rng.integers(0, 2))]
        res += [0] * 20
        seq = int(rng.integers(0, 1 << 16))
        expect = 0
        for name, value in (("SEQ", seq), ("HALVES", res[0]), ("EARLY", res[1]), ("FAILS", res[2]), ("UNCORR", res[3])):
            high, low = fields[name]
            expect |= (value & ((1 << (high - low + 1)) - 1)) << low
        bad += (lib.mgw_model_status(ints(res), seq) & 0xFFFFFFFF) != expect
    report("status word against the header fields", bad, 500)


def check_early_stop(lib):
    bad = total = 0
    stopped = 0
    for hard, snr_cdb in ((0, 450), (0, 500), (1, 540)):
        for seed in range(3):
            code = ctypes.create_string_buffer(FRAME)
            llr = ctypes.create_string_buffer(FRAME)
            lib.mgw_model_channel(0, snr_cdb, 300 + seed, code, llr)
            frame_in = to_np(llr, FRAME)
            if hard:
                frame_in = (frame_in < 0).astype(np.int8)
            outputs = []
            for early in (0, 1):
                cfg = ints([hard, 4, 2, early, 0x06, 4, 6, 8, 12, 6, 8, 10, 12, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0])
                info = ctypes.create_string_buffer(INFO)
                res = (ctypes.c_int * 24)()
                lib.mgw_model_decode(cfg, buf(frame_in), info, res)
                outputs.append((to_np(info, INFO), list(res)))
            (info_off, res_off), (info_on, res_on) = outputs
            stopped += res_on[1]
            same = np.array_equal(info_off, info_on) and res_off[2:] == res_on[2:]
            bad += int(not same)
            total += 1
    print(f"  ({stopped} of {total} frames stopped early)", flush=True)
    report("early stop leaves the result unchanged", bad, total)


def six_config(hard=0, iters=6, window=4, early=1, scale=0x07, w=(5, 5, 6, 8, 7, 10), t=(6, 7, 11, 13, 5, 9),
               mode=1):
    return [hard, iters, window, early, scale, *w[:4], *t[:4], mode, w[4], w[5], t[4], t[5]] + [0] * 6


def model_decode(lib, cfg, frame_in):
    info = ctypes.create_string_buffer(INFO)
    res = (ctypes.c_int * 24)()
    lib.mgw_model_decode(ints(cfg), buf(frame_in), info, res)
    return to_np(info, INFO), list(res)


def status_fields():
    fields = {}
    with open(os.path.join(ROOT, "rtl", "mgw_defs.vh")) as header:
        for line in header:
            parts = line.split()
            if len(parts) == 3 and parts[1].startswith("MGW_STS_"):
                high, _, low = parts[2].partition(":")
                fields[parts[1][8:]] = (int(high), int(low or high))
    return fields


class FrameReference:
    """Frame decode written from the decoding rules, with galois for the lanes"""

    def __init__(self, ref):
        self.ref = ref
        self.cache = {}

    def decode(self, words):
        """Extended decode of many words, reusing earlier results"""
        keys = [word.tobytes() for word in words]
        todo = [i for i, key in enumerate(keys) if key not in self.cache]
        if todo:
            batch = words[todo]
            dirty = np.atleast_1d(np.asarray(self.ref.bch.detect(galois.GF2(batch[:, :255].astype(np.uint8)))))

            # Take zero syndromes straight from the parity row of the table
            for i, word in zip(todo, batch):
                fixed = word.copy()
                fixed[255] ^= word.sum() % 2
                self.cache[keys[i]] = (True, fixed)
            if dirty.any():
                ok, fixed = self.ref.ext_decode(batch[dirty])
                for i, good, word in zip(np.array(todo)[dirty], ok, fixed):
                    self.cache[keys[i]] = (bool(good), word)
        ok = np.array([self.cache[key][0] for key in keys])
        fixed = np.vstack([self.cache[key][1] for key in keys])
        return ok, fixed

    def run(self, cfg, frame_in):
        hard, mode, es = cfg[0], cfg[13], cfg[3]
        limit = 6 if mode else 4
        iters = min(max(cfg[1], 1), limit)
        window = min(cfg[2], limit)
        weights = list(cfg[5:9]) + [cfg[14], cfg[15]]
        thresholds = list(cfg[9:13]) + [cfg[16], cfg[17]]
        halves = 2 * iters
        res = [0] * 24
        x = frame_in.astype(int).reshape(N, N)

        def half_weight(half):
            return weights[(half - 1) // 2] if half >= 1 else weights[0]

        # Store the channel
        if hard:
            sign = (x & 1).astype(np.int8)
            level = np.zeros((N, N), int)
        else:
            sign = (x < 0).astype(np.int8)
            mag = np.minimum(7, (np.abs(x) * cfg[4] + 8) >> 4)
            level = np.where(sign == 1, -mag, mag)
        bit = sign.copy()
        flag = np.zeros((N, N), np.int8)

        prev_ok = False
        run, early, fails = halves, 0, 0
        for half in range(halves):
            iteration = half // 2 + 1
            turn = (lambda a: a.T) if half & 1 else (lambda a: a)
            ch_sign, ch_level, h_in, f_in = turn(sign), turn(level), turn(bit), turn(flag)
            stored = ch_sign if half == 0 else h_in

            # Form hard inputs, marks and least reliable positions
            if hard:
                y = stored.copy()
                reliable = np.zeros((N, N), bool)
                lr = np.zeros(N, int)
            else:
                mu = np.zeros((N, N), int) if half == 0 else np.where(f_in == 1, np.where(h_in == 1, -1, 1), 0)
                sr = half_weight(half) * mu + ch_level
                y = np.where(sr < 0, 1, np.where(sr > 0, 0, stored)).astype(np.int8)
                reliable = np.abs(sr) >= thresholds[iteration - 1]
                lr = np.argmin(np.abs(sr), axis=1)
            veto = not hard and iteration <= window

            # Decode A everywhere and B where A failed
            ok_a, word_a = self.decode(y)
            ok_b = np.zeros(N, bool)
            word_b = y.copy()
            if not hard:
                retry = np.flatnonzero(~ok_a)
                if len(retry):
                    flipped = y[retry].copy()
                    flipped[np.arange(len(retry)), lr[retry]] ^= 1
                    ok_b[retry], word_b[retry] = self.decode(flipped)
            veto_a = ok_a & veto & ((word_a ^ y).astype(bool) & reliable).any(axis=1)
            veto_b = ok_b & veto & ((word_b ^ y).astype(bool) & reliable).any(axis=1)
            take_a = ok_a & ~veto_a
            take_b = ~ok_a & ok_b & ~veto_b
            success = take_a | take_b
            new = np.where(take_a[:, None], word_a, np.where(take_b[:, None], word_b, y)).astype(np.int8)
            changed = (y != stored).any() or (new != y).any()

            # Write back and count
            bit = new if not half & 1 else new.T.copy()
            flag = np.repeat(success[:, None], N, axis=1).astype(np.int8)
            flag = flag if not half & 1 else flag.T.copy()
            fails = int((~success).sum())
            vetoes = int((veto_a | (~ok_a & veto_b)).sum())
            res[5 + iteration if iteration <= 4 else 9 + iteration] += fails
            res[9 + iteration if iteration <= 4 else 11 + iteration] += vetoes

            # Stop early by the rule
            stop = es and 1 <= half <= halves - 2 and prev_ok and fails == 0 and not changed
            if stop and not hard:
                stop = all(half_weight(later) >= half_weight(half) for later in range(half + 1, halves))
            prev_ok = fails == 0
            if stop:
                run, early = half + 1, 1
                break

        res[0], res[1], res[2] = run, early, fails
        res[3] = int(fails != 0 or not is_codeword(self.ref, bit).all())
        res[4] = int(((sign == 1) & (bit == 0)).sum())
        res[5] = int(((sign == 0) & (bit == 1)).sum())
        return bit[:K, :K].reshape(-1).astype(np.int8), res


def clean_frame(lib, rng, hard):
    info = rng.integers(0, 2, size=INFO, dtype=np.int8)
    code = ctypes.create_string_buffer(FRAME)
    lib.mgw_model_encode(buf(info), code)
    bits = to_np(code, FRAME)
    if hard:
        return info, bits
    size = rng.integers(1, 33, size=FRAME)
    return info, np.where(bits == 1, -size, np.minimum(size, 31)).astype(np.int8)


def noisy_frame(lib, snr_cdb, seed, hard):
    code = ctypes.create_string_buffer(FRAME)
    llr = ctypes.create_string_buffer(FRAME)
    lib.mgw_model_channel(0, snr_cdb, seed, code, llr)
    frame_in = to_np(llr, FRAME)
    return (frame_in < 0).astype(np.int8) if hard else frame_in


def check_six_clean(lib, rng):
    fields = status_fields()
    high, low = fields["HALVES"]

    # Stop after half 1 for N >= 2, because halves 0 and 1 both succeed without a change
    bad = total = 0
    for hard in (0, 1):
        info, frame_in = clean_frame(lib, rng, hard)
        for iters in range(1, 7):
            for early in (0, 1):
                out, res = model_decode(lib, six_config(hard=hard, iters=iters, early=early), frame_in)
                stops = early and iters >= 2
                want = [2 if stops else 2 * iters, int(stops)] + [0] * 22
                status = lib.mgw_model_status(ints(res), 0x1234) & 0xFFFFFFFF
                good = np.array_equal(out, info) and res == want
                good = good and (status >> low) & ((1 << (high - low + 1)) - 1) == want[0]
                bad += int(not good)
                total += 1
    report("six iterations, clean frame in N 1 to 6", bad, total)

    # Hold the stop back until no later half has a smaller weight
    cases = [
        ((4, 4, 4, 4, 2, 4), 6, 10, 1),
        ((4, 4, 4, 4, 4, 2), 6, 12, 0),
        ((4, 4, 4, 4, 4, 2), 5, 2, 1),
        ((4, 4, 4, 2, 4, 4), 6, 8, 1),
        ((4, 4, 4, 4, 3, 2), 6, 12, 0),
        ((4, 4, 4, 4, 3, 2), 5, 10, 0),
        ((8, 6, 6, 6, 6, 6), 6, 4, 1),
    ]
    bad = 0
    info, frame_in = clean_frame(lib, rng, 0)
    for weights, iters, halves, stopped in cases:
        out, res = model_decode(lib, six_config(iters=iters, w=weights), frame_in)
        bad += int(not np.array_equal(out, info) or res[:2] != [halves, stopped] or any(res[2:]))
    report("six iterations, early stop at the predicted half", bad, len(cases))


def check_six_relations(lib):
    bad_prefix = bad_same = bad_clamp = total = 0
    for hard, snr_cdb, seed in ((0, 430, 41), (0, 440, 42), (1, 500, 43)):
        frame_in = noisy_frame(lib, snr_cdb, seed, hard)
        four = model_decode(lib, six_config(hard=hard, iters=4, early=0, mode=0), frame_in)
        six = model_decode(lib, six_config(hard=hard, iters=6, early=0), frame_in)
        four_in_six = model_decode(lib, six_config(hard=hard, iters=4, early=0), frame_in)
        over = model_decode(lib, six_config(hard=hard, iters=6, early=0, mode=0), frame_in)
        wide = model_decode(lib, six_config(hard=hard, iters=7, window=7, early=0), frame_in)
        wide_six = model_decode(lib, six_config(hard=hard, iters=6, window=6, early=0), frame_in)
        total += 1

        # Compare the counters of halves 0 to 7, which both modes run alike
        bad_prefix += int(six[1][6:14] != four[1][6:14] or four[1][14:] != [0] * 10)
        bad_same += int(not np.array_equal(four[0], four_in_six[0]) or four[1] != four_in_six[1])
        bad_clamp += int(not np.array_equal(four[0], over[0]) or four[1] != over[1])
        bad_clamp += int(not np.array_equal(wide[0], wide_six[0]) or wide[1] != wide_six[1])
        print(f"  (hard {hard}: fails by iteration {six[1][6:10] + six[1][14:16]},"
              f" vetoes {six[1][10:14] + six[1][16:18]})", flush=True)
    report("six iterations, iterations 1 to 4 as with four", bad_prefix, total)
    report("six-iteration mode with N = 4 as four-iteration", bad_same, total)
    report("iteration and window clamps of both modes", bad_clamp, 2 * total)


def check_six_frames(lib, ref):
    frames = FrameReference(ref)
    cases = [
        (six_config(early=0, window=5), 430, 51, 0),
        (six_config(early=1, window=6), 440, 52, 0),
        (six_config(iters=5, early=1, window=4, w=(5, 5, 6, 8, 4, 2), t=(6, 7, 11, 13, 8, 3)), 435, 53, 0),
        (six_config(hard=1, early=1), 500, 54, 1),
        (six_config(iters=4, early=1, mode=0), 440, 55, 0),
    ]
    bad = 0
    for cfg, snr_cdb, seed, hard in cases:
        frame_in = noisy_frame(lib, snr_cdb, seed, hard)
        want_info, want = frames.run(cfg, frame_in)
        out, res = model_decode(lib, cfg, frame_in)
        good = np.array_equal(out, want_info) and res == want
        bad += int(not good)
        print(f"  (N {cfg[1]} mode {cfg[13]} hard {hard}: halves {want[0]} early {want[1]} fails {want[2]}"
              f" iteration fails {want[6:10] + want[14:16]} vetoes {want[10:14] + want[16:18]}"
              f"{'' if good else ', model gave ' + str(res)})", flush=True)
    report("frame decode against the rules and galois", bad, len(cases))


def check_channel_ber(lib):
    from math import erfc, sqrt

    rate = INFO / FRAME
    bad = 0
    for snr_cdb in (300, 450):
        errors = 0
        frames = 4
        for seed in range(frames):
            code = ctypes.create_string_buffer(FRAME)
            llr = ctypes.create_string_buffer(FRAME)
            lib.mgw_model_channel(0, snr_cdb, 100 + seed, code, llr)
            errors += int(((to_np(llr, FRAME) < 0) != (to_np(code, FRAME) == 1)).sum())
        measured = errors / (frames * FRAME)
        expect = 0.5 * erfc(sqrt(rate * 10 ** (snr_cdb / 1000)))
        print(f"  BI-AWGN {snr_cdb / 100:.2f} dB: hard BER {measured:.3e}, expected {expect:.3e}", flush=True)
        bad += abs(measured / expect - 1) > 0.1
    report("BI-AWGN hard-decision error rate", bad, 2)


def main():
    rng = np.random.default_rng(2027)
    print("check_model: building the model library", flush=True)
    lib = load_model()
    ref = Reference()
    print("check_model: stored value and encoder", flush=True)
    check_store_llr(lib)
    check_encoder(lib, ref, rng)
    print("check_model: product encoder against galois", flush=True)
    check_enc_model(lib, ref, rng)
    print("check_model: hard lane against galois", flush=True)
    check_hard_bdd(lib, ref, rng)
    print("check_model: soft lane against galois", flush=True)
    check_soft_lane(lib, ref, rng)
    print("check_model: frames and channel", flush=True)
    check_frames(lib, ref, rng)
    check_status(lib, rng)
    check_early_stop(lib)
    check_channel_ber(lib)
    print("check_model: six-iteration mode", flush=True)
    check_six_clean(lib, rng)
    check_six_relations(lib)
    check_six_frames(lib, ref)
    if failures:
        print("FAIL check_model: " + ", ".join(failures))
        return 1
    print("PASS check_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
