#!/usr/bin/env python3
import argparse
import ctypes
import math
import subprocess
import sys
import tempfile
import time
import tomllib
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
CASES_FILE = ROOT / "dv" / "tests" / "cases" / "records.toml"
MODEL_SOURCES = [ROOT / "dv" / "model" / "tme_model.c", ROOT / "dv" / "model" / "tme_wiener.c"]
RS_MODEL_SOURCE = ROOT / "dv" / "model" / "tme_rsfec_model.c"

GRAY = np.array([0, 1, 3, 2])      # bit pair b1 b0 -> symbol index
OSNR_REFERENCE_HZ = 12.5e9
SPEED_OF_LIGHT = 299792458.0
CENTRE_SEARCH_SYMBOLS = 8

REQUIRED_KEYS = {
    "pam4", "symbols", "seed", "prbs_taps", "prbs_state", "baud_gbd", "oversample",
    "extinction_db", "tx_bw", "wavelength_nm", "gamma", "dgd_symbols",
    "obpf_bw", "obpf_order", "thermal_rel", "afe_filter", "afe_order", "afe_bw",
    "afe_offset", "phase_offset", "sps", "adc_w", "outer_fraction", "peak_fraction", "clip_gain",
    "clip_offset",
}
DISPERSION_KEYS = {"cd_ps_nm", "beta2l_ps2"}
NOISE_KEYS = {"osnr_db", "target_ber", "operating_point"}
OPTIONAL_KEYS = {"description", "kind", "osnr_margin_db", "payload", "training_symbols", "tx_rise", "reference"}
SYMBOL_KEYS = {"kind", "pam4", "symbols", "seed", "prbs_taps", "prbs_state", "levels", "response", "noise_codes",
               "sps", "adc_w"}

# OPERATING POINT
# The Wiener receiver of the product build (31 taps, reset cursor) over the whole record.
WIENER_P = 100
WIENER_NTAPS = 31
WIENER_COEF_W = 12
WIENER_MAX_POS = 8
START_UP_SYMBOLS = 1 << 13
OSNR_LOW_DB = 16.0
OSNR_HIGH_DB = 46.0
OSNR_STEP_DB = 0.05

# WAVEFORM RECORDS
PHASE_STEPS = 128                  # interpolator steps per UI
WAVEFORM_MIN_OVERSAMPLE = 32
SWEEP_COARSE = (32, 8)             # span and step of the first MMSE sweep, in steps
SWEEP_FINE = (6, 1)
# Channel keys that a waveform case must share with the case that gives its operating point
OWN_KEYS = {"description", "kind", "symbols", "seed", "prbs_state", "oversample", "osnr_db", "target_ber",
            "operating_point", "osnr_margin_db", "sps", "adc_w", "payload", "training_symbols"}

# REED-SOLOMON PAYLOAD
RS_N = 544
RS_K = 514
RS_M = 10
RS_POLY = 0x409                    # x^10 + x^3 + 1
RS_ROOTS = RS_N - RS_K             # generator roots alpha^0 to alpha^29
RS_CODEWORD_BITS = RS_N * RS_M
RS_SEED_SALT = 0x5253              # keeps the message bits apart from the ASE draws


# PARAMETERS

def load_cases(path):
    with open(path, "rb") as handle:
        cases = tomllib.load(handle)
    for name, params in cases.items():
        check_params(name, params)
    return cases


def check_params(name, params):
    if params.get("kind") == "symbol":
        check_symbol_params(name, params)
        return
    keys = set(params)
    missing = REQUIRED_KEYS - keys
    unknown = keys - REQUIRED_KEYS - DISPERSION_KEYS - NOISE_KEYS - OPTIONAL_KEYS
    if missing or unknown:
        raise ValueError(f"case {name}: missing {sorted(missing)}, unknown {sorted(unknown)}")
    if len(keys & DISPERSION_KEYS) != 1:
        raise ValueError(f"case {name}: give exactly one of cd_ps_nm and beta2l_ps2")
    if len(keys & NOISE_KEYS) != 1:
        raise ValueError(f"case {name}: give exactly one of osnr_db and target_ber")
    if "target_ber" in keys and not 0 < params["target_ber"] < 0.5:
        raise ValueError(f"case {name}: target_ber must be a ratio below 0.5")
    if params["sps"] not in (1, 2):
        raise ValueError(f"case {name}: sps must be 1 or 2")
    if not 6 <= params["adc_w"] <= 8:
        raise ValueError(f"case {name}: adc_w must be 6 to 8")
    if params["oversample"] % 2 or params["oversample"] < 4:
        raise ValueError(f"case {name}: oversample must be even and at least 4")
    if not 0.0 <= params["gamma"] <= 1.0:
        raise ValueError(f"case {name}: gamma must lie in [0, 1]")
    if params["afe_filter"] not in ("bessel", "gaussian"):
        raise ValueError(f"case {name}: afe_filter must be bessel or gaussian")
    if ("operating_point" in keys) != ("osnr_margin_db" in keys):
        raise ValueError(f"case {name}: operating_point and osnr_margin_db go together")
    if params.get("payload", "prbs") not in ("prbs", "rs"):
        raise ValueError(f"case {name}: payload must be prbs or rs")
    if ("training_symbols" in keys) != (params.get("payload") == "rs"):
        raise ValueError(f"case {name}: an rs payload needs training_symbols, and only it")
    if "training_symbols" in keys and not 0 < params["training_symbols"] < params["symbols"]:
        raise ValueError(f"case {name}: training_symbols must lie inside the record")
    if params["obpf_bw"] < 0 or params.get("tx_rise", 0.0) < 0:
        raise ValueError(f"case {name}: obpf_bw and tx_rise must not be negative")
    if params.get("reference", "record") not in ("record", "undistorted"):
        raise ValueError(f"case {name}: reference must be record or undistorted")
    if params.get("kind", "record") not in ("record", "waveform"):
        raise ValueError(f"case {name}: kind must be record or waveform")
    if params.get("kind") == "waveform":
        count = params["symbols"]
        if count & (count - 1) or count < 1024:
            raise ValueError(f"case {name}: a waveform record holds a power of two of symbols")
        if params["oversample"] < WAVEFORM_MIN_OVERSAMPLE:
            raise ValueError(f"case {name}: a waveform record needs oversample {WAVEFORM_MIN_OVERSAMPLE} or more")
    elif "operating_point" in keys:
        raise ValueError(f"case {name}: operating_point is for waveform records")


def check_symbol_params(name, params):
    keys = set(params)
    missing = SYMBOL_KEYS - keys
    unknown = keys - SYMBOL_KEYS - {"description"}
    if missing or unknown:
        raise ValueError(f"case {name}: missing {sorted(missing)}, unknown {sorted(unknown)}")
    if params["sps"] != 1:
        raise ValueError(f"case {name}: a symbol record holds one sample per symbol")
    if not 6 <= params["adc_w"] <= 8:
        raise ValueError(f"case {name}: adc_w must be 6 to 8")
    levels = params["levels"]
    if len(levels) != 4 or any(low >= high for low, high in zip(levels[:-1], levels[1:])):
        raise ValueError(f"case {name}: levels must be four rising codes")
    if not params["response"] or params["noise_codes"] < 0:
        raise ValueError(f"case {name}: give a response and a noise that is not negative")


def beta2_length(params):
    """Accumulated beta2*L in ps^2."""
    if "beta2l_ps2" in params:
        return float(params["beta2l_ps2"])
    wavelength = params["wavelength_nm"] * 1e-9
    dispersion = params["cd_ps_nm"] * 1e-3          # ps/nm -> s/m
    return -dispersion * wavelength**2 / (2 * math.pi * SPEED_OF_LIGHT) * 1e24


# TRANSMITTER

def prbs_bits(count, taps, state):
    """Fibonacci LFSR b[n] = XOR of b[n - t] over taps; the start state is the first bits."""
    taps = sorted({int(t) for t in taps})
    degree = taps[-1]
    if not 2 <= degree <= 31 or taps[0] < 1:
        raise ValueError("prbs taps must lie in 1..31")
    if not 0 < state < (1 << degree):
        raise ValueError("prbs state must be nonzero and fit the degree")

    total = count + degree
    bits = np.empty(total, dtype=np.uint8)
    bits[:degree] = (state >> np.arange(degree)) & 1

    # blocks as long as the shortest tap never read bits not yet written
    step = taps[0]
    position = degree
    while position < total:
        stop = min(position + step, total)
        block = bits[position - taps[0]:stop - taps[0]].copy()
        for tap in taps[1:]:
            block ^= bits[position - tap:stop - tap]
        bits[position:stop] = block
        position = stop
    return bits[:count]


def symbols_from_bits(bits, pam4):
    if pam4:
        return GRAY[2 * bits[0::2] + bits[1::2]]
    return 3 * bits.astype(np.int64)


def power_levels(extinction_db):
    ratio = 10 ** (extinction_db / 10)
    low = 2 / (1 + ratio)                            # mean of low and high is 1
    return low + (ratio * low - low) * np.arange(4) / 3


# FILTERS

def gaussian_response(freq, f3db):
    return np.exp((-math.log(math.sqrt(2)) / f3db**2) * (freq * freq))


def super_gaussian_response(freq, bandwidth, order):
    square = (2 / bandwidth * freq) ** 2
    return np.exp(-math.log(math.sqrt(2)) * square ** int(order))


def raised_cosine_edge_response(freq, rise):
    """Transitions of a raised-cosine shape lasting rise symbols, 0 to 100%."""
    product = 2 * rise * freq
    near = np.abs(np.abs(product) - 1) < 1e-6
    safe = np.where(near, 0.0, product)
    return np.where(near, math.pi / 4, np.cos(math.pi * rise * freq) / (1 - safe * safe))


def bessel_response(freq, f3db, order):
    coeffs = [math.factorial(2 * order - k) / (2 ** (order - k) * math.factorial(k)
              * math.factorial(order - k)) for k in range(order + 1)]
    poly = np.polynomial.Polynomial(coeffs)

    def magnitude(omega):
        return abs(coeffs[0] / poly(1j * omega))

    # bisect for the normalized 3 dB frequency
    low, high = 0.0, 10.0 * order
    for _ in range(100):
        mid = 0.5 * (low + high)
        if magnitude(mid) > 1 / math.sqrt(2):
            low = mid
        else:
            high = mid
    omega3 = 0.5 * (low + high)
    return coeffs[0] / poly(1j * omega3 * freq / f3db)


def afe_response(freq, params):
    bandwidth = params["afe_bw"]
    if bandwidth <= 0:
        return np.ones_like(freq, dtype=complex)
    if params["afe_filter"] == "gaussian":
        return gaussian_response(freq, bandwidth).astype(complex)
    return bessel_response(freq, bandwidth, params["afe_order"])


# CHANNEL

def ase_sigma(mean_power, params):
    """Standard deviation per real dimension of the ASE at the simulation rate."""
    osnr = params["osnr_db"]
    if math.isinf(osnr):
        return 0.0
    sample_rate = params["oversample"] * params["baud_gbd"] * 1e9
    noise_density = mean_power / (4 * OSNR_REFERENCE_HZ * 10 ** (osnr / 10))
    return math.sqrt(noise_density * sample_rate)


def optical_fields(params, symbols, rng):
    """Received field in both principal states, without and with ASE.

    Every filter is applied circularly over the whole record, so a record is one
    period of a repeating transmission and its first symbols carry ISI from its
    last ones.
    """
    oversample = params["oversample"]
    length = len(symbols) * oversample
    freq = np.fft.fftfreq(length, d=1 / oversample).astype(np.float32)   # in baud units

    # intensity modulation
    power = np.repeat(power_levels(params["extinction_db"]).astype(np.float32)[symbols], oversample)
    if params["tx_bw"] > 0:
        rfreq = np.fft.rfftfreq(length, d=1 / oversample).astype(np.float32)
        power = np.fft.irfft(np.fft.rfft(power) * gaussian_response(rfreq, params["tx_bw"]), length)
        power = np.maximum(power, 0.0)
    if params.get("tx_rise", 0.0) > 0:
        rfreq = np.fft.rfftfreq(length, d=1 / oversample)
        power = np.fft.irfft(np.fft.rfft(power) * raised_cosine_edge_response(rfreq, params["tx_rise"]), length)
    mean_power = float(power.mean(dtype=np.float64))
    spectrum = np.fft.fft(np.sqrt(power))

    # fibre and optical filter
    symbol_time = 1e12 / (params["baud_gbd"] * 1e9)                       # ps
    omega = (2 * math.pi / symbol_time) * freq                             # rad/ps
    # Without an optical filter the ASE fills the simulated band of oversample times the baud rate.
    obpf = np.ones(length, dtype=np.float32)
    if params["obpf_bw"] > 0:
        obpf = super_gaussian_response(freq, params["obpf_bw"], params["obpf_order"])
    common = spectrum * obpf
    if beta2_length(params) != 0:
        common *= np.exp(1j * (0.5 * beta2_length(params) * omega * omega)).astype(np.complex64)
    delay = np.exp(1j * (math.pi * params["dgd_symbols"]) * freq).astype(np.complex64)
    gamma = params["gamma"]
    along_x = common * (math.sqrt(gamma) * delay)
    along_y = common * (math.sqrt(1 - gamma) * np.conj(delay))
    clean = (np.fft.ifft(along_x), np.fft.ifft(along_y))

    # ASE in both polarizations, drawn in the frequency domain
    scale = np.float32(ase_sigma(mean_power, params) * math.sqrt(length))
    noisy = []
    for along in (along_x, along_y):
        noise = np.empty(length, dtype=np.complex64)
        noise.real = rng.standard_normal(length, dtype=np.float32)
        noise.imag = rng.standard_normal(length, dtype=np.float32)
        noise *= scale * obpf
        noisy.append(np.fft.ifft(along + noise))
    return clean, tuple(noisy), mean_power


def detect(fields):
    field_x, field_y = fields
    return field_x.real**2 + field_x.imag**2 + field_y.real**2 + field_y.imag**2


# CDR

def eye_centre(intensity_spectrum, levels, oversample):
    """Sampling offset in symbols at the peak of the pulse response seen by the CDR."""
    length = len(levels) * oversample
    level_spectrum = np.fft.fft(levels - levels.mean())
    folded = level_spectrum[np.arange(len(intensity_spectrum)) % len(levels)]
    pulse = np.fft.irfft(intensity_spectrum * np.conj(folded), length)

    span = CENTRE_SEARCH_SYMBOLS * oversample
    offsets = np.arange(-span, span + 1)
    window = pulse[offsets % length]
    peak = int(np.argmax(window))
    fraction = 0.0
    if 0 < peak < len(window) - 1:
        before, at, after = window[peak - 1], window[peak], window[peak + 1]
        curvature = before - 2 * at + after
        if curvature < 0:
            fraction = 0.5 * (before - after) / curvature
    return (offsets[peak] + fraction) / oversample


def sample(intensity_spectrum, length, oversample, offset):
    rfreq = np.fft.rfftfreq(length, d=1 / oversample)
    shifted = np.fft.irfft(intensity_spectrum * np.exp(2j * math.pi * rfreq * offset), length)
    return shifted[0::oversample], shifted[oversample // 2::oversample]


# REED-SOLOMON ENCODER
# Systematic RS(544,514) over GF(2^10). Symbol 0 of a codeword is the coefficient
# of x^543, and its bit 0 goes first on the line.

def gf_tables():
    exp = np.zeros(2 * 1023, dtype=np.int64)
    value = 1
    for power in range(1023):
        exp[power] = exp[power + 1023] = value
        value <<= 1
        if value & (1 << RS_M):
            value ^= RS_POLY
    log = np.zeros(1024, dtype=np.int64)
    log[exp[:1023]] = np.arange(1023)
    return exp, log


GF_EXP, GF_LOG = gf_tables()


def gf_mul(a, b):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    product = GF_EXP[(GF_LOG[a] + GF_LOG[b]) % 1023]
    return np.where((a == 0) | (b == 0), 0, product)


def rs_generator():
    """Coefficients of g(x), highest degree first."""
    poly = np.array([1], dtype=np.int64)
    for root in range(RS_ROOTS):
        shifted = np.append(poly, 0)
        scaled = np.insert(gf_mul(poly, GF_EXP[root]), 0, 0)
        poly = shifted ^ scaled
    return poly


RS_GENERATOR = rs_generator()


def rs_encode(messages):
    """Codewords (rows of 544 symbols) of messages (rows of 514 symbols)."""
    messages = np.atleast_2d(np.asarray(messages, dtype=np.int64))
    remainder = np.zeros((len(messages), RS_ROOTS), dtype=np.int64)
    for column in range(RS_K):
        feedback = messages[:, column] ^ remainder[:, 0]
        remainder = np.roll(remainder, -1, axis=1)
        remainder[:, -1] = 0
        remainder ^= gf_mul(feedback[:, None], RS_GENERATOR[None, 1:])
    return np.concatenate([messages, remainder], axis=1)


def codeword_bits(codewords):
    """Line bits of codewords, bit 0 of every symbol first."""
    codewords = np.atleast_2d(codewords)
    return ((codewords[:, :, None] >> np.arange(RS_M)) & 1).astype(np.uint8).reshape(-1)


def rs_payload(params, symbols):
    """The record's symbols with every whole codeword that fits after the training part
    replaced by codewords of random messages. Symbols past the last codeword keep the PRBS."""
    pam4 = bool(params["pam4"])
    first = params["training_symbols"]
    per_codeword = RS_CODEWORD_BITS // (2 if pam4 else 1)
    count = (len(symbols) - first) // per_codeword
    rng = np.random.default_rng([params["seed"], RS_SEED_SALT])
    messages = rng.integers(0, 1 << RS_M, size=(count, RS_K))
    payload = symbols_from_bits(codeword_bits(rs_encode(messages)), pam4)
    symbols = symbols.copy()
    symbols[first:first + count * per_codeword] = payload
    return symbols, count


# RECORD

def receive(params):
    """Transmitted symbols and the received intensity spectra after the front end, with the
    noiseless eye centre in symbols. With reference = "undistorted" the centre is that of the
    same channel without PMD, and its noiseless spectrum comes back as the last item."""
    check_params("override", params)
    count = params["symbols"]
    oversample = params["oversample"]
    length = count * oversample
    pam4 = bool(params["pam4"])
    rng = np.random.default_rng(params["seed"])

    bits = prbs_bits(count * (2 if pam4 else 1), params["prbs_taps"], params["prbs_state"])
    symbols = symbols_from_bits(bits, pam4)
    if params.get("payload") == "rs":
        symbols, _ = rs_payload(params, symbols)
    levels = power_levels(params["extinction_db"])[symbols]

    clean_fields, noisy_fields, mean_power = optical_fields(params, symbols, rng)
    clean = detect(clean_fields)
    noisy = detect(noisy_fields)
    if params["thermal_rel"] > 0:
        sigma = params["thermal_rel"] * clean.mean() * math.sqrt(oversample)
        noisy = noisy + sigma * rng.standard_normal(length)

    # electrical front end
    rfreq = np.fft.rfftfreq(length, d=1 / oversample)
    afe = afe_response(rfreq, params)
    clean_spectrum = np.fft.rfft(clean) * afe
    noisy_spectrum = np.fft.rfft(noisy) * afe
    centre = eye_centre(clean_spectrum, levels, oversample)

    # undistorted reference
    reference_spectrum = None
    if params.get("reference") == "undistorted":
        plain = dict(params, dgd_symbols=0.0, osnr_db=math.inf)
        plain_fields, _, _ = optical_fields(plain, symbols, np.random.default_rng(0))
        reference_spectrum = np.fft.rfft(detect(plain_fields)) * afe
        centre = eye_centre(reference_spectrum, levels, oversample)
    return symbols, clean_spectrum, noisy_spectrum, mean_power, centre, reference_spectrum


def agc(params, symbols, clean_centre, noisy_centre, reference_centre=None):
    """ADC scaling in LSB from the samples at the record's phase, and whether the peak cap
    limited it. Given the noiseless samples of the channel without PMD, the gain puts their
    outer levels at the outer fraction and the record's mean is removed."""
    top = 2 ** (params["adc_w"] - 1)
    outer = params["outer_fraction"] * top
    if reference_centre is None:
        mean_low = noisy_centre[symbols == 0].mean()
        mean_high = noisy_centre[symbols == 3].mean()
        middle = 0.5 * (mean_low + mean_high)
    else:
        mean_low = reference_centre[symbols == 0].mean()
        mean_high = reference_centre[symbols == 3].mean()
        middle = noisy_centre.mean()
    gain = 2 * outer / (mean_high - mean_low)

    # Heavy ISI pulls the outer means inward, so the gain is capped to keep the
    # noiseless peaks inside peak_fraction of full scale.
    swing = max(np.abs(clean_centre - middle).max(), 1e-12)
    peak_gain = params["peak_fraction"] * top / swing
    limited = peak_gain < gain
    gain = min(gain, peak_gain)

    def to_lsb(values):
        scaled = (values - middle) * gain + params["afe_offset"] * 2 ** (params["adc_w"] - 1)
        return scaled * params["clip_gain"] + params["clip_offset"]
    return to_lsb, gain, limited


def quantize(values, adc_w):
    top = 2 ** (adc_w - 1)
    return np.clip(np.rint(values), -top, top - 1).astype(np.int64)


def eye_figures(params, symbols, clean_lsb):
    used = [0, 1, 2, 3] if params["pam4"] else [0, 3]
    eye = [float(clean_lsb[symbols == upper].min() - clean_lsb[symbols == lower].max())
           for lower, upper in zip(used[:-1], used[1:])]
    return {
        "noiseless_level_lsb": [round(float(clean_lsb[symbols == s].mean()), 2) for s in used],
        "noiseless_eye_lsb": [round(value, 2) for value in eye],
    }


def override(params, symbols_count=None, adc_w=None, sps=None):
    params = dict(params)
    if symbols_count is not None:
        params["symbols"] = symbols_count
    if adc_w is not None:
        params["adc_w"] = adc_w
    if sps is not None:
        params["sps"] = sps
    return params


def make_record(params, symbols_count=None, adc_w=None, sps=None):
    params = override(params, symbols_count, adc_w, sps)
    symbols, clean_spectrum, noisy_spectrum, mean_power, centre, reference_spectrum = receive(params)
    length = params["symbols"] * params["oversample"]

    # fixed sampling phase
    offset = centre + params["phase_offset"]
    clean_centre, _ = sample(clean_spectrum, length, params["oversample"], offset)
    noisy_centre, noisy_half = sample(noisy_spectrum, length, params["oversample"], offset)
    reference_centre = None
    if reference_spectrum is not None:
        reference_centre, _ = sample(reference_spectrum, length, params["oversample"], offset)
    to_lsb, gain, limited = agc(params, symbols, clean_centre, noisy_centre, reference_centre)

    # ADC
    columns = [noisy_centre] if params["sps"] == 1 else [noisy_centre, noisy_half]
    codes = [quantize(to_lsb(column), params["adc_w"]) for column in columns]

    derived = {
        "beta2l_ps2_used": round(beta2_length(params), 4) + 0.0,
        "mean_power": round(mean_power, 6),
        "ase_sigma": ase_sigma(mean_power, params),
        "centre_symbols": round(float(centre), 5),
        "agc_gain_lsb": round(float(gain * params["clip_gain"]), 4),
        "agc_peak_limited": int(limited),
    }
    derived.update(eye_figures(params, symbols, to_lsb(clean_centre)))
    return params, symbols, codes, derived


# OPERATING POINT

class WienerReceiver:
    """The C model at its reset settings, fed a record word by word, so that its Wiener path
    sees the same ingress output as in a test."""

    def __init__(self, folder):
        library = Path(folder) / "tme_model.so"
        command = ["cc", "-O2", "-std=c11", "-shared", "-fPIC", *map(str, MODEL_SOURCES), "-lm",
                   "-o", str(library)]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise RuntimeError(f"model library not built: {result.stderr.strip()[-300:]}")
        lib = ctypes.CDLL(str(library))
        int_array = np.ctypeslib.ndpointer(np.int32, flags="C_CONTIGUOUS")
        lib.tme_model_init.argtypes = [ctypes.c_int] * 6
        lib.tme_model_cycle.argtypes = [ctypes.c_longlong, ctypes.c_int, ctypes.c_int]
        lib.tme_model_word.argtypes = [ctypes.c_longlong, int_array, int_array]
        lib.tme_model_pop_block.argtypes = [ctypes.POINTER(ctypes.c_longlong), ctypes.POINTER(ctypes.c_uint)]
        lib.tme_model_pop_block.restype = ctypes.c_int
        lib.tme_model_wiener.argtypes = [ctypes.POINTER(ctypes.c_double), ctypes.POINTER(ctypes.c_double)]
        lib.tme_model_wiener.restype = ctypes.c_double
        lib.tme_model_wiener_ber.argtypes = [ctypes.c_longlong, ctypes.POINTER(ctypes.c_double),
                                             ctypes.POINTER(ctypes.c_longlong), ctypes.POINTER(ctypes.c_longlong)]
        lib.tme_model_wiener_ber.restype = ctypes.c_double
        self.lib = lib

    def measure(self, symbols, codes, adc_w):
        """Wiener MMSE and bit error ratio over whole words of the record, wrapping at its end
        as the testbench does."""
        lib = self.lib
        sps = len(codes)
        words = -(-len(symbols) // WIENER_P)
        wrap = np.arange(words * WIENER_P) % len(symbols)
        samples = np.zeros((words, 256), dtype=np.int32)
        for phase, column in enumerate(codes):
            samples[:, phase:WIENER_P * sps:sps] = column[wrap].reshape(words, WIENER_P)
        sent = np.full((words, 128), -1, dtype=np.int32)
        sent[:, :WIENER_P] = symbols[wrap].reshape(words, WIENER_P)

        lib.tme_model_init(WIENER_P, WIENER_NTAPS, adc_w, WIENER_COEF_W, sps, WIENER_MAX_POS)
        cycle = 0
        block_cycle = ctypes.c_longlong()
        bits = (ctypes.c_uint * 8)()
        for _ in range(4):
            lib.tme_model_cycle(cycle, 0, 0)
            cycle += 1
        for _ in range(2):
            lib.tme_model_cycle(cycle, 1, 1)
            cycle += 1
        for word in range(words):
            lib.tme_model_cycle(cycle, 1, 1)
            while lib.tme_model_pop_block(ctypes.byref(block_cycle), bits):
                pass
            lib.tme_model_word(cycle, np.ascontiguousarray(samples[word]), np.ascontiguousarray(sent[word]))
            cycle += 1

        coef = (ctypes.c_double * WIENER_NTAPS)()
        tap = ctypes.c_double()
        mmse = lib.tme_model_wiener(coef, ctypes.byref(tap))
        thresholds = (ctypes.c_double * 3)()
        errors = ctypes.c_longlong()
        counted = ctypes.c_longlong()
        ber = lib.tme_model_wiener_ber(START_UP_SYMBOLS, thresholds, ctypes.byref(errors), ctypes.byref(counted))
        return {"mmse": mmse, "ber": ber, "bit_errors": errors.value, "bits": counted.value,
                "thresholds": [round(value, 2) for value in thresholds]}


def choose_osnr(params, receiver, symbols_count=None, adc_w=None, sps=None, log=None):
    """Lowest OSNR on a fixed grid at which the Wiener BER does not exceed the target, found by
    bisection on the case's own seed. The noise of one seed is only rescaled from one OSNR to
    the next, so the BER falls with the OSNR up to the count's own steps."""
    target = params["target_ber"]
    base = {key: value for key, value in params.items() if key != "target_ber"}
    steps = round((OSNR_HIGH_DB - OSNR_LOW_DB) / OSNR_STEP_DB)
    measured = {}
    best = None

    def evaluate(index):
        nonlocal best
        if index not in measured:
            osnr = round(OSNR_LOW_DB + index * OSNR_STEP_DB, 2)
            made = make_record(dict(base, osnr_db=osnr), symbols_count, adc_w, sps)
            result = receiver.measure(made[1], made[2], made[0]["adc_w"])
            measured[index] = result
            if log:
                log(f"  osnr {osnr:.2f} dB: Wiener BER {result['ber']:.3e} "
                    f"({result['bit_errors']} of {result['bits']} bits), MMSE {result['mmse']:.1f}")
            if result["ber"] <= target and (best is None or index < best[0]):
                best = (index, made, result)
        return measured[index]["ber"]

    low, high = 0, steps
    if evaluate(high) > target:
        raise RuntimeError(f"beyond the reach of the Wiener receiver with one ideal-feedback tap: its BER is "
                           f"{measured[high]['ber']:.3e} at {OSNR_HIGH_DB} dB, above the target {target:g}, "
                           f"so no record is made")
    if evaluate(low) <= target:
        raise RuntimeError(f"Wiener BER {target:g} is already met at {OSNR_LOW_DB} dB, the low end of the search")
    while high - low > 1:
        middle = (low + high) // 2
        if evaluate(middle) > target:
            low = middle
        else:
            high = middle
    index, made, result = best
    if index != high:
        raise RuntimeError("OSNR search lost its best point")
    record_params, symbols, codes, derived = made
    derived.update({
        "target_ber": target,
        "osnr_search_db": [OSNR_LOW_DB, OSNR_HIGH_DB, OSNR_STEP_DB],
        "wiener_ber": result["ber"],
        "wiener_bit_errors": result["bit_errors"],
        "wiener_bits": result["bits"],
        "wiener_thresholds": result["thresholds"],
        "wiener_mmse": round(result["mmse"], 3),
    })
    return record_params, symbols, codes, derived


def make_case(params, symbols_count=None, adc_w=None, sps=None, log=None):
    if params.get("kind") == "symbol":
        return make_symbol_record(params, symbols_count, adc_w, sps)
    if "target_ber" not in params:
        return make_record(params, symbols_count, adc_w, sps)
    with tempfile.TemporaryDirectory() as folder:
        return choose_osnr(params, WienerReceiver(folder), symbols_count, adc_w, sps, log)


# SYMBOL RECORD
# Samples a_k + r_1 a_(k-1) + ... on the level codes with Gaussian noise, without
# the optical channel and the front end. Levels and noise are codes at the
# case's adc_w and scale with another ADC_W. The response wraps with the record.

def make_symbol_record(params, symbols_count=None, adc_w=None, sps=None):
    scale = 2.0 ** ((adc_w or params["adc_w"]) - params["adc_w"])
    params = override(params, symbols_count, adc_w, sps)
    check_symbol_params("override", params)
    pam4 = bool(params["pam4"])
    count = params["symbols"]
    bits = prbs_bits(count * (2 if pam4 else 1), params["prbs_taps"], params["prbs_state"])
    symbols = symbols_from_bits(bits, pam4)

    levels = scale * np.array(params["levels"], dtype=float)[symbols]
    clean = sum(tap * np.roll(levels, delay) for delay, tap in enumerate(params["response"]))
    noise = scale * params["noise_codes"] * np.random.default_rng(params["seed"]).standard_normal(count)
    codes = [quantize(clean + noise, params["adc_w"])]
    return params, symbols, codes, eye_figures(params, symbols, clean)


# WAVEFORM RECORD
# The received waveform before the ADC, in LSB of the case's ADC_W, at OS points
# per UI. Point i lies at i/OS UI from the record's reference, the record repeats
# with a period of its symbols, and the sampling phase of symbol n at phase p
# (in 1/128 UI) is n + p/128 UI.

def cubic(wave, oversample, times):
    """Four-point Lagrange interpolation of a circular waveform at times in UI."""
    length = len(wave)
    position = np.asarray(times, dtype=np.float64) * oversample
    base = np.floor(position)
    u = position - base
    index = base.astype(np.int64)
    x0, x1, x2, x3 = (wave[(index + shift) % length].astype(np.float64) for shift in (-1, 0, 1, 2))
    return (-u * (u - 1) * (u - 2) / 6 * x0 + (u + 1) * (u - 1) * (u - 2) / 2 * x1
            - (u + 1) * u * (u - 2) / 2 * x2 + (u + 1) * u * (u - 1) / 6 * x3)


def waveform_codes(wave, oversample, phase, sps, adc_w):
    """ADC codes of every symbol at a fixed phase in 1/128 UI, on time then half a UI later."""
    count = len(wave) // oversample
    times = np.arange(count) + phase / PHASE_STEPS
    return [quantize(cubic(wave, oversample, times + 0.5 * column), adc_w) for column in range(sps)]


def operating_point(name, cases, folder, adc_w, sps, log=None):
    """OSNR of an operating-point case by the record rule. A record of that case already
    made in the same folder is read instead of searching again."""
    path = Path(folder) / f"{name}.rec"
    if path.exists():
        header = read_header(path)
        if "osnr_db" in header and header.get("target_ber"):
            return float(header["osnr_db"])
    params, symbols, codes, derived = make_case(cases[name], adc_w=adc_w, sps=sps, log=log)
    temporary = path.with_suffix(".rec.part")
    write_record(temporary, name, params, symbols, codes, derived)
    temporary.replace(path)
    return float(params["osnr_db"])


def waveform(params):
    """The noisy waveform in LSB, scaled as the symbol-rate records are, at the noiseless
    eye centre."""
    symbols, clean_spectrum, noisy_spectrum, mean_power, centre, reference_spectrum = receive(params)
    length = params["symbols"] * params["oversample"]
    clean_centre, _ = sample(clean_spectrum, length, params["oversample"], centre)
    noisy_centre, noisy_half = sample(noisy_spectrum, length, params["oversample"], centre)
    reference_centre = None
    if reference_spectrum is not None:
        reference_centre, _ = sample(reference_spectrum, length, params["oversample"], centre)
    to_lsb, gain, limited = agc(params, symbols, clean_centre, noisy_centre, reference_centre)
    wave = to_lsb(np.fft.irfft(noisy_spectrum, length)).astype(np.float32)
    return {"symbols": symbols, "wave": wave, "centre": centre, "to_lsb": to_lsb, "gain": gain,
            "limited": limited, "mean_power": mean_power, "clean_centre": clean_centre,
            "noisy_centre": noisy_centre, "noisy_half": noisy_half}


def make_waveform(name, cases, folder, symbols_count=None, adc_w=None, sps=None, log=None):
    params = override(cases[name], symbols_count, adc_w, sps)
    derived = {}
    if "operating_point" in params:
        reference = cases[params["operating_point"]]
        differ = sorted(key for key in set(params) | set(reference) - OWN_KEYS
                        if key not in OWN_KEYS and params.get(key) != reference.get(key))
        if differ:
            raise ValueError(f"case {name}: channel differs from {params['operating_point']} in {differ}")
        point = operating_point(params["operating_point"], cases, folder, params["adc_w"], params["sps"], log)
        derived["operating_point"] = params.pop("operating_point")
        derived["operating_point_db"] = point
        derived["osnr_margin_db"] = params.pop("osnr_margin_db")
        params["osnr_db"] = round(point + derived["osnr_margin_db"], 2)
    check_params(name, params)

    made = waveform(params)
    symbols, wave, centre, to_lsb = made["symbols"], made["wave"], made["centre"], made["to_lsb"]
    if params.get("payload") == "rs":
        _, count = rs_payload(params, symbols)
        derived["rs_first_symbol"] = params["training_symbols"]
        derived["rs_codewords"] = count
    oversample = params["oversample"]

    # interpolation error against exact band-limited resampling
    exact = to_lsb(np.concatenate([made["noisy_centre"], made["noisy_half"]]))
    times = np.arange(params["symbols"]) + centre
    interpolated = np.concatenate([cubic(wave, oversample, times), cubic(wave, oversample, times + 0.5)])
    interpolation_error = float(np.abs(interpolated - exact).max())

    # Wiener MMSE at fixed phases around the eye centre
    centre_phase = PHASE_STEPS * centre
    sweep = {}
    with tempfile.TemporaryDirectory() as scratch:
        receiver = WienerReceiver(scratch)

        def measure(phase):
            if phase not in sweep:
                codes = waveform_codes(wave, oversample, phase, params["sps"], params["adc_w"])
                sweep[phase] = receiver.measure(symbols, codes, params["adc_w"])
            return sweep[phase]["mmse"]

        start = int(round(centre_phase))
        best = start
        for span, step in (SWEEP_COARSE, SWEEP_FINE):
            best = min(range(best - span, best + span + 1, step), key=lambda phase: (measure(phase), abs(phase - start)))
    if log:
        log("  phase " + ", ".join(f"{phase - start:+d}:{sweep[phase]['mmse']:.1f}" for phase in sorted(sweep)))

    phases = sorted(sweep)
    derived.update({
        "beta2l_ps2_used": round(beta2_length(params), 4) + 0.0,
        "mean_power": round(made["mean_power"], 6),
        "ase_sigma": ase_sigma(made["mean_power"], params),
        "centre_symbols": round(float(centre), 5),
        "centre_phase": round(float(centre_phase), 3),
        "best_phase": best,
        "best_mmse": round(sweep[best]["mmse"], 3),
        "best_wiener_ber": sweep[best]["ber"],
        "centre_mmse": round(sweep[start]["mmse"], 3),
        "centre_wiener_ber": sweep[start]["ber"],
        "sweep_phases": phases,
        "sweep_mmse": [round(sweep[phase]["mmse"], 3) for phase in phases],
        "interpolation": "cubic",
        "interpolation_error_lsb": round(interpolation_error, 5),
        "agc_gain_lsb": round(float(made["gain"] * params["clip_gain"]), 4),
        "agc_peak_limited": int(made["limited"]),
    })
    derived.update(eye_figures(params, symbols, to_lsb(made["clean_centre"])))
    return params, symbols, wave, derived


def write_waveform(path, name, params, symbols, wave, derived):
    header = ["# tme waveform record", f"# name {name}"]
    for key in ("pam4", "sps", "adc_w", "symbols", "oversample"):
        header.append(f"# {key} {format_value(params[key])}")
    for key in sorted(params):
        if key not in ("pam4", "sps", "adc_w", "symbols", "oversample", "description", "kind"):
            header.append(f"# {key} {format_value(params[key])}")
    for key, value in derived.items():
        header.append(f"# {key} {format_value(value)}")
    header.append("# end")
    with open(path, "wb") as handle:
        handle.write(("\n".join(header) + "\n").encode())
        handle.write(symbols.astype(np.int8).tobytes())
        handle.write(wave.astype("<f4").tobytes())


def read_header(path):
    header = {}
    with open(path, "rb") as handle:
        for raw in handle:
            line = raw.decode(errors="replace").strip()
            if not line.startswith("#"):
                break
            if line == "# end":
                break
            parts = line[1:].split(None, 1)
            if len(parts) == 2:
                header[parts[0]] = parts[1]
    return header


def read_waveform(path):
    """Header, symbols and waveform of a waveform record."""
    with open(path, "rb") as handle:
        data = handle.read()
    end = data.index(b"\n# end\n") + len(b"\n# end\n")
    header = read_header(path)
    count = int(header["symbols"])
    oversample = int(header["oversample"])
    symbols = np.frombuffer(data, dtype=np.int8, count=count, offset=end).astype(np.int64)
    wave = np.frombuffer(data, dtype="<f4", count=count * oversample, offset=end + count)
    return header, symbols, wave


def format_value(value):
    if isinstance(value, bool):
        return str(int(value))
    if isinstance(value, (list, tuple)):
        return ",".join(format_value(item) for item in value)
    if isinstance(value, float):
        return repr(value) if not math.isinf(value) else "inf"
    return str(value).replace(" ", "_")


def write_record(path, name, params, symbols, codes, derived):
    header = ["# tme channel record", f"# name {name}"]
    for key in ("pam4", "sps", "adc_w", "symbols"):
        header.append(f"# {key} {format_value(params[key])}")
    for key in sorted(params):
        if key not in ("pam4", "sps", "adc_w", "symbols", "description"):
            header.append(f"# {key} {format_value(params[key])}")
    for key, value in derived.items():
        header.append(f"# {key} {format_value(value)}")
    table = np.column_stack([symbols] + codes)
    with open(path, "w") as handle:
        handle.write("\n".join(header) + "\n")
        np.savetxt(handle, table, fmt="%d")


# SELF TEST

def self_test(cases):
    base = dict(cases["clean_pam4"])
    failures = []

    def check(condition, label):
        print(("ok    " if condition else "FAIL  ") + label)
        if not condition:
            failures.append(label)

    # PRBS period and balance
    for taps in ([7, 6], [9, 5], [15, 14]):
        degree = max(taps)
        period = 2**degree - 1
        bits = prbs_bits(2 * period + degree, taps, 1)
        windows = np.zeros(period, dtype=np.int64)
        for i in range(degree):
            windows |= bits[i:i + period].astype(np.int64) << i
        check(np.array_equal(bits[:period + degree], bits[period:2 * period + degree])
              and len(np.unique(windows)) == period,
              f"prbs{degree} period {period}")
        check(int(bits[:period].sum()) == 2 ** (degree - 1), f"prbs{degree} balance")

    # PRBS31 block generator against a bit-serial LFSR
    state = 0x2AAAAAAB
    reference = []
    register = [(state >> i) & 1 for i in range(31)]
    for _ in range(4000):
        reference.append(register[0])
        register = register[1:] + [register[3] ^ register[0]]      # b[n] = b[n-28] ^ b[n-31]
    long_bits = prbs_bits(1 << 22, [31, 28], state)
    check(np.array_equal(long_bits[:4000], np.array(reference, dtype=np.uint8)),
          "prbs31 matches bit-serial LFSR")
    check(abs(long_bits.mean() - 0.5) < 2e-3, f"prbs31 balance over 2^22 bits ({long_bits.mean():.5f})")

    # Gray map
    pairs = np.array([0, 0, 0, 1, 1, 1, 1, 0], dtype=np.uint8)
    check(list(symbols_from_bits(pairs, True)) == [0, 1, 2, 3], "pam4 gray map")
    check(list(symbols_from_bits(np.array([0, 1], np.uint8), False)) == [0, 3], "nrz map")

    # ASE density in 12.5 GHz over both polarizations
    params = dict(base, osnr_db=20.0, symbols=16384)
    symbols = symbols_from_bits(prbs_bits(2 * params["symbols"], [31, 28], 0x7FFFFFFF), True)
    clean, noisy, mean_power = optical_fields(params, symbols, np.random.default_rng(7))
    length = len(noisy[0])
    rate = params["oversample"] * params["baud_gbd"] * 1e9
    freq = np.fft.fftfreq(length, d=1 / params["oversample"])
    band = np.abs(freq) < 0.25
    density = sum(np.mean(np.abs(np.fft.fft(noisy[i] - clean[i])[band]) ** 2) for i in (0, 1)) / (length * rate)
    measured = 10 * math.log10(mean_power / (density * OSNR_REFERENCE_HZ))
    check(abs(measured - 20.0) < 0.1, f"ase density meets osnr 20 dB ({measured:.2f} dB)")

    out_band = (np.abs(freq) > 2.5) & (np.abs(freq) < 3.5)
    obpf = super_gaussian_response(freq, params["obpf_bw"], params["obpf_order"])
    ratio = sum(np.mean(np.abs(np.fft.fft(noisy[i] - clean[i])[out_band]) ** 2) for i in (0, 1))
    ratio /= density * length * rate
    expected = np.mean(obpf[out_band] ** 2)
    check(abs(ratio / expected - 1) < 0.2, f"ase shaped by the optical filter ({ratio:.4f}, {expected:.4f})")

    # first-order PMD adds the intensities of the two principal states
    params = dict(base, osnr_db=math.inf, cd_ps_nm=40.0, symbols=8192)
    shift = params["oversample"] // 4
    reference = detect(optical_fields(dict(params, dgd_symbols=0.0), symbols[:8192], np.random.default_rng(1))[0])
    for gamma in (0.5, 0.2):
        fields = optical_fields(dict(params, gamma=gamma, dgd_symbols=0.5), symbols[:8192],
                                np.random.default_rng(1))[0]
        expected = gamma * np.roll(reference, -shift) + (1 - gamma) * np.roll(reference, shift)
        error = np.abs(detect(fields) - expected).max()
        check(error < 1e-4, f"pmd gamma={gamma} dgd=0.5 splits the intensity ({error:.1e})")

    # thermal noise level after a Gaussian AFE
    quiet = dict(base, osnr_db=math.inf, afe_filter="gaussian", afe_bw=0.5, symbols=32768)
    _, _, reference_codes, derived = make_record(quiet)
    _, _, codes, _ = make_record(dict(quiet, thermal_rel=0.05))
    noise_bandwidth = 0.5 * 0.5 * math.sqrt(math.pi / math.log(2))
    expected = 0.05 * derived["mean_power"] * math.sqrt(noise_bandwidth / 0.5) * derived["agc_gain_lsb"]
    measured = np.std(codes[0] - reference_codes[0])
    check(abs(measured / expected - 1) < 0.05, f"thermal rms {measured:.2f} LSB, expected {expected:.2f}")

    # AFE responses
    for order in (2, 3, 4, 5):
        response = bessel_response(np.array([0.0, 0.01, 0.5, 0.51, 1.0]), 1.0, order)
        delay = -np.diff(np.unwrap(np.angle(response)))[[0, 2]] / (2 * math.pi * 0.01)
        check(abs(abs(response[4]) - 1 / math.sqrt(2)) < 1e-6 and abs(response[0] - 1) < 1e-12
              and abs(delay[1] / delay[0] - 1) < 0.03,
              f"bessel order {order} 3 dB point and flat delay ({delay[1] / delay[0]:.4f})")
    check(abs(gaussian_response(np.array([0.7]), 0.7)[0] - 1 / math.sqrt(2)) < 1e-6, "gaussian 3 dB point")

    # ideal channel lands on the levels
    ideal = dict(base, osnr_db=math.inf, thermal_rel=0.0, tx_bw=0.0, cd_ps_nm=0.0,
                 dgd_symbols=0.0, obpf_bw=12.0, afe_filter="gaussian", afe_bw=2.0,
                 oversample=16, symbols=4096)
    for pam4 in (1, 0):
        for width in (6, 8):
            case = dict(ideal, pam4=pam4, adc_w=width, sps=2)
            _, symbols, codes, _ = make_record(case)
            outer = case["outer_fraction"] * 2 ** (width - 1)
            target = -outer + 2 * outer * symbols / 3
            error = np.abs(codes[0] - target).max()
            check(error <= 1.0, f"ideal channel pam4={pam4} adc_w={width} within one code ({error:.2f})")

    # symbol record on its levels, and its noise
    case = {"kind": "symbol", "pam4": 1, "symbols": 65536, "seed": 5, "prbs_taps": [31, 28],
            "prbs_state": 0x2AAAAAAB, "levels": [-72, -24, 24, 72], "response": [1.0, 0.45],
            "noise_codes": 0.0, "sps": 1, "adc_w": 8}
    _, symbols, codes, _ = make_case(case)
    levels = np.array(case["levels"])[symbols]
    expected = np.rint(levels + 0.45 * np.roll(levels, 1))
    check(np.array_equal(codes[0], expected), "symbol record without noise is the response on the levels")
    _, _, narrow, _ = make_case(case, adc_w=6)
    check(np.abs(narrow[0] - expected / 4).max() <= 0.5, "symbol record at adc_w 6 is scaled by 1/4")
    _, _, noisy, _ = make_case(dict(case, noise_codes=1.5))
    measured = np.std(noisy[0] - levels - 0.45 * np.roll(levels, 1))
    check(abs(measured / math.sqrt(1.5**2 + 1 / 12) - 1) < 0.03, f"symbol record noise rms {measured:.3f} codes")

    # eye centre of a symmetric pulse
    symmetric = dict(base, osnr_db=math.inf, afe_filter="gaussian", afe_bw=0.6, symbols=16384)
    eyes = {}
    for offset in (-0.25, -0.125, 0.0, 0.125, 0.25):
        _, _, _, derived = make_record(dict(symmetric, phase_offset=offset))
        eyes[offset] = min(derived["noiseless_eye_lsb"])
    oversample = symmetric["oversample"]
    check(abs(derived["centre_symbols"] - (oversample - 1) / (2 * oversample)) < 1e-3,
          f"symmetric pulse centre at {derived['centre_symbols']}")
    check(all(eyes[0.0] > eyes[offset] for offset in eyes if offset != 0.0),
          "eye opening largest at the centre (" + ", ".join(f"{k:g}:{v:.1f}" for k, v in eyes.items()) + ")")

    # raised-cosine transitions
    oversample = 64
    steps = np.repeat(np.array([0.0, 1.0] * 4), 16 * oversample)
    rfreq = np.fft.rfftfreq(len(steps), d=1 / oversample)
    edged = np.fft.irfft(np.fft.rfft(steps) * raised_cosine_edge_response(rfreq, 0.5), len(steps))
    times = (np.arange(-oversample, oversample) + 0.5) / oversample
    expected = np.where(times < -0.25, 0.0, np.where(times > 0.25, 1.0, 0.5 - 0.5 * np.cos(2 * math.pi * (times + 0.25))))
    error = np.abs(edged[16 * oversample - oversample:16 * oversample + oversample] - expected).max()
    check(error < 0.01, f"raised-cosine edge over half a symbol ({error:.1e})")

    # ASE without an optical filter
    params = dict(base, osnr_db=20.0, obpf_bw=0.0, symbols=16384)
    symbols = symbols_from_bits(prbs_bits(2 * params["symbols"], [31, 28], 0x7FFFFFFF), True)
    clean, noisy, mean_power = optical_fields(params, symbols, np.random.default_rng(7))
    length = len(noisy[0])
    freq = np.fft.fftfreq(length, d=1 / params["oversample"])
    in_band = sum(np.mean(np.abs(np.fft.fft(noisy[i] - clean[i])[np.abs(freq) < 0.25]) ** 2) for i in (0, 1))
    out_band = sum(np.mean(np.abs(np.fft.fft(noisy[i] - clean[i])[np.abs(freq) > 3.5]) ** 2) for i in (0, 1))
    check(abs(out_band / in_band - 1) < 0.05, f"ase flat without an optical filter ({out_band / in_band:.3f})")

    # undistorted reference: phase and gain of the channel without PMD
    plain = dict(base, osnr_db=math.inf, tx_bw=0.0, tx_rise=0.5, obpf_bw=0.0, afe_order=3, extinction_db=10.0,
                 reference="undistorted", symbols=16384)
    _, symbols, codes, undistorted = make_record(dict(plain, dgd_symbols=0.0))
    outer = plain["outer_fraction"] * 2 ** (plain["adc_w"] - 1)
    levels = undistorted["noiseless_level_lsb"]
    check(abs(levels[3] - levels[0] - 2 * outer) < 0.05 and abs(codes[0].mean()) < 0.5,
          f"undistorted reference at DGD 0: outer levels {levels[0]}, {levels[3]}, mean {codes[0].mean():.2f}")
    _, _, _, split = make_record(dict(plain, dgd_symbols=1.0))
    check(split["centre_symbols"] == undistorted["centre_symbols"] and split["agc_gain_lsb"] == undistorted["agc_gain_lsb"],
          f"undistorted reference at DGD 1 keeps phase {split['centre_symbols']} and gain {split['agc_gain_lsb']}")

    # PMD with all power in one principal state
    plain = dict(base, osnr_db=math.inf, cd_ps_nm=30.0, gamma=0.5, dgd_symbols=0.0, symbols=8192)
    _, _, reference_codes, _ = make_record(plain)
    for gamma in (0.0, 1.0):
        _, _, codes, _ = make_record(dict(plain, gamma=gamma, dgd_symbols=1.0))
        difference = np.abs(codes[0] - reference_codes[0])
        check(difference.max() <= 1 and np.mean(difference > 0) < 1e-3,
              f"pmd gamma={gamma:g} equals no pmd (max {difference.max()}, "
              f"{np.count_nonzero(difference)} differ)")
    _, _, codes, _ = make_record(dict(plain, gamma=0.5, dgd_symbols=1.0))
    check(np.abs(codes[0] - reference_codes[0]).max() > 4, "pmd gamma=0.5 dgd=1 differs from no pmd")

    # clipping
    for width in (6, 8):
        top = 2 ** (width - 1)
        _, _, codes, _ = make_record(dict(base, symbols=8192, adc_w=width, clip_gain=1.6, clip_offset=3))
        samples = codes[0]
        check(samples.min() == -top and samples.max() == top - 1
              and np.count_nonzero(samples == top - 1) > 100 and np.count_nonzero(samples == -top) > 100,
              f"clipping at adc_w={width}")

    # AFE offset
    _, _, plain_codes, _ = make_record(dict(base, symbols=8192))
    _, _, offset_codes, _ = make_record(dict(base, symbols=8192, afe_offset=0.1))
    shift = np.mean(offset_codes[0] - plain_codes[0])
    check(abs(shift - 12.8) < 0.1, f"afe offset 0.1 of full scale moves codes by {shift:.2f}")

    # sample 0 of sps 2 is the sps 1 sample
    noisy = dict(base, osnr_db=30.0, symbols=8192)
    _, _, single, _ = make_record(dict(noisy, sps=1))
    _, _, double, _ = make_record(dict(noisy, sps=2))
    check(np.array_equal(single[0], double[0]) and len(double) == 2, "sps 2 sample 0 equals sps 1")

    # seeds
    _, symbols_a, codes_a, _ = make_record(noisy)
    _, symbols_b, codes_b, _ = make_record(noisy)
    _, symbols_c, codes_c, _ = make_record(dict(noisy, seed=noisy["seed"] + 1))
    check(np.array_equal(codes_a[0], codes_b[0]) and np.array_equal(symbols_a, symbols_b), "same seed, same record")
    check(np.array_equal(symbols_a, symbols_c) and np.mean(codes_a[0] != codes_c[0]) > 0.2,
          "other seed, other noise")

    # symbols line up with their samples
    _, symbols, codes, _ = make_record(dict(cases["cd_pam4"], symbols=16384))
    centred = symbols - symbols.mean()
    lags = range(-3, 4)
    correlation = [np.dot(np.roll(centred, lag), codes[0]) for lag in lags]
    check(int(np.argmax(correlation)) == 3, "cd record peak correlation at lag 0")

    # waveform records: the symbol-rate record's codes at the centre, with no seam at the wrap
    wave_case = {key: value for key, value in cases["wf_g05_d0"].items()
                 if key not in ("kind", "operating_point", "osnr_margin_db")}
    wave_case.update(osnr_db=30.0, symbols=4096, phase_offset=0.0)
    made = waveform(wave_case)
    _, symbols, codes, _ = make_record(wave_case)
    played = waveform_codes(made["wave"], wave_case["oversample"], PHASE_STEPS * made["centre"], 1,
                            wave_case["adc_w"])[0]
    difference = np.abs(played - codes[0])
    check(np.array_equal(symbols, made["symbols"]) and difference.max() <= 1 and np.mean(difference > 0) < 1e-3,
          f"waveform at the centre gives the record's codes ({np.count_nonzero(difference)} of {len(played)} "
          f"differ by one)")
    wave, oversample = made["wave"], wave_case["oversample"]
    count = wave_case["symbols"]
    spectrum = np.fft.rfft(wave.astype(np.float64))
    errors = []
    for start in (count - 3.0, count / 2):
        times = start + np.arange(6 * oversample) / (oversample * 1.37)
        exact = np.array([np.fft.irfft(spectrum * np.exp(2j * math.pi * np.fft.rfftfreq(len(wave), 1 / oversample)
                                                         * (time - count / 2)), len(wave))[len(wave) // 2]
                          for time in times[::16]])
        errors.append(np.abs(cubic(wave, oversample, times[::16]) - exact).max())
    check(errors[0] < 0.01 and errors[1] < 0.01,
          f"cubic interpolation across the wrap {errors[0]:.1e} LSB, in the middle {errors[1]:.1e} LSB")

    rs_self_test(check)

    print(f"{len(failures)} failure(s)")
    return 1 if failures else 0


# The encoder against the decoder of the C model: clean codewords decode with no
# error, and up to 15 symbol errors anywhere are corrected with their counts.
def rs_self_test(check):
    with tempfile.TemporaryDirectory() as scratch:
        library = Path(scratch) / "tme_rsfec_model.so"
        command = ["cc", "-O2", "-std=c11", "-shared", "-fPIC", str(RS_MODEL_SOURCE), "-o", str(library)]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            check(False, f"decoder model not built: {result.stderr.strip()[-300:]}")
            return
        lib = ctypes.CDLL(str(library))
        short_array = np.ctypeslib.ndpointer(np.uint16, flags="C_CONTIGUOUS")
        lib.tme_rsfec_model_decode.argtypes = [short_array, short_array, ctypes.POINTER(ctypes.c_int),
                                               ctypes.POINTER(ctypes.c_int), ctypes.POINTER(ctypes.c_int)]
        lib.tme_rsfec_model_decode.restype = ctypes.c_int

        def decode(received):
            delivered = np.zeros(RS_N, dtype=np.uint16)
            errors, bit_errors, zero = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
            correctable = lib.tme_rsfec_model_decode(np.ascontiguousarray(received, dtype=np.uint16), delivered,
                                                     errors, bit_errors, zero)
            return correctable, delivered, errors.value, bit_errors.value

        rng = np.random.default_rng(5440)
        codewords = rs_encode(rng.integers(0, 1 << RS_M, size=(40, RS_K)))
        clean = [decode(word) for word in codewords]
        check(all(c == 1 and e == 0 and np.array_equal(d, w) for (c, d, e, _), w in zip(clean, codewords)),
              "rs encoder: 40 random codewords decode clean in the C model")
        check(decode(rs_encode(np.zeros((1, RS_K), dtype=np.int64))[0])[0] == 1, "rs encoder: zero codeword")

        right = True
        for count, word in zip([1, 7, 15, 15, 15, 15] * 5, np.tile(codewords[:6], (5, 1))):
            received = word.copy()
            places = rng.choice(RS_N, size=count, replace=False)
            received[places] ^= rng.integers(1, 1 << RS_M, size=count)
            flips = int(np.unpackbits((received ^ word).astype(">u2").view(np.uint8)).sum())
            correctable, delivered, errors, bit_errors = decode(received)
            right &= correctable == 1 and errors == count and bit_errors == flips and np.array_equal(delivered, word)
        check(right, "rs encoder: 1 to 15 symbol errors corrected with their symbol and bit counts")

        # bit 0 of symbol 0 goes first, and symbol 0 is the coefficient of x^543
        single = np.zeros((1, RS_K), dtype=np.int64)
        single[0, 0] = 1
        bits = codeword_bits(rs_encode(single))
        check(bits[0] == 1 and not bits[1:RS_M].any() and len(bits) == RS_CODEWORD_BITS,
              "rs encoder: bit 0 of the first symbol leads the line")


# COMMAND LINE

def main():
    parser = argparse.ArgumentParser(description="Channel records for the Thames-EDC testbench.")
    parser.add_argument("--out", type=Path)
    parser.add_argument("--case", action="append", default=[])
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--symbols", type=int)
    parser.add_argument("--adc-w", type=int)
    parser.add_argument("--sps", type=int)
    parser.add_argument("--cases", type=Path, default=CASES_FILE)
    parser.add_argument("--self-test", action="store_true")
    parser.add_argument("--rs-self-test", action="store_true", help="only the encoder against the decoder model")
    args = parser.parse_args()

    if args.rs_self_test:
        failures = []

        def check(condition, label):
            print(("ok    " if condition else "FAIL  ") + label)
            if not condition:
                failures.append(label)

        rs_self_test(check)
        print(f"{len(failures)} failure(s)")
        return 1 if failures else 0

    cases = load_cases(args.cases)
    if args.self_test:
        return self_test(cases)

    names = list(cases) if args.all else args.case
    if not names or args.out is None:
        parser.error("give --out and --case NAME or --all")
    unknown = [name for name in names if name not in cases]
    if unknown:
        parser.error(f"unknown case(s): {', '.join(unknown)}")

    args.out.mkdir(parents=True, exist_ok=True)
    for name in names:
        start = time.perf_counter()
        if cases[name].get("kind") == "waveform":
            params, symbols, wave, derived = make_waveform(name, cases, args.out, args.symbols, args.adc_w,
                                                           args.sps, log=print)
            path = args.out / f"{name}.wfm"
            temporary = path.with_suffix(".wfm.part")
            write_waveform(temporary, name, params, symbols, wave, derived)
            temporary.replace(path)
            print(f"{path}  {params['symbols']} symbols at {params['oversample']} points per UI, "
                  f"OSNR {params['osnr_db']} dB, eye centre {derived['centre_phase']}, "
                  f"best phase {derived['best_phase']}  {time.perf_counter() - start:.2f} s")
            continue
        params, symbols, codes, derived = make_case(cases[name], args.symbols, args.adc_w, args.sps, log=print)
        path = args.out / f"{name}.rec"
        write_record(path, name, params, symbols, codes, derived)
        print(f"{path}  {params['symbols']} symbols  {time.perf_counter() - start:.2f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
