# Delays, delay-and-sum, envelope and log

import numpy as np

from . import fixed
from .geometry import elements


def line_terms(setup, az_index, el_index):
    """Direction and steering terms of each line, as integers."""
    az_sin, az_cos = setup.az_table
    el_sin, el_cos = setup.el_table
    sin_theta = az_sin[az_index]
    cos_theta = az_cos[az_index]
    ux = sin_theta
    uy = fixed.rnd(cos_theta * el_sin[el_index], 14)
    uz = fixed.rnd(cos_theta * el_cos[el_index], 14)
    kt = fixed.rnd(setup.pitch_reg * sin_theta, 15)
    kp = fixed.rnd(setup.pitch_reg * uy, 15)
    return ux, uy, uz, kt, kp


def transmit_delay(setup, origin, az_index, el_index, nappes=None):
    """tx of every (nappe, line), Q.4."""
    pos, start = setup.origin_regs
    ox, oy, oz = (int(v) for v in pos[origin])
    ux, uy, uz, _, _ = line_terms(setup, az_index, el_index)
    radius = setup.radius if nappes is None else setup.radius[nappes]
    ou = fixed.rnd(ox * ux + oy * uy + oz * uz, 14)
    d2 = radius[:, None] * radius[:, None] - 2 * radius[:, None] * ou[None, :] + (ox * ox + oy * oy + oz * oz)
    return fixed.isqrt_array(np.maximum(d2, 0)) - int(start[origin])


def steering_delay(setup, az_index, el_index, elem=None):
    """Steering term of every (line, element) in Q.4, the row term less the column term."""
    elem = elements(setup) if elem is None else elem
    _, _, _, kt, kp = line_terms(setup, az_index, el_index)
    column_term = fixed.rnd(elem.cx[None, :] * kt[:, None], 8)
    row_term = -fixed.rnd(elem.cy[None, :] * kp[:, None], 8)
    return row_term - column_term


def receive_index(setup, origin, az_index, el_index, nappes=None, ref=None, lo=None, elem=None, tx=None,
                  steering=None):
    """Bit-accurate rel and idx of every (nappe, line, element).

    tx, of the nappes given, and steering save recomputing them for each chunk of nappes.
    """
    elem = elements(setup) if elem is None else elem
    nappes = np.arange(setup.nappes) if nappes is None else np.asarray(nappes)
    ref = setup.ref_table if ref is None else ref
    if lo is None:
        lo = setup.lo(origin)[nappes]
    if tx is None:
        tx = transmit_delay(setup, origin, az_index, el_index, nappes)
    if steering is None:
        steering = steering_delay(setup, az_index, el_index, elem)
    base = tx - 16 * lo[:, None]
    rel = ref[nappes][:, elem.quad][:, None, :] + base[:, :, None]
    rel += steering
    rel += 8
    rel >>= 4
    return rel, lo[:, None, None] + rel


def aperture_mask(setup, nappes=None):
    """Elements inside the constant f-number aperture, per nappe."""
    elem = elements(setup)
    radius = setup.radius if nappes is None else setup.radius[nappes]
    if setup.fnum == 0:
        return np.ones((len(radius), setup.n_ch), dtype=bool)
    half = fixed.rnd(radius * fixed.aperture_gain(setup.fnum), 16)
    cyq = 2 * elem.qj + 1 if setup.rows > 1 else np.zeros_like(elem.qj)
    measure = (2 * elem.qi + 1) ** 2 + cyq ** 2
    return measure[None, :] * setup.pitch_reg ** 2 <= (half[:, None] ** 2) << 18


def exact_index(setup, origin, az_index, el_index, nappes=None):
    """Delay in samples from the exact geometry, two square roots, unrounded."""
    elem = elements(setup)
    radius = (setup.radius if nappes is None else setup.radius[nappes]) / 16.0
    theta = setup.az_rad[az_index]
    phi = setup.el_rad[el_index]
    direction = np.stack([np.sin(theta), np.cos(theta) * np.sin(phi), np.cos(theta) * np.cos(phi)], axis=-1)
    focus = radius[:, None, None] * direction[None, :, :]
    source = setup.origin_pos[origin]
    tx = np.linalg.norm(focus - source, axis=-1) - setup.origin_start[origin]
    dx = focus[:, :, 0, None] - elem.x[None, None, :]
    dy = focus[:, :, 1, None] - elem.y[None, None, :]
    dz = focus[:, :, 2, None]
    return tx[:, :, None] + np.sqrt(dx * dx + dy * dy + dz * dz)


def weighted_samples(setup, echo):
    """Weighted window contents of every sample index and element."""
    gain = setup.tgc[np.arange(echo.shape[0]) >> 4]
    return fixed.weight(echo, setup.apod[None, :], gain[:, None])


def beamform_event(setup, echo, origin, group, erased=None, exact=False, chunk=1 << 16, bad_words=(),
                   masked=None, same=True):
    """Beamform one event.

    Returns the bit-accurate values b[n][l] with empty flags, the double-precision
    sum over the same indices and mask, and the double-precision sum over exact
    indices with the same mask. bad_words lists (channel, sample) window words with
    a double-bit error; "dbe" gives the first nappe that reads each and the reads.
    Without same, the double-precision sum over the same indices is left at zero.
    """
    elem = elements(setup)
    az_index, el_index = setup.line_angles(group)
    lines = len(az_index)
    weighted = weighted_samples(setup, echo).reshape(-1)
    raw = echo.astype(np.float64).reshape(-1)
    gain = setup.tgc.astype(np.float64)
    apod = setup.apod.astype(np.float64)
    total_weight = int(setup.apod.sum())
    if erased is None:
        erased = np.zeros((setup.ports, setup.samples // 16), dtype=bool)
    ref = setup.ref_table
    lo = setup.lo(origin)
    aperture = aperture_mask(setup)
    excluded = setup.chmask if masked is None else setup.chmask | masked
    slots = erased.shape[1]
    erased_flat = erased[elem.port].reshape(-1)
    channel = np.arange(setup.n_ch)
    tx = transmit_delay(setup, origin, az_index, el_index)
    steering = steering_delay(setup, az_index, el_index, elem)

    out = {"b": np.zeros((setup.nappes, lines), dtype=np.int64),
           "empty": np.zeros((setup.nappes, lines), dtype=bool),
           "same": np.zeros((setup.nappes, lines)),
           "exact": np.zeros((setup.nappes, lines)),
           "included": np.zeros((setup.nappes, lines), dtype=np.int64),
           "partial": np.zeros((setup.nappes, lines), dtype=bool),
           "dbe": [[None, 0] for _ in bad_words]}
    per_nappe = max(1, chunk // (lines * setup.n_ch))
    for first in range(0, setup.nappes, per_nappe):
        nappes = np.arange(first, min(first + per_nappe, setup.nappes))
        rel, idx = receive_index(setup, origin, az_index, el_index, nappes, ref=ref, lo=lo[nappes], elem=elem,
                                 tx=tx[nappes], steering=steering)
        inside = (rel >= 0) & (rel < setup.span) & (idx < setup.samples)
        clipped = np.clip(idx, 0, setup.samples - 1)
        slot_erased = erased_flat[channel * slots + (clipped >> 4)]
        include = inside & aperture[nappes][:, None, :]
        include &= ~excluded
        include &= ~slot_erased

        # Drop the reads of words with a double-bit error
        for number, (bad_channel, sample) in enumerate(bad_words):
            hit = include[:, :, bad_channel] & (idx[:, :, bad_channel] == sample)
            if hit.any() and out["dbe"][number][0] is None:
                out["dbe"][number][0] = int(nappes[np.argmax(hit.any(axis=1))])
            out["dbe"][number][1] += int(hit.sum())
            include[:, :, bad_channel] &= ~hit
        position = clipped * setup.n_ch + channel

        # Sum and renormalize bit-accurately
        total = np.where(include, weighted[position], 0).sum(axis=-1)
        winc = np.where(include, setup.apod, 0).sum(axis=-1)
        value, empty = fixed.renormalize(total, winc, total_weight)
        out["b"][nappes] = value
        out["empty"][nappes] = empty
        out["included"][nappes] = np.count_nonzero(include, axis=-1)
        out["partial"][nappes] = winc != total_weight
        if not (same or exact):
            continue

        # Sum in double precision over the same indices
        scale = np.where(winc > 0, total_weight / np.maximum(winc, 1), 0.0)
        if same:
            contrib = raw[position] * apod[None, None, :] * gain[clipped >> 4] / (1 << 24)
            out["same"][nappes] = np.where(include, contrib, 0).sum(axis=-1) * scale

        # Sum in double precision over exact indices
        if exact:
            ideal = np.floor(exact_index(setup, origin, az_index, el_index, nappes) + 0.5).astype(np.int64)
            ideal = np.clip(ideal, 0, setup.samples - 1)
            contrib = raw[ideal * setup.n_ch + channel] * apod[None, None, :] * gain[ideal >> 4] / (1 << 24)
            out["exact"][nappes] = np.where(include, contrib, 0).sum(axis=-1) * scale
    return out


def envelope(setup, values):
    """Bit-accurate envelope and log of b[n][l]; returns voxels v[n][l] and power."""
    shift = setup.env_shift
    scaled = fixed.sat(fixed.rnd(values, shift), 18)
    padded = np.concatenate([np.zeros((4, values.shape[1]), np.int64), scaled,
                             np.zeros((4, values.shape[1]), np.int64)])
    count = values.shape[0]
    acc_i = np.zeros_like(values)
    acc_q = np.zeros_like(values)
    for tap in range(8):
        # x[n + 4 - k] sits at padded row n + 8 - k
        window = padded[8 - tap:8 - tap + count]
        acc_i = acc_i + int(setup.fir_i[tap]) * window
        acc_q = acc_q + int(setup.fir_q[tap]) * window
    inphase = fixed.sat(fixed.rnd(acc_i, 15), 20)
    quadrature = fixed.sat(fixed.rnd(acc_q, 15), 20)
    power = inphase * inphase + quadrature * quadrature
    level = fixed.log2_code(power)
    return fixed.voxel_code(level, setup.log_gain, setup.log_offset), power


def envelope_float(setup, values):
    """Floating-point envelope and log of b[n][l]; returns unrounded voxel values."""
    scaled = values / float(1 << setup.env_shift)
    padded = np.concatenate([np.zeros((4, values.shape[1])), scaled, np.zeros((4, values.shape[1]))])
    count = values.shape[0]
    acc_i = np.zeros(values.shape)
    acc_q = np.zeros(values.shape)
    for tap in range(8):
        window = padded[8 - tap:8 - tap + count]
        acc_i += setup.fir_i[tap] / 32768.0 * window
        acc_q += setup.fir_q[tap] / 32768.0 * window
    power = acc_i * acc_i + acc_q * acc_q
    with np.errstate(divide="ignore"):
        level = 64 * np.log2(power)
    level = np.where(power > 0, level, -np.inf)
    voxel = (level * setup.log_gain + setup.log_offset) / 65536.0
    return np.clip(voxel, 0, 255)


def compound(operator, passes, voxels):
    """Bit-accurate compounding through the records over voxels[k] of every pass."""
    if passes == 1:
        return voxels[0].copy()
    identity = 255 if operator == 2 else 0

    def op(left, right):
        return np.minimum(left, right) if operator == 2 else np.maximum(left, right)

    acc_sum = np.zeros_like(voxels[0])
    acc_ext = np.full_like(voxels[0], identity)
    last = voxels[0].copy()
    for index in range(1, passes - 1):
        acc_sum = acc_sum + last
        acc_ext = op(acc_ext, last)
        last = voxels[index].copy()
    value = voxels[passes - 1]
    total = acc_sum + last + value
    extreme = op(op(acc_ext, last), value)
    if operator == 0:
        return np.minimum(fixed.rnd((total - extreme) * fixed.compound_recip(passes - 1), 16), 255)
    return extreme


def compound_record_step(record, pass_index, passes, operator, value):
    """One pass on packed records (for retry checks); returns (record, output or None)."""
    identity = 255 if operator == 2 else 0

    def op(left, right):
        return np.minimum(left, right) if operator == 2 else np.maximum(left, right)

    acc_sum = (record >> 17) & 0x1FFF
    acc_ext = (record >> 9) & 0xFF
    last = (record >> 1) & 0xFF
    tag = record & 1
    if pass_index == 0:
        return (identity << 9) | (value << 1), None
    if pass_index < passes - 1:
        retry = tag == pass_index % 2
        new_sum = np.where(retry, acc_sum, acc_sum + last)
        new_ext = np.where(retry, acc_ext, op(acc_ext, last))
        packed = (new_sum << 17) | (new_ext << 9) | (value << 1) | (pass_index % 2)
        return packed, None
    total = acc_sum + last + value
    extreme = op(op(acc_ext, last), value)
    if operator == 0:
        return record, np.minimum(fixed.rnd((total - extreme) * fixed.compound_recip(passes - 1), 16), 255)
    return record, extreme


def compound_float(operator, voxels):
    stack = np.stack(voxels)
    if len(voxels) == 1:
        return stack[0]
    if operator == 0:
        return (stack.sum(axis=0) - stack.max(axis=0)) / (len(voxels) - 1)
    if operator == 1:
        return stack.max(axis=0)
    return stack.min(axis=0)
