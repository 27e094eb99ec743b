#!/usr/bin/env python3
# Readout accuracy run against the float model

import argparse
import dataclasses
import math
import os
import subprocess
import sys
import threading

import numpy as np

import float_model
import traces

SHIFT = 21
FROZEN_RUN = 64
IQ_LIMIT = 2.0
MARGIN_LIMIT = 2.0
AGREEMENT_TARGET = 0.9999
CALIBRATION_ROUNDS = 480
PRINT_LIMIT = 50

# Tone runs. The thresholds lie far beyond the noise and the tones under
# random weights, so only a loud tone under the constant weight reaches a
# boundary, at a random angle and seldom close to it.
TONE_KINDS = ("constant", "random")
TONE_WEIGHT = (32767, -32768)
TONE_THRESHOLD = 1 << 22


def log(text):
    print(text, flush=True)


def write_plan(path, setup, dc_values, weights, params, frozen_run=FROZEN_RUN):
    schedule = setup.schedule
    with open(path, "w") as stream:
        stream.write(f"rounds {schedule.rounds}\nperiod {schedule.period}\nlength {schedule.length}\n")
        stream.write(f"first {schedule.first}\nbackground {schedule.first - schedule.lead}\n")
        stream.write(f"cycles {schedule.cycles}\nfrozen_run {frozen_run}\n")
        for feedline, value in enumerate(dc_values):
            stream.write(f"dc_value {feedline} {value}\n")
        for channel in setup.channels:
            p = params[channel.index]
            stream.write(
                f"channel {channel.index} {channel.feedline} {channel.frequency} {channel.phase} "
                + " ".join(str(value) for value in p.registers())
                + "\n"
            )
            real, imag = weights[channel.index]
            pairs = " ".join(f"{int(a)} {int(b)}" for a, b in zip(real, imag))
            stream.write(f"weights {channel.index} {pairs}\n")


def read_hardware(path):
    results = {}
    counts = {}
    summary = {}
    with open(path) as stream:
        for line in stream:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "result":
                round_index, channel = int(fields[1]), int(fields[2])
                results[(round_index, channel)] = dict(
                    type=int(fields[3]),
                    tag_channel=int(fields[4]),
                    serial=int(fields[5]),
                    state=int(fields[6]),
                    flags=int(fields[7], 16),
                    epoch=int(fields[8]),
                    open=int(fields[9]),
                    i=int(fields[10]),
                    q=int(fields[11]),
                )
            elif fields[0] == "count":
                counts[int(fields[1])] = tuple(int(value) for value in fields[2:])
            elif len(fields) == 2:
                summary[fields[0]] = fields[1]
            elif fields[0] == "end":
                summary["end"] = True
    return results, counts, summary


def testbench_command(arguments, directory, seed, coverage=True):
    command = [
        arguments.tb,
        "+test=accuracy",
        f"+seed={seed}",
        f"+verilator+seed+{seed}",
        "+verilator+rand+reset+2",
        f"+accuracy={directory}",
    ]
    if arguments.coverage and coverage:
        command.append(f"+verilator+coverage+file+{arguments.coverage}")
    return command


def run_testbenches(commands, jobs=None):
    """Run the testbenches, at most jobs of them side by side, and return their exit statuses."""
    jobs = jobs or len(commands)
    statuses = []
    for first in range(0, len(commands), jobs):
        statuses += run_batch(commands[first:first + jobs], first, len(commands) > 1)
    return statuses


def run_batch(commands, first_part, several):
    processes = []
    for command in commands:
        log("accuracy: running " + " ".join(command))
        processes.append(subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True))

    # Echo every line, with its part when there are several
    def echo(part, process):
        prefix = f"part {part}: " if several else ""
        for line in process.stdout:
            sys.stdout.write(prefix + line)
            sys.stdout.flush()

    readers = [
        threading.Thread(target=echo, args=(first_part + part, process)) for part, process in enumerate(processes)
    ]
    for reader in readers:
        reader.start()
    for reader in readers:
        reader.join()
    return [process.wait() for process in processes]


def part_starts(rounds, parts):
    """First round of every part, each a multiple of 16 so that serials stay in step."""
    starts = sorted({16 * round(rounds * part / parts / 16) for part in range(parts)})
    return [start for start in starts if start < rounds] or [0]


def write_part(directory, setup, trace, dc_values, weights, params, first_round, last_round):
    """Trace and plan of rounds [first_round, last_round), shifted to start at trace cycle 0.

    Each phase offset is advanced by the samples that the part skips, so every
    NCO phase word, and with it every window's integer IQ, equals that of the
    run in one process.
    """
    schedule = setup.schedule
    offset = first_round * schedule.period
    part_schedule = dataclasses.replace(schedule, rounds=last_round - first_round)
    channels = [
        dataclasses.replace(channel, phase=(channel.phase + channel.frequency * offset * traces.LANES) % traces.TURN)
        for channel in setup.channels
    ]
    part_setup = dataclasses.replace(setup, channels=channels, schedule=part_schedule)
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "samples.bin"), "wb") as stream:
        stream.write(np.ascontiguousarray(trace[offset:offset + part_schedule.cycles]).astype("<i2").tobytes())
    write_plan(os.path.join(directory, "plan.txt"), part_setup, dc_values, weights, params)
    hardware_path = os.path.join(directory, "hardware.txt")
    if os.path.exists(hardware_path):
        os.remove(hardware_path)


def compare(setup, trace, dc_values, weights, params, results, shots=None, errors=None):
    """Hold every hardware result to the float model; returns the failures.

    errors, when given, receives the larger IQ error of every compared shot
    by (round, channel).
    """
    schedule = setup.schedule
    failures = []
    errors_i = []
    errors_q = []
    misses = []
    erasure_misses = 0
    flag_errors = 0
    clipped = 0
    clip_misses = 0
    compared = 0
    agree_prepared_hardware = 0
    agree_prepared_float = 0
    epochs = set()

    missing = sum(
        (round_index, channel.index) not in results
        for channel in setup.channels
        for round_index in range(schedule.rounds)
    )
    if missing:
        return [f"{missing} of {schedule.rounds * len(setup.channels)} shots have no hardware result"]

    for channel in setup.channels:
        p = params[channel.index]
        real, imag = weights[channel.index]
        dc_value = dc_values[channel.feedline]
        i_float, q_float = float_model.integrate_channel(trace, channel, schedule, dc_value, real + 1j * imag, SHIFT)
        model = float_model.classify(i_float, q_float, p)
        gain = max(math.hypot(p.m00, p.m01), math.hypot(p.m10, p.m11)) / float_model.MATRIX_ONE
        erasure_tolerance = IQ_LIMIT * math.sqrt(2.0) * gain + 1.0

        for round_index in range(schedule.rounds):
            shot = round_index
            hardware = results[(round_index, channel.index)]
            compared += 1
            epochs.add(hardware["epoch"])
            expected_open = schedule.window(round_index)
            if (
                hardware["type"] != 1
                or hardware["tag_channel"] != channel.index
                or hardware["serial"] != round_index % 16
                or hardware["open"] != expected_open
            ):
                failures.append(f"shot {shot} channel {channel.index}: record {hardware} is not this window's")
                continue

            error_i = hardware["i"] - model.i[round_index]
            error_q = hardware["q"] - model.q[round_index]
            errors_i.append(error_i)
            errors_q.append(error_q)
            if errors is not None:
                errors[(round_index, channel.index)] = max(abs(error_i), abs(error_q))
            clipped += bool(model.clip[round_index])
            if abs(error_i) > IQ_LIMIT or abs(error_q) > IQ_LIMIT:
                failures.append(
                    f"shot {shot} channel {channel.index}: hardware IQ ({hardware['i']}, {hardware['q']}) "
                    f"is ({error_i:+.2f}, {error_q:+.2f}) LSB from the float IQ "
                    f"({model.i[round_index]:.2f}, {model.q[round_index]:.2f})"
                )

            # State, with the float margin of every miss
            float_state = int(model.state[round_index])
            margin = float(model.margin[round_index])
            if hardware["state"] != float_state:
                misses.append(
                    f"shot {shot} channel {channel.index}: float IQ ({model.i[round_index]:.2f}, "
                    f"{model.q[round_index]:.2f}), hardware IQ ({hardware['i']}, {hardware['q']}), "
                    f"float state {float_state}, hardware state {hardware['state']}, float margin {margin:.3f} LSB"
                )
                if margin >= MARGIN_LIMIT:
                    failures.append(f"shot {shot} channel {channel.index}: state miss {margin:.3f} LSB from a boundary")
            if shots is not None:
                agree_prepared_hardware += hardware["state"] == shots.prepared[round_index, channel.index]
                agree_prepared_float += float_state == shots.prepared[round_index, channel.index]

            # Flags: the erasure band edge and the saturation limit move with the same IQ error
            expected_flags = (1 if model.erasure[round_index] else 0) | (0x40 if model.clip[round_index] else 0)
            difference = hardware["flags"] ^ expected_flags
            if difference & 1:
                erasure_misses += 1
                if model.erasure_edge[round_index] >= erasure_tolerance:
                    failures.append(
                        f"shot {shot} channel {channel.index}: erasure {hardware['flags'] & 1}, float says "
                        f"{int(model.erasure[round_index])} with the band edge "
                        f"{model.erasure_edge[round_index]:.2f} away"
                    )
            if difference & 0x40 and model.clip_edge[round_index] < IQ_LIMIT:
                clip_misses += 1
                difference &= ~0x40
            if difference & ~1:
                flag_errors += 1
                failures.append(
                    f"shot {shot} channel {channel.index}: flags 0x{hardware['flags']:03x}, expected 0x{expected_flags:03x}"
                )
        log(f"accuracy: channel {channel.index} compared")

    if len(epochs) > 1:
        failures.append(f"results carry several epochs: {sorted(epochs)}")
    mean_i = float(np.mean(errors_i)) if errors_i else 0.0
    mean_q = float(np.mean(errors_q)) if errors_q else 0.0
    errors_i = np.abs(np.asarray(errors_i))
    errors_q = np.abs(np.asarray(errors_q))
    agreement = 1.0 - len(misses) / compared if compared else 0.0
    if agreement < AGREEMENT_TARGET:
        failures.append(f"state agreement {100 * agreement:.4f} % is below {100 * AGREEMENT_TARGET:.2f} %")

    # Figures
    log(f"accuracy: {compared} shots compared on {len(setup.channels)} channels with SHIFT = {SHIFT}")
    if compared:
        log(
            f"accuracy: max IQ error {max(errors_i.max(), errors_q.max()):.3f} LSB "
            f"(I {errors_i.max():.3f}, Q {errors_q.max():.3f}), rms "
            f"{math.sqrt(np.mean(np.concatenate([errors_i, errors_q]) ** 2)):.3f} LSB, mean "
            f"(I {mean_i:+.3f}, Q {mean_q:+.3f}) LSB, limit {IQ_LIMIT:g} LSB"
        )
        log(
            f"accuracy: state agreement {100 * agreement:.4f} % ({compared - len(misses)} of {compared}), "
            f"{len(misses)} misses, target {100 * AGREEMENT_TARGET:.2f} %"
        )
        log(
            f"accuracy: erasure flag differs on {erasure_misses} shots, clip flag on {clip_misses} within "
            f"{IQ_LIMIT:g} LSB of saturation, other flags on {flag_errors}, {clipped} float results saturate"
        )
    if compared and shots is not None:
        log(
            f"accuracy: assignment fidelity against the prepared state {100 * agree_prepared_hardware / compared:.3f} % "
            f"in hardware, {100 * agree_prepared_float / compared:.3f} % in the float model"
        )
    for miss in misses:
        log(f"miss: {miss}")
    return failures


def compare_part(part, several, directory, status, failures, status_failures, inputs):
    """Errors of one testbench run against the float model, or None without results.

    A missing or cut-short run goes to failures, and a nonzero exit status to
    status_failures. inputs is (setup, trace, dc_values, weights, params).
    """
    name = f"part {part}: " if several else ""
    hardware_path = os.path.join(directory, "hardware.txt")
    if not os.path.exists(hardware_path):
        failures.append(f"{name}the testbench wrote no results (exit status {status})")
        return None
    results, _, summary = read_hardware(hardware_path)
    if status != 0:
        status_failures.append(f"{name}testbench exit status {status}")
    if not summary.get("end"):
        failures.append(f"{name}the testbench stopped before the end of the run")
    log(f"accuracy: float model of part {part}")
    errors = {}
    failures += [name + failure for failure in compare(*inputs, results, errors=errors)]
    return errors


def fraction_of_turn(text, what):
    """Word from an integer or a fraction a/b of one turn, rounded down."""
    if "/" in text:
        numerator, denominator = (int(value) for value in text.split("/"))
        word = numerator * traces.TURN // denominator
    else:
        word = int(text, 0)
    if not 0 <= word < traces.TURN:
        raise ValueError(f"{what} {text} lies outside one turn")
    return word


def tone_word(text):
    """Frequency word and its label, from an integer or a fraction a/b of the sample rate, rounded down."""
    word = fraction_of_turn(text, "frequency word")
    if word == 0:
        raise ValueError("a frequency word of zero plays no tone")
    return (f"{word} ({text})" if "/" in text else str(word)), word


def phase_offset(text):
    """PHASE and its label: random, an integer or a fraction a/b of a turn, rounded down."""
    if text == "random":
        return text, None
    return text, fraction_of_turn(text, "phase offset")


def tone_weights(kind, length, rng):
    if kind == "constant":
        return np.full(length, TONE_WEIGHT[0], dtype=np.int64), np.full(length, TONE_WEIGHT[1], dtype=np.int64)
    return (
        rng.integers(-float_model.WEIGHT_MAX - 1, float_model.WEIGHT_MAX + 1, size=length),
        rng.integers(-float_model.WEIGHT_MAX - 1, float_model.WEIGHT_MAX + 1, size=length),
    )


def run_tones(arguments, directory):
    """Plain tones at the given frequency words, each integrated under every phase offset and weight set."""
    words = arguments.tones
    if len({word for _, word in words}) != len(words):
        log("FAIL accuracy: a frequency word is given twice")
        return 1

    # One channel for each word, phase offset and weight set, sixteen to a testbench run
    cases = [
        (label, word, phase_label, phase, kind)
        for label, word in words
        for phase_label, phase in arguments.phases
        for kind in TONE_KINDS
    ]
    groups = [cases[first:first + traces.CHANNELS] for first in range(0, len(cases), traces.CHANNELS)]
    group_words = [list(dict.fromkeys(case[1] for case in group)) for group in groups]
    turn_length = max(-(-len(played) // traces.FEEDLINES) for played in group_words)
    cycle = turn_length * len(arguments.amplitudes)
    rounds = -(-arguments.shots // len(cases))
    rounds = -(-rounds // cycle) * cycle
    noise = arguments.noise[0]
    offset = traces.TraceSetup.offset
    dc_values = [int(round(value * 65536)) for value in offset]
    rng = np.random.default_rng(arguments.seed)
    one = float_model.MATRIX_ONE

    # A noiseless trace holds one code in every lane up to the first tone, so
    # the frozen-lane detector is switched off to keep those samples untainted
    frozen_run = FROZEN_RUN if noise > 0 else 0
    log(
        f"accuracy: {len(words)} frequency words, {len(arguments.phases)} phase "
        f"{'offset' if len(arguments.phases) == 1 else 'offsets'}, {len(cases)} channels in "
        f"{len(groups)} testbench {'run' if len(groups) == 1 else 'runs'} of {rounds} rounds, "
        f"tones of {', '.join(f'{value:g}' for value in arguments.amplitudes)} codes, "
        f"{noise:g} codes rms of noise, FROZEN_RUN {frozen_run}"
    )

    # The channels of a word share its tone on one feedline
    parts = []
    for part, group in enumerate(groups):
        part_directory = os.path.join(directory, f"part{part}") if len(groups) > 1 else directory
        os.makedirs(part_directory, exist_ok=True)
        channels = []
        weights = {}
        params = {}
        labels = {}
        tones = [[] for _ in range(traces.FEEDLINES)]
        for slot, word in enumerate(group_words[part]):
            tones[slot % traces.FEEDLINES].append(word)
        for index, (label, word, phase_label, phase, kind) in enumerate(group):
            feedline = group_words[part].index(word) % traces.FEEDLINES
            if phase is None:
                phase = int(rng.integers(0, traces.TURN))
            channels.append(traces.Channel(index, feedline, word, phase, blobs=(), t1=math.inf, leakage=0.0))
            weights[index] = tone_weights(kind, arguments.length, rng)
            params[index] = float_model.Discriminator(SHIFT, one, 0, 0, one, TONE_THRESHOLD, TONE_THRESHOLD, 0)
            labels[index] = (label, phase_label, kind)
            log(
                f"accuracy: part {part} channel {index} on feedline {feedline}, word {label}, "
                f"PHASE {phase} ({phase_label}), {kind} weights"
            )

        # Trace and plan
        schedule = traces.Schedule(rounds=rounds, length=arguments.length, period=arguments.period)
        trace, played, levels = traces.generate_tones(
            schedule, tones, arguments.amplitudes, noise, offset, arguments.seed * 2 + part
        )
        full_scale = int(np.count_nonzero((trace == traces.CODE_MIN) | (trace == traces.CODE_MAX)))
        if full_scale:
            log(f"FAIL accuracy: the trace of part {part} holds {full_scale} full-scale codes")
            return 1
        setup = traces.TraceSetup(channels, schedule, noise=noise)
        with open(os.path.join(part_directory, "samples.bin"), "wb") as stream:
            stream.write(trace.astype("<i2").tobytes())
        write_plan(os.path.join(part_directory, "plan.txt"), setup, dc_values, weights, params, frozen_run)
        hardware_path = os.path.join(part_directory, "hardware.txt")
        if os.path.exists(hardware_path):
            os.remove(hardware_path)
        parts.append((part_directory, setup, trace, weights, params, labels, played, levels))

    # Testbenches, with coverage from the first only
    statuses = run_testbenches(
        [
            testbench_command(arguments, part_directory, arguments.seed, coverage=part == 0)
            for part, (part_directory, *_) in enumerate(parts)
        ],
        arguments.jobs,
    )

    # Float model, part by part
    failures = []
    worst = {}
    for part, ((part_directory, setup, trace, weights, params, labels, played, levels), status) in enumerate(
        zip(parts, statuses)
    ):
        errors = compare_part(part, len(parts) > 1, part_directory, status, failures, failures,
                              (setup, trace, dc_values, weights, params))
        if errors is None:
            continue

        # Sort each error by case and by the tone that played
        for (round_index, index), error in errors.items():
            channel = setup.channels[index]
            own = played[round_index, channel.feedline] == channel.frequency
            level = float(levels[round_index, channel.feedline]) if own else 0.0
            key = (*labels[index], level)
            if error >= worst.get(key, (-1.0,))[0]:
                worst[key] = (error, part, round_index, index)

    # Worst error of every word, then of each phase offset and weight set
    overall = 0.0
    for label, _ in words:
        entries = {key[1:]: value for key, value in worst.items() if key[0] == label}
        if not entries:
            log(f"accuracy: word {label} has no results")
            continue
        largest = max(entries.values())
        overall = max(overall, largest[0])
        log(
            f"accuracy: word {label} worst IQ error {largest[0]:.2f} LSB "
            f"(part {largest[1]} round {largest[2]} channel {largest[3]})"
        )
        for phase_label, _ in arguments.phases:
            for kind in TONE_KINDS:
                figures = [
                    f"{entries[(phase_label, kind, level)][0]:.2f} at {level:g} codes"
                    if level
                    else f"{entries[(phase_label, kind, level)][0]:.2f} under other tones"
                    for level in [*arguments.amplitudes, 0.0]
                    if (phase_label, kind, level) in entries
                ]
                log(f"accuracy: word {label} PHASE {phase_label}, {kind} weights " + ", ".join(figures))
    log(f"accuracy: worst IQ error over every word {overall:.2f} LSB, limit {IQ_LIMIT:g} LSB")

    for failure in failures[:PRINT_LIMIT]:
        log(f"ERROR {failure}")
    if len(failures) > PRINT_LIMIT:
        log(f"ERROR {len(failures) - PRINT_LIMIT} more failures")
    if failures:
        log(f"FAIL accuracy: {len(failures)} failures")
        return 1
    log("PASS accuracy")
    return 0


@dataclasses.dataclass
class RotatingChannel:
    label: str
    word: int
    period: int
    phase: int


@dataclasses.dataclass
class DetunedTone:
    name: str
    label: str
    word: int
    detune: int
    level: float
    phase: int
    angle: float


def turn_angle(text):
    """Angle in radians from radians or a fraction a/b of a turn."""
    if "/" in text:
        numerator, denominator = (int(value) for value in text.split("/"))
        return 2.0 * math.pi * numerator / denominator
    return float(text)


def rotating_channel(text):
    """WORD:PERIOD[:PHASE], weights that turn once every PERIOD cycles."""
    fields = text.split(":")
    if not 2 <= len(fields) <= 3:
        raise ValueError(f"{text} is not WORD:PERIOD[:PHASE]")
    label, word = tone_word(fields[0])
    period = int(fields[1])
    if abs(period) < 2:
        raise ValueError(f"a weight period of {period} cycles does not rotate")
    phase = fraction_of_turn(fields[2], "phase offset") if len(fields) == 3 and fields[2] != "random" else None
    return RotatingChannel(f"{fields[0]} {period:+d}", word, period, phase)


def detuned_tone(text):
    """[NAME=]WORD:DETUNE:LEVEL[:PHASE[:ANGLE]], a tone whose baseband turns once every DETUNE cycles."""
    name, _, spec = text.rpartition("=")
    fields = spec.split(":")
    if not 3 <= len(fields) <= 5:
        raise ValueError(f"{text} is not [NAME=]WORD:DETUNE:LEVEL[:PHASE[:ANGLE]]")
    _, word = tone_word(fields[0])
    detune = int(fields[1])
    level = float(fields[2])
    if not 0 < level <= 2040:
        raise ValueError(f"tone level {level:g} lies outside 0 to 2040 codes")
    phase = fraction_of_turn(fields[3], "phase offset") if len(fields) >= 4 else 0
    angle = turn_angle(fields[4]) if len(fields) == 5 and fields[4] != "random" else None
    label = name or f"{fields[0]}{detune:+d}@{level:g}"
    return DetunedTone(name, label, word, detune, level, phase, angle)


def detune_word(period):
    """Word added to the NCO word so that the baseband turns once every period cycles, rounded toward zero."""
    if period == 0:
        return 0
    return int(math.copysign(traces.TURN // (traces.LANES * abs(period)), period))


def rotating_weights(period, length):
    """wi = round(32767 cos(2 pi n / P)), wq = round(32767 sin(2 pi n / P)), with n taken modulo |P|."""
    angle = 2.0 * np.pi * (np.arange(length) % abs(period)) / period
    real = np.rint(float_model.WEIGHT_MAX * np.cos(angle)).astype(np.int64)
    imag = np.rint(float_model.WEIGHT_MAX * np.sin(angle)).astype(np.int64)
    return real, imag


def tone_relation(channel, tone):
    """Kind of case that a channel integrating a tone of its own word makes."""
    if tone.detune == 0:
        return "tone on the NCO word"
    if abs(tone.detune) != abs(channel.period):
        return "rate differs"
    if abs(channel.period) == 2:
        return "alternating at the tone rate"
    if (tone.detune > 0) == (channel.period > 0):
        return "weights turn with the tone"
    return "weights turn against the tone"


def pack_rotating(channels):
    """Channel numbers in runs of sixteen, eight to a feedline, the channels of a word kept together where they fit."""
    bins = []
    for word in dict.fromkeys(channel.word for channel in channels):
        pending = [number for number, channel in enumerate(channels) if channel.word == word]
        while pending:
            if not bins or len(bins[-1]) == traces.CHANNELS // traces.FEEDLINES:
                bins.append([])
            room = traces.CHANNELS // traces.FEEDLINES - len(bins[-1])
            bins[-1] += pending[:room]
            pending = pending[room:]
    return [bins[first:first + traces.FEEDLINES] for first in range(0, len(bins), traces.FEEDLINES)]


def run_rotating(arguments, directory):
    """Tones detuned from round-grid NCO words, integrated under weights that rotate every few cycles."""
    channels = arguments.rotating
    tones = arguments.detuned or []
    words = set(channel.word for channel in channels)
    for tone in tones:
        if tone.word not in words:
            log(f"FAIL accuracy: tone {tone.label} is on a word that no channel has")
            return 1
    for word in words:
        if not any(tone.word == word for tone in tones):
            log(f"FAIL accuracy: no tone is played at word {word}")
            return 1

    # Integer offsets, so that the DC estimate removes them exactly and a clean
    # sample equals the rounded tone
    offset = tuple(float(round(value)) for value in traces.TraceSetup.offset)
    dc_values = [int(value) << 16 for value in offset]
    noises = arguments.noise
    frozen_run = FROZEN_RUN if min(noises) > 0 else 0
    rng = np.random.default_rng(arguments.seed)
    one = float_model.MATRIX_ONE
    runs = pack_rotating(channels)

    # Each feedline plays the tones of its words in turn, and steps through
    # the noise levels each time its list starts again
    plans = []
    for run in runs:
        feedline_tones = []
        for feedline_channels in run:
            feedline_words = set(channels[number].word for number in feedline_channels)
            feedline_tones.append([tone for tone in tones if tone.word in feedline_words])
        plans.append(feedline_tones)
    cycle = max(len(played) * len(noises) for feedline_tones in plans for played in feedline_tones)
    rounds = -(-arguments.shots // len(channels))
    rounds = -(-rounds // cycle) * cycle
    log(
        f"accuracy: {len(channels)} channels with rotating weights in {len(runs)} testbench "
        f"{'run' if len(runs) == 1 else 'runs'} of {rounds} rounds, {len(tones)} tones, "
        f"{', '.join(f'{value:g}' for value in noises)} codes rms of noise, FROZEN_RUN {frozen_run}"
    )

    parts = []
    for part, (run, feedline_tones) in enumerate(zip(runs, plans)):
        part_directory = os.path.join(directory, f"part{part}") if len(runs) > 1 else directory
        os.makedirs(part_directory, exist_ok=True)
        setup_channels = []
        weights = {}
        params = {}
        owners = {}
        for feedline, feedline_channels in enumerate(run):
            for number in feedline_channels:
                channel = channels[number]
                index = len(setup_channels)
                phase = int(rng.integers(0, traces.TURN)) if channel.phase is None else channel.phase
                setup_channels.append(traces.Channel(index, feedline, channel.word, phase, (), math.inf, 0.0))
                weights[index] = rotating_weights(channel.period, arguments.length)
                params[index] = float_model.Discriminator(SHIFT, one, 0, 0, one, TONE_THRESHOLD, TONE_THRESHOLD, 0)
                owners[index] = number
                log(
                    f"accuracy: part {part} channel {index} on feedline {feedline}, word {channel.label.split()[0]}, "
                    f"PHASE 0x{phase:08x}, weights turning every {channel.period:+d} cycles"
                )
        for feedline, played in enumerate(feedline_tones):
            for tone in played:
                tone_word_played = (tone.word + detune_word(tone.detune)) % traces.TURN
                angle = "random" if tone.angle is None else f"{tone.angle:.6f}"
                log(
                    f"accuracy: part {part} feedline {feedline} tone {tone.label}, word 0x{tone_word_played:08x}, "
                    f"{tone.level:g} codes, phase 0x{tone.phase:08x}, angle {angle}"
                )

        # Trace and plan
        schedule = traces.Schedule(rounds=rounds, length=arguments.length, period=arguments.period)
        coherent = [
            [
                traces.Tone((tone.word + detune_word(tone.detune)) % traces.TURN, tone.phase, tone.level, tone.angle)
                for tone in played
            ]
            for played in feedline_tones
        ]
        trace, played, noise = traces.generate_coherent(
            schedule, coherent, noises, offset, arguments.seed * 2 + part
        )
        full_scale = int(np.count_nonzero((trace == traces.CODE_MIN) | (trace == traces.CODE_MAX)))
        if full_scale:
            log(f"FAIL accuracy: the trace of part {part} holds {full_scale} full-scale codes")
            return 1
        setup = traces.TraceSetup(setup_channels, schedule, noise=max(noises), offset=offset)
        with open(os.path.join(part_directory, "samples.bin"), "wb") as stream:
            stream.write(trace.astype("<i2").tobytes())
        write_plan(os.path.join(part_directory, "plan.txt"), setup, dc_values, weights, params, frozen_run)
        hardware_path = os.path.join(part_directory, "hardware.txt")
        if os.path.exists(hardware_path):
            os.remove(hardware_path)
        parts.append((part_directory, setup, trace, weights, params, owners, feedline_tones, played, noise))

    statuses = run_testbenches(
        [
            testbench_command(arguments, part_directory, arguments.seed, coverage=part == 0)
            for part, (part_directory, *_) in enumerate(parts)
        ],
        arguments.jobs,
    )

    # Float model, part by part, with the testbench's own verdict kept apart
    failures = []
    bench_failures = []
    worst = {}
    for part, (entry, status) in enumerate(zip(parts, statuses)):
        part_directory, setup, trace, weights, params, owners, feedline_tones, played, noise = entry
        errors = compare_part(part, len(parts) > 1, part_directory, status, failures, bench_failures,
                              (setup, trace, dc_values, weights, params))
        if errors is None:
            continue

        # Sort each error by channel, tone and noise
        for (round_index, index), error in errors.items():
            feedline = setup.channels[index].feedline
            tone = feedline_tones[feedline][played[round_index, feedline]]
            key = (owners[index], tone.label, bool(noise[round_index, feedline] > 0))
            if error >= worst.get(key, (-1.0,))[0]:
                worst[key] = (error, part, round_index, index)

    # Worst error of every tone under each channel of its word
    kinds = {}
    for tone in tones:
        for noisy in (False, True):
            figures = []
            for number, channel in enumerate(channels):
                entry = worst.get((number, tone.label, noisy))
                if channel.word != tone.word or entry is None:
                    continue
                figures.append(f"{channel.period:+d} {entry[0]:.2f}")
                kind = (tone_relation(channel, tone), noisy)
                if entry[0] >= kinds.get(kind, (-1.0,))[0]:
                    kinds[kind] = (*entry, channel.label, tone.label)
            if figures:
                state = "noisy" if noisy else "clean"
                log(f"accuracy: tone {tone.label} {state}, by weight period: " + ", ".join(figures))

    # Worst error of every kind of case, and under the tones of other words
    for (kind, noisy), (error, part, round_index, index, channel_label, tone_label) in sorted(kinds.items()):
        log(
            f"accuracy: {kind}, {'noisy' if noisy else 'clean'}: worst IQ error {error:.2f} LSB "
            f"(weights {channel_label}, tone {tone_label}, part {part} round {round_index} channel {index})"
        )
    tone_words = {tone.label: tone.word for tone in tones}
    for noisy in (False, True):
        other = [
            value
            for (number, label, noise_played), value in worst.items()
            if tone_words[label] != channels[number].word and noise_played == noisy
        ]
        if other:
            largest = max(other)
            log(
                f"accuracy: tones of another word, {'noisy' if noisy else 'clean'}: worst IQ error "
                f"{largest[0]:.2f} LSB (part {largest[1]} round {largest[2]} channel {largest[3]})"
            )
    if worst:
        overall = max(value[0] for value in worst.values())
        log(f"accuracy: worst IQ error over every case {overall:.2f} LSB, limit {IQ_LIMIT:g} LSB")

    for failure in failures[:PRINT_LIMIT]:
        log(f"ERROR {failure}")
    if len(failures) > PRINT_LIMIT:
        log(f"ERROR {len(failures) - PRINT_LIMIT} more failures")
    log(f"accuracy: float model checks {'pass' if not failures else f'fail ({len(failures)} failures)'}")
    for failure in bench_failures:
        log(f"ERROR {failure}")
    if failures or bench_failures:
        log(f"FAIL accuracy: {len(failures)} float model failures, {len(bench_failures)} failing testbench runs")
        return 1
    log("PASS accuracy")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--shots", type=int, default=2048, help="shots over every channel")
    parser.add_argument("--seed", type=int, default=31)
    parser.add_argument("--dir", required=True, help="folder for the traces and results")
    parser.add_argument("--tb", required=True, help="top-level testbench of the full build")
    parser.add_argument("--period", type=int, default=384, help="cycles between windows")
    parser.add_argument("--length", type=int, default=256, help="window length in cycles")
    parser.add_argument("--gain", type=float, default=1.0, help="scale of every tone and of the noise")
    parser.add_argument("--coverage", help="coverage data file that the testbench writes")
    parser.add_argument("--parts", type=int, default=1, help="testbench processes that share the rounds")
    parser.add_argument(
        "--tones",
        type=tone_word,
        nargs="+",
        help="drive plain tones at these frequency words instead of readout traces, each word an integer "
        "or a fraction of the sample rate such as 5/48, rounded down",
    )
    parser.add_argument(
        "--amplitudes", type=float, nargs="+", default=[600.0, 1800.0], help="tone amplitudes in codes, taken in turn"
    )
    parser.add_argument(
        "--noise",
        type=float,
        nargs="+",
        default=[30.0],
        help="noise of the tones in codes rms, several taken in turn with --rotating",
    )
    parser.add_argument(
        "--phases",
        type=phase_offset,
        nargs="+",
        default=[("random", None)],
        help="PHASE of the tone channels, each random, an integer or a fraction of a turn such as 1/4",
    )
    parser.add_argument(
        "--rotating",
        type=rotating_channel,
        nargs="+",
        help="channels with weights that turn once every PERIOD cycles, each WORD:PERIOD[:PHASE], where a "
        "negative PERIOD turns the other way",
    )
    parser.add_argument(
        "--detuned",
        type=detuned_tone,
        nargs="+",
        help="tones for --rotating, each [NAME=]WORD:DETUNE:LEVEL[:PHASE[:ANGLE]], detuned from WORD so that "
        "the baseband turns once every DETUNE cycles, at a random angle in every round unless ANGLE is given "
        "in radians or as a fraction of a turn",
    )
    parser.add_argument("--jobs", type=int, default=1, help="tone testbench runs side by side")
    arguments = parser.parse_args()
    if arguments.parts < 1 or (arguments.parts > 1 and arguments.coverage):
        parser.error("--parts must be at least 1, and 1 with --coverage")
    if arguments.jobs < 1:
        parser.error("--jobs must be at least 1")
    if len({label for label, _ in arguments.phases}) != len(arguments.phases):
        parser.error("a phase offset is given twice")
    if arguments.tones and arguments.rotating:
        parser.error("--tones and --rotating are separate runs")
    if arguments.tones and len(arguments.noise) > 1:
        parser.error("--tones takes one noise level")
    if min(arguments.noise) < 0:
        parser.error("--noise must not be negative")
    if arguments.detuned and len({tone.label for tone in arguments.detuned}) != len(arguments.detuned):
        parser.error("a tone is given twice")
    os.makedirs(arguments.dir, exist_ok=True)
    directory = os.path.abspath(arguments.dir)
    if arguments.tones:
        return run_tones(arguments, directory)
    if arguments.rotating:
        return run_rotating(arguments, directory)
    channels = traces.default_channels(gain=arguments.gain)
    noise = traces.TraceSetup(channels, traces.Schedule(rounds=1)).noise * arguments.gain
    rounds = -(-arguments.shots // len(channels))

    # DC estimates frozen at the generator's offsets
    offset = traces.TraceSetup(channels, traces.Schedule(rounds=1)).offset
    dc_values = [int(round(value * 65536)) for value in offset]

    # Calibration: weights and discriminators from labelled shots
    calibration = traces.TraceSetup(
        channels,
        traces.Schedule(rounds=CALIBRATION_ROUNDS, length=arguments.length, period=arguments.period),
        noise=noise,
        populations=(1 / 3, 1 / 3, 1 / 3),
        seed=arguments.seed * 2 + 1,
    )
    log(f"accuracy: generating {CALIBRATION_ROUNDS} calibration rounds")
    calibration_trace, calibration_shots = traces.generate_array(calibration)
    weights, params, report = float_model.calibrate(
        calibration_trace, calibration, calibration_shots.prepared, dc_values, SHIFT
    )
    for index, (centers, sigma, fidelity) in sorted(report.items()):
        separation = abs(centers[1] - centers[0]) / sigma
        log(
            f"accuracy: channel {index} {params[index]}, blob sigma {sigma:.0f} LSB, "
            f"0-1 separation {separation:.1f} sigma, calibration fidelity {100 * fidelity:.2f} %"
        )

    # Run traces and plan for the testbench
    setup = traces.TraceSetup(
        channels,
        traces.Schedule(rounds=rounds, length=arguments.length, period=arguments.period),
        noise=noise,
        seed=arguments.seed * 2,
    )
    samples_path = os.path.join(directory, "samples.bin")
    log(f"accuracy: generating {rounds} rounds ({rounds * len(channels)} shots, {setup.schedule.cycles} cycles)")
    shots = traces.write_file(setup, samples_path)
    trace = traces.read_file(samples_path, setup.schedule.cycles)
    full_scale = int(np.count_nonzero((trace == traces.CODE_MIN) | (trace == traces.CODE_MAX)))
    if full_scale:
        log(f"FAIL accuracy: the trace holds {full_scale} full-scale codes, which would taint results")
        return 1

    # One testbench per part of the rounds, or one for the whole run
    starts = part_starts(rounds, arguments.parts)
    ends = starts[1:] + [rounds]
    if len(starts) == 1:
        part_directories = [directory]
        write_plan(os.path.join(directory, "plan.txt"), setup, dc_values, weights, params)
        hardware_path = os.path.join(directory, "hardware.txt")
        if os.path.exists(hardware_path):
            os.remove(hardware_path)
    else:
        part_directories = [os.path.join(directory, f"part{part}") for part in range(len(starts))]
        for part, (first_round, last_round) in enumerate(zip(starts, ends)):
            log(f"accuracy: part {part} holds rounds {first_round} to {last_round - 1}")
            write_part(part_directories[part], setup, trace, dc_values, weights, params, first_round, last_round)
    statuses = run_testbenches(
        [testbench_command(arguments, part_directory, arguments.seed) for part_directory in part_directories]
    )

    # Merge the parts onto the rounds and window openings of the whole run
    results = {}
    failures = []
    for part, (part_directory, status, first_round) in enumerate(zip(part_directories, statuses, starts)):
        name = f"part {part} " if len(starts) > 1 else ""
        hardware_path = os.path.join(part_directory, "hardware.txt")
        if not os.path.exists(hardware_path):
            log(f"FAIL accuracy: the testbench {name}wrote no results (exit status {status})")
            return 1
        part_results, counts, summary = read_hardware(hardware_path)
        if status != 0:
            failures.append(f"testbench {name}exit status {status}")
        if not summary.get("end"):
            failures.append(f"the testbench {name}stopped before the end of the run")
        for (round_index, channel), record in part_results.items():
            record["open"] += first_round * setup.schedule.period
            results[(round_index + first_round, channel)] = record

    log("accuracy: float model")
    failures += compare(setup, trace, dc_values, weights, params, results, shots)
    for failure in failures[:PRINT_LIMIT]:
        log(f"ERROR {failure}")
    if len(failures) > PRINT_LIMIT:
        log(f"ERROR {len(failures) - PRINT_LIMIT} more failures")
    if failures:
        log(f"FAIL accuracy: {len(failures)} failures")
        return 1
    log("PASS accuracy")
    return 0


if __name__ == "__main__":
    sys.exit(main())
