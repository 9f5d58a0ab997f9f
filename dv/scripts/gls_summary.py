#!/usr/bin/env python3
import os
import re
import sys
from pathlib import Path

# Each reset-from-X testbench prints its lines under its own name.
RESET_NAME = os.environ.get("GLS_RESET_NAME", "reset_x")
UNKNOWN_COUNTS = re.compile(rf"^{RESET_NAME}: unknown cycles by output:((?: \w+ \d+)+)$")
OTHER_ERRORS = re.compile(r" (\d+) other errors$")
RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN|FIXED)\s+(\S+)\s+([\d.]+) s(.*)$")


def read_steps(build):
    steps = {}
    path = build / "steps.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            name, verdict, seconds = line.split()
            steps[name] = (verdict, int(seconds))
    return steps


def log_lines(build, name):
    path = build / f"{name}.log"
    return path.read_text(errors="replace").splitlines() if path.exists() else []


def unknown_counts(lines):
    for line in lines:
        match = UNKNOWN_COUNTS.match(line)
        if match:
            words = match.group(1).split()
            return {words[i]: int(words[i + 1]) for i in range(0, len(words), 2)}
    return None


def other_errors(lines):
    for line in lines:
        match = OTHER_ERRORS.search(line)
        if line.startswith(f"{RESET_NAME}:") and match:
            return int(match.group(1))
    return None


# The known issue is irq alone unknown, with the testbench's other checks clean.
def known_reset_failure(lines):
    counts = unknown_counts(lines)
    if counts is None or other_errors(lines) != 0 or f"{RESET_NAME}: FAIL" not in lines:
        return None
    if counts.get("irq", 0) > 0 and all(value == 0 for key, value in counts.items() if key != "irq"):
        return f"irq unknown in {counts['irq']} cycles"
    return None


# One "name verdict seconds" entry per test line of the runner, with a failure's reason.
def test_notes(lines, tests):
    notes = {}
    for line in lines:
        match = RESULT_LINE.match(line.strip())
        if match and match.group(2) in tests:
            verdict, name, seconds, reason = match.groups()
            notes[name] = f"{name} {verdict} {float(seconds):.0f} s {reason.strip()}".rstrip()
    return "; ".join(notes.get(name, f"{name} no result") for name in tests)


def main():
    build = Path(os.environ["GLS_BUILD"])
    config = os.environ["GLS_CONFIG"]
    tests = os.environ["GLS_TESTS"].split()
    cycles_list = os.environ["GLS_RESET_CYCLES"].split()
    known_cycles = os.environ.get("GLS_KNOWN_RESET_CYCLES", "").split()
    synth_summary = os.environ.get("GLS_SYNTH_SUMMARY", "").strip()
    steps = read_steps(build)
    rows = []
    failed = 0
    known = 0

    # synthesis, or the netlists of other configurations
    timing = build / "synth_time.txt"
    netlists = os.environ.get("GLS_NETLISTS", "").strip()
    if netlists:
        rows.append(("netlists", "", "", netlists))
    elif timing.exists():
        seconds = timing.read_text().split()[1]
        rows.append(("synthesis", "DONE", f"{seconds} s", synth_summary or "no summary in the log"))
        timing.unlink()
    else:
        rows.append(("synthesis", "KEPT", "", "netlist newer than its sources, not rerun"))
    if not synth_summary and not netlists:
        failed += 1

    def step(label, name, note=""):
        nonlocal failed
        if name not in steps:
            rows.append((label, "FAIL", "", "step did not run"))
            failed += 1
            return None
        verdict, seconds = steps[name]
        if verdict != "PASS":
            failed += 1
        rows.append((label, verdict, f"{seconds} s", note))
        return seconds

    compile_seconds = step("netlist compile", "netlist_compile", "testbench, model and netlist")
    test_seconds = step("netlist tests", "netlist_test",
                        test_notes(log_lines(build, "netlist_test"), tests))
    if all(steps.get(name, ("FAIL", 0))[0] == "PASS" for name in ("netlist_compile", "netlist_test")):
        simulation = max(test_seconds - len(tests) * compile_seconds, 0)
        rows.append(("netlist simulation", "", f"{simulation} s",
                     "test time less one compile per test"))
    step("RTL tests", "rtl_test", test_notes(log_lines(build, "rtl_test"), tests))
    for name in ("netlist_test", "rtl_test"):
        known += test_notes(log_lines(build, name), tests).count(" KNOWN ")
    for entry in os.environ.get("GLS_EXTRA_STEPS", "").split(";"):
        if entry.strip():
            name, label = entry.split(":", 1)
            step(label.strip(), name.strip())
    if cycles_list:
        step("netlist reset compile", "netlist_reset_compile")

    for cycles in cycles_list:
        for side in ("netlist", "rtl"):
            name = f"{side}_reset_{cycles}"
            label = f"{'netlist' if side == 'netlist' else 'RTL'} reset from X, {cycles} cycle(s)"
            if name not in steps:
                rows.append((label, "FAIL", "", "step did not run"))
                failed += 1
                continue
            verdict, seconds = steps[name]
            lines = log_lines(build, name)
            note = ""
            if verdict == "FAIL" and cycles in known_cycles:
                reason = known_reset_failure(lines)
                if reason:
                    verdict, note = "KNOWN", f"{reason}, known issue"
                    known += 1
            elif verdict == "PASS" and cycles in known_cycles:
                verdict, note = "FIXED", "the known issue no longer shows"
            if verdict == "FAIL":
                failed += 1
                counts = unknown_counts(lines)
                if counts:
                    note = ", ".join(f"{key} {value}" for key, value in counts.items() if value)
                    note = f"unknown cycles: {note}" if note else "see the log"
            rows.append((label, verdict, f"{seconds} s", note))

    verdict = "FAIL" if failed else "PASS"
    rows.append(("result", verdict, "", f"{failed} failed, {known} known issue(s)"))
    text = "\n".join(f"gls {config}: {label:34} {state:6} {seconds:>7}  {note}".rstrip()
                     for label, state, seconds, note in rows)
    (build / "summary.txt").write_text(text + "\n")
    print(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
