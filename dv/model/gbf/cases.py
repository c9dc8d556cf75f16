# Stimulus and expected results of a top-level case

import json
import math
import os

import numpy as np

from . import beamform, echo, fixed, geometry, health, host, scv, volume
from .geometry import MODES, OPERATORS, mm

# EVENT and GROUP words are read by the checks at START, so no volume begins
TABLES_READ_AT_START = (geometry.TABLE_GROUP, geometry.TABLE_EVENT)

DEFAULT_TIMING = {"trig_delay": 32, "frame_latency_max": 48, "link_clk_mhz": 340, "core_clk_mhz": 320,
                  "max_port_skew": 12}

# Echo words as text, 4 hex digits and a space each
ECHO_WORDS = np.frombuffer("".join(f"{value:04x} " for value in range(1 << 14)).encode(),
                           dtype=np.uint8).reshape(1 << 14, 5)


def log(message):
    print(message, flush=True)


def build_setup(spec):
    """Setup of a case, with tables and registers, before the envelope settings."""
    build = spec["build"]
    setup = geometry.Setup(rows=build["rows"], cols=build["cols"], depth=build.get("depth", 512))
    if setup.n_ch % 64:
        raise ValueError("the channel count must be a multiple of 64")

    # Lay out lines and groups
    grid_az, grid_el = spec["grid"]
    half_az, half_el = spec.get("sector_deg", [36.5, 36.5])
    setup.az_rad = geometry.sector_angles(grid_az, half_az)
    setup.el_rad = geometry.sector_angles(grid_el, half_el)
    width, height = spec.get("tile", [grid_az, grid_el])
    setup.groups = geometry.tile_groups(grid_az, grid_el, width, height)
    setup.lines = width * height
    chosen = spec.get("events") or list(range(len(setup.groups)))

    # Place the origins
    setup.mode = MODES[spec.get("mode", "siri")]
    setup.operator = OPERATORS[spec.get("operator", "avg")]
    setup.zone_grid = spec.get("zone_grid", 2)
    opening = max(half_az, half_el)
    if setup.mode == MODES["compound"]:
        angles = spec["compound"]
        setup.passes = len(angles)
        origins = [geometry.diverging_origin(setup, az, el, opening) for az, el in angles]
        events = [(group, 0) for group in chosen]
    elif setup.mode == MODES["zone"]:
        zones = setup.zone_grid
        origins = []
        zone_of = {}
        for zone_el in range(zones if grid_el > 1 else 1):
            for zone_az in range(zones):
                az_lines = [a for a in range(grid_az) if a * zones // grid_az == zone_az]
                el_lines = [e for e in range(grid_el) if e * zones // grid_el == zone_el]
                az_deg = math.degrees(setup.az_rad[az_lines].mean())
                el_deg = math.degrees(setup.el_rad[el_lines].mean())
                zone_half = max(math.degrees(np.ptp(setup.az_rad[az_lines])) / 2,
                                math.degrees(np.ptp(setup.el_rad[el_lines])) / 2, 5.0)
                zone_of[(zone_az, zone_el)] = len(origins)
                origins.append(geometry.diverging_origin(setup, az_deg, el_deg, zone_half))
        events = []
        for group in chosen:
            az0, el0, _, _ = setup.groups[group]
            events.append((group, zone_of[(az0 * zones // grid_az, el0 * zones // grid_el)]))
        setup.passes = 1
    else:
        origins = [geometry.diverging_origin(setup, 0.0, 0.0, opening)]
        events = [(group, 0) for group in chosen]
        setup.passes = 1
    setup.events = events
    setup.origin_pos = np.array([pos for pos, _ in origins])
    setup.origin_start = np.array([start for _, start in origins])

    # Space the nappes
    setup.nappes = spec["nappes"]
    depth = mm(spec["depth_mm"])
    setup.dr = int(round(16 * depth / setup.nappes))
    setup.r0 = int(round(16 * mm(spec["r0_mm"]))) if "r0_mm" in spec else setup.dr
    setup.step = spec.get("step", 2 * setup.dr)
    setup.skew = spec.get("skew", 96)
    if spec.get("step_at_issue_limit"):
        setup.step = geometry.issue_limit(setup)
        setup.dr = setup.step // 2
        setup.r0 = int(round(16 * mm(spec["r0_mm"]))) if "r0_mm" in spec else setup.dr
    setup.fnum = int(round(16 * spec.get("fnum", 2.0)))

    # Set the weights
    if spec.get("apod", "hann") == "hann":
        setup.apod = geometry.hann_apod(setup.rows, setup.cols)
    else:
        setup.apod = np.full(setup.n_ch, 65535, dtype=np.int64)
    setup.tgc = geometry.tgc_table(spec.get("tgc_db_per_cm", 1.0))
    setup.chmask = np.zeros(setup.n_ch, dtype=bool)
    for channel in spec.get("chmask", []):
        setup.chmask[channel] = True
    setup.fir_i, setup.fir_q = geometry.fir_taps(setup)

    # Move the first nappe out until lo_0 need not be negative
    for _ in range(8):
        deficit = fit_window(setup, spec)
        if deficit <= 0 or "r0_mm" in spec:
            break
        setup.r0 += 8 * deficit + 16
    if deficit > 0:
        raise ValueError(f"lo_0 would have to be {-deficit}; move the first nappe out")
    if spec.get("span_at_window_limit"):
        setup.span = geometry.window_limit(setup)
    return setup


def fit_window(setup, spec):
    """lo_0 per origin, SPAN and SAMPLES from the bit-accurate indices.

    Returns how far below zero lo_0 would have to go, or 0.
    """
    count = len(setup.origin_pos)
    setup.lo0 = np.zeros(count, dtype=np.int64)
    steps = (np.arange(setup.nappes, dtype=np.int64) * setup.step) >> 4
    lowest = np.full((count, setup.nappes), 1 << 30, dtype=np.int64)
    highest = np.full((count, setup.nappes), -(1 << 30), dtype=np.int64)
    inside = beamform.aperture_mask(setup)
    zero_lo = np.zeros(setup.nappes, dtype=np.int64)
    ref = setup.ref_table
    elem = geometry.elements(setup)
    per_nappe = max(1, (1 << 16) // (setup.lines * setup.n_ch))
    for pass_index in range(setup.passes):
        for event in range(len(setup.events)):
            origin = setup.origin_of(pass_index, event)
            az_index, el_index = setup.line_angles(setup.events[event][0])
            tx = beamform.transmit_delay(setup, origin, az_index, el_index)
            steering = beamform.steering_delay(setup, az_index, el_index, elem)
            for first in range(0, setup.nappes, per_nappe):
                nappes = np.arange(first, min(first + per_nappe, setup.nappes))
                _, idx = beamform.receive_index(setup, origin, az_index, el_index, nappes, ref=ref,
                                                lo=zero_lo[nappes], elem=elem, tx=tx[nappes], steering=steering)
                outside = ~inside[nappes][:, None, :]
                masked_low = np.where(outside, 1 << 30, idx).min(axis=(1, 2))
                masked_high = np.where(outside, -(1 << 30), idx).max(axis=(1, 2))
                lowest[origin, nappes] = np.minimum(lowest[origin, nappes], masked_low)
                highest[origin, nappes] = np.maximum(highest[origin, nappes], masked_high)

    used = highest.max(axis=1) > -(1 << 30)
    if "samples" in spec:
        setup.samples = spec["samples"]
    else:
        setup.samples = int(min(8192, (highest[used].max() + 1 + 15) // 16 * 16))
    span = 1
    deficit = 0
    for origin in range(count):
        if not used[origin]:
            continue
        valid = lowest[origin] < setup.samples
        start = int((lowest[origin][valid] - steps[valid]).min()) - 1
        deficit = max(deficit, -start)
        setup.lo0[origin] = max(0, start)
        lo = setup.lo0[origin] + steps
        reach = np.minimum(highest[origin], setup.samples - 1) - lo + 2
        span = max(span, int(reach[valid].max()))
    limit = geometry.window_limit(setup)
    if "span" in spec:
        setup.span = spec["span"]
    elif span > limit:
        log(f"gen: the nappes need a span of {span}, the window budget allows {limit}; using {limit}")
        setup.span = limit
    else:
        setup.span = span
    return deficit


def choose_envelope(setup, values, spec):
    """ENV_SHIFT from the largest beamformed value, then the log gain and offset."""
    peak = max(int(np.abs(v).max()) for v in values) if values else 1
    shift = 0
    while (peak * 1.5) / (1 << shift) >= (1 << 17) and shift < 10:
        shift += 1
    setup.env_shift = shift
    range_db = spec.get("dynamic_range_db", 60.0)
    setup.log_gain = int(round(255.0 / range_db * 10 * math.log10(2) / 64 * 65536))
    top = max(int(fixed.log2_code(beamform.envelope(setup, v)[1]).max()) for v in values) if values else 0
    setup.log_offset = int(round((250.0 - top * setup.log_gain / 65536.0) * 65536))


def echo_text(samples):
    """One line per sample index, 4-digit hex words separated by spaces."""
    text = ECHO_WORDS[samples & 0x3FFF].reshape(samples.shape[0], -1)
    text[:, -1] = ord("\n")
    return text.tobytes()


def volume_stride(setup):
    brick = setup.brick()
    groups = max(group for group, _ in setup.events) + 1
    need = 256 + groups * brick
    if setup.passes > 1:
        need = 256 + 256 * brick + 4 * groups * brick
    stride = 1 << 16
    while stride < need:
        stride <<= 1
    return stride


def generate(case_path, outdir):
    with open(case_path) as handle:
        spec = json.load(handle)
    name = os.path.splitext(os.path.basename(case_path))[0]
    os.makedirs(outdir, exist_ok=True)
    seed = spec.get("seed", 1)
    volumes = spec.get("volumes", 2)
    timing = dict(DEFAULT_TIMING, **spec.get("timing", {}))
    log(f"gen: case {name}, {volumes} volumes")

    setup = build_setup(spec)
    setup.vol_stride = volume_stride(setup)
    setup.vol_base = setup.vol_stride
    setup.trig_timeout = spec.get("trig_timeout", 8 * timing["trig_delay"] + 256)
    setup.evt_timeout = spec.get("evt_timeout", 2 * 8 * setup.samples + 65536)
    if "evt_timeout_margin" in spec:
        setup.evt_timeout = 8 * setup.samples + setup.skew + spec["evt_timeout_margin"]
    sweep = spec.get("evt_timeout_sweep")
    setup.volume_timeouts = {}
    if sweep:
        for number in range(sweep["volumes"]):
            setup.volume_timeouts[number] = (8 * setup.samples + setup.skew + sweep["first"]
                                             + sweep["step"] * number)
    detail = geometry.check_config(setup)
    if spec.get("rejected_at_start"):
        return generate_rejected(setup, spec, name, outdir, detail, timing)
    if detail:
        raise ValueError(f"the case configuration fails the checks (detail {detail:#x})")
    log(f"gen: {setup.rows}x{setup.cols}, D {setup.depth}, L {setup.lines}, N {setup.nappes}, "
        f"samples {setup.samples}, step {setup.step / 16:g}, span {setup.span}, lo_0 {list(setup.lo0)}")

    # Event entry that a soft error corrupts while the first volume runs
    fetch_fault = spec.get("table_dbe_fetch")
    if fetch_fault:
        check_fetch_fault(setup, spec, fetch_fault)

    # Volume numbers, with the restart after a table double-bit error
    table_fault = spec.get("table_dbe")
    volume_numbers = list(range(volumes))
    if table_fault:
        header = table_fault[0] not in TABLES_READ_AT_START
        first = volumes + (1 if header else 0)
        volume_numbers += ([volumes] if header else []) + [first, first + 1]

    # Simulate the echoes of every event
    rng = np.random.default_rng(seed)
    positions, amplitudes = echo.scatterers(setup, spec.get("scene", {}), rng)
    paths = echo.receive_paths(setup, positions, amplitudes) if len(positions) else None
    clean = {}

    def clean_of(origin):
        if origin not in clean:
            clean[origin] = echo.clean_echo(setup, origin, positions, amplitudes, paths)
        return clean[origin]

    scale = spec.get("peak", 4000) / max(np.abs(clean_of(0)).max(), 1e-12)
    echoes = {}
    for vol in volume_numbers:
        for pass_index in range(setup.passes):
            for event in range(len(setup.events)):
                origin = setup.origin_of(pass_index, event)
                noise_rng = np.random.default_rng([seed, vol, pass_index, event])
                samples = echo.quantize(clean_of(origin), scale, spec.get("noise", 2.0), noise_rng)
                samples = health.inject(spec, samples, vol, pass_index, event)
                echoes[(vol, pass_index, event)] = samples
                with open(os.path.join(outdir, f"echo_v{vol}_p{pass_index}_e{event}.hex"), "wb") as handle:
                    handle.write(echo_text(samples))
    log(f"gen: wrote {len(echoes)} echo files")

    # Draw the port skews, which the frame timing of an overrate frame depends on
    rng_skew = np.random.default_rng([seed, 7])
    skews = spec.get("link_skew") or list(rng_skew.integers(0, timing["max_port_skew"] + 1, setup.ports))
    timing["link_skew"] = {port: int(skew) for port, skew in enumerate(skews)}

    # Walk the events, faults and records
    fault_lines = [line.replace(" last ", f" {setup.samples // 16 - 1} ") for line in spec.get("faults", [])]
    fault_lines += overrate_lines(setup, spec.get("overrate"), volumes, seed)
    fault_lines += stop_lines(setup, spec.get("stop_every_attempt"))
    fault_lines += axi_abort_lines(setup, spec.get("axi_abort_sweep"))
    faults = volume.Faults.parse(fault_lines)
    faults.watchdog = watchdog_attempts(setup, faults)
    fault_lines += [f"EVT {v} {p} {e} {a} watchdog {timeout}"
                    for (v, p, e, a), timeout in sorted(faults.watchdog.items())]
    if faults.watchdog:
        log(f"gen: {len(faults.watchdog)} attempts end on the event watchdog")
    kinds = {kind for items in faults.link.values() for _, _, kind in items}
    if "overflow" in kinds and setup.ports != 1:
        raise ValueError("an overflow runs the shared link clock fast, so it needs a build with one port")
    overflow_ports = {port for items in faults.link.values() for port, _, kind in items
                      if kind in ("overflow", "overrate")}
    monitor = health.Monitor(setup, spec, echoes, log) if health.enabled(spec) else None
    runs, attempts, records, counters = volume.run_sequence(setup, faults, volumes, timing, health=monitor)
    if fetch_fault:
        attempts = stop_at_fetch(runs[0], attempts, fetch_fault["entry"])
        log(f"gen: event entry {fetch_fault['entry']} fails in its fetch, volume 0 stops there")
    log(f"gen: {len(attempts)} event attempts, {len(records)} records")
    if len(faults.win_records) != sum(len(items) for items in faults.win.values()):
        raise ValueError("a window fault must fall on an event attempt that completes")

    # Restart after a table double-bit error
    restart = None
    if table_fault:
        table, word = table_fault
        header = table not in TABLES_READ_AT_START
        first = volumes + (1 if header else 0)
        if header:
            runs.append(volume.VolumeRun(number=volumes, aborted=True, abort_event=(0, 0), abort_burst=0))
        later, later_attempts, _, _ = volume.run_sequence(setup, volume.Faults(), 2, timing, first=first,
                                                          ids_known=False)
        runs += later
        restart = {"table": table, "word": word, "header": header, "first": first,
                   "cycles": sum(1 for _ in later_attempts) + len(setup.events) * setup.passes}
        log(f"gen: table {table} word {word} fails after volume {volumes - 1}, restart at volume {first}")
    if [run.number for run in runs] != volume_numbers:
        raise ValueError("the volume numbers of the walk differ from those of the echoes")

    # Beamform every completed event
    if scv.enabled(spec):
        setup.view = scv.Geometry(setup, spec["live_view"])
    setups = scv.volume_setups(setup, spec, max(volume_numbers) + 1)
    values = {}
    win_dbe_reads = []
    win_nappes = {}
    for run in runs:
        for (pass_index, event), erased in sorted(run.done.items()):
            origin = setup.origin_of(pass_index, event)
            key = (run.number, pass_index, event)
            bad_words = [(channel, sample) for _, (v, p, e, _), channel, sample in faults.win_records
                         if (v, p, e) == key]
            result = beamform.beamform_event(setups[run.number], echoes[key], origin, setup.events[event][0],
                                             erased, bad_words=bad_words,
                                             masked=run.masks.get((pass_index, event)), same=False)
            values[key] = result
            for number, (nappe, reads) in enumerate(result["dbe"]):
                channel, sample = bad_words[number]
                if nappe is None:
                    raise ValueError(f"no focal point reads channel {channel} sample {sample} in {key}")
                win_dbe_reads.append(reads)
                win_nappes[(key, channel, sample)] = nappe
        log(f"gen: volume {run.number} beamformed")

    # Complete the window records and their fault lines
    for position, key, channel, sample in faults.win_records:
        nappe = win_nappes[(key[:3], channel, sample)]
        word0, word1 = records[position]
        records[position] = (word0, word1[:4] + f"{nappe & 0xFFFF:04x}")
    fault_lines = [with_nappe(line, win_nappes) for line in fault_lines]
    choose_envelope(setup, [result["b"] for result in values.values()], spec)
    voxels = {key: beamform.envelope(setup, result["b"])[0] for key, result in values.items()}

    # Write the expected memory
    mem_lines = []
    volume_bricks = {}
    volume_valid = {}
    for run in runs:
        bricks = {}
        for group in sorted(set(group for group, _ in setup.events)):
            passes = []
            for pass_index in range(setup.passes):
                keys = [(run.number, pass_index, e) for e, entry in enumerate(setup.events)
                        if entry[0] == group and (pass_index, e) in run.done]
                passes.append(voxels[keys[-1]] if keys else None)
            if all(v is not None for v in passes):
                bricks[group] = beamform.compound(setup.operator, setup.passes, passes)
            elif setup.passes == 1 and passes[0] is not None:
                bricks[group] = passes[0]
        mem_lines += volume.memory_lines(setups[run.number], run, bricks)
        volume_bricks[run.number] = bricks
        volume_valid[run.number] = {group: volume.group_valid(setup, run, group) == 1 for group in bricks}
    with open(os.path.join(outdir, "expected_mem.txt"), "w") as handle:
        handle.write("".join(f"{address:08x} {text}\n" for address, text in mem_lines))
    log(f"gen: {len(mem_lines)} memory words expected")
    if scv.enabled(spec):
        scv.write_planes(outdir, setups, runs, volume_bricks, volume_valid, log, spec)

    # Write the host actions
    actions = host_actions(setup, spec, runs, attempts, counters, values, volumes, records,
                           win_dbe=sum(win_dbe_reads), restart=restart, setups=setups, monitor=monitor,
                           overflow_ports=overflow_ports)
    with open(os.path.join(outdir, "host.txt"), "w") as handle:
        handle.write(actions.text())
    with open(os.path.join(outdir, "expected_records.txt"), "w") as handle:
        drained = sweep or spec.get("axi_abort_sweep")
        handle.write("".join(record_line(item) for item in (records if drained else records[:32])))
    with open(os.path.join(outdir, "faults.txt"), "w") as handle:
        handle.write("".join(line + "\n" for line in fault_lines))

    # Write the testbench settings
    frames = setup.samples // 16
    cycles = len(actions.lines) * 8
    if restart:
        cycles += restart["cycles"] * (timing["trig_delay"] + 8 * setup.samples + 2 * setup.lines * 8 + 512)
    for item in attempts:
        cycles += setup.trig_timeout if item.outcome == "trigger lost" else \
            timing["trig_delay"] + 8 * setup.samples + 2 * setup.lines * 8 + 512
    if scv.enabled(spec):
        cycles += scv.stream_cycles(setups, runs, spec)
    config = [
        ("case", name), ("rows", setup.rows), ("cols", setup.cols), ("depth", setup.depth),
        ("channels", setup.n_ch), ("ports", setup.ports), ("volumes", max(volume_numbers) + 1),
        ("samples", setup.samples),
        ("frames", frames), ("passes", setup.passes), ("events", len(setup.events)),
        ("vol_base", f"{setup.vol_base:08x}"), ("vol_stride", f"{setup.vol_stride:08x}"),
        ("vol_ring", setup.vol_ring), ("trig_delay", timing["trig_delay"]),
        ("frame_latency_max", timing["frame_latency_max"]),
        ("link_clk_mhz", timing["link_clk_mhz"]), ("core_clk_mhz", timing["core_clk_mhz"]),
    ]
    if "trig_delay_max" in timing:
        config.append(("trig_delay_max", timing["trig_delay_max"]))
    if drained or "record_window" in spec:
        config.append(("record_window", spec.get("record_window", 3)))
    if spec.get("latency_strict"):
        config.append(("latency_strict", 1))
    config += [(f"link_skew_{port}", int(skew)) for port, skew in enumerate(skews)]
    config += [("axi_backpressure", spec.get("testbench", {}).get("axi_backpressure", 0))]
    for key, value in spec.get("testbench", {}).items():
        if key != "axi_backpressure":
            config.append((key, value))
    if monitor:
        config.append(("hlth_check_allowance", health.check_allowance(setup)))
    if len(records) > 32 and not drained:
        config.append(("records_lost", len(records) - 32))
    config.append(("cycles_estimate", cycles))
    with open(os.path.join(outdir, "config.txt"), "w") as handle:
        handle.write("".join(f"{key}={value}\n" for key, value in config))
    log(f"gen: wrote {outdir}")
    return setup, runs, records


def record_line(item):
    """One line of expected_records.txt."""
    word0, word1 = item
    return f"{word0} {word1} optional\n" if isinstance(item, volume.OptionalRecord) else f"{word0} {word1}\n"


def overrate_lines(setup, overrate, volumes, seed):
    """LINK overrate lines: in every event of every volume, one frame j of every port, with j drawn
    from 1 to SAMPLES / 16 - 3. The link clock is shared, so every port takes the same j."""
    if not overrate:
        return []
    if setup.passes != 1:
        raise ValueError("overrate runs single-pass volumes")
    frames = setup.samples // 16
    if frames < 4:
        raise ValueError(f"overrate needs 4 frames at least, the event has {frames}")
    rng = np.random.default_rng([seed, 11])
    lines = []
    for number in range(volumes):
        for event in range(len(setup.events)):
            frame = int(rng.integers(1, frames - 2))
            lines += [f"LINK {number} 0 {event} 0 {port} {frame} overrate" for port in range(setup.ports)]
    return lines


def stop_lines(setup, stop):
    """LINK stop lines for every port of every attempt of the first volumes."""
    if not stop:
        return []
    return [f"LINK {number} {pass_index} {event} {attempt} {port} {stop['frame']} stop"
            for number in range(stop["volumes"]) for pass_index in range(setup.passes)
            for event in range(len(setup.events)) for attempt in range(3) for port in range(setup.ports)]


def axi_abort_lines(setup, sweep):
    """AXIV lines: one error response in each of the first volumes, later by a delay that grows by
    volume, on a write burst of the events named in turn."""
    if not sweep:
        return []
    if setup.passes != 1:
        raise ValueError("axi_abort_sweep runs single-pass volumes")
    per_event = volume.bursts_per_event(setup, 0)
    if not 0 <= sweep["burst"] < per_event:
        raise ValueError(f"an event writes {per_event} bursts, so burst {sweep['burst']} is not one of them")
    # A later event that starts before the error must end before its first deadline, 256 + SKEW
    # clocks after its trigger, so the delay stays below SKEW and leaves 256 clocks for the burst
    latest = sweep.get("delay_first", 0) + sweep.get("delay_step", 0) * (sweep["volumes"] - 1)
    if latest >= setup.skew:
        raise ValueError(f"an AXI error delayed by {latest} clocks may end a later event after its first deadline")
    lines = []
    for number in range(sweep["volumes"]):
        event = sweep["events"][number % len(sweep["events"])]
        response = ("slverr", "decerr")[number % 2]
        delay = sweep.get("delay_first", 0) + sweep.get("delay_step", 0) * number
        lines.append(f"AXIV {number} {event * per_event + sweep['burst']} {response} {delay}")
    return lines


def drain_actions(setup, actions, volumes):
    """One START for every volume, with the records popped as they come, and the window error counts
    read at the end."""
    regs = host.REG
    actions.write(regs["CTRL"], host.CTRL_START)
    actions.drain_volume(volumes - 1)
    actions.write(regs["CTRL"], host.CTRL_STOP)
    actions.drain_stopped()
    actions.read(regs["STATUS"], volumes << 16, 0xFFFF001F)
    actions.read(regs["WIN_DBE_COUNT"], 0)
    actions.read(regs["WIN_SBE_COUNT"], 0)

    # Give the last record its 64 clocks
    actions.delay(16)
    actions.check_records()
    actions.read(regs["FAULT_STATUS"], 0, 0xFFFF003F)


def watchdog_attempts(setup, faults):
    """Attempts that the event watchdog must end, as {(volume, pass, event, attempt): EVT_TIMEOUT}.

    A port that stops at frame s leaves every slot k >= s to its deadline, (k + 1) x 128 + SKEW
    clocks after the trigger. Nappe n issues only once the slot that holds hi(n) is decided (the
    last slot when hi(n) is past the last sample), and its focal points and those of the later
    nappes take (N - n) L clocks at one per clock, so no last window read comes before the latest
    of these bounds. The watchdog must fire when EVT_TIMEOUT is two clocks or more below it.
    """
    frames = setup.samples // 16
    watchdog = {}
    for number, timeout in sorted(setup.volume_timeouts.items()):
        for pass_index in range(setup.passes):
            for event in range(len(setup.events)):
                lo0 = int(setup.lo0[setup.origin_of(pass_index, event)])
                for attempt in range(3):
                    key = (number, pass_index, event, attempt)
                    stops = {}
                    for port, frame, kind in faults.link.get(key, []):
                        if kind == "stop":
                            stops[port] = min(frame, stops.get(port, frames))
                    if len(stops) != setup.ports or min(stops.values()) == 0:
                        raise ValueError(f"attempt {key} runs under a swept EVT_TIMEOUT, "
                                         "so every port must stop after frame 0")
                    stop = min(stops.values())
                    earliest = 0
                    for nappe in range(setup.nappes):
                        high = lo0 + ((nappe * setup.step) >> 4) + setup.span - 1
                        slot = min(high // 16, frames - 1)
                        if slot >= stop:
                            earliest = max(earliest, (slot + 1) * 128 + setup.skew
                                           + (setup.nappes - nappe) * setup.lines - 1)
                    if timeout > earliest - 2:
                        raise ValueError(f"EVT_TIMEOUT {timeout} of attempt {key} may let the event end, "
                                         f"whose last focal point can issue {earliest} clocks after the trigger")
                    watchdog[key] = timeout
    return watchdog


def sweep_actions(setup, actions, volumes, at_once=False):
    """One volume per START, each with its own EVT_TIMEOUT. The records are popped as they come,
    and the window error counts are read after every volume.

    With at_once, the next EVT_TIMEOUT is written while the volume runs, and the next START
    follows the stop as closely as the host can poll, so the reads of the last attempt may still
    be pending. The counts are then read while the next volume runs.
    """
    regs = host.REG
    for number in range(volumes):
        if not at_once or number == 0:
            actions.write(regs["EVT_TIMEOUT"], setup.volume_timeouts.get(number, setup.evt_timeout))
            actions.write(regs["CTRL"], host.CTRL_START)
        actions.delay(len(setup.events) // 2 + 8)
        if at_once and number + 1 < volumes:
            actions.write(regs["EVT_TIMEOUT"], setup.volume_timeouts.get(number + 1, setup.evt_timeout))
        actions.write(regs["CTRL"], host.CTRL_STOP)
        if at_once and number + 1 < volumes:
            actions.restart_stopped()
            actions.read(regs["STATUS"], (number + 1) << 16, 0xFFFF0000)
            actions.read(regs["VOL_STATUS"], number | (1 << 16), 0x1FFFF)
            actions.read(regs["WIN_DBE_COUNT"], 0)
            actions.read(regs["WIN_SBE_COUNT"], 0)
            continue
        actions.drain_stopped()
        actions.read(regs["STATUS"], (number + 1) << 16, 0xFFFF001F)
        actions.read(regs["VOL_STATUS"], number | (1 << 16), 0x1FFFF)
        actions.read(regs["WIN_DBE_COUNT"], 0)
        actions.read(regs["WIN_SBE_COUNT"], 0)

        # Give the last record of the volume its 64 clocks
        actions.delay(16)
        actions.check_records()
        actions.read(regs["FAULT_STATUS"], 0, 0xFFFF003F)


def with_nappe(line, nappes):
    """A WIN fault line with the nappe of its record appended."""
    words = line.split()
    if not words or words[0] != "WIN":
        return line
    volume_number, pass_index, event, _, channel, sample = (int(w) for w in words[1:7])
    return f"{line} {nappes[((volume_number, pass_index, event), channel, sample)]}"


def host_actions(setup, spec, runs, attempts, counters, values, volumes, records, win_dbe=0, restart=None,
                 setups=None, monitor=None, overflow_ports=()):
    regs = host.REG
    actions = host.HostList()
    options = spec.get("host", {})
    if scv.enabled(spec):
        actions.read(scv.REG["LV_STATUS"], 0)
    if monitor:
        actions.read(health.REG["HMASK"], 0)

    # Identify the build
    actions.read(regs["ID"], host.ID_VALUE)
    actions.read(regs["BUILD"], setup.cols | (setup.rows << 8) | (setup.depth << 16))
    actions.write_error(regs["ID"], 0)

    # Load the tables and the shadow set
    actions.load_tables(setup)
    actions.read(regs["TBL_VALID"], 0xFF, 0xFF)
    actions.shadow(setup)
    if scv.enabled(spec):
        for offset, value in setup.view.writes():
            actions.write(offset, value)
    if monitor:
        health.setup_actions(actions, monitor.settings)

    # Start the rejected configurations first, with only the case's event table entries loaded
    if spec.get("rejects_first"):
        if restart:
            raise ValueError("rejects_first cannot be combined with table_dbe")
        early = []
        for change in spec.get("rejects", []):
            reject_actions(setup, actions, early, change, fill=False, volumes_done=0,
                           exact=spec.get("exact_check_time", False))
            actions.read(regs["FAULT_STATUS"], len(early), 0xFFFF003F)
            actions.read(regs["TBL_SBE_COUNT"], 0)
            actions.read(regs["IRQ_STATUS"], 0, 1 << 4)
        records[:0] = early

    # Run into an event entry corrupted while the volume runs, then reload and run the rest
    if spec.get("table_dbe_fetch"):
        fetch_fault_actions(setup, actions, records, spec["table_dbe_fetch"], volumes)
        return actions

    # Run the EVT_TIMEOUT sweep
    if setup.volume_timeouts:
        if scv.enabled(spec) or monitor or restart or spec.get("rejects") or win_dbe:
            raise ValueError("an EVT_TIMEOUT sweep runs without live view, health, table faults, "
                             "rejects or window faults")
        sweep_actions(setup, actions, volumes, at_once=spec.get("restart_at_once", False))
        return actions

    # Run the AXI abort sweep
    if spec.get("axi_abort_sweep"):
        if scv.enabled(spec) or monitor or restart or spec.get("rejects") or win_dbe:
            raise ValueError("an AXI abort sweep runs without live view, health, table faults, "
                             "rejects or window faults")
        drain_actions(setup, actions, volumes)
        return actions

    # Run the volumes
    if scv.enabled(spec) or (monitor and monitor.settings.clear_after is not None):
        between = {}
        if monitor and monitor.settings.clear_after is not None:
            between[monitor.settings.clear_after] = lambda: health.clear_actions(
                actions, monitor, spec.get("health", {}).get("clear_one", []))
        scv.run_actions(actions, setups, spec, volumes, between, runs)
    else:
        actions.write(regs["CTRL"], host.CTRL_START)
        actions.wait_volume(volumes - 1)
        if options.get("running_checks", False):
            actions.write_error(regs["TBL_SEL"], 0)
            actions.write_error(regs["TBL_DATA"], 0)
        actions.write(regs["CTRL"], host.CTRL_STOP)
        actions.wait_stopped()
    aborted = any(run.aborted for run in runs if run.number < volumes)
    if aborted:
        actions.read(regs["STATUS"], 0, 0x1F)
    else:
        actions.read(regs["STATUS"], volumes << 16, 0xFFFF001F)
        actions.read(regs["VOL_STATUS"], (volumes - 1) | (1 << 16), 0x1FFFF)

    # Read the counters that the specification fixes
    deterministic = not aborted and all(item.outcome in ("done", "trigger lost") for item in attempts)
    if deterministic:
        empty = sum(int(result["empty"].sum()) for key, result in values.items() if key[0] < volumes)
        actions.read(regs["EMPTY_COUNT"], empty)

    actions.read(regs["TBL_SBE_COUNT"], 0)
    actions.read(regs["WIN_SBE_COUNT"], 0)
    actions.read(regs["WIN_DBE_COUNT"], win_dbe)

    # Read the link counters when every frame has a known outcome. A failed attempt ends at the
    # deadline of frame 0 with nothing sent, and an abort may come only once every slot of its
    # event is decided.
    settled = all(item.outcome in ("done", "trigger lost", "ports lost") for item in attempts) and \
        all(run.frames_settled for run in runs if run.number < volumes)
    if settled:
        # Wait out the frames that come after the last event's last window read, which the ports
        # still count up to their deadlines. A host read takes two clocks at least.
        shallowest = min(health.hi_last(item) for item in (setups or [setup]))
        decided = 16 * ((min(shallowest, setup.samples - 1) + 1) // 16)
        watched = regs["FAULT_STATUS"] if spec.get("latency_strict") else regs["STATUS"]
        actions.delay((8 * (setup.samples - decided) + setup.skew + 256) // 2, watched)
        for port, count in enumerate(counters):
            actions.write(regs["LINK_SEL"], port)
            actions.read(regs["LINK_GOOD"], count.good)
            actions.read(regs["LINK_DROPPED"], count.dropped)
            actions.read(regs["LINK_LATE"], count.late)
            actions.read(regs["LINK_ERASED"], count.erased)
            if port in overflow_ports:
                actions.read(regs["LINK_FIFO_HWM"], volume.PORT_FIFO_WORDS)

    if monitor:
        monitor.final_reads(actions, spec.get("health", {}).get("read_elements", []))

    # Start configurations that the checks reject
    if not spec.get("rejects_first"):
        for change in spec.get("rejects", []):
            reject_actions(setup, actions, records, change, exact=spec.get("exact_check_time", False))

    # Drain the fault queue
    queued = min(len(records), 32)
    lost = max(len(records) - 32, 0)
    actions.read(regs["FAULT_STATUS"], queued | (lost << 16), 0xFFFF003F)
    if lost:
        actions.read(regs["IRQ_STATUS"], 1 << 3, 1 << 3)
        actions.read(regs["REC_LOST_TOTAL"], lost)
    actions.check_records()
    actions.read(regs["FAULT_STATUS"], lost << 16, 0xFFFF003F)

    # Clear the lost count, which leaves the total
    if lost and not restart:
        actions.write(regs["FAULT_POP"], 2)
        actions.read(regs["FAULT_STATUS"], 0, 0xFFFF003F)
        actions.read(regs["REC_LOST_TOTAL"], lost)
    if restart:
        table_restart(setup, actions, records, restart)
    return actions


CHECK_NAMES = {"issue": fixed.CE_ISSUE, "window": fixed.CE_WINDOW, "zones": fixed.CE_ZONES,
               "tables": fixed.CE_TABLES, "range": fixed.CE_RANGE}


def reject_overrides(setup, change):
    """Register values of a rejected START, from offsets to step, span and skew and from named registers."""
    overrides = {}
    for key in ("step", "span", "skew"):
        if key in change:
            overrides[key.upper()] = getattr(setup, key) + change[key]
    overrides.update(change.get("registers", {}))
    return overrides


def reject_actions(setup, actions, records, change, fill=True, volumes_done=None, exact=False):
    """Write one configuration, START it, expect the config record of the model and restore the setup.

    Without fill, the event table keeps only the entries that the case loads. The checks must then
    read no entry past them, which holds only when they read no table. volumes_done, when given, is
    the volume count that STATUS must still show. With exact, the configuration is started twice,
    and STATUS is read in the last clock of the check time T and in clock T.
    """
    regs = host.REG
    overrides = reject_overrides(setup, change)
    table = change.get("table")
    tables_valid = 0xFF & ~(1 << table) if table is not None else 0xFF
    detail = geometry.check_config(setup, tables_valid=tables_valid, overrides=overrides)
    if not detail:
        raise ValueError(f"reject {change} passes the checks")
    if "expect" in change:
        expected = sum(CHECK_NAMES[check] for check in change["expect"])
        if detail != expected:
            raise ValueError(f"reject {change} fails the checks {detail:#x}, not {expected:#x}")
    fields = geometry.working_fields(setup, overrides)
    read = geometry.tables_read(setup, fields, tables_valid)
    clocks = geometry.check_clocks(setup, fields, tables_valid)
    log(f"gen: reject {change}, detail {detail:#x}, tables {'read' if read else 'not read'}, "
        f"checks of {clocks} clocks")

    # Fill the event table past EVENTS with copies of the last entry. The checks read EVENTS entries, and a
    # word that was never loaded can hold a double-bit error, which would stop the engine on a table fault.
    if fill and read and fields["events"] > len(setup.events):
        words = host.table_words(setup)[geometry.TABLE_EVENT]
        actions.load_table(geometry.TABLE_EVENT, words + [words[-1]] * (256 - len(words)))
        actions.read(regs["TBL_VALID"], 0xFF, 0xFF)

    # Write the failing values and start
    for name, value in overrides.items():
        actions.write(regs[name], value)
    if table is not None:
        actions.write(regs["TBL_SEL"], table)
        actions.read(regs["TBL_VALID"], tables_valid, 0xFF)
    if volumes_done is None:
        ended, ended_mask = 1 << 2, 0x1F
    else:
        ended, ended_mask = (volumes_done << 16) | (1 << 2), 0xFFFF001F

    # Start once and read STATUS in clock T - 1, where only running is fixed, then start again and
    # read it in clock T, where running is clear and the config error set. A read samples STATUS in
    # the clock after its address is taken.
    if exact:
        for sampled, value, mask in ((clocks - 1, 1, 0x1), (clocks, 1 << 2, 0x5)):
            actions.write(regs["CTRL"], host.CTRL_START)
            actions.read_at(regs["STATUS"], value, mask, sampled - 1)
            actions.read(regs["STATUS"], ended, ended_mask)
            records.append(volume.record(fixed.FT_CONFIG, None, 0, None, None, detail))
            actions.delay(16)

    else:
        # Read STATUS while long checks run and as soon as the checks must have ended. A read takes
        # four clocks at least, three to its data and one to the next address, so these reads cover
        # the check time. With running, the engine must show running for T / 16 reads, of 16 clocks
        # at most each.
        actions.write(regs["CTRL"], host.CTRL_START)
        reads = -(-clocks // 4)
        held = clocks // 16 if change.get("running") else int(clocks >= 64)
        for _ in range(held):
            actions.read(regs["STATUS"], 1, 0x1)
        actions.delay(reads - held)
        actions.read(regs["STATUS"], ended, ended_mask)
        records.append(volume.record(fixed.FT_CONFIG, None, 0, None, None, detail))

        # Give the record its 64 clocks to reach the queue
        actions.delay(16)

    # Restore the working values
    shadow = dict(host.shadow_values(setup))
    for name in overrides:
        actions.write(regs[name], shadow[regs[name]])
    if table is not None:
        actions.load_table(table, host.table_words(setup)[table])
        actions.read(regs["TBL_VALID"], 0xFF, 0xFF)


def generate_rejected(setup, spec, name, outdir, detail, timing):
    """A case whose own configuration fails the checks: one START, one config record, no volume."""
    if not detail:
        raise ValueError("the case is marked rejected_at_start, but its configuration passes the checks")
    if "expect" in spec and detail != sum(CHECK_NAMES[check] for check in spec["expect"]):
        raise ValueError(f"the case configuration fails the checks {detail:#x}, not those of expect")
    log(f"gen: {setup.rows}x{setup.cols}, D {setup.depth}, L {setup.lines}, N {setup.nappes}, "
        f"samples {setup.samples}, step {setup.step / 16:g}, span {setup.span}, rejected with detail {detail:#x}")
    regs = host.REG
    actions = host.HostList()
    records = [volume.record(fixed.FT_CONFIG, None, 0, None, None, detail)]

    # Load, start and expect the record
    actions.read(regs["ID"], host.ID_VALUE)
    actions.read(regs["BUILD"], setup.cols | (setup.rows << 8) | (setup.depth << 16))
    actions.load_tables(setup)
    actions.read(regs["TBL_VALID"], 0xFF, 0xFF)
    actions.shadow(setup)
    actions.write(regs["CTRL"], host.CTRL_START)
    actions.delay(32 + geometry.check_clocks(setup, geometry.working_fields(setup)) // 2)
    actions.read(regs["STATUS"], 1 << 2, 0xFFFF001F)
    actions.wait_stopped()
    actions.read(regs["FAULT_STATUS"], 1, 0xFFFF003F)
    actions.check_records()
    actions.read(regs["FAULT_STATUS"], 0, 0xFFFF003F)

    # Write the case files
    with open(os.path.join(outdir, "host.txt"), "w") as handle:
        handle.write(actions.text())
    with open(os.path.join(outdir, "expected_records.txt"), "w") as handle:
        handle.write("".join(f"{word0} {word1}\n" for word0, word1 in records))
    for empty in ("expected_mem.txt", "faults.txt"):
        open(os.path.join(outdir, empty), "w").close()
    config = [
        ("case", name), ("rows", setup.rows), ("cols", setup.cols), ("depth", setup.depth),
        ("channels", setup.n_ch), ("ports", setup.ports), ("volumes", 0), ("samples", setup.samples),
        ("frames", setup.samples // 16), ("passes", setup.passes), ("events", len(setup.events)),
        ("vol_base", f"{setup.vol_base:08x}"), ("vol_stride", f"{setup.vol_stride:08x}"),
        ("vol_ring", setup.vol_ring), ("trig_delay", timing["trig_delay"]),
        ("frame_latency_max", timing["frame_latency_max"]),
        ("link_clk_mhz", timing["link_clk_mhz"]), ("core_clk_mhz", timing["core_clk_mhz"]),
    ]
    config += [(f"link_skew_{port}", 0) for port in range(setup.ports)]
    config += [("axi_backpressure", 0), ("cycles_estimate", len(actions.lines) * 8)]
    with open(os.path.join(outdir, "config.txt"), "w") as handle:
        handle.write("".join(f"{key}={value}\n" for key, value in config))
    log(f"gen: wrote {outdir}")
    return setup, [], records


def check_fetch_fault(setup, spec, fault):
    """The corrupted entry must name, with data bits 1:0 inverted, the planted group word, which no event uses."""
    entry = fault["entry"]
    group_word = fault["group_word"]
    used = {group for group, _ in setup.events}
    if spec.get("table_dbe") or setup.passes != 1 or spec.get("faults") or scv.enabled(spec):
        raise ValueError("table_dbe_fetch runs alone, in a single-pass case without faults or live view")
    if spec.get("volumes", 2) < 2 or not 1 <= entry < len(setup.events):
        raise ValueError("table_dbe_fetch needs two volumes and an entry after the first event")
    if setup.events[entry][0] ^ 3 != group_word or group_word in used or group_word > 255:
        raise ValueError(f"event entry {entry} with bits 1:0 inverted does not name the unused group "
                         f"word {group_word}")


def stop_at_fetch(run, attempts, entry):
    """Volume 0 ends at the fetch of the corrupted entry; the events from it on never start."""
    run.aborted = True
    run.abort_at_fetch = True
    run.abort_event = (0, entry)
    run.abort_burst = 0
    run.done = {key: erased for key, erased in run.done.items() if key < (0, entry)}
    return [item for item in attempts if item.volume != run.number or item.event < entry]


def fetch_fault_actions(setup, actions, records, fault, volumes):
    """Corrupt an event entry once volume 0 runs, expect one table record and the stop, reload and
    run volumes 1 and up.

    The planted group word is what the corrupted entry names. Reading it would give a second
    table record, and the testbench flags any read of it.
    """
    regs = host.REG
    entry = fault["entry"]
    group_words = host.table_words(setup)[geometry.TABLE_GROUP]
    event_words = host.table_words(setup)[geometry.TABLE_EVENT]
    planted = group_words + [group_words[-1]] * (fault["group_word"] + 1 - len(group_words))

    # Plant the group word and arm the event entry
    actions.plant_table(geometry.TABLE_GROUP, fault["group_word"])
    actions.load_table(geometry.TABLE_GROUP, planted)
    actions.inject_fetch(geometry.TABLE_EVENT, entry)
    actions.load_table(geometry.TABLE_EVENT, event_words)
    actions.read(regs["TBL_VALID"], 0xFF, 0xFF)
    actions.write(regs["IRQ_ENABLE"], 1 << 4)
    actions.irq(0)

    # Run into the error. The aborted header counts as a volume.
    actions.write(regs["CTRL"], host.CTRL_START)
    actions.wait_volume(1)
    actions.wait_stopped()
    actions.delay(32)
    actions.read(regs["STATUS"], (1 << 16) | (1 << 3), 0xFFFF001F)
    actions.read(regs["VOL_STATUS"], 0, 0x1FFFF)
    actions.read(regs["IRQ_STATUS"], 1 << 4, 1 << 4)
    actions.irq(1)
    actions.read(regs["TBL_SBE_COUNT"], 0)
    records.append(volume.record(fixed.FT_TBL_DBE, None, geometry.TABLE_EVENT, None, None, entry))
    actions.read(regs["FAULT_STATUS"], 1, 0xFFFF003F)
    actions.check_records()

    # Reload the event table, clear the interrupt and run one volume per START
    actions.load_table(geometry.TABLE_EVENT, event_words)
    actions.read(regs["TBL_VALID"], 0xFF, 0xFF)
    actions.write(regs["IRQ_STATUS"], 1 << 4)
    actions.read(regs["IRQ_STATUS"], 0, 1 << 4)
    actions.irq(0)
    for number in range(1, volumes):
        actions.write(regs["CTRL"], host.CTRL_START)
        actions.delay(len(setup.events) // 2 + 8)
        actions.write(regs["CTRL"], host.CTRL_STOP)
        actions.wait_stopped()
        actions.read(regs["STATUS"], (number + 1) << 16, 0xFFFF001F)
        actions.read(regs["VOL_STATUS"], number | (1 << 16), 0x1FFFF)
    actions.read(regs["TBL_SBE_COUNT"], 0)
    actions.read(regs["WIN_DBE_COUNT"], 0)
    actions.read(regs["FAULT_STATUS"], 0, 0xFFFF003F)
    actions.check_records()


def table_restart(setup, actions, records, restart):
    """Corrupt one table word on a reload, run into the error, reload and run two volumes."""
    regs = host.REG
    table = restart["table"]
    words = host.table_words(setup)[table]
    lost = max(len(records) - 32, 0) << 16

    # Run into the error
    actions.inject_table(table, restart["word"])
    actions.load_table(table, words)
    actions.read(regs["TBL_VALID"], 0xFF, 0xFF)
    actions.write(regs["CTRL"], host.CTRL_START)
    actions.wait_stopped()
    actions.read(regs["STATUS"], 1 << 3, 0x1F)
    actions.read(regs["IRQ_STATUS"], 1 << 4, 1 << 4)
    records.append(volume.record(fixed.FT_TBL_DBE, None, table, None, None, restart["word"]))
    actions.read(regs["FAULT_STATUS"], 1 | lost, 0xFFFF003F)
    actions.check_records()

    # Reload the table and start again
    actions.load_table(table, words)
    actions.read(regs["TBL_VALID"], 0xFF, 0xFF)
    actions.write(regs["IRQ_STATUS"], 1 << 4)
    actions.write(regs["CTRL"], host.CTRL_START)
    actions.wait_volume(restart["first"] + 1)
    actions.write(regs["CTRL"], host.CTRL_STOP)
    actions.wait_stopped()
    actions.read(regs["STATUS"], (restart["first"] + 2) << 16, 0xFFFF001F)
    actions.read(regs["VOL_STATUS"], (restart["first"] + 1) | (1 << 16), 0x1FFFF)
    actions.read(regs["FAULT_STATUS"], lost, 0xFFFF003F)
