# Channel health statistics, checks and mask

import numpy as np

from . import volume

FT_HEALTH = 0x50
UNIT_HEALTH = 7
RECORD_BUFFER = 4

REG = {
    "HLTH_CTRL": 0x080, "HLTH_CLEAR": 0x084, "HLTH_STATUS": 0x088, "HLTH_LOST": 0x08C,
    "HLTH_SEL": 0x090, "HLTH_SUM": 0x094, "HLTH_ENERGY": 0x098, "HLTH_SAT": 0x09C,
    "HLTH_STUCK": 0x0A0, "HLTH_EVENT": 0x0A4,
    "HLTH_WINDOW": 0x158, "HLTH_START": 0x15C, "HLTH_MEAN_MAX": 0x160, "HLTH_ENERGY_MIN": 0x164,
    "HLTH_ENERGY_MAX": 0x168, "HLTH_SAT_MAX": 0x16C, "HLTH_STUCK_CHECK": 0x170,
    "HMASK": 0x280,
}

DEFAULTS = {"window": 6, "start": 0, "mean_max": 32, "energy_min": 4, "energy_max": 2000, "sat_max": 0,
            "stuck_check": 0x3FFF, "enable": 1}


def enabled(spec):
    return "health" in spec


class Settings:
    """Health registers of a case."""

    def __init__(self, spec):
        values = dict(DEFAULTS, **spec.get("health", {}))
        self.window = values["window"]
        self.start = values["start"]
        self.mean_max = values["mean_max"]
        self.energy_min = values["energy_min"]
        self.energy_max = values["energy_max"]
        self.sat_max = values["sat_max"]
        self.stuck_check = values["stuck_check"]
        self.enable = values["enable"]
        self.clear_after = values.get("clear_after")

    @property
    def k(self):
        return min(max(self.window & 15, 4), 13)

    @property
    def first(self):
        return self.start & 0x1FF0

    @property
    def slots(self):
        first = self.first // 16
        return first, first + (1 << (self.k - 4))

    def shadow_writes(self):
        return [(REG["HLTH_WINDOW"], self.window), (REG["HLTH_START"], self.start),
                (REG["HLTH_MEAN_MAX"], self.mean_max), (REG["HLTH_ENERGY_MIN"], self.energy_min),
                (REG["HLTH_ENERGY_MAX"], self.energy_max), (REG["HLTH_SAT_MAX"], self.sat_max),
                (REG["HLTH_STUCK_CHECK"], self.stuck_check)]


def inject(spec, samples, number, pass_index, event):
    """Apply the channel faults of a case to the samples of one event."""
    faults = spec.get("channel_faults", [])
    if not faults:
        return samples
    samples = samples.copy()
    for fault in faults:
        when = (number, pass_index, event)
        if "from" in fault and when < tuple(fault["from"]):
            continue
        if "until" in fault and when > tuple(fault["until"]):
            continue
        if "events" in fault and list(when) not in fault["events"]:
            continue
        if "element" in fault:
            element = fault["element"]
            column = samples[:, element]
            if "constant" in fault:
                column[:] = fault["constant"]
            if "stuck_bit" in fault:
                bit = fault["stuck_bit"]
                raw = column & 0x3FFF
                raw = raw | (1 << bit) if fault.get("value", 1) else raw & ~(1 << bit)
                column[:] = np.where(raw >= 1 << 13, raw - (1 << 14), raw)
        if "saturate_frames" in fault:
            port = fault["port"]
            for frame in fault["saturate_frames"]:
                block = samples[16 * frame:16 * frame + 16, 64 * port:64 * port + 64]
                block[:] = 8191
                block[1::2, :] = -8192
    return samples


def statistics(window):
    """S, E, C, Z and O of every channel over the samples (sample, channel) of a window."""
    raw = window & 0x3FFF
    top = window >> 6
    total = window.sum(axis=0)
    energy = (top * top).sum(axis=0)
    saturated = ((window == 8191) | (window == -8192)).sum(axis=0)
    ones = np.bitwise_or.reduce(raw, axis=0)
    zeros_all = ~ones & 0x3FFF
    ones_all = np.bitwise_and.reduce(raw, axis=0)
    return {"sum": total, "energy": energy, "sat": saturated, "stuck0": zeros_all, "stuck1": ones_all}


def reasons(settings, stats):
    """Failed-reason bits of every channel."""
    scale = settings.k - 4
    bits = np.zeros(stats["sum"].shape, dtype=np.int64)
    bits |= (np.abs(stats["sum"]) > (settings.mean_max << scale)).astype(np.int64) << 0
    bits |= (stats["energy"] < (settings.energy_min << scale)).astype(np.int64) << 1
    bits |= (stats["energy"] > (settings.energy_max << scale)).astype(np.int64) << 2
    bits |= (stats["sat"] > settings.sat_max).astype(np.int64) << 3
    bits |= ((stats["stuck0"] & settings.stuck_check) != 0).astype(np.int64) << 4
    bits |= ((stats["stuck1"] & settings.stuck_check) != 0).astype(np.int64) << 5
    return bits


class Monitor:
    """Checks of every completed event and the mask each attempt sees."""

    def __init__(self, setup, spec, echoes, log):
        self.setup = setup
        self.settings = Settings(spec)
        self.echoes = echoes
        self.log = log
        self.mask = np.zeros(setup.n_ch, dtype=bool)
        self.visible = self.mask.copy()
        self.before_clear = None
        self.last = None
        first, last = self.settings.slots
        limit = hi_last(setup) + 1
        if 16 * last > 16 * (limit // 16) or 16 * last > setup.samples:
            raise ValueError(f"the health window ends at {16 * last}, past the last slot verified before "
                             f"the event ends ({16 * (limit // 16)})")

    def attempt_mask(self, number):
        """Mask in effect for an attempt of a volume, after any clear before it."""
        clear = self.settings.clear_after
        if clear is not None and number > clear and self.before_clear is None:
            self.before_clear = self.visible.copy()
            self.mask[:] = False
        self.visible = self.mask.copy()
        return self.visible.copy()

    def check(self, number, pass_index, event, event_id, erased):
        """Check one completed event; returns its records."""
        setup = self.setup
        first, last = self.settings.slots
        samples = self.echoes[(number, pass_index, event)]
        window = samples[16 * first:16 * last]
        stats = statistics(window)
        clean = np.zeros(setup.ports, dtype=bool)
        for port in range(setup.ports):
            clean[port] = (last <= erased.shape[1] and not erased[port, first:last].any()
                           and int(erased[port, :first].sum()) < 64)
        failed = reasons(self.settings, stats)
        checked = np.repeat(clean, 64) & bool(self.settings.enable & 1)
        failing = np.flatnonzero(checked & (failed != 0))
        records = [volume.record(FT_HEALTH, UNIT_HEALTH, int(element), event_id, number, int(failed[element]))
                   for element in failing]
        if len(failing) > RECORD_BUFFER:
            raise ValueError(f"{len(failing)} channels fail one check; the cases keep it within {RECORD_BUFFER}")
        self.mask[failing] = True
        self.last = {"event_id": event_id, "clean": clean, "failing": len(failing), "stats": stats}
        if len(failing) or not clean.all():
            self.log(f"gen: health check of volume {number} pass {pass_index} event {event}: clean ports "
                     f"{list(np.flatnonzero(clean))}, failing {[(int(e), int(failed[e])) for e in failing]}")
        return records

    def final_reads(self, actions, elements):
        """Register reads after the run."""
        mask_words = self.setup.n_ch // 32
        for word in range(mask_words):
            bits = sum(int(self.visible[32 * word + bit]) << bit for bit in range(32))
            actions.read(REG["HMASK"] + 4 * word, bits)
        actions.read(REG["HLTH_LOST"], 0, 0xFFFF)
        if self.last is None:
            return
        clean_bits = sum(int(flag) << port for port, flag in enumerate(self.last["clean"]))
        actions.read(REG["HLTH_EVENT"], self.last["event_id"], 0xFF)
        actions.read(REG["HLTH_STATUS"], clean_bits | (self.last["failing"] << 16), 0x87FFFFFF)
        stats = self.last["stats"]
        for element in elements:
            if not self.last["clean"][element // 64]:
                continue
            actions.write(REG["HLTH_SEL"], element)
            actions.delay(10)
            actions.read(REG["HLTH_STATUS"], 0, 0x80000000)
            actions.read(REG["HLTH_SUM"], int(stats["sum"][element]) & 0xFFFFFFFF)
            actions.read(REG["HLTH_ENERGY"], int(stats["energy"][element]), 0x0FFFFFFF)
            actions.read(REG["HLTH_SAT"], int(stats["sat"][element]), 0x3FFF)
            actions.read(REG["HLTH_STUCK"], int(stats["stuck0"][element]) | (int(stats["stuck1"][element]) << 16),
                         0x3FFF3FFF)


def hi_last(setup):
    """Smallest hi(N - 1) over the origins in use."""
    used = sorted({setup.origin_of(p, e) for p in range(setup.passes) for e in range(len(setup.events))})
    return min(int(setup.lo(origin)[-1]) + setup.span - 1 for origin in used)


def check_allowance(setup):
    """Clocks from the last trailer to the latest end of the check.

    The focal points of the nappes that wait for the last slot issue after it, one per clock, and a
    pipeline margin of 64 clocks to their window reads is assumed, then the 96 clocks of the check.
    """
    waiting = 0
    for origin in {setup.origin_of(p, e) for p in range(setup.passes) for e in range(len(setup.events))}:
        hi = setup.lo(origin) + setup.span - 1
        waiting = max(waiting, int(np.count_nonzero(hi >= setup.samples - 16)))
    return waiting * setup.lines + 64 + 96


def clear_actions(actions, monitor, elements):
    """Clear one channel by HMASK and the rest with HLTH_CLEAR, reading the mask between."""
    words = monitor.setup.n_ch // 32
    remaining = monitor.before_clear.copy()
    for word in range(words):
        bits = sum(int(remaining[32 * word + bit]) << bit for bit in range(32))
        actions.read(REG["HMASK"] + 4 * word, bits)
    if len(elements):
        first = elements[0]
        actions.write(REG["HMASK"] + 4 * (first // 32), 1 << (first % 32))
        remaining[first] = False
        for word in range(words):
            bits = sum(int(remaining[32 * word + bit]) << bit for bit in range(32))
            actions.read(REG["HMASK"] + 4 * word, bits)
    actions.write(REG["HLTH_CLEAR"], 1)
    for word in range(words):
        actions.read(REG["HMASK"] + 4 * word, 0)


def setup_actions(actions, settings):
    for offset, value in settings.shadow_writes():
        actions.write(offset, value)
    actions.write(REG["HLTH_CTRL"], settings.enable)

