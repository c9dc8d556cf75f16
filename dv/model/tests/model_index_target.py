#!/usr/bin/env python3
# Steering-based index accuracy target

import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from gbf import beamform, geometry  # noqa: E402

NAME = "model_index_target"
TARGET = 0.95
MIN_DEPTH_MM = 20.0
ANGLE_BINS = [0.0, 10.0, 20.0, 30.0, 36.6]
DEPTH_BINS_MM = [20.0, 40.0, 60.0, 100.0, 152.0]


def design_point():
    """32x32 array, 64x64 lines over +-36.5 degrees, 400 nappes to 15 cm, SIRI origin."""
    setup = geometry.Setup(rows=32, cols=32, depth=512)
    setup.az_rad = geometry.sector_angles(64, 36.5)
    setup.el_rad = geometry.sector_angles(64, 36.5)
    position, start = geometry.diverging_origin(setup, 0.0, 0.0, 36.5)
    setup.origin_pos = np.array([position])
    setup.origin_start = np.array([start])
    setup.nappes = 400
    setup.dr = int(round(16 * geometry.mm(150.0) / 400))
    setup.r0 = setup.dr
    setup.step = 2 * setup.dr
    setup.fnum = 32
    setup.lo0 = np.zeros(1, dtype=np.int64)
    return setup


def main():
    start_time = time.time()
    setup = design_point()
    radius_mm = setup.radius / 16.0 * geometry.SAMPLE_MM
    nappes = np.nonzero(radius_mm > MIN_DEPTH_MM)[0]
    print(f"{NAME}: 32x32 elements, pitch {setup.pitch:.4f} samples, nappes {nappes[0]} to {setup.nappes - 1} "
          f"({radius_mm[nappes[0]]:.1f} to {radius_mm[-1]:.1f} mm)", flush=True)

    # Take every second line and the last, so the sector edges are in
    chosen = np.r_[np.arange(0, 64, 2), 63]
    az_grid, el_grid = np.meshgrid(chosen, chosen, indexing="ij")
    az_index = az_grid.reshape(-1)
    el_index = el_grid.reshape(-1)
    print(f"{NAME}: {len(az_index)} lines ({len(chosen)} x {len(chosen)} of the 64 x 64 grid, "
          f"every second line and line 63), all 1024 elements", flush=True)

    inside = beamform.aperture_mask(setup, nappes)
    az_deg = np.degrees(np.abs(setup.az_rad[az_index]))
    el_deg = np.degrees(np.abs(setup.el_rad[el_index]))
    depth_bin = np.digitize(radius_mm[nappes], DEPTH_BINS_MM) - 1
    shape = (len(ANGLE_BINS) - 1, len(ANGLE_BINS) - 1, len(DEPTH_BINS_MM) - 1)
    total = np.zeros(shape, dtype=np.int64)
    missed = np.zeros(shape, dtype=np.int64)
    total_inside = 0
    missed_inside = 0
    worst = 0
    zero_lo = np.zeros(len(nappes), dtype=np.int64)
    batch = 8
    for first in range(0, len(az_index), batch):
        lines = slice(first, first + batch)
        _, index = beamform.receive_index(setup, 0, az_index[lines], el_index[lines], nappes, lo=zero_lo)
        exact = np.floor(beamform.exact_index(setup, 0, az_index[lines], el_index[lines], nappes) + 0.5)
        error = np.abs(index - exact.astype(np.int64))
        worst = max(worst, int(error.max()))
        miss = error > 1
        total_inside += int(inside.sum()) * miss.shape[1]
        missed_inside += int((miss & inside[:, None, :]).sum())

        # Bin by line angles and depth
        per_line = miss.sum(axis=2)
        for offset in range(per_line.shape[1]):
            line = first + offset
            az_bin = np.digitize(az_deg[line], ANGLE_BINS) - 1
            el_bin = np.digitize(el_deg[line], ANGLE_BINS) - 1
            np.add.at(missed[az_bin, el_bin], depth_bin, per_line[:, offset])
            np.add.at(total[az_bin, el_bin], depth_bin, setup.n_ch)
        if first % (batch * 32) == 0:
            done = min(first + batch, len(az_index))
            print(f"{NAME}: {done}/{len(az_index)} lines, within one sample so far "
                  f"{1 - missed.sum() / max(total.sum(), 1):.4f}", flush=True)

    fraction = 1 - missed.sum() / total.sum()
    fraction_inside = 1 - missed_inside / max(total_inside, 1)
    print(f"{NAME}: {total.sum()} indices, {missed.sum()} off by more than one sample, worst {worst} samples")
    print(f"{NAME}: misses by |azimuth|, |elevation| (degrees) and depth (mm), as percent of the bin")
    header = "  az       el       " + "".join(f"{DEPTH_BINS_MM[k]:>5.0f}-{DEPTH_BINS_MM[k + 1]:<5.0f}"
                                            for k in range(shape[2]))
    print(header)
    for az_bin in range(shape[0]):
        for el_bin in range(shape[1]):
            if total[az_bin, el_bin].sum() == 0:
                continue
            cells = "".join(f"{100.0 * missed[az_bin, el_bin, k] / max(total[az_bin, el_bin, k], 1):>11.2f}"
                            for k in range(shape[2]))
            print(f"  {ANGLE_BINS[az_bin]:>4.0f}-{ANGLE_BINS[az_bin + 1]:<4.0f}"
                  f"{ANGLE_BINS[el_bin]:>4.0f}-{ANGLE_BINS[el_bin + 1]:<4.0f}{cells}")
    print(f"FIGURE index_within_one_sample {100 * fraction:.2f} % (target {100 * TARGET:.0f} %, beyond "
          f"{MIN_DEPTH_MM:.0f} mm, all elements)")
    print(f"FIGURE index_within_one_sample_aperture {100 * fraction_inside:.2f} % (F = 2 aperture)")
    print(f"{NAME}: {time.time() - start_time:.1f} s")
    if fraction < TARGET:
        print(f"FAIL {NAME}: {100 * fraction:.2f} % of indices within one sample, target {100 * TARGET:.0f} %")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
