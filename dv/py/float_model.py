# Float64 model of the readout DSP path

from dataclasses import dataclass

import numpy as np
from scipy import signal

import traces

NCO_AMPLITUDE = 32767.0
MODEL_SHIFT = 9
MATRIX_ONE = 1 << 14
WEIGHT_MAX = 32767
IQ_LIMIT = (1 << 23) - 1


@dataclass
class Discriminator:
    """One channel's discriminator registers."""

    shift: int
    m00: int
    m01: int
    m10: int
    m11: int
    t0: int
    t1: int
    margin: int

    def registers(self):
        return [self.shift, self.m00, self.m01, self.m10, self.m11, self.t0, self.t1, self.margin]


@dataclass
class Classified:
    i: np.ndarray
    q: np.ndarray
    u: np.ndarray
    v: np.ndarray
    state: np.ndarray
    erasure: np.ndarray
    clip: np.ndarray
    # Distance in IQ LSB from the point to the nearest boundary of its state region
    margin: np.ndarray
    # Distance in u or v units from the point to the nearest edge of the erasure band
    erasure_edge: np.ndarray
    # Distance in IQ LSB from I or Q, whichever is nearer, to an end of the 24-bit range
    clip_edge: np.ndarray


def dc_correction(dc_value):
    """Integer subtracted from every sample for a DC estimate with 16 fraction bits."""
    return (dc_value + (1 << 15)) >> 16


def window_cycles(schedule, rounds=None):
    """Trace cycles of every window, [round, sample]."""
    rounds = np.arange(schedule.rounds) if rounds is None else np.asarray(rounds)
    starts = schedule.first + rounds * schedule.period
    return starts[:, None] + np.arange(schedule.length)[None, :]


def baseband(trace, channel, dc_value, cycles):
    """Six-lane sums of sample times exp(-j phase) at amplitude 32767, before the division by 2^9."""
    codes = np.asarray(trace[cycles.ravel(), channel.feedline, :], dtype=np.float64)
    samples = codes - dc_correction(dc_value)
    index = cycles.ravel()[:, None] * traces.LANES + np.arange(traces.LANES)
    angle = 2.0 * np.pi * traces.phase_words(channel, index) / traces.TURN
    mixed = samples * NCO_AMPLITUDE * np.exp(-1j * angle)
    return mixed.sum(axis=1).reshape(cycles.shape)


def integrate(windows, weights, shift):
    """Reported IQ in float: the weighted sum divided by 2^(9 + shift)."""
    weights = np.asarray(weights, dtype=np.complex128)
    total = windows @ weights
    scale = 2.0 ** -(MODEL_SHIFT + shift)
    return total.real * scale, total.imag * scale


def integrate_channel(trace, channel, schedule, dc_value, weights, shift, chunk=1024):
    """Float IQ of every window of one channel."""
    i_values = np.empty(schedule.rounds)
    q_values = np.empty(schedule.rounds)
    for first in range(0, schedule.rounds, chunk):
        rounds = np.arange(first, min(first + chunk, schedule.rounds))
        windows = baseband(trace, channel, dc_value, window_cycles(schedule, rounds))
        i_values[rounds], q_values[rounds] = integrate(windows, weights, shift)
    return i_values, q_values


def classify(i_values, q_values, params):
    """Discriminator formulas in float, with the channel's integer parameters."""
    clip = (i_values > IQ_LIMIT) | (i_values < -IQ_LIMIT - 1) | (q_values > IQ_LIMIT) | (q_values < -IQ_LIMIT - 1)
    clip_edge = np.minimum(
        np.minimum(np.abs(i_values - IQ_LIMIT), np.abs(i_values + IQ_LIMIT + 1)),
        np.minimum(np.abs(q_values - IQ_LIMIT), np.abs(q_values + IQ_LIMIT + 1)),
    )
    i_values = np.clip(i_values, -IQ_LIMIT - 1, IQ_LIMIT)
    q_values = np.clip(q_values, -IQ_LIMIT - 1, IQ_LIMIT)
    u = (params.m00 * i_values + params.m01 * q_values) / MATRIX_ONE
    v = (params.m10 * i_values + params.m11 * q_values) / MATRIX_ONE
    state = np.where(u < params.t0, 0, np.where(v < params.t1, 1, 2))

    # Distances to the two boundary lines in the IQ plane
    gain_u = np.hypot(params.m00, params.m01) / MATRIX_ONE
    gain_v = np.hypot(params.m10, params.m11) / MATRIX_ONE
    distance_u = np.abs(u - params.t0) / gain_u
    distance_v = np.abs(v - params.t1) / gain_v
    margin = np.where(state == 0, distance_u, np.minimum(distance_u, distance_v))

    band_u = np.abs(u - params.t0)
    band_v = np.abs(v - params.t1)
    erasure = (band_u < params.margin) | ((state != 0) & (band_v < params.margin))
    edge = np.abs(band_u - params.margin)
    edge = np.where(state != 0, np.minimum(edge, np.abs(band_v - params.margin)), edge)
    return Classified(i_values, q_values, u, v, state, erasure, clip, margin, edge, clip_edge)


def matched_filter(windows, labels, cutoff=0.06):
    """Complex weights that rotate the state 0 to state 1 difference onto I."""
    difference = windows[labels == 1].mean(axis=0) - windows[labels == 0].mean(axis=0)

    # Low-pass the mean difference, which still carries the residue of the
    # other tones and the image after a finite number of shots
    numerator, denominator = signal.butter(4, cutoff)
    difference = signal.filtfilt(numerator, denominator, difference)
    weights = np.conj(difference)
    peak = max(np.abs(weights.real).max(), np.abs(weights.imag).max())
    weights = weights * (WEIGHT_MAX / peak)
    real = np.clip(np.rint(weights.real), -WEIGHT_MAX, WEIGHT_MAX).astype(np.int64)
    imag = np.clip(np.rint(weights.imag), -WEIGHT_MAX, WEIGHT_MAX).astype(np.int64)
    return real, imag


def boundary(center_low, center_high):
    """Matrix row and threshold of the perpendicular bisector between two centers."""
    direction = (center_high - center_low) / abs(center_high - center_low)
    row = (int(round(MATRIX_ONE * direction.real)), int(round(MATRIX_ONE * direction.imag)))
    middle = (center_low + center_high) / 2.0
    threshold = int(round((row[0] * middle.real + row[1] * middle.imag) / MATRIX_ONE))
    return row, threshold


def choose_discriminator(i_values, q_values, labels, shift, margin_sigmas=0.5):
    """Discriminator parameters from labelled calibration points."""
    points = i_values + 1j * q_values
    centers = [
        complex(np.median(i_values[labels == s]), np.median(q_values[labels == s])) for s in range(3)
    ]
    (m00, m01), t0 = boundary(centers[0], centers[1])
    (m10, m11), t1 = boundary(centers[1], centers[2])

    # State 2 must lie beyond the first boundary, as state 1 does
    u_of_2 = (m00 * centers[2].real + m01 * centers[2].imag) / MATRIX_ONE
    if u_of_2 <= t0:
        raise ValueError("state 2 falls on the state 0 side of the first boundary")

    # Blob width along the first axis, from the median absolute deviation of state 0
    u_of_0 = (m00 * points[labels == 0].real + m01 * points[labels == 0].imag) / MATRIX_ONE
    sigma = 1.4826 * np.median(np.abs(u_of_0 - np.median(u_of_0)))
    margin = max(1, int(round(margin_sigmas * sigma)))
    params = Discriminator(shift, m00, m01, m10, m11, t0, t1, margin)
    return params, centers, sigma


def calibrate(trace, setup, labels, dc_values, shift):
    """Weights and discriminator of every channel from a calibration trace.

    dc_values holds the DC estimate of each feedline, with 16 fraction bits.
    """
    schedule = setup.schedule
    cycles = window_cycles(schedule)
    weights = {}
    params = {}
    report = {}
    for channel in setup.channels:
        windows = baseband(trace, channel, dc_values[channel.feedline], cycles)
        channel_labels = labels[:, channel.index]
        real, imag = matched_filter(windows, channel_labels)
        weights[channel.index] = (real, imag)
        i_values, q_values = integrate(windows, real + 1j * imag, shift)
        params[channel.index], centers, sigma = choose_discriminator(i_values, q_values, channel_labels, shift)
        classified = classify(i_values, q_values, params[channel.index])
        fidelity = np.mean(classified.state == channel_labels)
        report[channel.index] = (centers, sigma, fidelity)
    return weights, params, report
