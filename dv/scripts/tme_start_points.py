#!/usr/bin/env python3
"""Reset values of the training start-point table, from the channel model.

Each point is the least-squares equalizer (five FFE taps around the cursor and the
DFE tap) for the ASE-loaded PAM4 channel of the pmd_g05_d1 case with its differential
delay replaced, measured on records of the channel model with seeds that no test uses.
Point 0 is the unity centre tap. Point 1 is the one-symbol point of the second filter set
(op_rc_g05_d1 without noise), because at one symbol the points of one filter set do not
open the eye of the other. With --write the table is rewritten between the
generated-block markers of rtl/tme_pkg.sv.
"""
import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import tme_channel  # noqa: E402

ROOT = Path(__file__).resolve().parents[2]
OUTPUT = ROOT / "rtl" / "tme_pkg.sv"
BEGIN = "  // BEGIN GENERATED BLOCK\n"
END = "  // END GENERATED BLOCK\n"
BASE_CASE = "pmd_g05_d1"
DELAYS = [0.625, 0.75, 0.875, 1.0]  # symbols, points 2 to 5
SECOND_CASE = "op_rc_g05_d1"
SECOND_DELAY = 1.0  # point 1
DEFAULT_POINTS = 6
SEEDS = [9001, 9002, 9003]
SYMBOLS = 1 << 15
POINTS = 8
COEF_UNITY = 1 << 10  # COEF_W = 12
DEFAULT_HOLD = 64  # words
TAP_UNITY = 1 << 9
LEVELS = np.array([-384, -128, 128, 384]) / 4.0  # ADC codes at ADC_W = 8


def channel(name):
    """Parameters of a case. An operating-point case loses its noise."""
    case = dict(tme_channel.load_cases(tme_channel.CASES_FILE)[name])
    case.pop("description", None)
    if "target_ber" in case:
        del case["target_ber"]
        case["osnr_db"] = float("inf")
    return case


def regressors(samples, symbols, k):
    return np.stack([samples[k + 2], samples[k + 1], samples[k], samples[k - 1],
                     samples[k - 2], -LEVELS[symbols[k - 1]]], axis=1)


def fit(delay, base=BASE_CASE):
    case = channel(base)
    rows, targets = [], []
    for seed in SEEDS:
        params = dict(case, dgd_symbols=delay, seed=seed, adc_w=8, sps=1)
        _, symbols, codes, _ = tme_channel.make_record(params, symbols_count=SYMBOLS)
        samples = codes[0].astype(float)
        k = np.arange(4, len(samples) - 4)
        rows.append(regressors(samples, symbols, k))
        targets.append(LEVELS[symbols[k]])
    weights, *_ = np.linalg.lstsq(np.concatenate(rows), np.concatenate(targets), rcond=None)
    coef = [int(round(w * COEF_UNITY)) for w in weights[:5]]
    tap = int(round(weights[5] * TAP_UNITY))
    return coef, tap


def table(base=BASE_CASE):
    unity = ([0, 0, COEF_UNITY, 0, 0], 0)
    points = [unity] + [fit(delay, base) for delay in DELAYS]
    if base == BASE_CASE:
        points.insert(1, fit(SECOND_DELAY, SECOND_CASE))
    return points + [unity] * (POINTS - len(points))


def render(points):
    lines = [
        "  // Written by dv/scripts/tme_start_points.py from the channel model, do not edit.",
        "  // Taps cursor-2 to cursor+2 in units of 2**-10, the DFE tap in units of 2**-9.",
        f"  localparam int SEARCH_POINTS = {POINTS};",
        f"  localparam int SEARCH_DEFAULT_POINTS = {DEFAULT_POINTS};",
        f"  localparam int SEARCH_DEFAULT_HOLD = {DEFAULT_HOLD};",
        "  localparam int SEARCH_COEF[SEARCH_POINTS][5] = '{",
    ]
    for index, (coef, _) in enumerate(points):
        end = "," if index < len(points) - 1 else ""
        lines.append("      '{" + ", ".join(str(c) for c in coef) + "}" + end)
    lines += ["  };",
              "  localparam int SEARCH_TAP[SEARCH_POINTS] = '{" + ", ".join(str(t) for _, t in points) + "};"]
    return "\n".join(lines) + "\n"


def rewrite(points):
    text = OUTPUT.read_text()
    head, rest = text.split(BEGIN, 1)
    _, tail = rest.split(END, 1)
    OUTPUT.write_text(head + BEGIN + render(points) + END + tail)


def package_table():
    """The table as written in the package."""
    block = OUTPUT.read_text().split(BEGIN, 1)[1].split(END, 1)[0]
    coef_text = block.split("SEARCH_COEF", 1)[1].split("};", 1)[0]
    tap_text = block.split("SEARCH_TAP", 1)[1].split(";", 1)[0]
    rows = [[int(value) for value in row.split(",")] for row in re.findall(r"'\{([-0-9, ]+)\}", coef_text)]
    taps = [int(value) for value in re.findall(r"'\{([-0-9, ]+)\}", tap_text)[0].split(",")]
    return list(zip(rows, taps))


def decided_errors(samples, symbols, coef, tap):
    """Symbol error ratio of a five-tap FFE and DFE tap in register units, with decided
    feedback and the slicer at the reset levels."""
    k = np.arange(4, len(samples) - 4)
    ffe = regressors(samples, symbols, k)[:, :5] @ (np.array(coef) / COEF_UNITY)
    weight = tap / TAP_UNITY
    thresholds = np.array([-64.0, 0.0, 64.0])
    previous, wrong = 0, 0
    for value, sent in zip(ffe.tolist(), symbols[k].tolist()):
        decision = int((value - weight * LEVELS[previous] >= thresholds).sum())
        wrong += decision != sent
        previous = decision
    return wrong / len(k)


def point_check(name):
    """Symbol errors of the package table and of a least-squares point on the noiseless
    record of a case, with decided feedback."""
    _, symbols, codes, derived = tme_channel.make_record(channel(name))
    samples = codes[0].astype(float)
    print(f"{name} without noise: levels {derived['noiseless_level_lsb']}, eye {derived['noiseless_eye_lsb']}")
    for index, (coef, tap) in enumerate(package_table()):
        print(f"  package point {index} {coef} tap {tap}: symbol errors {decided_errors(samples, symbols, coef, tap):.4f}")
    k = np.arange(4, len(samples) - 4)
    weights, *_ = np.linalg.lstsq(regressors(samples, symbols, k), LEVELS[symbols[k]], rcond=None)
    coef = [int(round(w * COEF_UNITY)) for w in weights[:5]]
    tap = int(round(weights[5] * TAP_UNITY))
    print(f"  least-squares point {coef} tap {tap}: symbol errors {decided_errors(samples, symbols, coef, tap):.4f}")


def feedback_check(delay, symbols=1 << 16, half=15):
    """MSE of the least-squares FFE and DFE tap with decided feedback, against ideal feedback."""
    case = dict(tme_channel.load_cases(tme_channel.CASES_FILE)[BASE_CASE])
    case.pop("description", None)
    params = dict(case, dgd_symbols=delay, adc_w=8, sps=1)
    _, symbols_sent, codes, _ = tme_channel.make_record(params, symbols_count=symbols)
    samples = codes[0].astype(float)
    k = np.arange(half + 1, len(samples) - half - 1)
    rows = np.stack([samples[k + i] for i in range(half, -half - 1, -1)]
                    + [-LEVELS[symbols_sent[k - 1]]], axis=1)
    target = LEVELS[symbols_sent[k]]
    weights, *_ = np.linalg.lstsq(rows, target, rcond=None)
    ideal = np.mean((rows @ weights - target) ** 2)
    ffe = rows[:, :-1] @ weights[:-1]
    thresholds = np.array([-64.0, 0.0, 64.0])
    previous, square, wrong = 0, 0.0, 0
    for index, value in enumerate(ffe):
        x = value - weights[-1] * LEVELS[previous]
        decision = int((x >= thresholds).sum())
        square += (x - target[index]) ** 2
        wrong += decision != symbols_sent[k[index]]
        previous = decision
    decided = square / len(ffe)
    print(f"delay {delay}: DFE tap {weights[-1]:.3f}, ideal-feedback MSE {ideal:.1f}, "
          f"decided-feedback MSE {decided:.1f} ({10 * np.log10(decided / ideal):.2f} dB above), "
          f"symbol errors {wrong / len(ffe):.3f}")


def span_check(path, spans=((15, 15), (6, 4), (2, 2))):
    """Least-squares FFE and DFE tap with ideal feedback on a record, over FFE spans of
    taps before and after the cursor, against the full 31 taps."""
    table = np.loadtxt(path, dtype=np.int64, comments="#")
    symbols, samples = table[:, 0], table[:, 1].astype(float)
    k = np.arange(16, len(samples) - 16)
    target = LEVELS[symbols[k]]
    full = None
    for before, after in spans:
        rows = np.stack([samples[k + i] for i in range(before, -after - 1, -1)] + [-LEVELS[symbols[k - 1]]], axis=1)
        weights, *_ = np.linalg.lstsq(rows, target, rcond=None)
        mse = np.mean((rows @ weights - target) ** 2)
        full = full or mse
        print(f"taps c-{before} to c+{after}: {10 * np.log10(mse / full):.2f} dB above the full span, "
              f"largest tap {np.abs(weights[:-1]).max() * COEF_UNITY:.0f}, DFE tap {weights[-1]:.3f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--write", action="store_true", help="rewrite the table in the package")
    parser.add_argument("--feedback-check", type=float, metavar="DELAY",
                        help="compare decided and ideal DFE feedback for a 31-tap fit at DELAY symbols")
    parser.add_argument("--channel", metavar="CASE", default=BASE_CASE,
                        help="fit on the channel of CASE, without noise for an operating-point case")
    parser.add_argument("--plusargs", action="store_true", help="print the table as plusargs of converge_train")
    parser.add_argument("--span", metavar="RECORD",
                        help="least-squares fits with ideal feedback on a record over shorter FFE spans")
    parser.add_argument("--check", metavar="CASE",
                        help="symbol errors of the package table and of a least-squares point on CASE without noise")
    args = parser.parse_args()
    if args.feedback_check is not None:
        feedback_check(args.feedback_check)
        return 0
    if args.check:
        point_check(args.check)
        return 0
    if args.span:
        span_check(args.span)
        return 0
    if args.write and args.channel != BASE_CASE:
        parser.error(f"the package table comes from {BASE_CASE}")
    points = table(args.channel)
    for index, (coef, tap) in enumerate(points):
        print(f"point {index}: taps {coef} tap {tap}")
    if args.plusargs:
        print(" ".join(f"+point{index}={','.join(str(c) for c in coef)},{tap}"
                       for index, (coef, tap) in enumerate(points[:DEFAULT_POINTS])))
    if args.write:
        rewrite(points)
        print(f"wrote {OUTPUT.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
