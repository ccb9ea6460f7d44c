#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw one-line RTL faults and run them
# ============================================================================
# These are deliberate test bugs. Each is applied to a copy of the tree in
# the build folder, never to the product.

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import cores  # noqa: E402
from run_tests import expand_args  # noqa: E402

FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order from a drawn starting point
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("invert-cond", r"if \(", "if (!"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("shift-swap", r">>>", "<<<"),
]

CONTROL_HINT = re.compile(
    r"\bif\b|\bcase\b|state|valid|_en\b|enable|count|cnt|done|start|last|"
    r"restart|flush|clear|hold|lock|ready|==|!=|<=\s*1'b"
)
SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|"
    r"localparam\b|parameter\b|integer\b|genvar\b|end\b|begin\b|else\s*begin|"
    r"\)|\(|generate|endgenerate|default:|always\b|initial\b|for\s*\()"
)


def read_rows(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            header = handle.readline().rstrip("\n").split("\t")
            if header != FIELDS:
                sys.exit(f"{path}: unexpected header")
            for line in handle:
                if line.strip():
                    rows.append(dict(zip(FIELDS, line.rstrip("\n").split("\t"))))
    return rows


def write_rows(path, rows):
    with open(path, "w") as handle:
        handle.write("\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(row[f] for f in FIELDS) + "\n")


def read_shares(path):
    shares = {}
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].split()
            if line:
                shares[line[0]] = (int(line[1]), line[2])
    return shares


def unit_files(unit):
    return sorted(
        os.path.join("rtl", name)
        for name in os.listdir("rtl")
        if re.fullmatch(rf"pcpm_{unit}(_\w+)?\.v", name)
    )


def candidates(unit):
    control, data = [], []
    for path in unit_files(unit):
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.split("//", 1)[0]
                if not body.strip() or SKIP_LINE.match(body):
                    continue
                if not any(re.search(op[1], body) for op in OPERATORS):
                    continue
                entry = f"{path}:{number}"
                (control if CONTROL_HINT.search(body) else data).append(entry)
    return control, data


def shuffle(entries, count, seed_text):
    if count <= 0 or not entries:
        return []
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        block = hashlib.sha256(seed_text.encode()).digest()
        for _ in range(4096):
            source.write(block)
            block = hashlib.sha256(block).digest()
    try:
        out = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source.name}"],
            input="\n".join(entries) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout
    finally:
        os.unlink(source.name)
    return out.split()


def pick_fault(text, start):
    body = text.split("//", 1)[0]
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        match = re.search(pattern, body)
        if match:
            old = body.rstrip()
            new = old[: match.start()] + replacement + old[match.end():]
            return name, old.strip(), new.strip()
    return None


def draw(args):
    rows = read_rows(args.table)
    shares = read_shares(args.shares)
    if args.unit not in shares:
        sys.exit(f"unit {args.unit} has no share")
    # A unit is drawn up to its share; rows that left the table because
    # their line is gone are made up by later draws, which only add rows
    share, test = shares[args.unit]
    present = [r for r in rows if r["unit"] == args.unit]
    count = share - len(present)
    if count <= 0:
        sys.exit(f"unit {args.unit} holds its share already")
    taken = {f"{r['file']}:{r['line']}" for r in present}
    control, data = candidates(args.unit)
    control = [e for e in control if e not in taken]
    data = [e for e in data if e not in taken]
    rounds = str(len(present))
    want_control = (share + 1) // 2 - sum(r["class"] == "control" for r in present)
    picked = [("control", e) for e in
              shuffle(control, max(0, min(count, want_control)), args.unit + "c" + rounds)]
    picked += [("data", e) for e in shuffle(data, count - len(picked), args.unit + "d" + rounds)]
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for kind, entry in picked:
        path, number = entry.rsplit(":", 1)
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1]
        start = int(hashlib.sha256(entry.encode()).hexdigest(), 16) % len(OPERATORS)
        fault = pick_fault(text, start)
        if fault is None:
            continue
        name, old, new = fault
        rows.append(
            {
                "id": f"M{next_id:02d}",
                "unit": args.unit,
                "file": path,
                "line": number,
                "class": kind,
                "operator": name,
                "old": old,
                "new": new,
                "test": test,
            }
        )
        next_id += 1
    write_rows(args.table, rows)
    print(f"drew {len(picked)} rows for {args.unit}")


def find_test(name):
    with open("dv/tests.list") as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            fields = [f.strip() for f in line.split("|")]
            if len(fields) == 5 and fields[0] == name:
                return fields
    return None


def run_row(row, build, template):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    # Edits above the drawn line move it, so the text is looked up nearest
    # to its recorded line
    number = int(row["line"])
    matches = [i + 1 for i, text in enumerate(lines)
               if text.split("//", 1)[0].strip() == row["old"]]
    if not matches:
        return row["id"], "line-gone", "the drawn text is gone; remove the row"
    number = min(matches, key=lambda i: abs(i - number))
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(target, "w") as handle:
        handle.writelines(lines)

    if row["test"] == "equivalence-proof":
        return prove_equivalent(row, work)

    fields = find_test(row["test"])
    if fields is None:
        return row["id"], "error", f"test {row['test']} is not listed"
    _, filelist, top, timeout, extra = fields
    extra = expand_args(extra, 1)
    build_command = os.environ["SIM_BUILD_TEMPLATE"].format(
        filelist=filelist, top=top, seed=1, args=extra)
    built = subprocess.run(shlex.split(build_command), cwd=work,
                           capture_output=True, text=True)
    if built.returncode != 0:
        return row["id"], "no-build", "the copy did not build"
    command = template.format(filelist=filelist, top=top, seed=1, args=extra)
    log_path = os.path.join(work, "run.log")
    try:
        with open(log_path, "w") as log, cores.pin(shlex.split(command)) as argv:
            proc = subprocess.run(
                argv,
                cwd=work,
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=int(timeout),
            )
    except subprocess.TimeoutExpired:
        return row["id"], "survived", "wall-clock limit, which is no kill"
    if proc.returncode == 0:
        return row["id"], "survived", "test passed"
    return row["id"], "killed", f"exit {proc.returncode}"


def prove_equivalent(row, work):
    # Sound but incomplete: Yosys equivalence cells on the mutated module,
    # proved by simple and inductive steps
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    original = os.path.abspath(row["file"])
    include = os.path.abspath("rtl/include")
    # The unit's other RTL files (its submodules), unmutated on both sides
    others = ""
    file_list = os.path.join("dv", "unit", row["unit"], "files.f")
    if os.path.exists(file_list):
        with open(file_list) as handle:
            for entry in handle:
                entry = entry.split("//", 1)[0].strip()
                if entry.startswith("rtl/") and entry.endswith(".v") and entry != row["file"]:
                    others += " " + os.path.abspath(entry)
    script = os.path.join(work, "equivalence.ys")
    with open(script, "w") as handle:
        handle.write(
            f"read_verilog -sv -I{include} {original}{others}\n"
            f"prep -top {module}\nrename {module} gold\ndesign -stash golddesign\n"
            f"read_verilog -sv -I{include} {row['file']}{others}\n"
            f"prep -top {module}\nrename {module} gate\ndesign -stash gatedesign\n"
            "design -copy-from golddesign -as gold gold\n"
            "design -copy-from gatedesign -as gate gate\n"
            "async2sync\nequiv_make gold gate equiv\nhierarchy -top equiv\n"
            "equiv_simple -seq 5\nequiv_induct -seq 5\nequiv_status -assert\n"
        )
    try:
        proc = subprocess.run(["yosys", "-q", "equivalence.ys"], cwd=work,
                              capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return row["id"], "survived", "equivalence proof did not finish"
    if proc.returncode == 0:
        return row["id"], "equivalent", "proved equal to the original"
    return row["id"], "survived", "equivalence not proved"


def run(args):
    template = os.environ.get("SIM_TEMPLATE")
    if not template or not os.environ.get("SIM_BUILD_TEMPLATE"):
        sys.exit("SIM_TEMPLATE and SIM_BUILD_TEMPLATE are not set; run through make")
    rows = read_rows(args.table)
    with open(args.units) as handle:
        active = {w for line in handle for w in line.split("#", 1)[0].split()}
    waived = {}
    if os.path.exists(args.waivers):
        with open(args.waivers) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    key, _, reason = line.partition(" ")
                    waived[key] = reason
    if len(waived) > 2:
        sys.exit("at most two survivors may be waived")
    known = {}
    if os.path.exists(args.known):
        with open(args.known) as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line.startswith("mutant:"):
                    key, _, reason = line[len("mutant:"):].partition(" ")
                    known[key] = reason
    selected = [r for r in rows if r["unit"] in active]
    skipped = sorted({r["unit"] for r in rows} - active)
    if skipped:
        print("not run, unit tests not passing yet: " + ", ".join(skipped))
    if not selected:
        print("mutants: no active unit")
        print("mutants: 0 passed, 0 failed")
        return 0
    os.makedirs(args.build, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for outcome in pool.map(lambda r: run_row(r, args.build, template), selected):
            results.append(outcome)
            print(f"{outcome[0]:4} {outcome[1]:9} {outcome[2]}", flush=True)
    good = [r for r in results
            if r[1] in ("killed", "equivalent") or (r[1] == "survived" and r[0] in waived)]
    listed = [r for r in results if r not in good and r[0] in known]
    bad = [r for r in results if r not in good and r not in listed]
    for key in waived:
        print(f"waived: {key}: {waived[key]}")
    for result in listed:
        print(f"known issue, not counted: {result[0]} {result[1]}: {known[result[0]]}")
    print(f"mutants: {len(good)} passed, {len(bad)} failed")
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--table", required=True)
    p_draw.add_argument("--shares", required=True)
    p_draw.add_argument("--unit", required=True)
    p_run = sub.add_parser("run")
    p_run.add_argument("--table", required=True)
    p_run.add_argument("--units", required=True)
    p_run.add_argument("--waivers", default="dv/mutants/waivers.txt")
    p_run.add_argument("--known", default="dv/known_issues.txt")
    p_run.add_argument("--build", default="build/mutants")
    p_run.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    args = parser.parse_args()
    cores.setup(getattr(args, "jobs", 1))
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
