#!/usr/bin/env python3
# Live view accuracy target

import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from gbf import beamform, cases, echo, scv  # noqa: E402

NAME = "model_scv_target"
TARGET = 0.999

SCENE = {
    "points": [[0.0, 0.0, 15.0, 1.0], [-20.0, 0.0, 30.0, 1.0], [20.0, 10.0, 45.0, 1.0],
               [10.0, -20.0, 60.0, 0.8], [-30.0, 25.0, 70.0, 0.8]],
    "speckle": 3000,
    "speckle_amp": 0.05,
}

CONFIGS = {
    "1x64": {"build": {"rows": 1, "cols": 64, "depth": 512}, "grid": [32, 1], "sector_deg": [36.5, 0.0],
             "tile": [32, 1], "nappes": 200, "depth_mm": 75.0, "fnum": 2.0, "seed": 3},
    "16x16": {"build": {"rows": 16, "cols": 16, "depth": 512}, "grid": [17, 17], "sector_deg": [36.5, 36.5],
              "tile": [17, 1], "nappes": 120, "depth_mm": 60.0, "fnum": 2.0, "seed": 4},
}


def check_cordic():
    """Radius and angle of the CORDIC against hypot and atan2 over the pixels of one plane."""
    plane = {"x0": -255 * 9000, "z0": 2000, "pixel": 9000, "a0": 0, "lscale": 0}
    x, z = scv.pixel_centres(plane)
    cx = z >> 4
    cy = x >> 4
    ca = np.zeros_like(cx)
    for step in range(scv.CORDIC_STEPS):
        up = cy >= 0
        cx, cy, ca = (np.where(up, cx + (cy >> step), cx - (cy >> step)),
                      np.where(up, cy - (cx >> step), cy + (cx >> step)),
                      np.where(up, ca + scv.CORDIC_ANGLES[step], ca - scv.CORDIC_ANGLES[step]))
    radius = ((cx * scv.CORDIC_GAIN_INVERSE + (1 << 19)) >> 20) / 16.0
    exact_radius = np.hypot(x / 4096.0, z / 4096.0)
    radius_error = np.abs(radius - exact_radius).max()

    # Measure the angle away from the apex, where Q.8 inputs leave too few bits
    far = exact_radius >= 16.0
    angle_error = np.abs(ca / 65536.0 - np.arctan2(x / 4096.0, z / 4096.0))[far].max()
    print(f"{NAME}: CORDIC over 512 x 512 pixels, largest radius error {radius_error:.4f} samples, "
          f"largest angle error {angle_error * 1e3:.4f} mrad beyond 16 samples", flush=True)
    failures = []
    if radius_error > 0.25:
        failures.append(f"CORDIC radius error {radius_error:.4f} samples")
    if scv.CORDIC_ANGLES != [51472, 30386, 16055, 8150, 4091, 2047, 1024, 512, 256, 128, 64, 32, 16, 8, 4, 2]:
        failures.append("CORDIC angle table differs from the listed values")
    if scv.CORDIC_GAIN_INVERSE != round(65536 / math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(16))):
        failures.append("CORDIC gain constant differs from round(2^16 / K)")
    return failures


def compare(label, setup, voxels):
    """Share of in-sector pixels within one code of the double-precision conversion."""
    failures = []
    for tid in range(scv.plane_count(setup)):
        exact = scv.convert_exact(setup, setup.view, tid, voxels[tid]).astype(np.float64)
        double, inside = scv.convert_float(setup, setup.view, tid, voxels[tid])
        difference = np.abs(exact - double)[inside]
        within = np.mean(difference <= 1.0)
        outside_lit = int(np.count_nonzero(exact[~inside]))
        print(f"{NAME}: {label} plane {tid}: {int(inside.sum())} pixels in the sector, largest difference "
              f"{difference.max():.3f}, {outside_lit} pixels lit outside it", flush=True)
        print(f"FIGURE scv_within_one_code_{label}_plane{tid} {100 * within:.3f} % (target {100 * TARGET:.1f} %)")
        if within < TARGET:
            failures.append(f"{label} plane {tid} within one code on {100 * within:.3f} % of pixels")
    return failures


def run_config(label, spec):
    spec = dict(spec, mode="siri", scene=SCENE, tgc_db_per_cm=1.0, peak=4000, noise=2.0, skew=96)
    setup = cases.build_setup(spec)
    setup.view = scv.Geometry(setup, {})
    rng = np.random.default_rng(spec["seed"])
    positions, amplitudes = echo.scatterers(setup, SCENE, rng)
    clean = echo.clean_echo(setup, 0, positions, amplitudes)
    samples = echo.quantize(clean, spec["peak"] / np.abs(clean).max(), spec["noise"], rng)

    # Beamform only the groups that hold plane lines
    grid_az, grid_el = setup.grid
    results = {}
    for group, _ in setup.events:
        az_index, el_index = setup.line_angles(group)
        if np.any(el_index == grid_el // 2) or np.any(az_index == grid_az // 2):
            results[group] = beamform.beamform_event(setup, samples, 0, group)
    cases.choose_envelope(setup, [r["b"] for r in results.values()], spec)
    bricks = {group: beamform.envelope(setup, r["b"])[0] for group, r in results.items()}
    voxels, _ = scv.capture(setup, bricks, {group: True for group in bricks})
    print(f"{NAME}: {label}: {setup.nappes} nappes, grid {grid_az} x {grid_el}, {len(results)} groups beamformed, "
          f"pixel pitch {setup.view.planes[0]['pixel'] / 4096:.3f} samples", flush=True)
    failures = compare(f"{label}_echo", setup, voxels)

    # Uniform random voxels, the worst case for the coordinate rounding (no target)
    noise = {tid: np.random.default_rng([spec["seed"], tid]).integers(0, 256, plane.shape)
             for tid, plane in voxels.items()}
    for tid in range(scv.plane_count(setup)):
        exact = scv.convert_exact(setup, setup.view, tid, noise[tid]).astype(np.float64)
        double, inside = scv.convert_float(setup, setup.view, tid, noise[tid])
        within = np.mean(np.abs(exact - double)[inside] <= 1.0)
        print(f"FIGURE scv_within_one_code_{label}_random_plane{tid} {100 * within:.3f} % (no target)")
    return failures


def main():
    start_time = time.time()
    failures = check_cordic()
    for label, spec in CONFIGS.items():
        failures += run_config(label, spec)
    print(f"{NAME}: {time.time() - start_time:.1f} s")
    if failures:
        print(f"FAIL {NAME}: {'; '.join(failures)}")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
