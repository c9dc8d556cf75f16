# Point-target and speckle echo simulator

import math

import numpy as np
from scipy import signal

from .geometry import CENTER_FREQ, SAMPLE_RATE, elements, mm

PULSE_BANDWIDTH = 0.6
PULSE_HALF = 24


def scatterers(setup, scene, rng):
    """Positions (samples) and amplitudes of the point targets and speckle."""
    positions = []
    amplitudes = []
    for az_deg, el_deg, depth_mm, amplitude in scene.get("points", []):
        theta = math.radians(az_deg)
        phi = math.radians(el_deg)
        radius = mm(depth_mm)
        positions.append([radius * math.sin(theta), radius * math.cos(theta) * math.sin(phi),
                          radius * math.cos(theta) * math.cos(phi)])
        amplitudes.append(amplitude)

    # Speckle fills the imaged sector and a little around it
    count = int(scene.get("speckle", 0))
    if count:
        margin = math.radians(2.0)
        theta_max = np.abs(setup.az_rad).max() + margin
        phi_max = np.abs(setup.el_rad).max() + (margin if len(setup.el_rad) > 1 else math.radians(0.5))
        near = setup.radius[0] / 16.0
        far = setup.radius[-1] / 16.0
        radius = np.sqrt(rng.uniform(near ** 2, far ** 2, count))
        theta = rng.uniform(-theta_max, theta_max, count)
        phi = rng.uniform(-phi_max, phi_max, count)
        speckle = np.stack([radius * np.sin(theta), radius * np.cos(theta) * np.sin(phi),
                            radius * np.cos(theta) * np.cos(phi)], axis=-1)
        positions.extend(speckle.tolist())
        amplitudes.extend((rng.standard_normal(count) * scene.get("speckle_amp", 0.1)).tolist())
    return np.array(positions, dtype=np.float64).reshape(-1, 3), np.array(amplitudes, dtype=np.float64)


def pulse(offsets):
    """Gaussian-modulated 3.5 MHz pulse at offsets given in samples."""
    return signal.gausspulse(offsets / SAMPLE_RATE, fc=CENTER_FREQ, bw=PULSE_BANDWIDTH)


def clean_echo(setup, origin, positions, amplitudes):
    """Noise-free echoes of one transmit, in arbitrary units, shape (samples, elements)."""
    elem = elements(setup)
    out = np.zeros(setup.samples * setup.n_ch)
    if len(positions) == 0:
        return out.reshape(setup.samples, setup.n_ch)
    source = setup.origin_pos[origin]
    transmit = np.linalg.norm(positions - source, axis=-1) - setup.origin_start[origin]
    offsets = np.arange(-PULSE_HALF, PULSE_HALF + 1)
    for first in range(0, setup.n_ch, 16):
        chan = np.arange(first, min(first + 16, setup.n_ch))
        dx = positions[:, 0, None] - elem.x[None, chan]
        dy = positions[:, 1, None] - elem.y[None, chan]
        dz = positions[:, 2, None]
        receive = np.sqrt(dx * dx + dy * dy + dz * dz)
        delay = transmit[:, None] + receive

        # Spherical spreading, mild, and element obliquity
        gain = amplitudes[:, None] * (dz / receive) / (1 + receive / 1000.0)
        base = np.floor(delay).astype(np.int64)
        index = base[:, :, None] + offsets[None, None, :]
        value = gain[:, :, None] * pulse(index - delay[:, :, None])
        valid = (index >= 0) & (index < setup.samples)
        flat = index * setup.n_ch + chan[None, :, None]
        out += np.bincount(flat[valid], weights=value[valid], minlength=out.size)
    return out.reshape(setup.samples, setup.n_ch)


def quantize(clean, scale, noise, rng):
    """Scale, add noise and saturate to 14-bit two's complement samples."""
    value = clean * scale + rng.standard_normal(clean.shape) * noise
    return np.clip(np.floor(value + 0.5), -8192, 8191).astype(np.int64)
