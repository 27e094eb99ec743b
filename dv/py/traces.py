# Synthetic readout traces

from dataclasses import dataclass, field

import numpy as np
from scipy import signal, stats

LANES = 6
FEEDLINES = 2
CHANNELS = 16
TURN = 1 << 32
CODE_MIN = -2048
CODE_MAX = 2047


@dataclass
class Channel:
    """Readout response of one qubit on its feedline."""

    index: int
    feedline: int
    frequency: int
    phase: int
    # Complex tone envelope in codes for states 0, 1 and 2
    blobs: tuple
    # Energy relaxation time of state 1 in samples; state 2 relaxes twice as fast
    t1: float
    # Probability that state 1 leaks to state 2 during one readout pulse
    leakage: float


@dataclass
class Schedule:
    """Readout pulses and integration windows on the trace timeline.

    Trace cycle 0 is the cycle in which the timestamp load first shows, so
    every NCO starts there at its phase offset.
    """

    rounds: int
    length: int = 256
    period: int = 384
    first: int = 2048
    # Cycles from the start of the readout pulse to the window opening
    lead: int = 16

    def window(self, round_index):
        return self.first + round_index * self.period

    @property
    def cycles(self):
        return self.first + self.rounds * self.period


@dataclass
class TraceSetup:
    channels: list
    schedule: Schedule
    noise: float = 60.0
    offset: tuple = (3.3, -5.6)
    # Resonator ring-up and ring-down time constant in samples
    ring: float = 50.0
    populations: tuple = (0.48, 0.48, 0.04)
    seed: int = 1


@dataclass
class Shots:
    """What each qubit did in each round, indexed [round, channel]."""

    prepared: np.ndarray
    final: np.ndarray
    jumps: np.ndarray = field(default=None)


def frequency_word(fraction):
    return int(round(fraction * TURN)) | 1


def default_channels(seed=7, gain=1.0):
    """Sixteen qubits, eight per feedline, with IF tones 41 MHz apart.

    The plan keeps every other tone and every image at least 0.058 turns per
    cycle away from a channel's baseband after the six-lane sum. gain scales
    every tone amplitude.
    """
    rng = np.random.default_rng(seed)
    channels = []
    for index in range(CHANNELS):
        slot = index >> 1
        fraction = 0.0473 + 0.0207 * slot + 0.0104 * (index & 1)
        amplitude = gain * (55.0 + 3.0 * slot)
        angle = rng.uniform(0, 2 * np.pi)

        # State 1 moves by a dispersive phase shift, state 2 further on and weaker
        shift_1 = np.deg2rad(rng.uniform(12.0, 15.0))
        shift_2 = np.deg2rad(rng.uniform(13.0, 17.0))
        blobs = (
            amplitude * np.exp(1j * angle),
            amplitude * np.exp(1j * (angle + shift_1)),
            0.93 * amplitude * np.exp(1j * (angle + shift_1 + shift_2)),
        )
        channels.append(
            Channel(
                index=index,
                feedline=index & 1,
                frequency=frequency_word(fraction),
                phase=int(rng.integers(0, TURN)),
                blobs=blobs,
                t1=rng.uniform(40e3, 90e3) * 2.0,
                leakage=0.002,
            )
        )
    return channels


def draw_jumps(rng, prepared, channel, pulse_samples):
    """Relaxation and leakage during the pulse as a continuous-time Markov chain.

    Returns the state after each jump and the sample at which it happens, as
    arrays [shot, jump] with the time set past the pulse for jumps that never
    come.
    """
    leak_rate = -np.log1p(-channel.leakage) / pulse_samples
    rates = {0: {}, 1: {0: 1.0 / channel.t1, 2: leak_rate}, 2: {1: 2.0 / channel.t1}}
    shots = prepared.shape[0]
    state = prepared.copy()
    time = np.zeros(shots)
    times = []
    states = []
    for _ in range(4):
        total = np.zeros(shots)
        for source, targets in rates.items():
            total[state == source] = sum(targets.values())
        alive = total > 0
        waiting = np.full(shots, np.inf)
        waiting[alive] = stats.expon.rvs(scale=1.0 / total[alive], random_state=rng)
        time = time + waiting

        # Pick the target of each jump in proportion to its rate
        pick = rng.uniform(size=shots)
        target = state.copy()
        for source, targets in rates.items():
            mask = (state == source) & alive
            edge = np.zeros(shots)
            for destination, rate in targets.items():
                edge_next = edge + rate / np.where(alive, total, 1.0)
                chosen = mask & (pick >= edge) & (pick < edge_next)
                target[chosen] = destination
                edge = edge_next
        happened = alive & (time < pulse_samples)
        times.append(np.where(happened, time, np.inf))
        states.append(np.where(happened, target, state))
        state = np.where(happened, target, state)
    return np.stack(states, axis=1), np.stack(times, axis=1), state


def resonator(target, ring):
    """First-order response of the readout resonator along the sample axis."""
    alpha = 1.0 - np.exp(-1.0 / ring)
    return signal.lfilter([alpha], [1.0, alpha - 1.0], target, axis=-1)


def phase_words(channel, samples):
    """NCO phase of the channel at sample indices counted from trace cycle 0, as float."""
    # Wrap in uint32, which is exact modulo one turn and much faster than a modulo
    index = np.asarray(samples).astype(np.uint32)
    word = np.uint32(channel.phase) + np.uint32(channel.frequency) * index
    return word.astype(np.float64)


def carrier(channel, first_sample, samples):
    """exp(j * NCO phase) of the channel for consecutive samples."""
    return np.exp(2j * np.pi * phase_words(channel, first_sample + np.arange(samples)) / TURN)


def quantize(values):
    return np.clip(np.rint(values), CODE_MIN, CODE_MAX).astype(np.int16)


def generate(setup, sink=None, chunk=256, states=None):
    """Generate the converter samples of both feedlines.

    sink(first_cycle, samples) receives consecutive int16 blocks of shape
    [cycles, FEEDLINES, LANES]. states, when given, fixes the prepared state
    of every [round, channel]. Returns the Shots.
    """
    schedule = setup.schedule
    rng = np.random.default_rng(setup.seed)
    period_samples = schedule.period * LANES
    pulse_samples = (schedule.lead + schedule.length) * LANES
    block_start = schedule.first - schedule.lead
    if block_start < 0 or schedule.period < schedule.lead + schedule.length:
        raise ValueError("schedule leaves no room for the readout pulses")

    # Prepared states
    if states is None:
        states = rng.choice(3, size=(schedule.rounds, CHANNELS), p=setup.populations)
    prepared = np.asarray(states, dtype=np.int64)
    final = np.zeros_like(prepared)
    jumps = np.zeros(prepared.shape, dtype=np.int64)

    # Noise alone before the first pulse
    noise_rng = np.random.default_rng(setup.seed + 1)

    def background(cycles):
        values = noise_rng.normal(0.0, setup.noise, size=(cycles, FEEDLINES, LANES))
        values += np.asarray(setup.offset)[None, :, None]
        return quantize(values)

    if sink is not None and block_start > 0:
        sink(0, background(block_start))

    sample_axis = np.arange(period_samples)
    for first_round in range(0, schedule.rounds, chunk):
        rounds = min(chunk, schedule.rounds - first_round)
        feedline_values = np.zeros((FEEDLINES, rounds, period_samples))
        for channel in setup.channels:
            # State of every sample of the pulse
            shots = prepared[first_round:first_round + rounds, channel.index]
            jump_states, jump_times, last = draw_jumps(rng, shots, channel, pulse_samples)
            final[first_round:first_round + rounds, channel.index] = last
            jumps[first_round:first_round + rounds, channel.index] = np.isfinite(jump_times).sum(axis=1)
            state = np.broadcast_to(shots[:, None], (rounds, period_samples)).copy()
            for step in range(jump_times.shape[1]):
                after = sample_axis[None, :] >= jump_times[:, step:step + 1]
                state = np.where(after, jump_states[:, step:step + 1], state)

            # Envelope through the resonator, then onto the carrier
            blobs = np.asarray(channel.blobs)
            target = np.where(sample_axis[None, :] < pulse_samples, blobs[state], 0.0)
            envelope = resonator(target, setup.ring)
            first_sample = (block_start + first_round * schedule.period) * LANES
            wave = carrier(channel, first_sample, rounds * period_samples).reshape(rounds, period_samples)
            feedline_values[channel.feedline] += np.real(envelope * wave)

        # Noise, offset and quantization
        if sink is not None:
            values = feedline_values + noise_rng.normal(0.0, setup.noise, size=feedline_values.shape)
            values += np.asarray(setup.offset)[:, None, None]
            codes = quantize(values).reshape(FEEDLINES, rounds * schedule.period, LANES)
            sink(block_start + first_round * schedule.period, np.ascontiguousarray(codes.transpose(1, 0, 2)))

    # Noise alone after the last pulse, up to a whole number of periods
    if sink is not None:
        sink(block_start + schedule.rounds * schedule.period, background(schedule.lead))

    return Shots(prepared=prepared, final=final, jumps=jumps)


def generate_array(setup, states=None):
    """Generate the whole trace in memory as int16 [cycles, FEEDLINES, LANES]."""
    trace = np.zeros((setup.schedule.cycles, FEEDLINES, LANES), dtype=np.int16)

    def sink(first, block):
        trace[first:first + block.shape[0]] = block

    shots = generate(setup, sink, states=states)
    return trace, shots


def write_file(setup, path):
    """Generate the trace into a raw little-endian int16 file."""
    with open(path, "wb") as stream:
        written = [0]

        def sink(first, block):
            if first != written[0]:
                raise RuntimeError("trace blocks out of order")
            stream.write(block.astype("<i2").tobytes())
            written[0] += block.shape[0]

        shots = generate(setup, sink)
    return shots


def read_file(path, cycles):
    return np.memmap(path, dtype="<i2", mode="r", shape=(cycles, FEEDLINES, LANES))


def generate_tones(schedule, tones, amplitudes, noise, offset, seed):
    """Converter samples of plain tones, one per feedline in each round.

    tones[f] lists the frequency words that feedline f plays in turn, one a
    round, and the amplitude in codes steps through amplitudes each time the
    list of the longer feedline starts again. Every round starts its tone at
    a random angle, lead cycles before its window. Returns the trace as int16
    [cycles, FEEDLINES, LANES] and the word and amplitude played, each
    [round, feedline].
    """
    rng = np.random.default_rng(seed)
    turn_length = max(len(words) for words in tones)
    values = rng.normal(0.0, noise, size=(schedule.cycles, FEEDLINES, LANES))
    values += np.asarray(offset)[None, :, None]
    words = np.zeros((schedule.rounds, FEEDLINES), dtype=np.int64)
    levels = np.zeros((schedule.rounds, FEEDLINES))

    for round_index in range(schedule.rounds):
        start = schedule.window(round_index) - schedule.lead
        end = min(start + schedule.period, schedule.cycles)
        index = np.arange(start * LANES, end * LANES)
        for feedline, feedline_words in enumerate(tones):
            if not feedline_words:
                continue
            word = feedline_words[round_index % len(feedline_words)]
            amplitude = amplitudes[(round_index // turn_length) % len(amplitudes)]
            angle = rng.uniform(0.0, 2.0 * np.pi)
            phase = (np.uint32(word) * index.astype(np.uint32)).astype(np.float64)
            tone = amplitude * np.cos(2.0 * np.pi * phase / TURN + angle)
            values[start:end, feedline, :] += tone.reshape(end - start, LANES)
            words[round_index, feedline] = word
            levels[round_index, feedline] = amplitude

    return quantize(values), words, levels


@dataclass
class Tone:
    """Plain tone coherent with the NCOs.

    Sample m (counted from trace cycle 0, six to a cycle) is
    level cos(2 pi (phase + m word) / 2^32 + angle), with a random angle for
    every round when angle is None.
    """

    word: int
    phase: int
    level: float
    angle: float = None


def generate_coherent(schedule, tones, noises, offset, seed):
    """Converter samples of coherent tones, one per feedline in each round.

    tones[f] lists the Tones that feedline f plays in turn, one a round, and
    the noise in codes rms steps through noises each time that list starts
    again. A tone is played no louder than 2040 - 8 noise codes, so that no
    sample reaches full scale. Returns the trace as int16
    [cycles, FEEDLINES, LANES], the index of the tone played and the noise,
    each [round, feedline].
    """
    rng = np.random.default_rng(seed)
    played = np.full((schedule.rounds, FEEDLINES), -1, dtype=np.int64)
    noise = np.zeros((schedule.rounds, FEEDLINES))

    # Background before the first tone and after the last, with the first noise level
    values = rng.normal(0.0, noises[0], size=(schedule.cycles, FEEDLINES, LANES))

    for round_index in range(schedule.rounds):
        start = schedule.window(round_index) - schedule.lead
        end = min(start + schedule.period, schedule.cycles)
        index = np.arange(start * LANES, end * LANES).astype(np.uint32)
        for feedline, feedline_tones in enumerate(tones):
            if not feedline_tones:
                continue
            tone_index = round_index % len(feedline_tones)
            sigma = noises[(round_index // len(feedline_tones)) % len(noises)]
            tone = feedline_tones[tone_index]
            level = min(tone.level, 2040.0 - 8.0 * sigma)
            if level <= 0:
                raise ValueError(f"noise of {sigma:g} codes rms leaves no room for a tone")
            angle = rng.uniform(0.0, 2.0 * np.pi) if tone.angle is None else tone.angle

            # Phase in uint32, which wraps exactly modulo one turn
            phase = (np.uint32(tone.phase) + np.uint32(tone.word) * index).astype(np.float64)
            wave = level * np.cos(2.0 * np.pi * phase / TURN + angle)
            wave += rng.normal(0.0, sigma, size=wave.shape) if sigma > 0 else 0.0
            values[start:end, feedline, :] = wave.reshape(end - start, LANES)
            played[round_index, feedline] = tone_index
            noise[round_index, feedline] = sigma

    values += np.asarray(offset)[None, :, None]
    return quantize(values), played, noise
