#!/usr/bin/env python3
# Health statistics and check rules

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from gbf import health  # noqa: E402

NAME = "model_health_check"


def scalar_statistics(column):
    """Statistics of one channel written sample by sample."""
    total = energy = saturated = 0
    zeros = ones = 0x3FFF
    for value in column.tolist():
        total += value
        top = value >> 6
        energy += top * top
        saturated += value in (8191, -8192)
        raw = value & 0x3FFF
        zeros &= ~raw & 0x3FFF
        ones &= raw
    return total, energy, saturated, zeros, ones


def main():
    failures = []

    # Compare the vector statistics with the scalar loop
    rng = np.random.default_rng(5)
    window = rng.integers(-8192, 8192, (256, 12))
    window[:, 0] = 8191
    window[:, 1] = -8192
    window[:, 2] = 0
    window[:, 3] = (rng.integers(-8192, 8192, 256) & ~(1 << 4)) | (1 << 9)
    window[:, 3] = np.where(window[:, 3] >= 8192, window[:, 3] - 16384, window[:, 3])
    stats = health.statistics(window)
    for channel in range(window.shape[1]):
        expected = scalar_statistics(window[:, channel])
        seen = tuple(int(stats[key][channel]) for key in ("sum", "energy", "sat", "stuck0", "stuck1"))
        if seen != expected:
            failures.append(f"channel {channel}: statistics {seen}, loop gives {expected}")
    print(f"{NAME}: statistics of {window.shape[1]} channels over {window.shape[0]} samples against a scalar loop",
          flush=True)

    # Check the worked example of the mean limit and every reason bit
    settings = health.Settings({"health": {"window": 8, "mean_max": 40, "energy_min": 2, "energy_max": 100,
                                           "sat_max": 3, "stuck_check": 0x0FF0}})
    cases = [
        ({"sum": 640}, 0), ({"sum": -640}, 0), ({"sum": 641}, 1), ({"sum": -641}, 1),
        ({"energy": 32}, 0), ({"energy": 31}, 2), ({"energy": 1600}, 0), ({"energy": 1601}, 4),
        ({"sat": 3}, 0), ({"sat": 4}, 8),
        ({"stuck0": 0x000F}, 0), ({"stuck0": 0x0010}, 16), ({"stuck1": 0x3000}, 0), ({"stuck1": 0x0800}, 32),
    ]
    for change, wanted in cases:
        values = {"sum": 0, "energy": 500, "sat": 0, "stuck0": 0, "stuck1": 0}
        values.update(change)
        stats = {key: np.array([value]) for key, value in values.items()}
        bits = int(health.reasons(settings, stats)[0])
        if bits != wanted:
            failures.append(f"check of {change} gives reasons {bits:#x}, expected {wanted:#x}")
    print(f"{NAME}: {len(cases)} limit cases at K = {settings.k}", flush=True)

    # Clamp K and align the window start
    for raw, k in ((0, 4), (3, 4), (4, 4), (13, 13), (14, 13), (15, 13), (0x17, 7)):
        if health.Settings({"health": {"window": raw}}).k != k:
            failures.append(f"HLTH_WINDOW {raw} gives K {health.Settings({'health': {'window': raw}}).k}")
    if health.Settings({"health": {"start": 0x2F}}).first != 0x20:
        failures.append("HLTH_START bits 3:0 are not taken as zero")

    if failures:
        print(f"FAIL {NAME}: {len(failures)} problems, first: {failures[0]}")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
