#!/usr/bin/env python3
# Expected live view of the reset test

import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from gbf import beamform, fixed, geometry, host, scv  # noqa: E402


def log(message):
    print(message, flush=True)


def build_setup(spec):
    """Setup of the single-pass volume that the test runs after each core reset."""
    build = spec["build"]
    setup = geometry.Setup(rows=build["rows"], cols=build["cols"], depth=build["depth"])
    if setup.rows != 1:
        raise ValueError("the reset test runs the 1x64 build")

    # Lines of one group along azimuth
    lines = spec["lines"]
    step = math.radians(spec["line_step_deg"])
    setup.az_rad = (np.arange(lines) - (lines - 1) / 2.0) * step
    setup.el_rad = np.zeros(1)
    setup.groups = [(0, 0, lines, 1)]
    setup.events = [(0, 0)]
    setup.lines = lines
    setup.mode = geometry.MODES["siri"]
    setup.passes = 1

    # Origins in Q13.4, each with its start offset and lo_0
    origins = np.array(spec["origins"], dtype=np.int64)
    setup.origin_pos = origins[:, 0:3] / 16.0
    setup.origin_start = origins[:, 3] / 16.0
    setup.lo0 = origins[:, 4]

    # Nappes, window and delays
    setup.nappes = spec["nappes"]
    setup.samples = spec["samples"]
    setup.step = spec["step"]
    setup.span = spec["span"]
    setup.r0 = spec["nappe_r0"]
    setup.dr = spec["nappe_dr"]
    setup.pitch = spec["pitch"] / 4096.0
    setup.fnum = spec["fnum"]
    setup.skew = spec["skew"]

    # Weights and filter
    channel = np.arange(setup.n_ch)
    setup.apod = spec["apod_first"] + (channel * spec["apod_step"]) % spec["apod_wrap"]
    setup.tgc = np.array(spec["tgc"], dtype=np.int64)
    if len(setup.tgc) != setup.samples // 16:
        raise ValueError("tgc needs one word per 16 samples")
    setup.chmask = np.zeros(setup.n_ch, dtype=bool)
    setup.fir_i, setup.fir_q = geometry.fir_taps(setup)

    # Memory and timeouts
    setup.vol_base = spec["vol_base"]
    setup.vol_stride = spec["vol_stride"]
    setup.vol_ring = spec["vol_ring"]
    setup.trig_timeout = spec["trig_timeout"]
    setup.evt_timeout = spec["evt_timeout"]
    return setup


def view_geometry(setup, spec):
    """Live view registers of the azimuth plane, with the lines equally spaced in angle."""
    view = object.__new__(scv.Geometry)
    view.enable = 1
    view.nappe_scale = int(round((1 << 18) / setup.dr))
    angles = setup.az_rad
    plane = dict(x0=spec["x0"], z0=spec["z0"], pixel=spec["pixel"], a0=int(round(float(angles[0]) * 65536)),
                 lscale=int(round((len(angles) - 1) / float(angles[-1] - angles[0]) * 256)))
    view.planes = {0: plane, 1: dict(x0=0, z0=0, pixel=0, a0=0, lscale=0)}
    return view


def payload_words(setup, samples):
    """Payload words of every frame, 128 per frame, as 112-bit integers."""
    words = []
    for first in range(0, setup.samples, 16):
        for word in range(128):
            index = first + word // 8
            value = 0
            for lane in range(8):
                value |= (int(samples[index, 8 * (word % 8) + lane]) & 0x3FFF) << (14 * lane)
            words.append(value)
    return words


def main(argv):
    if len(argv) != 3:
        print(f"usage: {argv[0]} <case.json> <outdir>", file=sys.stderr)
        return 2
    with open(argv[1]) as handle:
        spec = json.load(handle)
    outdir = argv[2]
    os.makedirs(outdir, exist_ok=True)
    setup = build_setup(spec)
    setup.view = view_geometry(setup, spec["live_view"])
    detail = geometry.check_config(setup)
    if detail:
        raise ValueError(f"the configuration fails the checks (detail {detail:#x})")
    log(f"reset_case: {setup.rows}x{setup.cols}, L {setup.lines}, N {setup.nappes}, samples {setup.samples}")

    # Draw the samples that every frame of the test carries
    rng = np.random.default_rng(spec["seed"])
    peak = spec["sample_peak"]
    samples = rng.integers(-peak, peak + 1, size=(setup.samples, setup.n_ch))

    # Beamform the single event and set the log range from it
    result = beamform.beamform_event(setup, samples, 0, 0, same=False)
    beamform_values = result["b"]
    setup.env_shift = 0
    while np.abs(beamform_values).max() * 1.5 / (1 << setup.env_shift) >= (1 << 17) and setup.env_shift < 10:
        setup.env_shift += 1
    setup.log_gain = int(round(255.0 / 60.0 * 10 * math.log10(2) / 64 * 65536))
    top = int(fixed.log2_code(beamform.envelope(setup, beamform_values)[1]).max())
    setup.log_offset = int(round((250.0 - top * setup.log_gain / 65536.0) * 65536))
    voxels = beamform.envelope(setup, beamform_values)[0]
    log(f"reset_case: {int((~result['empty']).sum())} of {result['empty'].size} focal points hold samples, "
        f"voxels {voxels.min()} to {voxels.max()}")

    # Convert the azimuth plane
    planes, _ = scv.capture(setup, {0: voxels}, {0: True})
    pixels = scv.convert_exact(setup, setup.view, 0, planes[0])
    log(f"reset_case: {int((pixels > 0).sum())} pixels lit, {int((pixels[0] > 0).sum())} in row 0, "
        f"{len(np.unique(pixels[0]))} values in row 0")

    # Write the tables, the register writes, the payload and the plane
    with open(os.path.join(outdir, "tables.txt"), "w") as handle:
        for table, words in sorted(host.table_words(setup).items()):
            handle.write("".join(f"{table:x} {word & 0xFFFFFFFF:08x}\n" for word in words))
    registers = host.shadow_values(setup) + setup.view.writes()
    with open(os.path.join(outdir, "registers.txt"), "w") as handle:
        handle.write("".join(f"{offset:03x} {value & 0xFFFFFFFF:08x}\n" for offset, value in registers))
    with open(os.path.join(outdir, "payload.hex"), "w") as handle:
        handle.write("".join(f"{word:028x}\n" for word in payload_words(setup, samples)))
    with open(os.path.join(outdir, "view_t0.hex"), "wb") as handle:
        handle.write(scv.plane_text(pixels))
    log(f"reset_case: wrote {outdir}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
