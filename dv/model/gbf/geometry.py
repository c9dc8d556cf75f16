# Geometry, tables and configuration

import math
from dataclasses import dataclass, field

import numpy as np

from . import fixed, host

SOUND_SPEED = 1540.0
SAMPLE_RATE = 40e6
CENTER_FREQ = 3.5e6
SAMPLE_MM = SOUND_SPEED / SAMPLE_RATE * 1e3

MODES = {"siri": 0, "zone": 1, "compound": 2}
OPERATORS = {"avg": 0, "max": 1, "min": 2}
ZONE_GRIDS = {2: 0, 4: 1, 8: 2}
TABLE_GROUP = 6
TABLE_EVENT = 7


def mm(value):
    """Distance in millimetres to samples."""
    return value / SAMPLE_MM


@dataclass
class Setup:
    """Build, geometry, tables and working registers of one configuration."""
    rows: int
    cols: int
    depth: int
    pitch: float = 0.5 * SOUND_SPEED / CENTER_FREQ / (SOUND_SPEED / SAMPLE_RATE)
    mode: int = 0
    operator: int = 0
    zone_grid: int = 2
    passes: int = 1
    az_rad: np.ndarray = None
    el_rad: np.ndarray = None
    origin_pos: np.ndarray = None
    origin_start: np.ndarray = None
    groups: list = field(default_factory=list)
    events: list = field(default_factory=list)
    lines: int = 16
    nappes: int = 16
    samples: int = 256
    step: int = 32
    span: int = 256
    r0: int = 16
    dr: int = 16
    fnum: int = 32
    skew: int = 96
    env_shift: int = 0
    log_gain: int = 13108
    log_offset: int = 0
    fir_i: np.ndarray = None
    fir_q: np.ndarray = None
    apod: np.ndarray = None
    tgc: np.ndarray = None
    chmask: np.ndarray = None
    lo0: np.ndarray = None
    vol_base: int = 0x00100000
    vol_stride: int = 0x00100000
    vol_ring: int = 4
    trig_timeout: int = 4000
    evt_timeout: int = 1 << 20

    # Build constants
    @property
    def n_ch(self):
        return self.rows * self.cols

    @property
    def ports(self):
        return self.n_ch // 64

    @property
    def qcols(self):
        return (self.cols + 1) // 2

    @property
    def qrows(self):
        return (self.rows + 1) // 2

    @property
    def quad(self):
        return self.qcols * self.qrows

    @property
    def pitch_reg(self):
        return int(round(self.pitch * 4096))

    @property
    def grid(self):
        return len(self.az_rad), len(self.el_rad)

    # Angle tables in Q1.14
    @property
    def az_table(self):
        return (np.round(np.sin(self.az_rad) * 16384).astype(np.int64),
                np.round(np.cos(self.az_rad) * 16384).astype(np.int64))

    @property
    def el_table(self):
        return (np.round(np.sin(self.el_rad) * 16384).astype(np.int64),
                np.round(np.cos(self.el_rad) * 16384).astype(np.int64))

    # Origin registers in Q13.4
    @property
    def origin_regs(self):
        pos = np.round(self.origin_pos * 16).astype(np.int64)
        start = np.round(self.origin_start * 16).astype(np.int64)
        return pos, start

    @property
    def radius(self):
        """Nappe radii, Q12.4."""
        return self.r0 + np.arange(self.nappes, dtype=np.int64) * self.dr

    def lo(self, origin):
        return int(self.lo0[origin]) + ((np.arange(self.nappes, dtype=np.int64) * self.step) >> 4)

    def brick(self):
        return (self.lines * self.nappes + 255) // 256 * 256

    def origin_of(self, pass_index, event_index):
        if self.mode == MODES["compound"]:
            return pass_index
        if self.mode == MODES["zone"]:
            return self.events[event_index][1]
        return 0

    def line_angles(self, group):
        """Azimuth and elevation indices of the lines of a group in issue order."""
        az0, el0, width, height = self.groups[group]
        line = np.arange(width * height)
        return az0 + line % width, el0 + line // width

    @property
    def ref_table(self):
        """REF[n][q], unsigned Q12.4, from the exact element positions."""
        qi = np.arange(self.quad) % self.qcols
        qj = np.arange(self.quad) // self.qcols
        x = (2 * qi + 1) / 2 * self.pitch if self.cols > 1 else 0 * qi
        y = (2 * qj + 1) / 2 * self.pitch if self.rows > 1 else 0 * qj
        radius = self.radius / 16.0
        dist = np.sqrt(radius[:, None] ** 2 + (x ** 2 + y ** 2)[None, :])
        return np.minimum(np.floor(16 * dist + 0.5), 65535).astype(np.int64)


@dataclass
class Elements:
    column: np.ndarray
    row: np.ndarray
    cx: np.ndarray
    cy: np.ndarray
    quad: np.ndarray
    qi: np.ndarray
    qj: np.ndarray
    port: np.ndarray
    x: np.ndarray
    y: np.ndarray


def elements(setup):
    index = np.arange(setup.n_ch)
    column = index % setup.cols
    row = index // setup.cols
    cx = 2 * column - (setup.cols - 1)
    cy = 2 * row - (setup.rows - 1)
    half_cols = setup.cols // 2
    qi = np.where(column >= half_cols, column - half_cols, half_cols - 1 - column)
    if setup.rows > 1:
        half_rows = setup.rows // 2
        qj = np.where(row >= half_rows, row - half_rows, half_rows - 1 - row)
    else:
        qj = np.zeros_like(row)
    return Elements(column=column, row=row, cx=cx, cy=cy, quad=qj * setup.qcols + qi, qi=qi, qj=qj,
                    port=index // 64, x=cx / 2 * setup.pitch, y=cy / 2 * setup.pitch)


# Table builders
def sector_angles(count, half_deg):
    if count == 1:
        return np.zeros(1)
    return np.radians(half_deg) * (2 * np.arange(count) - (count - 1)) / (count - 1)


def hann_apod(rows, cols):
    weight_x = np.hanning(cols + 2)[1:-1]
    weight_y = np.hanning(rows + 2)[1:-1] if rows > 1 else np.ones(1)
    weight = np.outer(weight_y, weight_x).reshape(-1)
    return np.round(weight / weight.max() * 65535).astype(np.int64)


def tgc_table(db_per_cm, base=1.0):
    depth_cm = (16 * np.arange(512) + 8) / 2 * SAMPLE_MM / 10
    gain = base * 10 ** (db_per_cm * depth_cm / 20)
    return np.clip(np.round(gain * 4096), 0, 65535).astype(np.int64)


def diverging_origin(setup, az_deg=0.0, el_deg=0.0, opening_deg=None):
    """Virtual source behind the array, steered toward (az, el); returns (pos, start)."""
    half_width = max(setup.cols, setup.rows) / 2 * setup.pitch
    opening = opening_deg if opening_deg is not None else 36.5
    distance = half_width / math.tan(math.radians(max(opening, 1.0)))
    theta = math.radians(az_deg)
    phi = math.radians(el_deg)
    direction = np.array([math.sin(theta), math.cos(theta) * math.sin(phi), math.cos(theta) * math.cos(phi)])
    return -distance * direction, distance


def tile_groups(grid_az, grid_el, width, height):
    groups = []
    for el0 in range(0, grid_el, height):
        for az0 in range(0, grid_az, width):
            groups.append((az0, el0, width, height))
    return groups


def fir_taps(setup, window_len=8):
    """Complex demodulator taps along the nappes, folded with a Hann window."""
    cycles = CENTER_FREQ / SAMPLE_RATE * 2 * setup.dr / 16.0
    freq = cycles - math.floor(cycles)
    window = np.hanning(window_len + 2)[1:-1]
    window = 2 * window / window.sum()
    offset = 4 - np.arange(8)
    tap_i = window * np.cos(2 * np.pi * freq * offset)
    tap_q = -window * np.sin(2 * np.pi * freq * offset)
    return (np.round(tap_i * 32768).astype(np.int64).clip(-32768, 32767),
            np.round(tap_q * 32768).astype(np.int64).clip(-32768, 32767))


def window_limit(setup, step=None, skew=None):
    """Largest SPAN that the window check accepts ("Operation")."""
    step = setup.step if step is None else step
    skew = setup.skew if skew is None else skew
    return setup.depth - (-(-step // 16)) - 32 - (-(-skew // 8)) - 8


def issue_limit(setup, lines=None):
    """Smallest STEP that the issue check accepts ("Operation").

    A group of one or two lines issues its nappe before the next reference row
    is fetched, so its nappe takes QUAD / 16 + 7 - L clocks.
    """
    lines = setup.lines if lines is None else lines
    row_fetch = setup.quad // 16
    return 2 * max(lines + 4, row_fetch + 4, row_fetch + 7 - lines)


def working_fields(setup, overrides=None):
    """Working-set fields as START reads them from the shadow registers ("Shadow registers").

    The values are those of the register writes, cut to the field widths, so a
    rejection test can name a register value that the Setup cannot hold.
    """
    regs = dict(host.shadow_values(setup))
    for name, value in (overrides or {}).items():
        regs[host.REG[name]] = value & 0xFFFFFFFF
    mode = regs[host.REG["MODE"]]
    grid = regs[host.REG["GRID"]]
    planes = regs[host.REG["PLANES"]]
    return {
        "mode": mode & 0x3, "operator": (mode >> 2) & 0x3, "zone_code": (mode >> 4) & 0x3,
        "passes": (mode >> 8) & 0x1F,
        "events": regs[host.REG["EVENTS"]] & 0x1FF,
        "lines": regs[host.REG["LINES"]] & 0xFF,
        "nappes": regs[host.REG["NAPPES"]] & 0x3FF,
        "samples": regs[host.REG["SAMPLES"]] & 0x3FFF,
        "step": regs[host.REG["STEP"]] & 0x1FFF,
        "span": regs[host.REG["SPAN"]] & 0x7FF,
        "r0": regs[host.REG["NAPPE_R0"]] & 0xFFFF,
        "dr": regs[host.REG["NAPPE_DR"]] & 0xFFF,
        "skew": regs[host.REG["SKEW"]] & 0xFF,
        "env_shift": regs[host.REG["ENV_SHIFT"]] & 0xF,
        "vol_base": regs[host.REG["VOL_BASE"]],
        "vol_stride": regs[host.REG["VOL_STRIDE"]],
        "vol_ring": regs[host.REG["VOL_RING"]] & 0x7,
        "trig_timeout": regs[host.REG["TRIG_TIMEOUT"]] & 0xFFFFFF,
        "evt_timeout": regs[host.REG["EVT_TIMEOUT"]],
        "grid_az": grid & 0x7F, "grid_el": (grid >> 8) & 0x7F,
        "plane_el": planes & 0x3F, "plane_az": (planes >> 8) & 0x3F,
    }


def used_groups(setup, events):
    """Line groups named by the first entries of the event table."""
    if events > len(setup.events) and events <= 256:
        raise ValueError(f"EVENTS {events} reaches event table entries that the case does not load")
    return sorted(set(group for group, _ in setup.events[:events]))


def fields_valid(setup, fields):
    """Every field of the table of fields with invalid values holds a valid value ("Operation")."""
    return all([
        fields["mode"] <= 2 and fields["operator"] <= 2 and fields["zone_code"] <= 2,
        1 <= fields["passes"] <= 25,
        1 <= fields["events"] <= 256,
        1 <= fields["lines"] <= 128,
        1 <= fields["nappes"] <= 512,
        16 <= fields["samples"] <= 8192 and fields["samples"] % 16 == 0,
        1 <= fields["span"] <= setup.depth,
        fields["env_shift"] <= 10,
        fields["vol_base"] % 256 == 0 and fields["vol_stride"] % 256 == 0,
        2 <= fields["vol_ring"] <= 4,
        fields["trig_timeout"] >= 1 and fields["evt_timeout"] >= 1,
        1 <= fields["grid_az"] <= 64 and 1 <= fields["grid_el"] <= 64,
        fields["plane_el"] < fields["grid_el"] and fields["plane_az"] < fields["grid_az"],
    ])


def lines_fit_span(fields):
    return 2 * min(fields["span"], fields["samples"]) >= fields["lines"]


def tables_read(setup, fields, tables_valid=0xFF):
    """Whether the checks at START read the event and line group tables ("Operation").

    They are read only when both tables have their valid flag, every field
    holds a valid value and 2 min(SPAN, SAMPLES) >= L. The nappe radius rule
    does not take part.
    """
    both = (1 << TABLE_GROUP) | (1 << TABLE_EVENT)
    return tables_valid & both == both and fields_valid(setup, fields) and lines_fit_span(fields)


def range_ok(setup, fields, read=True):
    """Range check ("Operation"), with the group sizes only when the tables are read."""
    valid = [
        fields_valid(setup, fields),
        fields["r0"] + (fields["nappes"] - 1) * fields["dr"] < 1 << 16,
        lines_fit_span(fields),
    ]
    if read:
        for group in used_groups(setup, fields["events"]):
            _, _, width, height = setup.groups[group]
            valid.append(width * height == fields["lines"])
    return all(valid)


def zones_ok(setup, fields):
    """Zones check ("Operation"): each group used lies in one zone and the groups tile the grid."""
    zones = 2 << fields["zone_code"]
    grid_az, grid_el = fields["grid_az"], fields["grid_el"]
    cover = np.zeros((grid_el, grid_az), dtype=np.int64)
    tiled = True
    for group in used_groups(setup, fields["events"]):
        az0, el0, width, height = setup.groups[group]
        if az0 + width > grid_az or el0 + height > grid_el:
            tiled = False
            continue
        cover[el0:el0 + height, az0:az0 + width] += 1
        zone_az = {az * zones // grid_az for az in range(az0, az0 + width)}
        zone_el = {el * zones // grid_el for el in range(el0, el0 + height)}
        if len(zone_az) > 1 or len(zone_el) > 1:
            tiled = False
    return tiled and bool(np.all(cover == 1))


def check_config(setup, tables_valid=0xFF, overrides=None):
    """Detail bits of the config record that START writes, 0 when every check passes ("Operation").

    overrides maps register names to the values written in place of those of
    the Setup. The group sizes and the zones are checked only when the
    tables are read, so a START that reads no table never sets the zones bit.
    """
    fields = working_fields(setup, overrides)
    read = tables_read(setup, fields, tables_valid)
    detail = 0

    # Issue and window budgets
    if issue_limit(setup, fields["lines"]) > fields["step"]:
        detail |= fixed.CE_ISSUE
    if fields["span"] > window_limit(setup, step=fields["step"], skew=fields["skew"]):
        detail |= fixed.CE_WINDOW

    # Zones
    if read and fields["mode"] == MODES["zone"] and not zones_ok(setup, fields):
        detail |= fixed.CE_ZONES

    # Tables and field ranges
    if tables_valid & 0xFF != 0xFF:
        detail |= fixed.CE_TABLES
    if not range_ok(setup, fields, read):
        detail |= fixed.CE_RANGE
    return detail


def check_clocks(setup, fields, tables_valid=0xFF):
    """Check time T of a START ("Operation", "Check time").

    Counted from the clock in which the B response of the START write is
    valid: 9 when the tables are not read, E + 11 when they are, and
    E + 268 + 3G + sum(H) in zone mode for the G distinct groups of the first
    E entries, each height H counted once.
    """
    if not tables_read(setup, fields, tables_valid):
        return 9
    if fields["mode"] != MODES["zone"]:
        return fields["events"] + 11
    groups = set(used_groups(setup, fields["events"]))
    return fields["events"] + 268 + 3 * len(groups) + sum(setup.groups[group][3] for group in groups)
