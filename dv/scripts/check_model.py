#!/usr/bin/env python3
"""Model check against galois"""

import ctypes
import os
import subprocess
import sys

import galois
import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD = os.path.join(ROOT, "build", "model")
N, K, FRAME, INFO = 256, 239, 256 * 256, 239 * 239
PATTERNS = 800

failures = []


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
        fixed, errors = self.bch.decode(head, output="codeword", errors=True)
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
    ones = int(((sign == 1) & (new_h == 0)).sum())
    zeros = int(((sign == 0) & (new_h == 1)).sum())
    state = (new_h | (int(success) << 1)).astype(np.int8)
    return state, [int(success), int(changed), int(vetoed), ones, zeros, lr, 0, 0]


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
        res = [int(rng.integers(1, 9)), int(rng.integers(0, 2)), int(rng.integers(0, 257)), int(rng.integers(0, 2))]
        res += [0] * 12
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
    if failures:
        print("FAIL check_model: " + ", ".join(failures))
        return 1
    print("PASS check_model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
