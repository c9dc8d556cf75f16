# Point-target and speckle echo simulator

import math

import numpy as np

from .geometry import CENTER_FREQ, SAMPLE_RATE, elements, mm

PULSE_BANDWIDTH = 0.6
PULSE_HALF = 24
PULSE_BLOCK = 1 << 16

# Pulse constants as scipy.signal.gausspulse forms them for bw 0.6 and bwr -6 dB
PULSE_EXPONENT = (np.pi * CENTER_FREQ * PULSE_BANDWIDTH) ** 2 / (4.0 * np.log(pow(10.0, -6 / 20.0)))
PULSE_PHASE = 2 * np.pi * CENTER_FREQ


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


def pulse(time):
    """Gaussian-modulated 3.5 MHz pulse at times in seconds, computed in place over time.

    Keep the operations and their order those of scipy.signal.gausspulse, because a
    change in the last bit can move a rounded echo sample.
    """
    envelope = np.multiply(time, PULSE_EXPONENT)
    envelope *= time
    np.exp(envelope, out=envelope)
    time *= PULSE_PHASE
    np.cos(time, out=time)
    time *= envelope
    return time


def receive_paths(setup, positions, amplitudes):
    """Receive path length and gain of every (scatterer, element), shared by every transmit."""
    elem = elements(setup)
    dx = positions[:, 0, None] - elem.x[None, :]
    dy = positions[:, 1, None] - elem.y[None, :]
    dz = positions[:, 2, None]
    receive = np.sqrt(dx * dx + dy * dy + dz * dz)

    # Spherical spreading, mild, and element obliquity
    gain = amplitudes[:, None] * (dz / receive) / (1 + receive / 1000.0)
    return receive, gain


def clean_echo(setup, origin, positions, amplitudes, paths=None):
    """Noise-free echoes of one transmit, in arbitrary units, shape (samples, elements).

    paths, from receive_paths, saves recomputing the receive side for each transmit.
    """
    out = np.zeros((setup.samples, setup.n_ch))
    if len(positions) == 0:
        return out
    receive, gain = receive_paths(setup, positions, amplitudes) if paths is None else paths
    source = setup.origin_pos[origin]
    transmit = np.linalg.norm(positions - source, axis=-1) - setup.origin_start[origin]
    delay = transmit[:, None] + receive
    base = np.floor(delay).astype(np.int64)
    offsets = np.arange(-PULSE_HALF, PULSE_HALF + 1)

    # Sum each block of elements over every scatterer at once. Splitting the scatterers
    # would change the order of the additions into a sample, and so its rounding.
    width = max(1, PULSE_BLOCK // (len(positions) * len(offsets)))
    for first in range(0, setup.n_ch, width):
        chan = slice(first, min(first + width, setup.n_ch))
        count = chan.stop - first
        index = base[:, chan, None] + offsets
        time = np.subtract(index, delay[:, chan, None])
        time /= SAMPLE_RATE
        value = pulse(time)
        value *= gain[:, chan, None]

        # Drop the samples outside the record
        bins = index if count == 1 else index * count + np.arange(count)[None, :, None]
        lowest = int(base[:, chan].min()) - PULSE_HALF
        highest = int(base[:, chan].max()) + PULSE_HALF
        if lowest < 0 or highest >= setup.samples:
            valid = (index >= 0) & (index < setup.samples)
            bins = bins[valid]
            value = value[valid]

        # Add in scatterer order
        summed = np.bincount(bins.reshape(-1), weights=value.reshape(-1), minlength=setup.samples * count)
        out[:, chan] += summed.reshape(setup.samples, count)
    return out


def quantize(clean, scale, noise, rng):
    """Scale, add noise and saturate to 14-bit two's complement samples."""
    value = clean * scale + rng.standard_normal(clean.shape) * noise
    return np.clip(np.floor(value + 0.5), -8192, 8191).astype(np.int64)
