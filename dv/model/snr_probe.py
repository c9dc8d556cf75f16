# Model tool: beamformed SNR by datapath stage

import argparse
import os
import sys
import time
from dataclasses import dataclass, replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "tests"))

from gbf import beamform, echo, fixed  # noqa: E402
from gbf import cases as case_files  # noqa: E402
from gbf.geometry import elements  # noqa: E402
import model_snr_target as target  # noqa: E402

NAME = "snr_probe"


@dataclass(frozen=True)
class Stages:
    """Format of each datapath stage. None as a width or a mode means exact."""
    weight_bits: object = 18
    weight_frac: int = 0
    weight_round: object = "twice"
    window_bits: object = 18
    window_frac: int = 0
    tree_bits: object = 28
    recip: object = "newton"
    renorm_round: bool = True
    output_bits: object = 28
    output_frac: int = 0


SPEC = Stages()
EXACT = Stages(weight_bits=None, weight_round=None, window_bits=None, tree_bits=None, recip=None,
               renorm_round=False, output_bits=None)

# Fields that make up each stage
STAGE_FIELDS = {
    "weighted sample": ("weight_bits", "weight_round"),
    "window sample": ("window_bits",),
    "adder tree": ("tree_bits",),
    "reciprocal": ("recip",),
    "renormalized rounding": ("renorm_round",),
    "output format": ("output_bits",),
}


def exact_stage(stages, stage):
    return replace(stages, **{name: getattr(EXACT, name) for name in STAGE_FIELDS[stage]})


def widened(bits, frac=None):
    """Weighted and window samples of the given width, with fraction bits beyond the 18-bit format."""
    frac = bits - 18 if frac is None else frac
    return replace(SPEC, weight_bits=bits, weight_frac=frac, window_bits=bits, window_frac=frac,
                   tree_bits=28 + frac)


# Stage models
def weight_table(setup, samples, stages):
    """Weighted samples of every index and element, in units of 2^-weight_frac of the 18-bit LSB."""
    gain = setup.tgc[np.arange(samples.shape[0]) >> 4][:, None]
    apod = setup.apod[None, :]
    x = samples.astype(np.int64)
    frac = stages.weight_frac
    if stages.weight_round is None:
        value = x * apod * gain / float(1 << (24 - frac))
    elif stages.weight_round == "once":
        value = fixed.rnd(x * apod * gain, 24 - frac)
    else:
        value = fixed.rnd(fixed.rnd(x * apod, 12 - frac) * gain, 12)
    if stages.weight_bits is not None:
        value = fixed.sat(value, stages.weight_bits)
    return value


def window_table(weighted, stages):
    drop = stages.weight_frac - stages.window_frac
    if stages.window_bits is None:
        return weighted / float(1 << drop) if drop else weighted
    if stages.weight_round is None:
        value = np.floor(weighted / float(1 << drop) + 0.5).astype(np.int64)
    else:
        value = fixed.rnd(weighted, drop)
    return fixed.sat(value, stages.window_bits)


def renormalization_gain(stages, winc, total_weight):
    """W_tot / W_inc with 12 fraction bits, or exact."""
    if stages.recip is None:
        return total_weight / winc.astype(np.float64) * 4096.0
    if stages.recip == "newton":
        return fixed.renormalize_gain(winc, total_weight)

    # Ten-bit ROM alone, without the refinement step
    exponent = fixed.floor_log2(winc)
    mant = np.where(exponent >= 9, winc >> np.maximum(exponent - 9, 0), winc << np.maximum(9 - exponent, 0))
    product = np.int64(total_weight) * fixed.RECIP[mant]
    shift = np.maximum(exponent - 2, 1)
    return np.minimum((product + (np.int64(1) << (shift - 1))) >> shift, (1 << 24) - 1)


def beamformed(stages, total, winc, total_weight):
    """Renormalized value in units of the 18-bit LSB."""
    if stages.tree_bits is not None:
        total = fixed.sat(total, stages.tree_bits)
    empty = winc == 0
    gain = renormalization_gain(stages, np.where(empty, 1, winc), total_weight)
    shift = 12 + stages.window_frac - stages.output_frac
    exact = stages.window_bits is None or stages.recip is None or not stages.renorm_round
    if exact:
        scaled = total * gain / float(1 << shift)
        full = total / float(1 << (stages.window_frac - stages.output_frac))
    else:
        scaled = fixed.rnd(total * gain, shift)
        full = fixed.rnd(total, stages.window_frac - stages.output_frac)
    if stages.renorm_round and exact:
        scaled = np.floor(scaled + 0.5)
        full = np.floor(full + 0.5)
    value = np.where(winc == total_weight, full, scaled)
    if stages.output_bits is not None:
        value = fixed.sat(value, stages.output_bits)
    value = value / float(1 << stages.output_frac)
    return np.where(empty, 0.0, value)


# Indices and masks of one configuration, kept for every stage setting
def prepare(label, spec):
    spec = dict(spec, mode="siri", scene=target.SCENE, tgc_db_per_cm=1.0, peak=4000, noise=2.0, skew=96)
    setup = case_files.build_setup(spec)
    rng = np.random.default_rng(spec["seed"])
    positions, amplitudes = echo.scatterers(setup, target.SCENE, rng)
    clean = echo.clean_echo(setup, 0, positions, amplitudes)
    scale = spec["peak"] / np.abs(clean).max()
    samples = echo.quantize(clean, scale, spec["noise"], rng)
    elem = elements(setup)
    events = []
    for group, origin in setup.events:
        az_index, el_index = setup.line_angles(group)
        rel, idx = beamform.receive_index(setup, origin, az_index, el_index)
        include = ((rel >= 0) & (rel < setup.span) & (idx < setup.samples)
                   & beamform.aperture_mask(setup)[:, None, :] & ~setup.chmask[None, None, :])
        events.append({"group": group, "origin": origin, "index": idx.astype(np.int32), "include": include})
    print(f"{NAME}: {label}: {setup.n_ch} channels, {len(events)} events, {setup.nappes} nappes, "
          f"{setup.samples} samples", flush=True)
    return {"label": label, "setup": setup, "samples": samples, "clean": clean * scale, "events": events,
            "column": np.arange(setup.n_ch), "elem": elem}


def run_stages(data, stages):
    """Beamformed values of every focal point of every event under the stage formats."""
    setup = data["setup"]
    table = window_table(weight_table(setup, data["samples"], stages), stages)
    total_weight = int(setup.apod.sum())
    out = []
    for event in data["events"]:
        include = event["include"]
        index = np.clip(event["index"], 0, setup.samples - 1)
        total = np.where(include, table[index, data["column"]], 0).sum(axis=-1)
        winc = np.where(include, setup.apod, 0).sum(axis=-1)
        out.append(beamformed(stages, total, winc, total_weight).reshape(-1))
    return np.concatenate(out)


def double_sum(data, source):
    """Double-precision sum over the same indices and mask, renormalized by weight."""
    setup = data["setup"]
    gain = setup.tgc.astype(np.float64)
    apod = setup.apod.astype(np.float64)
    total_weight = float(setup.apod.sum())
    out = []
    for event in data["events"]:
        index = np.clip(event["index"], 0, setup.samples - 1)
        include = event["include"]
        contribution = source[index, data["column"]] * apod * gain[index >> 4] / (1 << 24)
        winc = np.where(include, apod, 0).sum(axis=-1)
        scale = np.where(winc > 0, total_weight / np.maximum(winc, 1), 0.0)
        out.append((np.where(include, contribution, 0).sum(axis=-1) * scale).reshape(-1))
    return np.concatenate(out)


def class_members(data):
    """Focal point classes of the SNR target, by the share of elements included."""
    setup = data["setup"]
    total_weight = int(setup.apod.sum())
    included = np.concatenate([e["include"].sum(axis=-1).reshape(-1) for e in data["events"]]) / setup.n_ch
    winc = np.concatenate([np.where(e["include"], setup.apod, 0).sum(axis=-1).reshape(-1)
                           for e in data["events"]])
    nonempty = winc > 0
    partial = winc != total_weight
    members = {}
    for name, low, high in target.CLASSES:
        if name == "full_aperture":
            member = nonempty & ~partial
        else:
            member = nonempty & partial & (included >= low) & ((included < high) | (high == 1.0))
        if member.sum() >= target.CLASS_MIN_POINTS:
            members[name] = member
    return members


def snr_db(reference, value):
    error = value - reference
    return 10 * np.log10(np.sum(reference ** 2) / max(np.sum(error ** 2), 1e-30))


# Checks of the reference itself
def check_reference(data, reference, members):
    """Compare the probe's double sum with the model's and recompute a few sparse points by a scalar loop."""
    setup = data["setup"]
    failures = []
    model = []
    for event in data["events"]:
        result = beamform.beamform_event(setup, data["samples"], event["origin"], event["group"])
        model.append((result["same"].reshape(-1), result["b"].reshape(-1)))
    model_same = np.concatenate([m[0] for m in model])
    model_b = np.concatenate([m[1] for m in model])
    relative = np.abs(model_same - reference).max() / np.abs(reference).max()
    print(f"{NAME}: {data['label']}: model double sum against the probe's, largest difference {relative:.2e} "
          f"of full scale", flush=True)
    if relative > 1e-12:
        failures.append("model double sum differs from the probe's")
    bit_exact = run_stages(data, SPEC)
    mismatches = int(np.sum(bit_exact != model_b))
    print(f"{NAME}: {data['label']}: probe at the specification formats against the model's b, "
          f"{mismatches} mismatches", flush=True)
    if mismatches:
        failures.append(f"{mismatches} focal points differ from the model's b")

    # Recompute sparse points element by element from the formulas
    sparse = [name for name in members if name == "near_field_below_5"]
    if not sparse:
        print(f"{NAME}: {data['label']}: no sparse class of {target.CLASS_MIN_POINTS} points, "
              f"scalar recomputation not run", flush=True)
        return failures
    lines = data["events"][0]["include"].shape[1]
    points = np.flatnonzero(members[sparse[0]])
    chosen = points[np.linspace(0, len(points) - 1, min(64, len(points))).astype(int)]
    elem = data["elem"]
    worst = 0.0
    counts = set()
    for point in chosen:
        per_event = setup.nappes * lines
        event = data["events"][point // per_event]
        nappe, line = divmod(point % per_event, lines)
        radius = int(setup.radius[nappe])
        half = (radius * fixed.aperture_gain(setup.fnum) + (1 << 15)) >> 16
        total = 0.0
        weight = 0
        count = 0
        for channel in range(setup.n_ch):
            qi = int(elem.qi[channel])
            qj = int(elem.qj[channel])
            measure = (2 * qi + 1) ** 2 + ((2 * qj + 1) ** 2 if setup.rows > 1 else 0)
            inside = measure * setup.pitch_reg ** 2 <= (half * half) << 18
            rel = int(event["index"][nappe, line, channel]) - int(setup.lo(event["origin"])[nappe])
            in_window = 0 <= rel < setup.span and rel + int(setup.lo(event["origin"])[nappe]) < setup.samples
            if inside and in_window and not setup.chmask[channel]:
                index = int(event["index"][nappe, line, channel])
                value = float(data["samples"][index, channel])
                total += value * float(setup.apod[channel]) * float(setup.tgc[index >> 4]) / 2.0 ** 24
                weight += int(setup.apod[channel])
                count += 1
        counts.add(count)
        value = total * float(setup.apod.sum()) / weight
        worst = max(worst, abs(value - reference[point]) / max(abs(reference[point]), 1e-9))
    print(f"{NAME}: {data['label']}: scalar recomputation of {len(chosen)} sparse points, "
          f"{sorted(counts)} elements included, largest relative difference {worst:.2e}", flush=True)
    if worst > 1e-9:
        failures.append("scalar recomputation of the sparse points differs")
    return failures


# Signal level of each class
def describe_classes(data, reference, members):
    setup = data["setup"]
    clean = double_sum(data, data["clean"])
    total_weight = int(setup.apod.sum())
    winc = np.concatenate([np.where(e["include"], setup.apod, 0).sum(axis=-1).reshape(-1)
                           for e in data["events"]])
    nappes = np.concatenate([np.repeat(np.arange(setup.nappes), e["include"].shape[1]) for e in data["events"]])
    for name, member in members.items():
        gain = total_weight / winc[member]
        rms = np.sqrt(np.mean(reference[member] ** 2))
        before = np.sqrt(np.mean((reference[member] / gain) ** 2))
        echo_share = np.sum(clean[member] ** 2) / np.sum(reference[member] ** 2)
        print(f"{NAME}: {data['label']}: class {name}: {int(member.sum())} points, nappes "
              f"{nappes[member].min()} to {nappes[member].max()}, gain {gain.min():.1f} to {gain.max():.1f}, "
              f"rms {rms:.0f} after and {before:.0f} before renormalization, echo {100 * echo_share:.1f} % "
              f"of the power", flush=True)


def report(data, reference, members, label, stages):
    """Print the SNR overall and per class; returns the worst class and its SNR."""
    value = run_stages(data, stages)
    figures = {name: snr_db(reference[m], value[m]) for name, m in members.items()}
    parts = [f"{figure:6.2f}" for figure in figures.values()]
    print(f"{NAME}: {data['label']}: {label:<44} {snr_db(reference, value):6.2f} " + " ".join(parts), flush=True)
    worst = min(figures, key=figures.get)
    data["worst"][label] = (worst, figures[worst])


def probe(data):
    data["worst"] = {}
    reference = double_sum(data, data["samples"].astype(np.float64))
    members = class_members(data)
    failures = check_reference(data, reference, members)
    describe_classes(data, reference, members)
    header = " ".join(f"{name[:6]:>6}" for name in members)
    print(f"{NAME}: {data['label']}: {'stage setting':<44} {'all':>6} {header}   (SNR in dB)", flush=True)

    # Stages exact one at a time, then each alone at its format
    report(data, reference, members, "specification formats", SPEC)
    for stage in STAGE_FIELDS:
        report(data, reference, members, f"{stage} exact", exact_stage(SPEC, stage))
    for stage in STAGE_FIELDS:
        stages = replace(EXACT, **{name: getattr(SPEC, name) for name in STAGE_FIELDS[stage]})
        report(data, reference, members, f"only {stage} at its format", stages)
    report(data, reference, members, "ten-bit reciprocal ROM", replace(SPEC, recip="rom"))

    # Candidate formats of the weighted and window samples
    both = exact_stage(exact_stage(SPEC, "weighted sample"), "window sample")
    report(data, reference, members, "weighted and window samples exact", both)
    report(data, reference, members, "weighted sample rounded once", replace(SPEC, weight_round="once"))
    for bits in (19, 20, 21, 22, 24, 26):
        report(data, reference, members, f"weighted and window samples {bits} bits", widened(bits))
        report(data, reference, members, f"{bits} bits, rounded once", replace(widened(bits), weight_round="once"))
    report(data, reference, members, "20 bits, output with 2 fraction bits",
           replace(widened(20), output_bits=30, output_frac=2))
    return failures


def main():
    parser = argparse.ArgumentParser(description="Beamformed SNR per class with each datapath stage made exact")
    parser.add_argument("--config", default="16x16", choices=list(target.CONFIGS) + ["all"])
    parser.add_argument("--seed", type=int, nargs="+", help="scene and noise seeds in place of the configuration's own")
    args = parser.parse_args()
    labels = list(target.CONFIGS) if args.config == "all" else [args.config]
    start_time = time.time()
    failures = []
    worst = {}
    for label in labels:
        for seed in args.seed or [target.CONFIGS[label]["seed"]]:
            print(f"{NAME}: {label}: seed {seed}", flush=True)
            data = prepare(label, dict(target.CONFIGS[label], seed=seed))
            failures += probe(data)
            worst[(label, seed)] = data["worst"]

    # Summarize the worst class of every run under the main settings
    settings = {"specification": "specification formats", "exact": "weighted and window samples exact",
                "20 bits": "weighted and window samples 20 bits", "22 bits": "weighted and window samples 22 bits"}
    print(f"{NAME}: lowest class SNR in dB, over classes of {target.CLASS_MIN_POINTS} points or more", flush=True)
    print(f"{NAME}: {'run':<20} " + " ".join(f"{short:>13}" for short in settings) + "  class at the specification",
          flush=True)
    for (label, seed), figures in worst.items():
        cells = " ".join(f"{figures[setting][1]:13.2f}" for setting in settings.values())
        print(f"{NAME}: {label + ' seed ' + str(seed):<20} {cells}  {figures['specification formats'][0]}",
              flush=True)
    print(f"{NAME}: {time.time() - start_time:.1f} s")
    if failures:
        print(f"FAIL {NAME}: {'; '.join(failures)}")
        return 1
    print(f"PASS {NAME}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
