#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
import tomllib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
# Every list in dv/tests, the equalizer's first
TESTS_FILES = sorted((ROOT / "dv" / "tests").glob("*.toml"), key=lambda path: path.name != "tests.toml")
CHANNEL = ROOT / "dv" / "scripts" / "tme_channel.py"
STREAM = ROOT / "dv" / "scripts" / "tme_rsfec_stream.py"
FILELIST = "dv/tb/tb.f"
FILELISTS = {"DFE": "dv/tb/tb.f", "MLSE": "dv/tb/tb_mlse.f"}
BUILDS = {"DFE": 0, "MLSE": 1}
TOP = "tb_tme_edc"
DUT = "tme_edc"
MODEL_SOURCES = ("dv/model/tme_model.c", "dv/model/tme_wiener.c", "dv/model/tme_pi_adc.c")
MODEL_INCLUDED = ("dv/model/tme_model_mlse.c", "dv/model/tme_model_mlse.h")  # compiled with tme_model.c
PARAM_ORDER = ("P", "NTAPS", "ADC_W", "COEF_W", "SPS", "MAX_POS", "BUILD", "MLSE_BLOCK", "MLSE_ACQ",
               "MLSE_TB")
ERROR_LINE = re.compile(r"^(%?Error|ERROR|FATAL|%Fatal)", re.IGNORECASE)
COUNT_LINE = re.compile(r"^\S+: (DFE|MLSE) build: (\d+) decision errors in symbols (\d+) to (\d+) "
                        r"\((\d+) counted\)")
ACQUIRED_RATIO = 0.01  # both builds of a comparison must end below this symbol error ratio

# TESTBENCHES
# A test names its bench with "bench", the equalizer's by default. Each bench
# has its own top, design, file list, model sources and top parameters.
BENCHES = {
    "edc": {"top": TOP, "dut": DUT, "sources": MODEL_SOURCES, "included": MODEL_INCLUDED,
            "params": PARAM_ORDER},
    "cdr": {"top": "tb_tme_cdr", "dut": "tme_cdr", "filelist": "dv/tb/tb_cdr.f",
            "sources": ("dv/model/tme_cdr_model.c",), "included": ("dv/model/tme_cdr_model.h",),
            "params": ("P", "SPS", "ADC_W")},
    "lane": {"top": "tb_tme_lane", "dut": ("tme_edc", "tme_cdr"),
             "filelists": {"DFE": "dv/tb/tb_lane.f", "MLSE": "dv/tb/tb_lane_mlse.f"},
             "sources": MODEL_SOURCES + ("dv/model/tme_cdr_model.c",),
             "included": MODEL_INCLUDED + ("dv/model/tme_cdr_model.h", "dv/model/tme_pi_adc.h"),
             "params": PARAM_ORDER + ("PI_DELAY",)},
    "fec_lane": {"top": "tb_tme_fec_lane", "dut": ("tme_edc", "tme_cdr", "tme_rsfec"),
                 "filelist": "dv/tb/tb_fec_lane.f",
                 "sources": MODEL_SOURCES + ("dv/model/tme_cdr_model.c", "dv/model/tme_rsfec_model.c",
                                             "dv/model/tme_rsfec_check.c"),
                 "included": MODEL_INCLUDED + ("dv/model/tme_cdr_model.h", "dv/model/tme_pi_adc.h",
                                               "dv/model/tme_rsfec_model.h"),
                 "params": ("P", "NTAPS", "ADC_W", "COEF_W", "SPS", "MAX_POS", "PI_DELAY", "CNT_W")},
    "rsfec": {"top": "tb_tme_rsfec", "dut": "tme_rsfec", "filelist": "dv/tb/tb_rsfec.f",
              "sources": ("dv/model/tme_rsfec_model.c", "dv/model/tme_rsfec_check.c"),
              "included": ("dv/model/tme_rsfec_model.h",), "params": ("P", "CNT_W")},
}


# JOB SLOTS
# Under make -j every build, record and test takes a slot of make's job server,
# so that the stages of make ci share one budget of cores. The first job runs on
# the slot that make gave this process.
class Slots:
    def __init__(self):
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK) if match else None
        self.lock = threading.Lock()
        self.own_free = True

    # The fifo is polled, so that a waiting job also sees the own slot come free.
    def take(self):
        while True:
            with self.lock:
                if self.own_free or self.fifo is None:
                    self.own_free = False
                    return b""
                try:
                    return os.read(self.fifo, 1)
                except BlockingIOError:
                    pass
            time.sleep(0.2)

    def give(self, token):
        if token:
            os.write(self.fifo, token)
        else:
            with self.lock:
                self.own_free = True

    def run(self, function, *args):
        token = self.take()
        try:
            return function(*args)
        finally:
            self.give(token)


SLOTS = Slots()


# TEST LIST
def load_tests(paths):
    tests = []
    for path in paths:
        tests += load_list(path)
    names = [test["name"] for test in tests]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        sys.exit(f"duplicate test names: {', '.join(sorted(duplicates))}")
    return tests


# Each list has its own defaults.
def load_list(path):
    if not path.exists():
        return []
    with open(path, "rb") as handle:
        data = tomllib.load(handle)
    defaults = data.get("defaults", {})
    tests = []
    for entry in data.get("test", []):
        test = dict(defaults)
        test.update(entry)
        test["params"] = {**defaults.get("params", {}), **entry.get("params", {})}
        test.setdefault("test", test["name"])
        test.setdefault("plusargs", [])
        test.setdefault("seed", 1)
        test.setdefault("suite", "ci")
        test.setdefault("timeout", 600)
        test.setdefault("bench", "edc")
        if test["bench"] not in BENCHES:
            sys.exit(f"test {test['name']}: unknown bench {test['bench']}")
        tests.append(test)
    return tests


# The equalizer's keys hold its parameters alone, so its build folders keep
# their names. Another bench's key starts with the bench's name.
def config_key(test):
    bench = BENCHES[test["bench"]]
    key = tuple((name, test["params"][name]) for name in bench["params"] if name in test["params"])
    return key if test["bench"] == "edc" else (("BENCH", test["bench"]),) + key


def config_name(key):
    return "_".join(f"{name.lower()}{str(value).lower()}" for name, value in key)


def bench_of_key(key):
    return BENCHES[dict(key).get("BENCH", "edc")]


def top_params(key):
    return [(name, value) for name, value in key if name != "BENCH"]


# The build is named in tests.toml and passed to the testbench as a number.
def build_of(test):
    build = test["params"].get("BUILD", "DFE")
    if build not in BUILDS:
        raise RuntimeError(f"unknown BUILD {build}")
    return build


def param_value(name, value):
    return BUILDS[value] if name == "BUILD" else value


def filelist_of(key):
    bench = bench_of_key(key)
    return bench.get("filelist") or bench.get("filelists", FILELISTS)[dict(key).get("BUILD", "DFE")]


# A bench with two designs starts both of them from a random state.
def random_init_args(test, pattern):
    duts = BENCHES[test["bench"]]["dut"]
    duts = (duts,) if isinstance(duts, str) else duts
    return " ".join(pattern.format(seed=test["seed"], module=dut) for dut in duts)


# RECORDS
# A test names a record of ADC codes (record) or of the received waveform, played
# by the interpolator model (waveform). Both are made in the same folder, where
# a waveform record also finds the record of its operating point.
# A decoder test names a stream of codewords (stream), made by its own script
# at the test's P.
RECORD_KINDS = {"record": ".rec", "waveform": ".wfm", "waveform_other": ".wfm", "stream": ".str"}


def record_path(build, test, kind="record"):
    params = test["params"]
    if kind == "stream":
        return build / "streams" / f"p{params.get('P', 100)}" / f"{test[kind]}.str"
    folder = build / "records" / f"sps{params.get('SPS', 1)}_adc{params.get('ADC_W', 8)}"
    return folder / f"{test[kind]}{RECORD_KINDS[kind]}"


def records_of(build, test):
    return [(kind, record_path(build, test, kind)) for kind in RECORD_KINDS if kind in test]


def make_record(path, test, kind="record"):
    if path.exists():
        return None
    params = test["params"]
    command = [sys.executable, str(CHANNEL), "--out", str(path.parent), "--case", test[kind],
               "--sps", str(params.get("SPS", 1)), "--adc-w", str(params.get("ADC_W", 8))]
    if kind == "stream":
        command = [sys.executable, str(STREAM), "--out", str(path.parent), "--case", test[kind],
                   "--p", str(params.get("P", 100))]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not path.exists():
        return f"{kind} {test[kind]} not made: {result.stderr.strip()[-300:]}"
    return None


# COMMANDS
def template(name):
    value = os.environ.get(name)
    if not value:
        raise RuntimeError(f"{name} is not set (tools/tools.mk exports it)")
    return value


def plusargs(test, build):
    args = [f"+test={test['test']}", f"+seed={test['seed']}"] + list(test["plusargs"])
    for kind, path in records_of(build, test):
        args.append(f"+{kind}={path}")
    return args


def simulator_command(test, build, sources, filelist=None):
    bench = BENCHES[test["bench"]]
    param_template = template("TME_SIM_PARAM")
    params = [param_template.format(name=name, value=param_value(name, value))
              for name, value in top_params(config_key(test))]
    filelist = filelist or filelist_of(config_key(test))
    extra = ""
    if test.get("random_init"):
        extra = random_init_args(test, template("TME_SIM_RANDOM_INIT"))
    return template("TME_SIM").format(
        top=bench["top"], seed=test["seed"], filelist=filelist, sources=" ".join(sources),
        params=" ".join(params), plusargs=" ".join(shlex.quote(a) for a in plusargs(test, build)),
        extra=extra)


# Build and run templates (used for Verilator) compile a configuration once.
def build_command(key, build, sources, filelist=None):
    params = [template("TME_SIM_PARAM").format(name=name, value=param_value(name, value))
              for name, value in top_params(key)]
    return template("TME_BUILD").format(
        top=bench_of_key(key)["top"], filelist=filelist or filelist_of(key), sources=" ".join(sources),
        params=" ".join(params), out=build / "obj" / config_name(key))


def run_command(test, build):
    bench = BENCHES[test["bench"]]
    extra = ""
    if test.get("random_init"):
        extra = random_init_args(test, os.environ.get("TME_RUN_RANDOM_INIT", ""))
    return template("TME_RUN").format(
        top=bench["top"], out=build / "obj" / config_name(config_key(test)), seed=test["seed"], name=test["name"],
        plusargs=" ".join(shlex.quote(a) for a in plusargs(test, build)), extra=extra)


def build_one(key, build, sources, filelist=None):
    name = config_name(key)
    (build / "obj" / name).mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    try:
        command = build_command(key, build, sources, filelist)
    except RuntimeError as problem:
        return str(problem)
    result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)
    (build / "logs" / f"build_{name}.log").write_text(f"$ {command}\n{result.stdout}{result.stderr}")
    print(f"build  {name} {time.monotonic() - start:7.1f} s"
          f"{'' if result.returncode == 0 else '  failed'}", flush=True)
    return None if result.returncode == 0 else f"build of {name} failed"


# RUNS
def judge(test, returncode, output):
    closing = f"{test['test']}: PASS"
    lines = output.splitlines()
    errors = [line for line in lines if ERROR_LINE.match(line.strip())]
    if returncode != 0:
        first = errors[0].strip() if errors else f"exit code {returncode}"
        return False, first
    if errors:
        return False, errors[0].strip()
    if closing not in (line.strip() for line in lines):
        return False, f"no closing line '{closing}'"
    return True, ""


def run_one(test, build, command):
    log = build / "logs" / f"{test['name']}.log"
    start = time.monotonic()
    # A process group of its own lets a timeout end the whole test. A session of
    # its own would also give the test its own share of the scheduler, ahead of
    # the builds and proofs of the other stages.
    process = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, process_group=0)
    try:
        output, _ = process.communicate(timeout=test["timeout"])
        passed, reason = judge(test, process.returncode, output)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        passed, reason = False, f"timeout: wall-clock limit of {test['timeout']} s"
    elapsed = time.monotonic() - start
    log.write_text(f"$ {command}\n{output}")
    return passed, reason, elapsed


# COUNT COMPARISON
# A test with fewer_errors_than passes only if its own run and its partner's
# both passed, both printed their decision-error count over the same symbols,
# both ended below ACQUIRED_RATIO, and its count is the lower.
def decision_count(build, name):
    log = build / "logs" / f"{name}.log"
    if not log.exists():
        return None
    found = [COUNT_LINE.match(line.strip()) for line in log.read_text().splitlines()]
    found = [match for match in found if match]
    if len(found) != 1:
        return None
    match = found[0]
    return int(match.group(2)), (int(match.group(3)), int(match.group(4))), int(match.group(5))


def compare_counts(tests, build, results):
    for test in tests:
        partner = test.get("fewer_errors_than")
        if not partner:
            continue
        ok, reason, elapsed = results[test["name"]]
        if partner not in results:
            results[test["name"]] = (False, f"partner {partner} did not run", elapsed)
            continue
        if not ok:
            continue
        if not results[partner][0]:
            results[test["name"]] = (False, f"partner {partner} failed", elapsed)
            continue
        own, other = decision_count(build, test["name"]), decision_count(build, partner)
        if own is None or other is None:
            missing = test["name"] if own is None else partner
            results[test["name"]] = (False, f"no decision-error count in the log of {missing}", elapsed)
            continue
        if own[1] != other[1]:
            results[test["name"]] = (False, f"counted symbols {own[1]} differ from {partner}'s {other[1]}",
                                     elapsed)
            continue
        verdict = f"{own[0]} decision errors against {other[0]} of {partner}"
        print(f"{test['name']}: {verdict}")
        unacquired = [name for name, count in ((test["name"], own), (partner, other))
                      if count[2] == 0 or count[0] > ACQUIRED_RATIO * count[2]]
        if unacquired:
            results[test["name"]] = (False, f"{verdict}, {' and '.join(unacquired)} above a symbol error "
                                     f"ratio of {ACQUIRED_RATIO}", elapsed)
        elif own[0] >= other[0]:
            results[test["name"]] = (False, f"{verdict}, not fewer", elapsed)


def main():
    parser = argparse.ArgumentParser(description="Runs the top-level tests listed in tests.toml.")
    parser.add_argument("--suite", default="ci", help="ci, long or all")
    parser.add_argument("--only", action="append", default=[], help="run only these test names")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "tests")
    parser.add_argument("--tests", type=Path, action="append", help="test list, by default both lists")
    parser.add_argument("--mode", choices=("sim", "build"), default="sim",
                        help="sim: one simulator command per test; build: TME_BUILD once per "
                             "configuration, then TME_RUN per test")
    parser.add_argument("--filter", default="", help="run only tests whose entry has this key set")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--filelist", help="testbench file list, by default the one of the test's build")
    parser.add_argument("--report", type=Path, help="write one verdict line per test to this file")
    args = parser.parse_args()

    tests = load_tests(args.tests or TESTS_FILES)
    if args.only:
        unknown = set(args.only) - {t["name"] for t in tests}
        if unknown:
            sys.exit(f"unknown test names: {', '.join(sorted(unknown))}")
        # A compared test brings its partner along.
        wanted = set(args.only)
        wanted |= {t["fewer_errors_than"] for t in tests if t["name"] in wanted and "fewer_errors_than" in t}
        tests = [t for t in tests if t["name"] in wanted]
    elif args.suite != "all":
        tests = [t for t in tests if t["suite"] == args.suite]
    if args.filter:
        tests = [t for t in tests if t.get(args.filter)]
    if args.list:
        for test in tests:
            print(test["name"])
        return 0
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    build = args.build.resolve()
    (build / "logs").mkdir(parents=True, exist_ok=True)

    def sources_of(bench):
        return list(BENCHES[bench]["sources"])

    broken = {}
    for test in tests:
        bench = BENCHES[test["bench"]]
        missing = [source for source in list(bench["sources"]) + list(bench["included"])
                   if not (ROOT / source).exists()]
        if missing:
            broken[test["name"]] = f"missing {', '.join(missing)}"
    commands = {}
    try:
        for test in tests:
            commands[test["name"]] = run_command(test, build) if args.mode == "build" else \
                simulator_command(test, build, sources_of(test["bench"]), args.filelist)
    except RuntimeError as problem:
        for test in tests:
            broken.setdefault(test["name"], str(problem))

    # builds, records and runs
    # Configurations build side by side while the records are made, the MLSE
    # build and larger P first because they take longest. The tests of each
    # configuration start when its own build ends.
    results = {}
    futures = {}

    def submit(group, problem=None):
        for test in group:
            if problem:
                broken.setdefault(test["name"], problem)
            if test["name"] in broken:
                results[test["name"]] = (False, f"cannot run: {broken[test['name']]}", 0.0)
            else:
                futures[pool.submit(SLOTS.run, run_one, test, build, commands[test["name"]])] = test

    configs = sorted({config_key(t) for t in tests},
                     key=lambda key: (dict(key).get("BUILD") != "MLSE", -dict(key).get("P", 0)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(configs)) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        builds = {builders.submit(SLOTS.run, build_one, key, build,
                                  sources_of(dict(key).get("BENCH", "edc")), args.filelist): key
                  for key in configs if args.mode == "build"}
        records = {path: (test, kind) for test in tests for kind, path in records_of(build, test)}
        problems = dict(zip(records, pool.map(
            lambda item: SLOTS.run(make_record, item[0], *item[1]), records.items())))
        for test in tests:
            problem = next((problems[path] for _, path in records_of(build, test) if problems[path]), None)
            if problem:
                broken[test["name"]] = problem
        if builds:
            for done in concurrent.futures.as_completed(builds):
                submit([t for t in tests if config_key(t) == builds[done]], done.result())
        else:
            submit(tests)
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]["name"]] = future.result()

    compare_counts(tests, build, results)

    # summary
    passed = failed = 0
    known_failing = []
    known_passing = []
    for test in tests:
        ok, reason, elapsed = results[test["name"]]
        known = test.get("known_issue")
        if known:
            state = "KNOWN" if not ok else "FIXED"
            (known_passing if ok else known_failing).append(test["name"])
        else:
            state = "PASS" if ok else "FAIL"
            passed += ok
            failed += not ok
        line = f"{state:5}  {test['name']:28} {elapsed:7.1f} s"
        if reason:
            line += f"  {reason}"
        if known:
            line += f"  [known issue: {known}]"
        print(line)
    if known_failing:
        print(f"known issues still failing: {len(known_failing)} ({', '.join(known_failing)})")
    if known_passing:
        print(f"known issues now passing: {len(known_passing)} ({', '.join(known_passing)})")
    if args.report:
        with args.report.open("w") as report:
            for test in tests:
                ok, reason, _ = results[test["name"]]
                verdict = "PASS" if ok else "TIMEOUT" if reason.startswith("timeout") else \
                    "CANNOT_RUN" if reason.startswith("cannot run") else "FAIL"
                report.write(f"{verdict} {test['name']} {reason}\n")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
