# Live view scan conversion

import copy
import math
import os

import numpy as np

from . import host

SIZE = 512
CORDIC_STEPS = 16
CORDIC_ANGLES = [int(math.floor(math.atan(2.0 ** -i) * 65536 + 0.5)) for i in range(CORDIC_STEPS)]
CORDIC_GAIN_INVERSE = 39797

REG = {
    "LV_STATUS": 0x0E0, "LV_DROPPED": 0x0E4,
    "LV_CTRL": 0x1A0, "LV_NAPPE_SCALE": 0x1A4,
    "LV_AZ_X0": 0x1A8, "LV_AZ_Z0": 0x1AC, "LV_AZ_PIXEL": 0x1B0, "LV_AZ_A0": 0x1B4, "LV_AZ_LSCALE": 0x1B8,
    "LV_EL_X0": 0x1BC, "LV_EL_Z0": 0x1C0, "LV_EL_PIXEL": 0x1C4, "LV_EL_A0": 0x1C8, "LV_EL_LSCALE": 0x1CC,
}
PLANE_NAMES = ("AZ", "EL")


class Geometry:
    """Live view registers of one working set."""

    def __init__(self, setup, view):
        self.enable = 1
        self.nappe_scale = int(round((1 << 18) / setup.dr))
        far = (setup.r0 + (setup.nappes - 1) * setup.dr) / 16.0
        zoom = view.get("zoom", 1.0)
        self.planes = {}
        for tid, angles in enumerate((setup.az_rad, setup.el_rad)):
            half = float(np.abs(angles).max()) if len(angles) > 1 else 0.0
            extent = max(2 * far * math.sin(half), far) * 1.02 / zoom
            pitch = int(math.ceil(extent / (SIZE - 1) * 4096))
            x0 = -((SIZE - 1) * pitch) // 2
            z0 = int(round(view.get("z0", 0.0) * 4096))
            if len(angles) > 1:
                a0 = int(round(float(angles[0]) * 65536))
                lscale = int(round((len(angles) - 1) / float(angles[-1] - angles[0]) * 256))
            else:
                a0, lscale = 0, 0
            self.planes[tid] = dict(x0=x0, z0=z0, pixel=pitch, a0=a0, lscale=lscale)

    def writes(self):
        """Shadow writes as (offset, value)."""
        regs = [(REG["LV_CTRL"], self.enable), (REG["LV_NAPPE_SCALE"], self.nappe_scale)]
        for tid, name in enumerate(PLANE_NAMES):
            plane = self.planes[tid]
            regs += [(REG[f"LV_{name}_X0"], plane["x0"] & 0xFFFFFF),
                     (REG[f"LV_{name}_Z0"], plane["z0"] & 0xFFFFFF),
                     (REG[f"LV_{name}_PIXEL"], plane["pixel"]),
                     (REG[f"LV_{name}_A0"], plane["a0"] & 0x7FFFF),
                     (REG[f"LV_{name}_LSCALE"], plane["lscale"])]
        return regs


def plane_count(setup):
    return 1 if setup.rows == 1 else 2


def capture(setup, bricks, valid):
    """Voxels v[n][k] and line valid bits of each plane from the output bricks of a volume."""
    grid_az, grid_el = setup.grid
    plane_el = grid_el // 2
    plane_az = grid_az // 2
    planes = {0: np.zeros((setup.nappes, grid_az), dtype=np.int64),
              1: np.zeros((setup.nappes, grid_el), dtype=np.int64)}
    line_valid = {0: np.zeros(grid_az, dtype=bool), 1: np.zeros(grid_el, dtype=bool)}
    for group, voxels in bricks.items():
        if not valid.get(group):
            continue
        az_index, el_index = setup.line_angles(group)
        data = np.asarray(voxels, dtype=np.int64).reshape(setup.nappes, setup.lines)
        for line in range(setup.lines):
            if el_index[line] == plane_el:
                planes[0][:, az_index[line]] = data[:, line]
                line_valid[0][az_index[line]] = True
            if az_index[line] == plane_az:
                planes[1][:, el_index[line]] = data[:, line]
                line_valid[1][el_index[line]] = True
    return {tid: np.where(line_valid[tid][None, :], planes[tid], 0) for tid in planes}, line_valid


def pixel_centres(plane):
    """X and Z of every pixel centre, Q.12, shape (row, column)."""
    index = np.arange(SIZE, dtype=np.int64)
    x = plane["x0"] + index * plane["pixel"]
    z = plane["z0"] + index * plane["pixel"]
    return np.broadcast_to(x[None, :], (SIZE, SIZE)), np.broadcast_to(z[:, None], (SIZE, SIZE))


def convert_exact(setup, geometry, tid, voxels):
    """Bit-exact conversion of one plane to 512 x 512 pixels."""
    plane = geometry.planes[tid]
    lines = voxels.shape[1]
    nappes = voxels.shape[0]
    x, z = pixel_centres(plane)

    # Vector the pixel centre with the CORDIC
    cx = z >> 4
    cy = x >> 4
    ca = np.zeros_like(cx)
    for step in range(CORDIC_STEPS):
        up = cy >= 0
        next_x = np.where(up, cx + (cy >> step), cx - (cy >> step))
        next_y = np.where(up, cy - (cx >> step), cy + (cx >> step))
        ca = np.where(up, ca + CORDIC_ANGLES[step], ca - CORDIC_ANGLES[step])
        cx, cy = next_x, next_y
    radius = (cx * CORDIC_GAIN_INVERSE + (1 << 19)) >> 20

    # Map to nappe and line coordinates
    nf = ((radius - setup.r0) * geometry.nappe_scale) >> 10
    lf = ((ca - plane["a0"]) * plane["lscale"]) >> 16
    inside = (z >= 0) & (lf >= 0) & (lf <= 256 * (lines - 1)) & (nf >= 0) & (nf <= 256 * (nappes - 1))
    n0 = np.clip(nf >> 8, 0, nappes - 1)
    l0 = np.clip(lf >> 8, 0, lines - 1)
    wn = nf & 255
    wl = lf & 255

    # Interpolate, with zero beyond the last nappe and line
    padded = np.zeros((nappes + 1, lines + 1), dtype=np.int64)
    padded[:nappes, :lines] = voxels
    near = (256 - wl) * padded[n0, l0] + wl * padded[n0, l0 + 1]
    far = (256 - wl) * padded[n0 + 1, l0] + wl * padded[n0 + 1, l0 + 1]
    pixel = ((256 - wn) * near + wn * far + (1 << 15)) >> 16
    return np.where(inside, pixel, 0).astype(np.uint8)


def convert_float(setup, geometry, tid, voxels):
    """Double-precision bilinear conversion over the same registers; returns pixels and the sector mask."""
    plane = geometry.planes[tid]
    lines = voxels.shape[1]
    nappes = voxels.shape[0]
    x, z = pixel_centres(plane)
    xf = x / 4096.0
    zf = z / 4096.0
    radius = np.hypot(xf, zf)
    angle = np.arctan2(xf, zf)
    nf = (radius - setup.r0 / 16.0) * geometry.nappe_scale / 16384.0
    lf = (angle - plane["a0"] / 65536.0) * plane["lscale"] / 256.0
    inside = (zf >= 0) & (lf >= 0) & (lf <= lines - 1) & (nf >= 0) & (nf <= nappes - 1)
    n0 = np.clip(np.floor(nf).astype(np.int64), 0, nappes - 1)
    l0 = np.clip(np.floor(lf).astype(np.int64), 0, lines - 1)
    wn = np.clip(nf - n0, 0.0, 1.0)
    wl = np.clip(lf - l0, 0.0, 1.0)
    padded = np.zeros((nappes + 1, lines + 1))
    padded[:nappes, :lines] = voxels
    near = (1 - wl) * padded[n0, l0] + wl * padded[n0, l0 + 1]
    far = (1 - wl) * padded[n0 + 1, l0] + wl * padded[n0 + 1, l0 + 1]
    value = (1 - wn) * near + wn * far
    return np.where(inside, value, 0.0), inside


def plane_text(pixels):
    """512 lines of 512 two-digit hex pixels."""
    table = np.array([list(f"{value:02x} ".encode()) for value in range(256)], dtype=np.uint8)
    text = table[pixels.astype(np.int64)].reshape(SIZE, -1)
    text[:, -1] = ord("\n")
    return text.tobytes()


def enabled(spec):
    return "live_view" in spec


def volume_setups(setup, spec, volumes):
    """Working set of every volume; a depth change takes effect from its volume on."""
    change = spec.get("live_view", {}).get("depth_change")
    setups = []
    for number in range(volumes):
        if change and number >= change["volume"]:
            if len(setups) == 0 or setups[-1] is setup:
                changed = copy.copy(setup)
                changed.nappes = change["nappes"]
                changed.view = Geometry(changed, dict(spec["live_view"], zoom=change.get("zoom", 1.0)))
                setups.append(changed)
            else:
                setups.append(setups[-1])
        else:
            setups.append(setup)
    return setups


def held_volumes(spec):
    """Volumes run back to back while tready is held low."""
    return spec.get("live_view", {}).get("hold", 0)


def sent_volumes(runs, spec):
    """Numbers of the volumes sent and of those dropped.

    While tready is held low the first volume to complete stays in sending, so
    every later one that completes is dropped. Aborted volumes are neither.
    """
    hold = held_volumes(spec)
    sent = []
    dropped = []
    for run in runs:
        if run.aborted:
            continue
        if run.number < hold and any(number < hold for number in sent):
            dropped.append(run.number)
        else:
            sent.append(run.number)
    return sent, dropped


def write_planes(outdir, setups, runs, volume_bricks, volume_valid, log, spec=None):
    """Expected planes of every volume sent, and the stream order in view.txt."""
    lines = []
    sent, dropped = sent_volumes(runs, spec or {})
    for number in dropped:
        log(f"gen: live view volume {number} dropped")
    for run in runs:
        if run.number not in sent:
            continue
        setup = setups[run.number]
        voxels, _ = capture(setup, volume_bricks[run.number], volume_valid[run.number])
        for tid in range(plane_count(setup)):
            pixels = convert_exact(setup, setup.view, tid, voxels[tid])
            name = f"view_v{run.number}_t{tid}.hex"
            with open(os.path.join(outdir, name), "wb") as handle:
                handle.write(plane_text(pixels))
            lines.append(f"{run.number} {tid} {name}\n")
            log(f"gen: live view volume {run.number} plane {tid}, {int((pixels > 0).sum())} pixels lit")
    with open(os.path.join(outdir, "view.txt"), "w") as handle:
        handle.write("".join(lines))
    return len(lines)


def stream_cycles(setups, runs, spec):
    """Rough clocks to send every plane under the sink's tready share."""
    ready = max(spec.get("testbench", {}).get("axis_ready", 70), 10)
    sent, _ = sent_volumes(runs, spec)
    planes = sum(plane_count(setups[number]) for number in sent)
    return planes * SIZE * SIZE * 100 // ready


def run_actions(actions, setups, spec, volumes, between=None, runs=None):
    """Run one volume per START and wait for its planes, so none of them is dropped.

    A hold first runs that many volumes back to back under one START while
    tready is low, so all but the first of them are dropped.
    """
    regs = host.REG
    planes = 0
    hold = held_volumes(spec)
    if hold:
        if hold > volumes or spec["live_view"].get("depth_change") or any(run.aborted for run in runs):
            raise ValueError("a live view hold needs volumes that complete and one working set")
        ready = spec.get("testbench", {}).get("axis_ready", 70)

        # Run the held volumes with tready low
        actions.stream_ready(0)
        actions.write(regs["CTRL"], host.CTRL_START)
        actions.wait_volume(hold - 1)
        actions.write(regs["CTRL"], host.CTRL_STOP)
        actions.wait_stopped()

        # Read the drop count a few reads after the stop, because the specification gives it no latency
        actions.delay(4)
        actions.read(REG["LV_STATUS"], 1 | (1 << 16), 0xFFFF0001)
        actions.read(REG["LV_DROPPED"], hold - 1, 0xFFFF)

        # Release tready and wait for the first volume
        actions.stream_ready(ready)
        planes += plane_count(setups[0])
        actions.wait_stream(planes)
        actions.read(REG["LV_STATUS"], 1 << 16, 0xFFFF0001)
    for number in range(hold, volumes):
        setup = setups[number]
        actions.write(regs["CTRL"], host.CTRL_START)
        actions.delay(len(setup.events) // 2 + 8)

        # Commit the next working set while this volume runs
        if number + 1 < volumes and setups[number + 1] is not setup:
            following = setups[number + 1]
            actions.write(regs["NAPPES"], following.nappes)
            for offset, value in following.view.writes():
                actions.write(offset, value)
            actions.write(regs["COMMIT"], 1)
        actions.write(regs["CTRL"], host.CTRL_STOP)
        actions.wait_stopped()
        if enabled(spec):
            planes += plane_count(setup)
            actions.wait_stream(planes)
        if between and number in between:
            between[number]()
    if enabled(spec):
        dropped = max(hold - 1, 0)
        actions.read(REG["LV_STATUS"], (volumes - dropped) << 16, 0xFFFF0001)
        actions.read(REG["LV_DROPPED"], dropped, 0xFFFF)
