#!/usr/bin/env python3
# Beamformed SNR and log accuracy targets

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from gbf import beamform, cases, echo  # noqa: E402

NAME = "model_snr_target"
SNR_TARGET_DB = 60.0
CLASS_MARGIN_DB = 3.0
CLASS_MIN_POINTS = 100
LOG_TARGET = 0.999

# Focal point classes by the share of the elements included
CLASSES = [
    ("full_aperture", 1.0, 1.0),
    ("included_50_100", 0.5, 1.0),
    ("included_20_50", 0.2, 0.5),
    ("included_5_20", 0.05, 0.2),
    ("near_field_below_5", 0.0, 0.05),
]

SCENE = {
    "points": [[0.0, 0.0, 15.0, 1.0], [-20.0, 0.0, 30.0, 1.0], [20.0, 10.0, 45.0, 1.0],
               [10.0, -20.0, 60.0, 0.8], [-30.0, 25.0, 70.0, 0.8]],
    "speckle": 3000,
    "speckle_amp": 0.05,
}

CONFIGS = {
    "16x16_near": {"build": {"rows": 16, "cols": 16, "depth": 512}, "grid": [16, 16],
                   "sector_deg": [45.0, 45.0], "tile": [8, 8], "nappes": 60, "depth_mm": 15.0,
                   "fnum": 2.0, "seed": 5},
    "1x64": {"build": {"rows": 1, "cols": 64, "depth": 512}, "grid": [32, 1], "sector_deg": [36.5, 0.0],
             "tile": [32, 1], "nappes": 200, "depth_mm": 75.0, "fnum": 2.0, "seed": 3},
    "16x16": {"build": {"rows": 16, "cols": 16, "depth": 512}, "grid": [16, 16], "sector_deg": [36.5, 36.5],
              "tile": [8, 8], "nappes": 160, "depth_mm": 75.0, "fnum": 2.0, "seed": 4},
}


def run_config(label, spec):
    spec = dict(spec, mode="siri", scene=SCENE, tgc_db_per_cm=1.0, peak=4000, noise=2.0, skew=96)
    setup = cases.build_setup(spec)
    rng = np.random.default_rng(spec["seed"])
    positions, amplitudes = echo.scatterers(setup, SCENE, rng)
    clean = echo.clean_echo(setup, 0, positions, amplitudes)
    samples = echo.quantize(clean, spec["peak"] / np.abs(clean).max(), spec["noise"], rng)
    saturated = np.mean(np.abs(samples) >= 8191)
    print(f"{NAME}: {label}: {setup.n_ch} channels, {len(setup.events)} events of {setup.lines} lines, "
          f"{setup.nappes} nappes from {setup.r0 / 16:.1f} samples, {setup.samples} samples, span {setup.span}, "
          f"{len(amplitudes)} scatterers, {100 * saturated:.3f} % samples saturated", flush=True)

    results = []
    for event, (group, origin) in enumerate(setup.events):
        results.append(beamform.beamform_event(setup, samples, origin, group))
    cases.choose_envelope(setup, [r["b"] for r in results], spec)

    # Beamformed values against the double-precision sum over the same indices and mask
    fixed_values = np.concatenate([r["b"].reshape(-1) for r in results]).astype(np.float64)
    double_values = np.concatenate([r["same"].reshape(-1) for r in results])
    error = fixed_values - double_values
    snr = 10 * np.log10(np.sum(double_values ** 2) / max(np.sum(error ** 2), 1e-30))
    empty = int(sum(r["empty"].sum() for r in results))
    partial = np.concatenate([(r["partial"] & ~r["empty"]).reshape(-1) for r in results])
    snr_partial = 10 * np.log10(np.sum(double_values[partial] ** 2) / max(np.sum(error[partial] ** 2), 1e-30))

    # Log voxels against the floating-point envelope and log of the double-precision sum
    voxel_fixed = np.concatenate([beamform.envelope(setup, r["b"])[0].reshape(-1) for r in results])
    voxel_float = np.concatenate([beamform.envelope_float(setup, r["same"]).reshape(-1) for r in results])
    difference = np.abs(voxel_fixed - np.floor(voxel_float + 0.5))
    within = np.mean(difference <= 1)
    print(f"{NAME}: {label}: env shift {setup.env_shift}, log gain {setup.log_gain}, "
          f"{empty} empty focal points, largest |b| {int(np.abs(fixed_values).max())}, "
          f"voxel mean {voxel_fixed.mean():.1f}, largest voxel difference {int(difference.max())}", flush=True)
    print(f"FIGURE beamformed_snr_{label} {snr:.2f} dB (target {SNR_TARGET_DB:.0f} dB)")
    print(f"FIGURE beamformed_snr_renormalized_{label} {snr_partial:.2f} dB over the {100 * partial.mean():.1f} % "
          f"of focal points with W_inc < W_tot (no target)")
    print(f"FIGURE log_within_one_code_{label} {100 * within:.3f} % (target {100 * LOG_TARGET:.1f} %)")

    # SNR of each class of focal point, by the share of the elements included
    included = np.concatenate([r["included"].reshape(-1) for r in results]) / setup.n_ch
    partial_all = np.concatenate([r["partial"].reshape(-1) for r in results])
    nonempty = np.concatenate([~r["empty"].reshape(-1) for r in results])
    class_snr = {}
    for name, low, high in CLASSES:
        if name == "full_aperture":
            member = nonempty & ~partial_all
        else:
            member = nonempty & partial_all & (included >= low) & ((included < high) | (high == 1.0))
        count = int(member.sum())
        if count == 0:
            continue
        value = 10 * np.log10(np.sum(double_values[member] ** 2) / max(np.sum(error[member] ** 2), 1e-30))
        note = "" if count >= CLASS_MIN_POINTS else f", too few points to judge"
        print(f"{NAME}: {label}: class {name}: {count} focal points, SNR {value:.2f} dB{note}", flush=True)
        if count >= CLASS_MIN_POINTS:
            class_snr[name] = value
    failures = []
    if class_snr:
        worst = min(class_snr, key=class_snr.get)
        goal = SNR_TARGET_DB + CLASS_MARGIN_DB
        print(f"FIGURE beamformed_snr_worst_class_{label} {class_snr[worst]:.2f} dB in {worst} "
              f"(target {SNR_TARGET_DB:.0f} dB plus {CLASS_MARGIN_DB:.0f} dB margin, {goal:.0f} dB)")
        if class_snr[worst] < goal:
            failures.append(f"{label} class {worst} SNR {class_snr[worst]:.2f} dB below {goal:.0f} dB")
    else:
        failures.append(f"{label}: no class has {CLASS_MIN_POINTS} focal points")
    if snr < SNR_TARGET_DB:
        failures.append(f"{label} SNR {snr:.2f} dB below {SNR_TARGET_DB:.0f} dB")
    if within < LOG_TARGET:
        failures.append(f"{label} log within one code on {100 * within:.3f} % of voxels")
    return failures


def main():
    start_time = time.time()
    failures = []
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
