#!/usr/bin/env python3
"""Mutation runs: one-line faults planted in a copy of rtl/, each run against its test.

draw: picks lines with shuf from the unit RTL files, half in control logic, and appends
rows to mutants.tsv (id, file, line, old, new, test). Rows already in the table are kept.
check: reports every row whose text is no longer on its line. A row follows its line when
a diff from the revision the table refers to (--since) shows the line unchanged at a new
place, or without --since, when its text is on exactly one other line of its file. With
--fix the moved rows take their new line numbers. A row whose line was rewritten stays in
the table and fails the check until its fault is put by hand on the line that now does
the same job; it leaves only when its logic is gone from the design.
run: applies each row to a copy of rtl/, builds the row's unit test in Verilator and runs
its runs until one fails. A failing run kills the mutant. A build error or a run that
reaches the wall-clock limit is not a kill, and the target fails on either. A row listed
in the file equivalent is instead checked for equivalence with the product, its module
alone, and fails unless the check passes. The check is the hook in tools/ where there is
one, and otherwise Yosys at the proof sizes. A waived row is not run.
"""
import argparse
import concurrent.futures
import csv
import difflib
import os
import re
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent")
FIELDS = ["id", "file", "line", "old", "new", "test"]
NOTE = ("# Deliberate test faults. Each row is planted in a copy of rtl/ by mutants.py "
        "and never in the product.")
TARGET = 30

# Fixed operator list: (pattern, replacement), tried in order from a row's offset
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" < ", " <= "),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
]

CONTROL_WORDS = ("if (", "valid", "ready", "state", "grant", "credit", "empty",
                 "full", "enable", "case", "pend", "busy", "done", "stall")

# Unit test that catches faults in each file group
TEST_OF_PREFIX = [
    ("chb_seg", "dv/unit/segmenter"),
    ("chb_voq", "dv/unit/voq_mgr"),
    ("chb_spray", "dv/unit/spray"),
    ("chb_link", "dv/unit/link"),
    ("chb_plane_health", "dv/unit/plane_health"),
    ("chb_crc", "dv/unit/link"),
    ("chb_reasm", "dv/unit/reasm"),
    ("chb_reseq", "dv/unit/reseq"),
    ("chb_egress_sched", "dv/unit/egress_sched"),
    ("chb_egress_out", "dv/unit/egress_sched"),
    ("chb_req_credit", "dv/unit/ctrl"),
    ("chb_egress_credit", "dv/unit/ctrl"),
    ("chb_ctrl_resync", "dv/unit/resync"),
    ("chb_ctrl", "dv/unit/ctrl"),
    ("chb_regs", "dv/unit/regs"),
]

SKIP_FILES = {"chb_pkg.sv", "chb_fabric_adapter.sv", "chb_ram_1p.sv", "chb_ram_1r1w.sv",
              "chb_rst_sync.sv", "chb_fifo.sv"}


def test_for(name):
    for prefix, test in TEST_OF_PREFIX:
        if name.startswith(prefix):
            return test
    return None


def candidate_lines():
    control, data = [], []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not name.endswith(".sv") or name in SKIP_FILES or test_for(name) is None:
            continue
        path = os.path.join("rtl", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//")[0]
                stripped = code.strip()
                if not stripped or stripped.startswith(("`", "logic", "input", "output",
                                                        "localparam", "parameter", "typedef",
                                                        "import", "module", "end")):
                    continue
                if not any(re.search(op, code) for op, _ in OPERATORS):
                    continue
                entry = f"{path}:{number}"
                if any(word in code for word in CONTROL_WORDS):
                    control.append(entry)
                else:
                    data.append(entry)
    return control, data


def shuf(lines, count, seed):
    # A keyed stream cipher over zeros gives shuf the same random bytes on every machine
    source = os.path.join(ROOT, "build", "mutants", "random.bin")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    stream = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=bytes(1 << 16),
                            capture_output=True, check=True).stdout
    with open(source, "wb") as handle:
        handle.write(stream)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True,
                         check=True)
    return [line for line in out.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def read_waived():
    waived = {}
    if os.path.exists(WAIVED):
        with open(WAIVED) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, reason = line.rstrip("\n").split("\t", 1)
                    waived[key] = reason
    return waived


def read_equivalent():
    # id, module that holds the row, reason
    rows = {}
    if os.path.exists(EQUIVALENT):
        with open(EQUIVALENT) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, module, _ = line.rstrip("\n").split("\t", 2)
                    rows[key] = module
    return rows


def equivalence(work, module):
    hook = os.path.join(ROOT, "tools", "mutant_equiv.sh")
    if os.path.exists(hook):
        with open(os.path.join(work, "equiv.log"), "w") as log:
            done = subprocess.run(["bash", hook, work, module], stdout=log, stderr=log,
                                  cwd=ROOT)
        if done.returncode == 0:
            return f"equivalent to the product ({module}, log in {work}/equiv.log)"
        return (f"not killed (equivalence of {module} not shown, exit {done.returncode}, "
                f"log in {work}/equiv.log)")

    # Matches the two designs by name, then proves every matched signal equal by induction.
    # Registers keep their names, so a mutant that changes only logic between them is shown
    # equivalent, and one that changes what a register holds is not.
    work = os.path.abspath(work)
    files = [line.strip() for line in open(os.path.join(ROOT, "rtl", "chb_rtl.f"))
             if line.strip()]
    gate = [os.path.join(work, f) for f in files]
    gold = [os.path.join(ROOT, f) for f in files]
    read = "read_slang -D CHB_PROOF -I {inc} {files} --top {top}"
    script = "\n".join([
        read.format(inc=os.path.join(ROOT, "rtl"), files=" ".join(gold), top=module),
        f"prep -top {module}", "flatten", f"rename {module} gold", "design -stash gold",
        read.format(inc=os.path.join(work, "rtl"), files=" ".join(gate), top=module),
        f"prep -top {module}", "flatten", f"rename {module} gate", "design -stash gate",
        "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
        "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync",
        "equiv_simple", "equiv_induct", "equiv_status -assert", ""])
    with open(os.path.join(work, "equiv.ys"), "w") as handle:
        handle.write(script)
    with open(os.path.join(work, "equiv.log"), "w") as log:
        done = subprocess.run(["yosys", "-s", os.path.join(work, "equiv.ys")], stdout=log,
                              stderr=log, cwd=work)
    if done.returncode == 0:
        return f"equivalent to the product ({module}, log in {work}/equiv.log)"
    return f"not killed (equivalence of {module} not shown, log in {work}/equiv.log)"


def known_issues():
    # Runs listed as known issues in the README fail on the product as well, so they
    # cannot kill a mutant.
    with open(os.path.join(ROOT, "README.md")) as handle:
        return set(re.findall(r"^\| *`([a-z0-9_]+:[a-z0-9_]+)`", handle.read(), re.M))


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    count = args.count if args.count is not None else TARGET - len(rows)
    if count <= 0:
        print(f"{len(rows)} rows in the table, none drawn")
        return
    control, data = candidate_lines()
    control = [c for c in control if tuple(c.split(":")) not in taken]
    data = [d for d in data if tuple(d.split(":")) not in taken]
    picked = shuf(control, count // 2, args.seed) + shuf(data, count - count // 2, args.seed)
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for entry in picked:
        path, number = entry.split(":")
        with open(os.path.join(ROOT, path)) as handle:
            text = handle.read().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        for step in range(len(OPERATORS)):
            pattern, replacement = OPERATORS[(next_id + step) % len(OPERATORS)]
            match = re.search(pattern, code)
            if match:
                old = match.group(0)
                new = re.sub(pattern, replacement, old, count=1)
                # keep enough context to find the place again
                start = max(0, match.start() - 12)
                end = min(len(code), match.end() + 12)
                old_text = code[start:end]
                new_text = code[start:match.start()] + new + code[match.end():end]
                break
        rows.append({"id": str(next_id), "file": path, "line": number, "old": old_text,
                     "new": new_text, "test": test_for(os.path.basename(path))})
        next_id += 1
    write_table(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


def line_map(rev, path, lines):
    # Where each line of the file at rev is now, from a diff of the two versions
    before = subprocess.run(["git", "show", f"{rev}:{path}"], cwd=ROOT, capture_output=True,
                            text=True)
    if before.returncode != 0:
        return {}
    matcher = difflib.SequenceMatcher(None, before.stdout.split("\n"), lines, autojunk=False)
    moved = {}
    for block in matcher.get_matching_blocks():
        for k in range(block.size):
            moved[block.a + k] = block.b + k
    return moved


def check(args):
    rows = read_table()
    gone = []
    for row in rows:
        with open(os.path.join(ROOT, row["file"])) as handle:
            lines = handle.read().split("\n")
        index = int(row["line"]) - 1
        if index < len(lines) and row["old"] in lines[index]:
            continue
        found = [i for i, text in enumerate(lines) if row["old"] in text]
        if args.since:
            mapped = line_map(args.since, row["file"], lines).get(index)
            found = [mapped] if mapped is not None and row["old"] in lines[mapped] else []
        if len(found) == 1:
            print(f"{row['id']}\t{row['file']}:{row['line']}\tmoved to line {found[0] + 1}")
            row["line"] = str(found[0] + 1)
        else:
            print(f"{row['id']}\t{row['file']}:{row['line']}\tline gone")
            gone.append(row)
    if args.fix:
        write_table(rows)
        print(f"{len(rows)} rows in the table, {len(gone)} to be placed by hand")
    return 1 if gone else 0


def sim_runs(test):
    name = os.path.basename(test)
    skip = known_issues()
    with open(os.path.join(ROOT, test, "runs")) as handle:
        runs = [line.split() for line in handle if line.strip() and not line.startswith("#")]
    return [run for run in runs if f"{name}:{run[0]}" not in skip]


def run_row(row, build, limit, equivalent=None):
    # The result and where its wall-clock time went
    start = time.monotonic()
    result, built_at = plant_and_run(row, build, limit, equivalent)
    end = time.monotonic()
    if built_at is None:
        return result, f"{end - start:.0f} s"
    return result, f"build {built_at - start:.0f} s, runs {end - built_at:.0f} s"


def plant_and_run(row, build, limit, equivalent):
    work = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return "line gone", None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    if equivalent:
        return equivalence(work, equivalent), None

    test = os.path.join(ROOT, row["test"])
    name = os.path.basename(row["test"])
    filelist = os.path.join(work, f"{name}.f")
    with open(os.path.join(test, f"{name}.f")) as src, open(filelist, "w") as dst:
        for entry in src.read().split():
            entry = re.sub(r"^(\+incdir\+)?rtl", lambda m: (m.group(1) or "") +
                           os.path.join(work, "rtl"), entry)
            if entry.startswith("dv/"):
                entry = os.path.join(ROOT, entry)
            dst.write(entry + "\n")
    flags_file = os.path.join(test, "verilator.flags")
    flags = open(flags_file).read().split() if os.path.exists(flags_file) else []
    build_log = os.path.join(work, "build.log")
    with open(build_log, "w") as log:
        built = subprocess.run(["verilator", "--binary", "--timing", "--assert", "-j", "2",
                                "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                                "--x-initial", "unique", "--top-module", f"tb_{name}",
                                "-Mdir", os.path.join(work, "obj"), "-o", "sim"] + flags +
                               ["-f", filelist], stdout=log, stderr=log, cwd=ROOT)
    if built.returncode != 0:
        return "build error", None
    built_at = time.monotonic()
    for run in sim_runs(row["test"]):
        seed = next((arg.split("=", 1)[1] for arg in run[1:] if arg.startswith("+seed=")), "1")
        command = [os.path.join(work, "obj", "sim"), f"+verilator+seed+{seed}",
                   "+verilator+rand+reset+2"] + run[1:]
        try:
            out = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                 timeout=limit)
        except subprocess.TimeoutExpired:
            return f"not killed ({run[0]} reached the wall-clock limit)", built_at
        if out.returncode != 0 or "TEST PASSED" not in out.stdout:
            shutil.rmtree(os.path.join(work, "obj"), ignore_errors=True)
            return f"killed by {run[0]}", built_at
    return "survived", built_at


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    waived = read_waived()
    equivalent = read_equivalent()
    if len(waived) > 2:
        print(f"{len(waived)} rows waived, at most 2 may be")
        return 1
    limit = int(os.environ.get("RUN_LIMIT", "900"))
    known = known_issues()
    killed = failed = listed = same = 0

    # A waived row is not simulated, since its reason says that no output can differ.
    for row in rows:
        if row["id"] in waived:
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['test']}\t"
                  f"not run, waived: {waived[row['id']]}", flush=True)
    rows_run = [row for row in rows if row["id"] not in waived]

    # Listed survivors run every run of their folder, so they start first.
    rows_run.sort(key=lambda row: f"mutant:{row['id']}" not in known)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, args.build, limit, equivalent.get(row["id"])): row
                   for row in rows_run}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result, seconds = future.result()
            if result == "survived" and f"mutant:{row['id']}" in known:
                result = "survived, listed in the known issues"
            print(f"{row['id']}\t{row['file']}:{row['line']}\t{row['test']}\t{result}\t"
                  f"{seconds}", flush=True)
            if result.startswith("killed"):
                killed += 1
            elif result.startswith("equivalent"):
                same += 1
            elif result == "survived, listed in the known issues":
                listed += 1
            else:
                failed += 1
    waived_count = len(rows) - killed - same - failed - listed
    print(f"mutants: {killed} killed, {same} shown equivalent, {failed} not killed, {listed} "
          f"surviving as listed in the known issues, {waived_count} waived, of {len(rows)}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=None)
    d.add_argument("--seed", default="chambeshi")
    c = sub.add_parser("check")
    c.add_argument("--fix", action="store_true")
    c.add_argument("--since", default="", help="revision the line numbers refer to")
    r = sub.add_parser("run")
    r.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--ids", default="")
    r.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "check":
        return check(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
