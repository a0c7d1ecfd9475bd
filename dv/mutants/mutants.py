#!/usr/bin/env python3
"""Mutation testing: draw one-line RTL faults once, then run each against its test.

draw: picks lines with shuf from the unit RTL files, half in control logic, and
appends rows to mutants.tsv (id, file, line, old, new, test). Rows already in the
table are kept, so a later draw only adds rows.
run: applies each row to a copy of rtl/, builds the row's unit test with Verilator
and runs it. A failing run kills the mutant; a build error is reported, not a kill.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
FIELDS = ["id", "file", "line", "old", "new", "test"]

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
    ("chb_plane_health", "dv/unit/link"),
    ("chb_crc", "dv/unit/link"),
    ("chb_reasm", "dv/unit/reasm"),
    ("chb_reseq", "dv/unit/reseq"),
    ("chb_egress_sched", "dv/unit/egress_sched"),
    ("chb_egress_out", "dv/unit/egress_sched"),
    ("chb_req_credit", "dv/unit/ctrl"),
    ("chb_egress_credit", "dv/unit/ctrl"),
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
        return list(csv.DictReader(handle, delimiter="\t"))


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = candidate_lines()
    control = [c for c in control if tuple(c.split(":")) not in taken]
    data = [d for d in data if tuple(d.split(":")) not in taken]
    picked = shuf(control, args.count // 2, args.seed) + shuf(data, args.count - args.count // 2,
                                                               args.seed)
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
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


def run_row(row, build):
    work = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if row["old"] not in lines[index]:
        return "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.write("\n".join(lines))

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
    build_log = os.path.join(work, "build.log")
    with open(build_log, "w") as log:
        built = subprocess.run(["verilator", "--binary", "--timing", "--assert", "-j", "2",
                                "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module",
                                f"tb_{name}", "-Mdir", os.path.join(work, "obj"), "-o", "sim",
                                "-f", filelist], stdout=log, stderr=log, cwd=ROOT)
    if built.returncode != 0:
        return "build error"
    with open(os.path.join(test, "runs")) as handle:
        runs = [line.split() for line in handle if line.strip() and not line.startswith("#")]
    for run in runs:
        try:
            out = subprocess.run([os.path.join(work, "obj", "sim")] + run[1:], cwd=ROOT,
                                 capture_output=True, text=True, timeout=600)
        except subprocess.TimeoutExpired:
            return f"survived ({run[0]} ran past the wall-clock limit)"
        if out.returncode != 0 or "TEST PASSED" not in out.stdout:
            return f"killed by {run[0]}"
    return "survived"


def run(args):
    rows = read_table()
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    killed = survived = 0
    for row in rows:
        result = run_row(row, args.build)
        print(f"{row['id']}\t{row['file']}:{row['line']}\t{result}", flush=True)
        if result.startswith("killed"):
            killed += 1
        elif result.startswith("survived"):
            survived += 1
    print(f"{killed} killed, {survived} survived, {len(rows) - killed - survived} not run")
    return 1 if survived else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", default="chambeshi")
    r = sub.add_parser("run")
    r.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    r.add_argument("--ids", default="")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
