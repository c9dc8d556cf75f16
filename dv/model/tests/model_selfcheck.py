#!/usr/bin/env python3
# Model primitives and the near-field renormalization case

import math
import os
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from gbf import beamform, fixed, geometry, volume  # noqa: E402

NAME = "model_selfcheck"
failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print(f"{NAME}: error: {message}", flush=True)


def check_crc(rng):
    print(f"{NAME}: CRC-32 against zlib", flush=True)
    for length in (0, 1, 3, 14, 56, 1806, 4096):
        data = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
        check(fixed.crc32(data) == zlib.crc32(data), f"crc32 of {length} bytes")
    words = [int(w) for w in rng.integers(0, 1 << 32, 100, dtype=np.uint64)]
    packed = b"".join(w.to_bytes(4, "little") for w in words)
    check(fixed.table_crc(words) == zlib.crc32(packed), "table CRC over 4-byte words")
    frame = [int.from_bytes(rng.integers(0, 256, 14, dtype=np.uint8).tobytes(), "little") for _ in range(129)]
    packed = b"".join(w.to_bytes(14, "little") for w in frame)
    check(fixed.frame_crc(frame) == zlib.crc32(packed), "frame CRC over 14-byte words")


def check_isqrt(rng):
    print(f"{NAME}: isqrt against math.isqrt", flush=True)
    values = np.concatenate([rng.integers(0, 1 << 52, 20000), np.arange(0, 5000),
                             np.array([(1 << 26) ** 2 - 1, (1 << 26) ** 2, (1 << 26) ** 2 + 1, (1 << 52) - 1])])
    roots = np.arange(1, 3000, dtype=np.int64)
    values = np.concatenate([values, roots * roots - 1, roots * roots, roots * roots + 1])
    result = fixed.isqrt_array(values)
    expected = np.array([math.isqrt(int(v)) for v in values])
    check(np.array_equal(result, expected), "isqrt_array differs from math.isqrt")


def check_rounding():
    print(f"{NAME}: rounding and saturation", flush=True)
    cases = [((5, 1), 3), ((-5, 1), -2), ((-6, 2), -1), ((-7, 2), -2), ((6, 2), 2), ((7, 0), 7)]
    for (value, bits), expected in cases:
        check(fixed.rnd(value, bits) == expected, f"rnd({value}, {bits}) = {fixed.rnd(value, bits)}")
    array = fixed.rnd(np.array([-3, -2, -1, 0, 1, 2, 3]), 1)
    check(list(array) == [-1, -1, 0, 0, 1, 1, 2], f"rnd array {list(array)}")
    check(fixed.sat(131072, 18) == 131071 and fixed.sat(-131073, 18) == -131072, "sat18 limits")
    check(fixed.sat(-131072, 18) == -131072, "sat18 keeps the lowest value")
    check(fixed.to_signed(0x3FFF, 14) == -1 and fixed.to_signed(0x1FFF, 14) == 8191, "to_signed")

    # Weighting: a = 65535 and g = 4096 give about 16 x, and saturate at 18 bits
    check(int(fixed.weight(1000, 65535, 4096)) == 16000, "weight of 1000 at full gain")
    check(int(fixed.weight(-8192, 65535, 65535)) == -131072, "weight saturates low")
    check(int(fixed.weight(8191, 65535, 65535)) == 131071, "weight saturates high")
    t1 = (8191 * 30000 + 2048) >> 12
    check(int(fixed.weight(8191, 30000, 5000)) == (t1 * 5000 + 2048) >> 12, "weight formula")


def check_roms(rng):
    print(f"{NAME}: ROM contents", flush=True)
    check(fixed.RECIP[512] == 1024 and fixed.RECIP[1023] == 513, "RECIP ends")
    for mant in range(512, 1024):
        exact = (1 << 19) / mant
        check(abs(fixed.RECIP[mant] - exact) <= 0.5 + 1e-9, f"RECIP[{mant}] rounding")
    check(fixed.LOG2ROM[0] == 1 and fixed.LOG2ROM[63] == 64, "LOG2ROM ends")
    check(np.all(np.diff(fixed.LOG2ROM) >= 0), "LOG2ROM monotonic")
    check(fixed.aperture_gain(32) == 16384, "G for F = 2")
    check(fixed.compound_recip(1) == 65536 and fixed.compound_recip(2) == 32768, "RC ends")
    check(fixed.compound_recip(24) == ((1 << 17) + 24) // 48, "RC[24]")

    # Log code from the leading one
    check(int(fixed.log2_code(0)) == 0, "L2 of zero")
    check(int(fixed.log2_code(1)) == 1, "L2 of one")
    check(int(fixed.log2_code(1 << 20)) == 64 * 20 + 1, "L2 of a power of two")
    power = np.array([3, 100, 12345, (1 << 39) - 1], dtype=np.int64)
    level = fixed.log2_code(power)
    check(np.all(np.abs(level - 64 * np.log2(power)) <= 1.0), "L2 within one unit of 64 log2")

    # Renormalization against a scalar reading of the formula
    value, empty = fixed.renormalize(np.array([1000, 1000, 0]), np.array([1000, 500, 0]), 1000)
    check(list(value) == [1000, 2000, 0] and list(empty) == [False, False, True],
          f"renormalize simple cases {list(value)}")
    totals = rng.integers(-(1 << 27), 1 << 27, 3000)
    total_weight = int(rng.integers(1 << 20, 1 << 26))
    weights = np.concatenate([rng.integers(1, total_weight, 2986), [1, 2, 511, 512, 513, 1023, 1024,
                                                                     32767, 32768, 65535, 65536,
                                                                     total_weight - 1, total_weight, 0]])
    value, empty = fixed.renormalize(totals, weights, total_weight)
    expected = [renormalize_scalar(int(t), int(w), total_weight) for t, w in zip(totals, weights)]
    check(list(value) == [v for v, _ in expected], "renormalize against the scalar formula")
    check(list(empty) == [e for _, e in expected], "empty flags against the scalar formula")


def renormalize_scalar(total, included, total_weight):
    if included == 0:
        return 0, True
    if included == total_weight:
        return total, False
    exponent = included.bit_length() - 1
    mant = included >> (exponent - 15) if exponent >= 15 else included << (15 - exponent)
    first = ((1 << 20) + (mant >> 6)) // (2 * (mant >> 6))
    residue = mant * first - (1 << 25)
    refined = 64 * first + (((1 << 18) - first * residue) >> 19)
    gain = min((total_weight * refined + (1 << (exponent + 3))) >> (exponent + 4), (1 << 24) - 1)
    return max(min((total * gain + (1 << 11)) >> 12, (1 << 27) - 1), -(1 << 27)), False


def check_newton_step():
    """Every 16-bit mantissa: the ranges of u and r1 and the error of r1 against 2^31 / M."""
    print(f"{NAME}: Newton-Raphson step of the renormalization", flush=True)
    mant = np.arange(1 << 15, 1 << 16, dtype=np.int64)
    first = fixed.RECIP[mant >> 6]
    residue = mant * first - (1 << 25)
    refined = 64 * first + (((1 << 18) - first * residue) >> 19)
    check(residue.min() >= -(1 << 17) and residue.max() < 1 << 17, f"u from {residue.min()} to {residue.max()}")
    check(refined.min() >= 1 << 15 and refined.max() <= 1 << 16, f"r1 from {refined.min()} to {refined.max()}")
    error = np.abs(refined * mant / float(1 << 31) - 1.0)
    print(f"FIGURE renormalize_r1_relative_error {error.max():.3e} (bound {2.0 ** -15:.3e})")
    check(error.max() <= 2.0 ** -15, f"r1 relative error {error.max():.3e}")

    # Gain against the exact ratio: half a unit of the last place, the r1 error and the cut mantissa
    weights = np.concatenate([np.arange(1, 5000), np.unique(np.geomspace(5000, (1 << 26) - 1, 20000).astype(np.int64))])
    total_weight = (1 << 26) - 1
    gain = fixed.renormalize_gain(weights, total_weight)
    exact = total_weight / weights * 4096.0
    usable = exact < (1 << 24) - 1
    slack = np.abs(gain[usable] - exact[usable]) - 0.5
    check(np.all(slack <= exact[usable] * 2.0 ** -14 + 1e-6), "gain within 2^-14 of W_tot / W_inc")
    check(np.all(gain[~usable] == (1 << 24) - 1), "gain clamped at 2^24 - 1")


def scalar_round(value, bits):
    return (value + (1 << (bits - 1))) >> bits


def check_delays(rng):
    """Vectorized delays, aperture and envelope against scalar readings of the formulas."""
    print(f"{NAME}: delays, aperture and envelope against scalar formulas", flush=True)
    for rows, cols in ((1, 64), (8, 8), (16, 16), (32, 32)):
        setup = geometry.Setup(rows=rows, cols=cols, depth=512)
        setup.az_rad = geometry.sector_angles(16, 36.5)
        setup.el_rad = geometry.sector_angles(16 if rows > 1 else 1, 36.5)
        setup.origin_pos = np.array([[3.3, -7.1, -120.4], [0.0, 0.0, -50.0]])
        setup.origin_start = np.array([121.0, 50.0])
        setup.nappes = 40
        setup.r0 = 16 * 80
        setup.dr = 16 * 9 + 12
        setup.step = 2 * setup.dr
        setup.fnum = 24
        setup.lo0 = np.array([57, 3])
        elem = geometry.elements(setup)
        ref = setup.ref_table
        pos, start = setup.origin_regs
        az_sin, az_cos = setup.az_table
        el_sin, el_cos = setup.el_table
        az_index = rng.integers(0, len(setup.az_rad), 5)
        el_index = rng.integers(0, len(setup.el_rad), 5)
        for origin in (0, 1):
            rel, idx = beamform.receive_index(setup, origin, az_index, el_index)
            for _ in range(60):
                n = int(rng.integers(0, setup.nappes))
                line = int(rng.integers(0, 5))
                e = int(rng.integers(0, setup.n_ch))
                st, ct = int(az_sin[az_index[line]]), int(az_cos[az_index[line]])
                sp, cp = int(el_sin[el_index[line]]), int(el_cos[el_index[line]])
                ux, uy, uz = st, scalar_round(ct * sp, 14), scalar_round(ct * cp, 14)
                r = setup.r0 + n * setup.dr
                ox, oy, oz = (int(v) for v in pos[origin])
                ou = scalar_round(ox * ux + oy * uy + oz * uz, 14)
                tx = math.isqrt(max(r * r - 2 * r * ou + ox * ox + oy * oy + oz * oz, 0)) - int(start[origin])
                kt = scalar_round(setup.pitch_reg * st, 15)
                kp = scalar_round(setup.pitch_reg * uy, 15)
                lo = int(setup.lo0[origin]) + ((n * setup.step) >> 4)
                i, j = e % cols, e // cols
                cx, cy = 2 * i - (cols - 1), 2 * j - (rows - 1)
                qi = i - cols // 2 if i >= cols // 2 else cols // 2 - 1 - i
                qj = 0 if rows == 1 else (j - rows // 2 if j >= rows // 2 else rows // 2 - 1 - j)
                a_term = tx - 16 * lo - scalar_round(cx * kt, 8)
                b_term = -scalar_round(cy * kp, 8)
                want = (int(ref[n][qj * (cols // 2) + qi]) + a_term + b_term + 8) >> 4
                check(int(rel[n, line, e]) == want and int(idx[n, line, e]) == lo + want,
                      f"{rows}x{cols} rel of nappe {n}, line {line}, element {e}")

        # Aperture
        inside = beamform.aperture_mask(setup)
        g = ((1 << 20) + setup.fnum) // (2 * setup.fnum)
        for _ in range(100):
            n = int(rng.integers(0, setup.nappes))
            e = int(rng.integers(0, setup.n_ch))
            w = scalar_round((setup.r0 + n * setup.dr) * g, 16)
            i, j = e % cols, e // cols
            qi = i - cols // 2 if i >= cols // 2 else cols // 2 - 1 - i
            cyq = 0 if rows == 1 else abs(2 * j - (rows - 1))
            m = (2 * qi + 1) ** 2 + cyq ** 2
            check(bool(inside[n, e]) == (m * setup.pitch_reg ** 2 <= w * w * (1 << 18)),
                  f"{rows}x{cols} aperture of nappe {n}, element {e}")

    # Envelope and log
    setup = geometry.Setup(rows=1, cols=64, depth=512)
    setup.fir_i = rng.integers(-20000, 20000, 8)
    setup.fir_q = rng.integers(-20000, 20000, 8)
    setup.log_gain = 13107
    setup.log_offset = -300 * 65536
    for shift in (0, 3, 10):
        setup.env_shift = shift
        values = rng.integers(-(1 << 27), 1 << 27, (30, 3)) >> int(rng.integers(0, 20))
        voxels, _ = beamform.envelope(setup, values)
        for line in range(3):
            for n in range(30):
                acc_i = acc_q = 0
                for k in range(8):
                    m = n + 4 - k
                    x = 0
                    if 0 <= m < 30:
                        x = values[m, line] if shift == 0 else scalar_round(int(values[m, line]), shift)
                        x = max(min(int(x), (1 << 17) - 1), -(1 << 17))
                    acc_i += int(setup.fir_i[k]) * x
                    acc_q += int(setup.fir_q[k]) * x
                is_ = max(min(scalar_round(acc_i, 15), (1 << 19) - 1), -(1 << 19))
                qs = max(min(scalar_round(acc_q, 15), (1 << 19) - 1), -(1 << 19))
                power = is_ * is_ + qs * qs
                if power == 0:
                    level = 0
                else:
                    e = power.bit_length() - 1
                    f = (power >> (e - 6)) & 63 if e >= 6 else (power << (6 - e)) & 63
                    level = 64 * e + int(math.floor(64 * math.log2(1 + (2 * f + 1) / 128) + 0.5))
                want = min(max(scalar_round(level * setup.log_gain + setup.log_offset, 16), 0), 255)
                check(int(voxels[n, line]) == want, f"voxel {n} of line {line}, shift {shift}")


def check_sum(rng):
    """Gather, include mask and sum of beamform_event against a scalar loop."""
    print(f"{NAME}: delay-and-sum against a scalar loop", flush=True)
    for rows, cols in ((1, 64), (8, 16)):
        setup = geometry.Setup(rows=rows, cols=cols, depth=512)
        setup.az_rad = geometry.sector_angles(8, 30.0)
        setup.el_rad = geometry.sector_angles(2 if rows > 1 else 1, 20.0)
        setup.groups = [(0, 0, 8, len(setup.el_rad))]
        setup.events = [(0, 0)]
        setup.origin_pos = np.array([[0.0, 0.0, -150.0]])
        setup.origin_start = np.array([150.0])
        setup.nappes = 24
        setup.r0 = 16 * 90
        setup.dr = 16 * 8
        setup.step = 2 * setup.dr
        setup.span = 120
        setup.samples = 640
        setup.fnum = 24
        setup.lo0 = np.array([150])
        setup.apod = rng.integers(0, 65536, setup.n_ch)
        setup.tgc = rng.integers(0, 65536, 512)
        setup.chmask = rng.random(setup.n_ch) < 0.1
        echo = rng.integers(-8192, 8192, (setup.samples, setup.n_ch))
        erased = rng.random((setup.ports, setup.samples // 16)) < 0.1
        result = beamform.beamform_event(setup, echo, 0, 0, erased, chunk=1 << 12)
        rel, idx = beamform.receive_index(setup, 0, *setup.line_angles(0))
        inside = beamform.aperture_mask(setup)
        total_weight = int(setup.apod.sum())
        share = result["included"].mean() / setup.n_ch
        print(f"{NAME}: {rows}x{cols}: {100 * share:.1f} % of elements included, "
              f"{int(result['empty'].sum())} empty focal points", flush=True)
        check(0.2 < share < 0.9, f"{rows}x{cols} includes {100 * share:.1f} % of the elements")
        for n in range(setup.nappes):
            for line in range(len(setup.az_rad) * len(setup.el_rad)):
                total = 0
                weight = 0
                for e in range(setup.n_ch):
                    r, k = int(rel[n, line, e]), int(idx[n, line, e])
                    if r < 0 or r >= setup.span or k >= setup.samples or not inside[n, e]:
                        continue
                    if setup.chmask[e] or erased[e // 64, k >> 4]:
                        continue
                    t1 = (int(echo[k, e]) * int(setup.apod[e]) + 2048) >> 12
                    w = max(min((t1 * int(setup.tgc[k >> 4]) + 2048) >> 12, (1 << 17) - 1), -(1 << 17))
                    total += w
                    weight += int(setup.apod[e])
                want, empty = renormalize_scalar(total, weight, total_weight)
                check(int(result["b"][n, line]) == want and bool(result["empty"][n, line]) == empty,
                      f"{rows}x{cols} sum of nappe {n}, line {line}")


def check_compounding(rng):
    print(f"{NAME}: compounding records and retries", flush=True)
    check(int(beamform.compound(0, 3, [np.array(10), np.array(20), np.array(30)])) == 15,
          "average excluding the brightest of 10, 20, 30")
    check(int(beamform.compound(0, 1, [np.array(77)])) == 77, "one origin gives the voxel itself")
    check(int(beamform.compound(2, 3, [np.array(10), np.array(20), np.array(5)])) == 5, "minimum")
    check(int(beamform.compound(1, 2, [np.array(10), np.array(20)])) == 20, "maximum")

    # Packed records with a retried middle pass match the direct fold
    for operator in (0, 1, 2):
        for passes in (2, 3, 5, 25):
            voxels = [rng.integers(0, 256, 64) for _ in range(passes)]
            record = np.zeros(64, dtype=np.int64)
            output = None
            for index in range(passes):
                if 0 < index < passes - 1:
                    # A failed attempt writes part of the chunk with other values first
                    partial = rng.integers(0, 256, 64)
                    written, _ = beamform.compound_record_step(record, index, passes, operator, partial)
                    keep = rng.integers(0, 2, 64).astype(bool)
                    record = np.where(keep, written, record)
                record, output = beamform.compound_record_step(record, index, passes, operator, voxels[index])
            expected = beamform.compound(operator, passes, voxels)
            check(np.array_equal(output, expected), f"record fold, operator {operator}, {passes} passes")
            check(np.all((record >> 30) == 0), "record bits 31:30 are zero")


def check_records():
    print(f"{NAME}: record words", flush=True)
    word0, word1 = volume.record(0x04, 1, 3, 0x25, 7, 0x1234)
    check((word0, word1) == ("04100325", "00071234"), f"record words {word0} {word1}")
    word0, word1 = volume.record("0x", None, 0, None, None, 2)
    check((word0, word1) == ("0xx000xx", "xxxx0002"), f"record with unknown fields {word0} {word1}")


def check_renormalization_case():
    """Separable Hann over 32x32, F = 2, a near-field nappe with about 100 elements."""
    print(f"{NAME}: near-field renormalization, 32x32, Hann, F = 2", flush=True)
    setup = geometry.Setup(rows=32, cols=32, depth=512)
    setup.apod = geometry.hann_apod(32, 32)
    setup.fnum = 32
    setup.nappes = 1
    setup.dr = 16
    equal_echo = 2000
    gain = 4096
    weighted = fixed.weight(equal_echo, setup.apod, gain)
    total_weight = int(setup.apod.sum())

    # Far field: every element included, so no renormalization
    far_value, _ = fixed.renormalize(weighted.sum(), total_weight, total_weight)

    # Near field: the radius where about 100 elements fall inside the aperture
    best = None
    for radius_q4 in range(16 * 60, 16 * 400, 4):
        setup.r0 = radius_q4
        inside = beamform.aperture_mask(setup)[0]
        if best is None or abs(inside.sum() - 100) < abs(best[1] - 100):
            best = (radius_q4, int(inside.sum()), inside)
    radius_q4, count, inside = best
    near_value, _ = fixed.renormalize(weighted[inside].sum(), setup.apod[inside].sum(), total_weight)
    error_db = 20 * np.log10(float(near_value) / float(far_value))
    by_count = float(weighted[inside].sum()) * setup.n_ch / count
    count_db = 20 * np.log10(by_count / float(far_value))
    print(f"{NAME}: nappe at {radius_q4 / 16 * geometry.SAMPLE_MM:.2f} mm, {count} elements inside, "
          f"mean weight {setup.apod[inside].mean() / 65535:.2f} (all {setup.apod.mean() / 65535:.2f})")
    print(f"FIGURE renormalized_near_field_error {error_db:+.4f} dB (target within 0.1 dB)")
    print(f"FIGURE count_renormalized_near_field_error {count_db:+.2f} dB (for comparison, not used)")
    check(90 <= count <= 110, f"{count} elements inside instead of about 100")
    check(abs(error_db) <= 0.1, f"near-field output differs from far field by {error_db:.4f} dB")


def config_setup(rows, cols, lines):
    """A small stopped configuration that passes every check."""
    setup = geometry.Setup(rows=rows, cols=cols, depth=512)
    setup.az_rad = np.zeros(16)
    setup.el_rad = np.zeros(1)
    setup.groups = geometry.tile_groups(16, 1, lines, 1)
    setup.events = [(group, 0) for group in range(len(setup.groups))]
    setup.lines = lines
    setup.nappes, setup.samples, setup.step, setup.span, setup.r0, setup.dr = 64, 2240, 520, 193, 884, 260
    setup.fir_i = np.zeros(8, dtype=np.int64)
    setup.fir_q = np.zeros(8, dtype=np.int64)
    setup.chmask = np.zeros(setup.n_ch, dtype=bool)
    return setup


def check_config_rules():
    # Compare the issue limit with the rule worked by hand
    limits = {(1, 64, 1): 16, (1, 64, 2): 14, (1, 64, 3): 14, (1, 64, 8): 24, (8, 8, 1): 14, (8, 8, 2): 12,
              (8, 8, 128): 264, (32, 32, 1): 44, (32, 32, 2): 42, (32, 32, 16): 40}
    for (rows, cols, lines), limit in limits.items():
        value = geometry.issue_limit(config_setup(rows, cols, 1), lines)
        check(value == limit, f"issue limit of {rows}x{cols}, L {lines} is {value}, not {limit}")

    # Accept each field at its limit and reject it one past
    setup = config_setup(1, 64, 8)
    check(geometry.window_limit(setup) == 427, "window limit at STEP 520, SKEW 96, D 512")
    check(geometry.check_config(setup) == 0, "the base configuration fails a check")
    r0_limit = 65535 - 63 * 260
    pairs = [
        ({"STEP": 24}, {"STEP": 23}, fixed.CE_ISSUE),
        ({"SPAN": 427}, {"SPAN": 428}, fixed.CE_WINDOW),
        ({"MODE": 0x1900}, {"MODE": 0x1A00}, fixed.CE_RANGE),
        ({"MODE": 0x100 | (2 << 4)}, {"MODE": 0x100 | (3 << 4)}, fixed.CE_RANGE),
        ({"MODE": 0x100 | (2 << 2)}, {"MODE": 0x100 | (3 << 2)}, fixed.CE_RANGE),
        ({"EVENTS": 1}, {"EVENTS": 0}, fixed.CE_RANGE),
        ({"LINES": 8}, {"LINES": 9}, fixed.CE_RANGE),
        ({"NAPPES": 1}, {"NAPPES": 0}, fixed.CE_RANGE),
        ({"SAMPLES": 16}, {"SAMPLES": 0}, fixed.CE_RANGE),
        ({"SAMPLES": 8192}, {"SAMPLES": 8208}, fixed.CE_RANGE),
        ({"SAMPLES": 2256}, {"SAMPLES": 2248}, fixed.CE_RANGE),
        ({"ENV_SHIFT": 10}, {"ENV_SHIFT": 11}, fixed.CE_RANGE),
        ({"VOL_BASE": 0x100}, {"VOL_BASE": 0x180}, fixed.CE_RANGE),
        ({"VOL_STRIDE": 0x100}, {"VOL_STRIDE": 0x1F0}, fixed.CE_RANGE),
        ({"VOL_RING": 2}, {"VOL_RING": 1}, fixed.CE_RANGE),
        ({"VOL_RING": 4}, {"VOL_RING": 5}, fixed.CE_RANGE),
        ({"TRIG_TIMEOUT": 1}, {"TRIG_TIMEOUT": 0}, fixed.CE_RANGE),
        ({"EVT_TIMEOUT": 1}, {"EVT_TIMEOUT": 0}, fixed.CE_RANGE),
        ({"GRID": 64 | (64 << 8)}, {"GRID": 65 | (64 << 8)}, fixed.CE_RANGE),
        ({"GRID": 64 | (64 << 8)}, {"GRID": 64 | (65 << 8)}, fixed.CE_RANGE),
        ({"PLANES": 15 << 8}, {"PLANES": 16 << 8}, fixed.CE_RANGE),
        ({"PLANES": 0}, {"PLANES": 1}, fixed.CE_RANGE),
        ({"NAPPE_R0": r0_limit}, {"NAPPE_R0": r0_limit + 1}, fixed.CE_RANGE),
        ({"SPAN": 4}, {"SPAN": 3}, fixed.CE_RANGE),
        ({"MODE": 0x101}, {"MODE": 0x101 | (1 << 4)}, fixed.CE_ZONES),
    ]
    print(f"{NAME}: configuration checks, {len(pairs)} fields at and one past their limits", flush=True)
    for inside, outside, bit in pairs:
        detail = geometry.check_config(setup, overrides=inside)
        check(detail == 0, f"{inside} fails the checks with {detail:#x}")
        detail = geometry.check_config(setup, overrides=outside)
        check(detail == bit, f"{outside} gives detail {detail:#x}, not {bit:#x}")
    check(geometry.check_config(setup, tables_valid=0x7F) == fixed.CE_TABLES, "a table without its valid flag")

    # Check no group size or zone without a table read, and take 9 clocks for it
    zoned = {"MODE": 0x121}
    unread = [
        ({"LINES": 4}, 0xFF, fixed.CE_RANGE, 13),
        ({"LINES": 4}, 0xBF, fixed.CE_TABLES, 9),
        ({"LINES": 4}, 0x7F, fixed.CE_TABLES, 9),
        ({"LINES": 4}, 0xFE, fixed.CE_TABLES | fixed.CE_RANGE, 13),
        ({"LINES": 4, "ENV_SHIFT": 11, "EVENTS": 256}, 0xFF, fixed.CE_RANGE, 9),
        ({"LINES": 16, "SPAN": 7, "EVENTS": 256}, 0xFF, fixed.CE_RANGE, 9),
        ({"LINES": 4, "NAPPE_R0": r0_limit + 1}, 0xFF, fixed.CE_RANGE, 13),
        (zoned, 0xFF, fixed.CE_ZONES, 278),
        (dict(zoned, VOL_RING=1), 0xFF, fixed.CE_RANGE, 9),
        (dict(zoned, GRID=16), 0xFF, fixed.CE_RANGE, 9),
        (zoned, 0x7F, fixed.CE_TABLES, 9),
        (dict(zoned, NAPPE_R0=r0_limit + 1), 0xFF, fixed.CE_ZONES | fixed.CE_RANGE, 278),
    ]
    print(f"{NAME}: configuration checks, {len(unread)} starts with and without a table read", flush=True)
    for overrides, tables_valid, bit, clocks in unread:
        detail = geometry.check_config(setup, tables_valid=tables_valid, overrides=overrides)
        check(detail == bit, f"{overrides} with tables {tables_valid:#x} gives detail {detail:#x}, not {bit:#x}")
        fields = geometry.working_fields(setup, overrides)
        value = geometry.check_clocks(setup, fields, tables_valid)
        check(value == clocks, f"{overrides} with tables {tables_valid:#x} takes {value} clocks, not {clocks}")

    # Accept a span of one sample only for one or two lines
    pair = config_setup(1, 64, 2)
    check(geometry.check_config(pair, overrides={"SPAN": 1}) == 0, "SPAN 1 with two lines")
    check(geometry.check_config(pair, overrides={"SPAN": 0}) == fixed.CE_RANGE, "SPAN 0 with two lines")


def main():
    rng = np.random.default_rng(20261220)
    check_crc(rng)
    check_isqrt(rng)
    check_rounding()
    check_roms(rng)
    check_delays(rng)
    check_sum(rng)
    check_compounding(rng)
    check_records()
    check_newton_step()
    check_renormalization_case()
    check_config_rules()
    if failures:
        print(f"FAIL {NAME}: {len(failures)} checks failed, first: {failures[0]}")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
