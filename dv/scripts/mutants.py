#!/usr/bin/env python3
import argparse
import difflib
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
import tomllib
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_tests import SLOTS

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "test", "old", "new", "waiver"]
TABLE_HEAD = ("# Deliberate test bugs. Each row is one fault applied to a copy of rtl/ "
              "by dv/scripts/mutants.py and run against its test.\n")

# FAULT OPERATORS
# Tried in this order; the first that applies to a line gives its fault.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r" >= ", " > "),
    ("gt_to_ge", r" > ", " >= "),
    ("lt_to_gt", r" < ", " > "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
    ("arith_to_logic_shift", r">>>", ">>"),
    ("drop_not", r"!(?!=)", ""),
    ("drop_invert", r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|flag|epoch|pending|block|state|count|window|enable|_en\b|"
    r"rst_n|presetn|freeze|take|phase|ready|psel|penable|pwrite|pslverr|swap|reload|"
    r"done|busy|skip|select|carry|flight|gap|sticky|irq|los\b")

SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|typedef\b|"
    r"import\b|genvar\b|assert\b|assume\b|cover\b|\$|end\b|begin\b|else\s*$|"
    r"logic\b|tme_\w+_if\b|function\b|endfunction|return\b)")

GENERATE_CHECK = re.compile(r"begin\s*:\s*g_bad|\$error|\$fatal")

UNIT_TESTS = {
    "tme_ingress": "zero_input",
    "tme_ffe": "reconfig",
    "tme_dfe": "reconfig",
    "tme_slicer": "atc_commit",
    "tme_adapt": "reconfig",
    "tme_mon_csr": "commit_cases",
    "tme_mlse": "mlse_commit",
    "tme_cdr": "cdr_resets",
    "tme_cdr_ted": "cdr_smoke",
    "tme_cdr_freq": "cdr_smoke",
    "tme_cdr_loop": "cdr_smoke",
    "tme_cdr_lock": "cdr_smoke",
    "tme_cdr_csr": "cdr_regs",
    "tme_adapt_gear": "gear_commit",
    "tme_adapt_precond": "precond_edges",
    "tme_adapt_search_table": "mlse_search_thresholds_p16",
    "tme_ingress_level": "level_monitor",
    "tme_rsfec": "rsfec_smoke",
    "tme_rsfec_align": "rsfec_slips",
    "tme_rsfec_syndrome": "rsfec_correct_p100",
    "tme_rsfec_kes": "tb_tme_rsfec_kes",
    "tme_rsfec_chien": "tb_tme_rsfec_chien",
    "tme_rsfec_lock": "rsfec_loss",
    "tme_rsfec_correct": "rsfec_correct_p100",
    "tme_rsfec_mon": "rsfec_snapshot",
    "tme_rsfec_csr": "rsfec_regs",
}

# The clock-recovery detector's slicer and adder tree belong to the detector.
UNIT_FILES = {
    "tme_cdr_slicer.sv": "tme_cdr_ted",
    "tme_cdr_tree.sv": "tme_cdr_ted",
    "tme_rsfec_inverse.sv": "tme_rsfec_chien",
    "tme_rsfec_pkg.sv": None,
}

# Unit testbenches a row may name as its test, with their sources in rtl/
UNIT_BENCHES = {
    "tb_tme_slicer_train": ["tme_pkg.sv", "tme_train_if.sv", "tme_slicer_prbs_first.sv",
                            "tme_slicer_sum_tree.sv", "tme_slicer_train.sv"],
    "tb_tme_slicer_search": ["tme_pkg.sv", "tme_slicer_search.sv"],
    "tb_tme_dfe_prefix": ["tme_pkg.sv", "tme_dfe_prefix.sv"],
    "tb_tme_rsfec_kes": ["tme_gf_pkg.sv", "tme_rsfec_pkg.sv", "tme_rsfec_synd_if.sv",
                         "tme_rsfec_key_if.sv", "tme_rsfec_kes_solver.sv", "tme_rsfec_kes.sv",
                         "dv/checkers/tme_rsfec_kes_checker.sv"],
    "tb_tme_rsfec_chien": ["tme_gf_pkg.sv", "tme_rsfec_pkg.sv", "tme_rsfec_key_if.sv",
                           "tme_rsfec_result_if.sv", "tme_rsfec_inverse.sv", "tme_rsfec_chien_eval.sv",
                           "tme_rsfec_chien_list.sv", "tme_rsfec_chien.sv",
                           "dv/checkers/tme_rsfec_chien_checker.sv"],
}

# Equivalence proofs a row may name as its test
PROOFS = {
    "eqy_slicer": ROOT / "dv" / "formal" / "tme_slicer_equiv.eqy",
    "eqy_precond": ROOT / "dv" / "formal" / "tme_adapt_precond_equiv.eqy",
    "eqy_start": ROOT / "dv" / "formal" / "tme_slicer_start_equiv.eqy",
}

# The wrapper each proof reads with both copies
PROOF_WRAPPERS = {
    "eqy_slicer": ROOT / "dv" / "formal" / "tme_slicer_flat.sv",
}

# Files whose faults a register test reaches sooner
FILE_TESTS = {
    "tme_csr_regs.sv": "regs_access",
    "tme_csr_apb.sv": "regs_access",
    "tme_csr_irq.sv": "regs_access",
    "tme_csr_snapshot.sv": "reconfig",
    "tme_slicer_start.sv": "mlse_search_post_cursor",
}


def unit_of(name):
    if name in UNIT_FILES:
        return UNIT_FILES[name]
    for unit in sorted(UNIT_TESTS, key=len, reverse=True):
        if name == unit + ".sv" or name.startswith(unit + "_"):
            return unit
    if name.startswith("tme_csr_"):
        return "tme_mon_csr"
    if name.startswith("tme_ram_"):
        return "tme_adapt"
    return None


# The build a top-level test runs on, from the test list. The clock-recovery
# bench is a build of its own.
def build_of(test):
    with open(ROOT / "dv" / "tests" / "tests.toml", "rb") as handle:
        data = tomllib.load(handle)
    for entry in data.get("test", []):
        if entry["name"] == test:
            if entry.get("bench") == "cdr":
                return "CDR"
            return entry.get("params", {}).get("BUILD", "DFE")
    with open(ROOT / "dv" / "tests" / "rsfec.toml", "rb") as handle:
        data = tomllib.load(handle)
    if any(entry["name"] == test for entry in data.get("test", [])):
        return "RSFEC"
    return "DFE"


# Top, design file list and testbench file list of each build
BUILD_LISTS = {
    "DFE": ("tme_edc", "tme_edc_dfe.f", "tb.f"),
    "MLSE": ("tme_edc", "tme_edc_mlse.f", "tb_mlse.f"),
    "CDR": ("tme_cdr", "tme_cdr.f", "tb_cdr.f"),
    "RSFEC": ("tme_rsfec", "tme_rsfec.f", "tb_rsfec.f"),
}


def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if not text or text.startswith("#"):
                continue
            values = text.split("\t")
            if values[0] == "id":
                continue
            values += [""] * (len(FIELDS) - len(values))
            rows.append(dict(zip(FIELDS, values)))
    return rows


def write_table(rows):
    with TABLE.open("w") as table:
        table.write(TABLE_HEAD)
        table.write("\t".join(FIELDS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[field]) for field in FIELDS) + "\n")


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, None


def candidates(units):
    lines = {"control": [], "data": []}
    for path in sorted((ROOT / "rtl").glob("tme_*.sv")):
        unit = unit_of(path.name)
        if unit is None or unit not in units:
            continue
        macro_only = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            # Macro tiling is not simulated, and parameter checks only stop elaboration.
            if code.strip().startswith("`ifdef TME_USE_MACROS"):
                macro_only = True
            elif code.strip().startswith(("`endif", "`else")):
                macro_only = False
            if macro_only or GENERATE_CHECK.search(code):
                continue
            if not code.strip() or SKIP_LINE.match(code):
                continue
            name, _ = mutate(code)
            if name is None:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            lines[kind].append(f"rtl/{path.name}:{number}")
    return lines


def random_source(seed, folder):
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"random_{seed}.bin"
    stream = b""
    block = seed.encode()
    while len(stream) < 1 << 16:
        block = hashlib.sha256(block).digest()
        stream += block
    path.write_bytes(stream)
    return path


def shuf(items, count, source):
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


# Lines added or changed since a revision, as file:line
def changed_lines(revision):
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    changed = set()
    name = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            name = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and name:
            added = re.search(r"\+(\d+)(?:,(\d+))?", text)
            first, count = int(added.group(1)), int(added.group(2) or 1)
            changed.update(f"{name}:{number}" for number in range(first, first + count))
    return changed


def draw(args):
    rows = read_table()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    pool = candidates(set(args.units))
    if args.since:
        changed = changed_lines(args.since)
        pool = {kind: [item for item in items if item in changed] for kind, items in pool.items()}
    source = random_source(args.seed, ROOT / args.build_dir / "mutants")
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for kind in ("control", "data"):
        free = [item for item in pool[kind] if item not in taken]
        for item in shuf(free, args.count // 2, source):
            file_name, number = item.rsplit(":", 1)
            text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
            _, new = mutate(text.split("//")[0])
            unit = unit_of(Path(file_name).name)
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file_name, "line": number,
                         "kind": kind,
                         "test": FILE_TESTS.get(Path(file_name).name, UNIT_TESTS[unit]),
                         "old": text.strip(),
                         "new": new.strip(), "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"mutants: {len(rows)} rows in {TABLE.relative_to(ROOT)}")


def apply_row(row, folder):
    copy = folder / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)
    target = copy / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        moved = [place + 1 for place, text in enumerate(lines) if text.strip() == row["old"]]
        return f"line moved or gone (the text stands at {moved})" if moved else "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def run_row(row, args):
    folder = ROOT / args.build_dir / "mutants" / row["id"]
    folder.mkdir(parents=True, exist_ok=True)
    problem = apply_row(row, folder)
    if problem:
        return row, problem
    build = build_of(row["test"])
    mlse = build == "MLSE"
    top, design_list, bench_list = BUILD_LISTS[build]
    filelist = folder / "rtl" / design_list
    built = subprocess.run(["slang", "--top", top, "-F", str(filelist)]
                           + (["-G", "BUILD=1"] if mlse else []),
                           capture_output=True, text=True)
    if built.returncode != 0:
        return row, "does not build"
    if row["test"] in PROOFS:
        text = PROOFS[row["test"]].read_text()
        config = folder / f"{row['test']}.eqy"
        config.write_text(text.replace("{gold}", str(ROOT / "rtl")).replace(
            "{gate}", str(folder / "rtl")).replace(
            "{wrapper}", str(PROOF_WRAPPERS.get(row["test"], ""))))
        # Under make -j the partitions of eqy take their slots from the job server.
        # The wall-clock limit is the two hours allowed for all of CI, because on a
        # loaded machine an hour ran out with more than half of the partitions unproved.
        jobs = [] if SLOTS.fifo is not None else ["-j", str(args.jobs)]
        try:
            result = subprocess.run(["eqy", "-f", *jobs, "-d", str(folder / "eqy"), str(config)],
                                    capture_output=True, text=True, timeout=7200)
        except subprocess.TimeoutExpired:
            return row, "proof timed out, no verdict"
        if result.returncode == 0 and "DONE (PASS" in result.stdout:
            return row, "proved equivalent"
        return row, "survived"
    if row["test"] in UNIT_BENCHES:
        template = os.environ.get("TME_SIM_UNIT")
        if not template:
            return row, "no verdict (TME_SIM_UNIT is not set)"
        # A bench's bound checker comes from dv/, its design files from the copy.
        sources = [str(ROOT / name) if name.startswith("dv/") else str(folder / "rtl" / name)
                   for name in UNIT_BENCHES[row["test"]]]
        sources.append(str(ROOT / "dv" / "tb" / f"{row['test']}.sv"))
        command = template.format(top=row["test"], sources=" ".join(sources))
        try:
            result = subprocess.run(command, shell=True, capture_output=True, text=True,
                                    timeout=600)
        except subprocess.TimeoutExpired:
            return row, "wall-clock timeout, not a kill"
        closing = f"{row['test']}: " 
        passed = result.returncode == 0 and any(
            line.startswith(closing) and (line.endswith(" 0 failed") or line == closing + "PASS")
            for line in result.stdout.splitlines())
        return row, "survived" if passed else "killed"
    testbench_list = folder / "tb.f"
    lines = (ROOT / "dv" / "tb" / bench_list).read_text().splitlines()
    testbench_list.write_text("\n".join(
        f"-F {filelist}" if line.strip().startswith("-F rtl/") else line for line in lines) + "\n")
    command = [sys.executable, str(ROOT / "dv" / "scripts" / "run_tests.py"), "--filelist",
               str(testbench_list), "--build", str(folder / "sim"), "--only", row["test"],
               "--report", str(folder / "result.txt"), "-j", "1"]
    subprocess.run(command, capture_output=True, text=True)
    report = folder / "result.txt"
    status = report.read_text().split()[0] if report.exists() else "NORESULT"
    if status == "FAIL":
        return row, "killed"
    if status == "TIMEOUT":
        return row, "wall-clock timeout, not a kill"
    if status == "PASS":
        return row, "survived"
    return row, f"no verdict ({status})"


def timed_row(row, args):
    start = time.monotonic()
    verdict = run_row(row, args)[1]
    return verdict, time.monotonic() - start


# A row whose text moved with later edits follows it. The row's line is mapped
# through the diff from the newest commit where it still held the row's text,
# and a row whose line was rewritten falls back to the nearest line with the
# same text. A row whose text is gone leaves the table.
def base_lines(row, commits):
    for commit in commits:
        shown = subprocess.run(["git", "show", f"{commit}:{row['file']}"], cwd=ROOT,
                               capture_output=True, text=True)
        if shown.returncode != 0:
            continue
        lines = shown.stdout.splitlines()
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            return lines
    return None


def follow(args):
    commits = subprocess.run(["git", "log", "--format=%H", "-n", "400"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split()
    kept = []
    for row in read_table():
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        index = int(row["line"]) - 1
        if index < len(lines) and lines[index].strip() == row["old"]:
            kept.append(row)
            continue
        base = base_lines(row, commits)
        mapped = None
        if base is not None:
            matcher = difflib.SequenceMatcher(None, base, lines, autojunk=False)
            for tag, low, high, new_low, _ in matcher.get_opcodes():
                if tag == "equal" and low <= index < high:
                    mapped = new_low + index - low + 1
        if mapped is None or lines[mapped - 1].strip() != row["old"]:
            places = [number + 1 for number, text in enumerate(lines) if text.strip() == row["old"]]
            if not places:
                print(f"{row['id']}: line gone, row leaves the table")
                continue
            mapped = min(places, key=lambda number: abs(number - int(row["line"])))
        print(f"{row['id']}: {row['file']} line {row['line']} -> {mapped}")
        row["line"] = str(mapped)
        kept.append(row)
    write_table(kept)
    return 0


def run(args):
    rows = [row for row in read_table()
            if (not args.units or row["unit"] in args.units)
            and (not args.ids or row["id"] in args.ids)]
    if not rows:
        print("mutants: no rows selected")
        return 1
    # The equivalence proofs are the longest rows, so they start first.
    order = sorted(rows, key=lambda row: row["test"] not in PROOFS)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        timed = dict(zip((row["id"] for row in order),
                         pool.map(lambda row: SLOTS.run(timed_row, row, args), order)))
    results = [(row, timed[row["id"]][0]) for row in rows]
    killed = survived = unresolved = 0
    for row, verdict in results:
        waived = bool(row["waiver"])
        print(f"{row['id']}\t{row['unit']}\t{row['test']}\t{timed[row['id']][1]:.0f} s\t{verdict}"
              + (f"\twaived: {row['waiver']}" if waived and verdict != "killed" else ""))
        if verdict in ("killed", "proved equivalent"):
            killed += 1
        elif verdict == "survived" and waived:
            pass
        elif verdict == "survived":
            survived += 1
        else:
            unresolved += 1
    waivers = sum(1 for row, _ in results if row["waiver"])
    print(f"mutants: {killed} killed or proved equivalent, {survived} survived, "
          f"{unresolved} without a verdict, "
          f"{waivers} waived")
    if waivers > 2:
        print("mutants: more than two waivers")
        return 1
    return 0 if survived == 0 and unresolved == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default=os.environ.get("BUILD_DIR", "build"))
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--units", nargs="+", required=True)
    draw_parser.add_argument("--since", help="draw only lines added or changed since this revision")
    commands.add_parser("follow")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--units", nargs="*")
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "follow":
        return follow(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
