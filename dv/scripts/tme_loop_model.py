#!/usr/bin/env python3
import argparse
import ctypes
import math
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(Path(__file__).resolve().parent))
import tme_channel  # noqa: E402

PI_SOURCE = ROOT / "dv" / "model" / "tme_pi_adc.c"
CLOCK_HZ = 531.25e6

# LOOP ARITHMETIC OF THE SPECIFICATION
PHASE_BITS = 24       # PH, one UI per 2^24
FREQUENCY_BITS = 32   # F, 2^-32 UI per cycle
KP_SHIFT = 6          # PT = (Z * 2^KP) >>> 6
KI_SHIFT = 4          # IT = (Z * 2^KI) >>> 4
CDR_LATENCY = 6       # observation word to code
EARLY_LATENCY = 4     # adc_data to the early port; not yet stated by the equalizer specification
PI_DELAY = 4
PRODUCT_GAINS = {"acquisition": (11, 9), "tracking": (9, 7)}

RELATIVE = (0.1, 0.3, 1.0, 3.0, 10.0)   # default frequencies of the table, times f_b
FREQUENCY_GRID = np.logspace(-7, math.log10(0.5), 4000)


def loop_delay(early_latency=EARLY_LATENCY, pi_delay=PI_DELAY):
    """Cycles from the sampling of a word to the first word sampled with its correction."""
    return early_latency + CDR_LATENCY + pi_delay


# LINEAR MODEL
# Sampling error e (UI, positive late) of the word of cycle c gives a detector
# sum Z = -Kd * e. The loop subtracts its terms, so each word moves the phase by
# gp * e and the frequency by gi * e per cycle, both D cycles later, and the
# frequency adds to the phase every cycle after that.

def gains(kp, ki, kd):
    """Phase step in UI and frequency step in UI per cycle per UI of sampling error."""
    return kd * 2.0 ** (kp - KP_SHIFT - PHASE_BITS), kd * 2.0 ** (ki - KI_SHIFT - FREQUENCY_BITS)


def open_loop(frequency, gp, gi, delay):
    z_inverse = np.exp(-2j * math.pi * np.asarray(frequency, dtype=float))
    integrator = 1.0 / (1.0 - z_inverse)
    return z_inverse ** delay * (gp + gi * z_inverse * integrator) * integrator


def jitter_transfer(frequency, gp, gi, delay):
    """Sampling phase over input jitter, complex, at frequencies in cycles^-1."""
    loop = open_loop(frequency, gp, gi, delay)
    return loop / (1.0 + loop)


def poles(gp, gi, delay):
    """Closed-loop poles: z^D (z - 1)^2 + gp z^2 + (gi - gp) z = 0."""
    polynomial = np.zeros(delay + 3)
    polynomial[:3] = [1.0, -2.0, 1.0]
    polynomial[delay] += gp
    polynomial[delay + 1] += gi - gp
    return np.roots(polynomial)


def stable(gp, gi, delay):
    return bool(np.max(np.abs(poles(gp, gi, delay))) < 1.0)


def peaking(gp, gi, delay):
    """Largest |H| in dB and its frequency in cycles^-1."""
    magnitude = 20 * np.log10(np.abs(jitter_transfer(FREQUENCY_GRID, gp, gi, delay)))
    index = int(np.argmax(magnitude))
    return float(magnitude[index]), float(FREQUENCY_GRID[index])


def bandwidth(gp, gi, delay):
    """Frequency in cycles^-1 above the peak where |H| first falls to -3 dB."""
    magnitude = 20 * np.log10(np.abs(jitter_transfer(FREQUENCY_GRID, gp, gi, delay)))
    start = int(np.argmax(magnitude))
    below = np.nonzero(magnitude[start:] <= -3.0)[0]
    if len(below) == 0:
        return math.nan
    high = start + int(below[0])
    low_f, high_f = FREQUENCY_GRID[high - 1], FREQUENCY_GRID[high]
    for _ in range(60):
        middle = math.sqrt(low_f * high_f)
        if 20 * math.log10(abs(jitter_transfer(middle, gp, gi, delay))) > -3.0:
            low_f = middle
        else:
            high_f = middle
    return math.sqrt(low_f * high_f)


def simulate(frequency, amplitude, gp, gi, delay, periods=40, settle_periods=20):
    """Cycle-by-cycle difference equations driven by sinusoidal jitter. Returns the
    complex ratio of the sampling phase to the jitter at that frequency."""
    period = 1.0 / frequency
    cycles = int(math.ceil((periods + settle_periods) * period)) + delay
    jitter = amplitude * np.sin(2 * math.pi * frequency * np.arange(cycles))
    phase = np.zeros(cycles + 1)
    error = np.zeros(cycles)
    rate = 0.0
    for cycle in range(cycles):
        error[cycle] = jitter[cycle] - phase[cycle]
        source = cycle - delay + 1
        late = error[source] if source >= 0 else 0.0
        phase[cycle + 1] = phase[cycle] + rate + gp * late
        rate += gi * late
    first = int(math.ceil(settle_periods * period))
    count = int(periods * period)
    times = np.arange(first, first + count)
    reference = np.exp(-2j * math.pi * frequency * times)
    return np.dot(phase[times], reference) / np.dot(jitter[times], reference)


# DETECTOR GAIN
class Interpolator:
    """The testbench interpolator and ADC model, built as a shared library."""

    def __init__(self, folder):
        library = Path(folder) / "tme_pi_adc.so"
        command = ["cc", "-O2", "-std=c11", "-shared", "-fPIC", str(PI_SOURCE), "-lm", "-o", str(library)]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise RuntimeError(f"interpolator model not built: {result.stderr.strip()[-300:]}")
        lib = ctypes.CDLL(str(library))
        int_array = np.ctypeslib.ndpointer(np.int32, flags="C_CONTIGUOUS")
        lib.tme_pi_adc_open.argtypes = [ctypes.c_char_p] + [ctypes.c_int] * 4
        lib.tme_pi_adc_open.restype = ctypes.c_longlong
        lib.tme_pi_adc_header.argtypes = [ctypes.c_char_p]
        lib.tme_pi_adc_header.restype = ctypes.c_double
        lib.tme_pi_adc_set_start_phase.argtypes = [ctypes.c_double]
        lib.tme_pi_adc_set_initial_code.argtypes = [ctypes.c_int]
        lib.tme_pi_adc_word.argtypes = [ctypes.c_int, ctypes.c_int, int_array, int_array,
                                        ctypes.POINTER(ctypes.c_double), ctypes.POINTER(ctypes.c_longlong)]
        lib.tme_pi_adc_word.restype = ctypes.c_int
        lib.tme_pi_adc_set_jitter.argtypes = [ctypes.c_double] * 3
        lib.tme_pi_adc_theta.restype = ctypes.c_longlong
        self.lib = lib

    def play(self, path, p, sps, adc_w, late, words):
        """On-time samples, transmitted symbols and offsets of words sampled a fixed time late of
        the eye centre (UI)."""
        lib = self.lib
        if lib.tme_pi_adc_open(str(path).encode(), p, sps, adc_w, 1) <= 0:
            raise RuntimeError(f"interpolator model cannot play {path}")
        centre = lib.tme_pi_adc_header(b"centre_phase") / tme_channel.PHASE_STEPS
        lib.tme_pi_adc_set_initial_code(0)
        lib.tme_pi_adc_set_start_phase(centre + late)
        samples = np.zeros(256, dtype=np.int32)
        symbols = np.zeros(128, dtype=np.int32)
        offset = ctypes.c_double()
        first = ctypes.c_longlong()
        x = np.empty((words, p), dtype=np.int64)
        sent = np.empty((words, p), dtype=np.int64)
        offsets = np.empty(words)
        for word in range(words):
            if lib.tme_pi_adc_word(0, 1, samples, symbols, ctypes.byref(offset), ctypes.byref(first)) != 0:
                raise RuntimeError("interpolator model refused a word")
            x[word] = samples[0:p * sps:sps]
            sent[word] = symbols[:p]
            offsets[word] = offset.value
        return x, sent, offsets


def own_decisions(x, p, pam4):
    """Decisions of the block's own slicer, with the level register of the specification
    updated four words after each word."""
    words = len(x)
    decisions = np.empty_like(x)
    outer = np.empty(x.shape, dtype=bool)
    level = 0
    pending = [0, 0, 0, 0]
    for word in range(words):
        threshold = level >> 4
        magnitude = np.abs(x[word])
        is_outer = p * magnitude >= threshold
        if pam4:
            decisions[word] = np.where(x[word] >= 0, np.where(is_outer, 3, 2), np.where(is_outer, 0, 1))
            outer[word] = is_outer
        else:
            decisions[word] = np.where(x[word] >= 0, 3, 0)
            outer[word] = True
        pending.append(int(magnitude.sum()))
        total = pending.pop(0)
        level += ((total << 4) - level) >> 3
    return decisions, outer


def detector_sums(x, decisions, pam4, acquisition):
    """Z of every word, with the carry across word boundaries."""
    flat_x = x.reshape(-1)
    flat_d = decisions.reshape(-1)
    levels = 2 * flat_d - 3
    previous_x = np.concatenate([[0], flat_x[:-1]])
    previous_d = np.concatenate([[0], flat_d[:-1]])
    terms = flat_x * (2 * previous_d - 3) - previous_x * levels
    if acquisition:
        counted = np.isin(flat_d, (0, 3)) & np.isin(previous_d, (0, 3)) & (flat_d != previous_d)
        terms = np.where(counted, terms, 0)
    sums = terms.reshape(x.shape).sum(axis=1)
    if not pam4:
        sums = (sums >> 1) + (sums >> 4)
    return sums


def measure_kd(path, p=100, source="early", state="tracking", span=6, words=2000, skip=16):
    """Detector gain in Z per word per UI of late sampling (-dZ/de), from the interpolator
    model's output. Returns Kd, the lock point of the detector in UI from the eye centre,
    and the mean Z at each offset."""
    header = tme_channel.read_header(path)
    pam4 = bool(int(header["pam4"]))
    sps, adc_w = int(header["sps"]), int(header["adc_w"])
    acquisition = state == "acquisition"
    late = np.arange(-span, span + 1) / tme_channel.PHASE_STEPS
    means = []
    with tempfile.TemporaryDirectory() as folder:
        interpolator = Interpolator(folder)
        for offset in late:
            x, sent, offsets = interpolator.play(path, p, sps, adc_w, offset, words)
            if np.max(np.abs(offsets - offset)) > 1e-9:
                raise RuntimeError("the model did not sample at the asked offset")
            if source == "early":
                decisions, _ = own_decisions(x, p, pam4)
            else:
                decisions = sent
            sums = detector_sums(x, decisions, pam4, acquisition)
            means.append(float(sums[skip:].mean()))
    means = np.array(means)
    slope, intercept = np.polyfit(late, means, 1)
    return -slope, -intercept / slope, means


# BEHAVIOURAL CLOSED LOOP
# The loop arithmetic of the specification in tracking, with the own slicer on
# the early port, closed through the interpolator model. It checks that the
# linear model predicts the loop with its code steps, slew limit and detector
# noise. It is no reference for the RTL, whose bit-exact model is separate.

def closed_loop(path, kp, ki, amplitude, frequency, periods=6, settle_periods=3, p=100,
                early_latency=EARLY_LATENCY, pi_delay=PI_DELAY, max_step=4, least_words=1 << 15):
    """Measured jitter transfer (complex) of the code against sinusoidal sampling jitter, over
    whole periods and at least least_words words after settling."""
    header = tme_channel.read_header(path)
    pam4 = bool(int(header["pam4"]))
    sps, adc_w = int(header["sps"]), int(header["adc_w"])
    period = 1.0 / frequency
    periods = max(periods, int(math.ceil(least_words / period)))
    words = int(math.ceil((periods + settle_periods) * period))
    pipeline = early_latency + 4

    with tempfile.TemporaryDirectory() as folder:
        lib = Interpolator(folder).lib
        if lib.tme_pi_adc_open(str(path).encode(), p, sps, adc_w, pi_delay) <= 0:
            raise RuntimeError(f"interpolator model cannot play {path}")
        centre = lib.tme_pi_adc_header(b"centre_phase")
        code = -int(round(centre)) % tme_channel.PHASE_STEPS
        lib.tme_pi_adc_set_initial_code(code)
        lib.tme_pi_adc_set_jitter(amplitude, frequency, 0.0)

        phase = code << 17
        rate = 0
        rate_limit = max_step * 2 ** 25 - 1
        level = 0
        sums = [0] * 4
        carry_x, carry_d = 0, 0
        ready = [None] * pipeline
        theta = np.empty(words)
        samples = np.zeros(256, dtype=np.int32)
        symbols = np.zeros(128, dtype=np.int32)
        offset = ctypes.c_double()
        first = ctypes.c_longlong()
        for word in range(words):
            z = ready.pop(0)
            proportional = (z << kp) >> KP_SHIFT if z is not None else 0
            integral = (z << ki) >> KI_SHIFT if z is not None else 0
            target = phase >> 17
            step = (target - code + 64) % 128 - 64
            step = max(-max_step, min(max_step, step))
            phase = (phase + (rate >> 8) - proportional) % 2 ** PHASE_BITS
            rate = max(-rate_limit, min(rate_limit, rate - integral))

            # the word made at this edge, sampled with the code of this cycle
            lib.tme_pi_adc_word(code, 1, samples, symbols, ctypes.byref(offset), ctypes.byref(first))
            theta[word] = lib.tme_pi_adc_theta() / tme_channel.PHASE_STEPS
            code = (code + step) % 128

            # own slicer and detector on the early word
            x = samples[0:p * sps:sps].astype(np.int64)
            threshold = level >> 4
            magnitude = np.abs(x)
            outer = p * magnitude >= threshold
            if pam4:
                decided = np.where(x >= 0, np.where(outer, 3, 2), np.where(outer, 0, 1))
            else:
                decided = np.where(x >= 0, 3, 0)
            previous_x = np.concatenate([[carry_x], x[:-1]])
            previous_d = np.concatenate([[carry_d], decided[:-1]])
            total = int(np.sum(x * (2 * previous_d - 3) - previous_x * (2 * decided - 3)))
            if not pam4:
                total = (total >> 1) + (total >> 4)
            carry_x, carry_d = int(x[-1]), int(decided[-1])
            sums.append(int(magnitude.sum()))
            level += ((sums.pop(0) << 4) - level) >> 3
            ready.append(total if word >= 8 else None)

    # The code of word w answers the jitter of the same word.
    first_word = int(math.ceil(settle_periods * period))
    count = int(periods * period)
    times = np.arange(first_word, first_word + count)
    jitter = amplitude * np.sin(2 * math.pi * frequency * times)
    unwrapped = theta[times] - theta[times].mean()
    reference = np.exp(-2j * math.pi * frequency * times)
    return np.dot(unwrapped, reference) / np.dot(jitter, reference)


# COMMAND LINE
def transfer_table(kp, ki, kd, delay, frequencies=None):
    """Transfer at the given frequencies in cycles^-1, by default at RELATIVE times f_b."""
    gp, gi = gains(kp, ki, kd)
    peak, at = peaking(gp, gi, delay)
    f_b = bandwidth(gp, gi, delay)
    if frequencies is None or len(frequencies) == 0:
        frequencies = f_b * np.array(RELATIVE)
    response = jitter_transfer(frequencies, gp, gi, delay)
    return {"gp": gp, "gi": gi, "stable": stable(gp, gi, delay), "peaking_db": peak, "peak_at": at,
            "bandwidth": f_b, "frequencies": list(frequencies),
            "transfer_db": [float(20 * np.log10(abs(value))) for value in response]}


def print_transfer(label, kp, ki, kd, delay, frequencies):
    result = transfer_table(kp, ki, kd, delay, frequencies)
    bandwidth_cycles = result["bandwidth"]
    print(f"{label}: KP {kp}, KI {ki}, Kd {kd:.1f}, D {delay} cycles, "
          f"{'stable' if result['stable'] else 'UNSTABLE'}, peaking {result['peaking_db']:.2f} dB "
          f"at {result['peak_at'] * CLOCK_HZ / 1e6:.3f} MHz, "
          f"f_b {bandwidth_cycles:.3e} per cycle ({bandwidth_cycles * CLOCK_HZ / 1e6:.3f} MHz)")
    for frequency, value in zip(result["frequencies"], result["transfer_db"]):
        print(f"  |H| at {frequency:.3e} per cycle ({frequency * CLOCK_HZ / 1e6:9.4f} MHz): {value:7.2f} dB")
    return result


def self_test(record=None):
    failures = []

    def check(condition, label):
        print(("ok    " if condition else "FAIL  ") + label)
        if not condition:
            failures.append(label)

    # z-domain transfer against the difference equations
    for gp, gi, delay in ((2e-3, 2e-6, 14), (1e-2, 4e-5, 14), (5e-3, 1e-5, 3)):
        for frequency in (1e-4, 1e-3, 5e-3):
            model = jitter_transfer(frequency, gp, gi, delay)
            measured = simulate(frequency, 0.1, gp, gi, delay)
            check(abs(measured - model) < 2e-3 * max(1.0, abs(model)),
                  f"difference equations match H at {frequency:g} per cycle, gp {gp:g}, gi {gi:g}, D {delay} "
                  f"({abs(measured):.4f} against {abs(model):.4f})")

    # unit gain at low frequency, roll-off above the bandwidth
    gp, gi = 4e-3, 4e-6
    check(abs(abs(jitter_transfer(1e-8, gp, gi, 14)) - 1) < 1e-4, "|H| is 1 at low frequency")
    f_b = bandwidth(gp, gi, 14)
    check(abs(20 * math.log10(abs(jitter_transfer(f_b, gp, gi, 14))) + 3) < 0.01, f"|H(f_b)| is -3 dB ({f_b:.3e})")

    # a first-order loop without delay has f_b = gp / (2 pi) for small gp
    f_first = bandwidth(1e-3, 0.0, 0)
    check(abs(f_first / (1e-3 / (2 * math.pi)) - 1) < 0.01, f"first-order bandwidth {f_first:.4e}")

    # peaking rises with delay, and a large gain with delay is unstable
    low = peaking(5e-3, 5e-6, 2)[0]
    high = peaking(5e-3, 5e-6, 30)[0]
    check(high > low, f"peaking {low:.2f} dB at D 2, {high:.2f} dB at D 30")
    check(stable(5e-3, 5e-6, 14) and not stable(0.5, 1e-3, 14), "stability from the poles")

    # poles against the time response: an unstable loop grows
    response = simulate(1e-3, 0.1, 0.2, 1e-3, 14, periods=4, settle_periods=2)
    check(not stable(0.2, 1e-3, 14) and abs(response) > 10, f"an unstable loop diverges (|ratio| {abs(response):.1e})")

    # gains in the specification's units
    gp, gi = gains(9, 7, 2.0 ** 21)
    check(gp == 2.0 ** (21 + 9 - 30) and gi == 2.0 ** (21 + 7 - 36), "gain units: 2^(KP-30) and 2^(KI-36) per Z")

    # detector sums on known words
    x = np.array([[10, -30, 25, -10]])
    decisions = np.array([[2, 0, 3, 1]])
    expected = (10 * -3 - 0) + (-30 * 1 - 10 * -3) + (25 * -3 - (-30) * 3) + (-10 * 3 - 25 * -1)
    check(int(detector_sums(x, decisions, True, False)[0]) == expected, "Z of a PAM4 word")
    outer_only = 25 * -3 - (-30) * 3
    check(int(detector_sums(x, decisions, True, True)[0]) == outer_only, "Z in acquisition counts outer transitions")
    nrz = detector_sums(np.array([[40, -40, 40]]), np.array([[3, 0, 3]]), False, False)[0]
    z0 = (40 * -3) + (-40 * 3 - 40 * -3) + (40 * -3 - (-40) * 3)
    check(int(nrz) == (z0 >> 1) + (z0 >> 4), "NRZ Z scaled by 9/16")

    # on a record: the detector's direction, and the behavioural loop near the peak
    if record is not None:
        kd, lock, means = measure_kd(record, state="tracking")
        check(kd > 0 and np.all(np.diff(means) < 0) and abs(lock) < 2 / tme_channel.PHASE_STEPS,
              f"Z falls with late sampling on {record.name} (Kd {kd:.0f}, zero {lock * 128:+.2f} steps)")
        gp, gi = gains(9, 7, kd)
        frequency = 0.3 * bandwidth(gp, gi, loop_delay())
        linear = 20 * math.log10(abs(jitter_transfer(frequency, gp, gi, loop_delay())))
        measured = 20 * math.log10(abs(closed_loop(record, 9, 7, 0.05, frequency)))
        check(abs(measured - linear) < 0.5, f"closed loop {measured:.2f} dB against {linear:.2f} dB at 0.3 f_b")

    print(f"{len(failures)} failure(s)")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Linear model of the clock-recovery loop.")
    parser.add_argument("--self-test", action="store_true")
    parser.add_argument("--record", type=Path, help="waveform record on which to measure Kd")
    parser.add_argument("--p", type=int, default=100)
    parser.add_argument("--source", choices=("early", "decided", "both"), default="both",
                        help="decisions of the tracking detector: the own slicer or the transmitted symbols")
    parser.add_argument("--kd", type=float, help="detector gain in Z per word per UI, instead of measuring it")
    parser.add_argument("--kp", type=int)
    parser.add_argument("--ki", type=int)
    parser.add_argument("--delay", type=int, default=loop_delay(), help="loop delay D in cycles")
    parser.add_argument("--closed-loop", type=float, metavar="AMPLITUDE",
                        help="also measure the transfer of the behavioural closed loop in tracking with "
                             "jitter of this amplitude in UI")
    parser.add_argument("--freq", type=float, action="append", default=[],
                        help="frequency in cycles^-1 for |H|, repeatable; by default 0.1, 0.3, 1, 3 and 10 "
                             "times f_b")
    args = parser.parse_args()

    if args.self_test:
        return self_test(args.record)
    frequencies = np.array(args.freq)

    if (args.kp is None) != (args.ki is None):
        parser.error("give both --kp and --ki")
    if args.kd is None and args.record is None:
        parser.error("give --record or --kd")
    if args.kp is not None:
        runs = [("tracking", "early" if args.source == "both" else args.source)]
    else:
        runs = [("acquisition", "early")]
        runs += [("tracking", source) for source in ("early", "decided") if args.source in (source, "both")]

    for state, source in runs:
        kp, ki = (args.kp, args.ki) if args.kp is not None else PRODUCT_GAINS[state]
        kd = args.kd
        if kd is None:
            kd, lock, means = measure_kd(args.record, args.p, source, state)
            print(f"{args.record.name}, {source} source, {state}: Kd {kd:.1f} Z per word per UI, "
                  f"detector zero {lock * tme_channel.PHASE_STEPS:+.2f} steps from the eye centre")
            print("  mean Z from -6 to +6 steps late: " + ", ".join(f"{value:.0f}" for value in means))
            # The loop subtracts its terms, which closes a negative loop only if Z falls as the
            # sampling moves later.
            if kd <= 0 or not np.all(np.diff(means) < 0):
                print(f"error: Z does not fall with late sampling on {args.record.name}, {source} source, {state}")
                return 1
        result = print_transfer(f"{state}, {source} source", kp, ki, kd, args.delay, frequencies)
        if args.closed_loop and args.record and state == "tracking" and source == "early":
            for frequency, linear in zip(result["frequencies"], result["transfer_db"]):
                measured = 20 * math.log10(abs(closed_loop(args.record, kp, ki, args.closed_loop, frequency,
                                                           pi_delay=args.delay - EARLY_LATENCY - CDR_LATENCY)))
                print(f"  closed loop at {frequency:.3e} per cycle, {args.closed_loop} UI: |H| {measured:7.2f} dB, "
                      f"{measured - linear:+.2f} dB from the linear model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
