#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
EQUIVALENT = "dv/mutants/equivalent.tsv"
PASSED = ("killed", "proved equivalent")
HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# fixed operator list, tried in this order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" >= ", " > "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
    ("(!", "("),
    (" ~", " "),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|grant|busy|full|empty|pop|push|fire|advance)")
SKIP = re.compile(r"^\s*(//|`|input|output|logic|typedef|localparam|parameter|import|module|end|begin|"
                  r"assign\s+unused|\)|\.|$)")


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle
                 if line.strip() and not line.startswith("#")]
    return [dict(zip(HEADER, row)) for row in lines[1:]]


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# deliberate test bugs: each row is applied to a copy of the tree, never to the product\n")
        handle.write("\t".join(HEADER) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[key]) for key in HEADER) + "\n")


def mutate(text):
    for old, new in OPERATORS:
        if old in text:
            if old.strip() in (">", ">=") and "<=" in text:
                continue
            return old, new
    return None


def check_lines(lines):
    # lines that only check the design: simulation-only blocks, the later lines of a check
    # macro, and the condition of an elaboration or simulation error
    checks = set()
    guards = []
    macro_depth = 0
    for number, text in enumerate(lines, 1):
        body = text.split("//")[0].strip()
        if macro_depth > 0:
            checks.add(number)
            macro_depth += body.count("(") - body.count(")")
        elif body.startswith("`CT_"):
            macro_depth = body.count("(") - body.count(")")
        if body.startswith(("`ifdef", "`ifndef")):
            directive, name = (body.split() + [""])[:2]
            guards.append((name == "SYNTHESIS", directive == "`ifndef" and name == "SYNTHESIS"))
        elif body.startswith("`else") and guards:
            about_synthesis, sim_only = guards[-1]
            guards[-1] = (about_synthesis, about_synthesis and not sim_only)
        elif body.startswith("`endif") and guards:
            guards.pop()
        elif any(sim_only for _, sim_only in guards):
            checks.add(number)
        following = next((line.strip() for line in lines[number:] if line.strip()), "")
        if following.startswith(("$error", "$fatal", "$warning")):
            checks.add(number)
    return checks


def candidates(files):
    pool = []
    for path in files:
        with open(path) as handle:
            lines = handle.readlines()
        checks = check_lines(lines)
        for number, text in enumerate(lines, 1):
            body = text.split("//")[0]
            if SKIP.match(body) or "CT_ASSERT" in body or "CT_COVER" in body or number in checks:
                continue
            if mutate(body):
                kind = "control" if CONTROL_WORDS.search(body) else "data"
                pool.append(f"{path}:{number}:{kind}")
    return pool


def draw(args):
    rows = read_table()
    used = {(row["file"], row["line"]) for row in rows}
    pool = [entry for entry in candidates(args.files) if tuple(entry.split(":")[:2]) not in used]
    picked = []
    for kind, count in (("control", args.control), ("data", args.data)):
        subset = [entry for entry in pool if entry.endswith(":" + kind)]
        shuffled = subprocess.run(["shuf", "-n", str(count)], input="\n".join(subset) + "\n",
                                  capture_output=True, text=True, check=True).stdout.split()
        picked += shuffled
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for entry in picked:
        path, number, kind = entry.split(":")
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        old_op, new_op = mutate(text.split("//")[0])
        rows.append({"id": next_id, "unit": args.unit, "file": path, "line": number, "kind": kind,
                     "old": text.strip(), "new": text.replace(old_op, new_op, 1).strip(),
                     "test": args.test})
        next_id += 1
    write_table(rows)


def apply_row(row, build):
    work = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns(".git", "build"))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved; it must still appear exactly once
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return work


def read_pairs(path):
    pairs = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    key, value = line.rstrip("\n").split("\t", 1)
                    pairs[key] = value
    return pairs


def run_one(row, build, proofs):
    work = apply_row(row, build)
    if work is None:
        return row, "line gone"
    # an equivalence proof replaces the test, with the unchanged tree as the reference
    proof = proofs.get(row["id"])
    command = proof or row["test"]
    result = subprocess.run(["bash", "-c", command], cwd=work, capture_output=True, text=True,
                            env=dict(os.environ, GOLD=os.getcwd()))
    output = result.stdout + result.stderr
    with open(os.path.join(build, f"m{row['id']}.log"), "w") as handle:
        handle.write(output)
    shutil.rmtree(work, ignore_errors=True)
    if proof:
        return row, "proved equivalent" if result.returncode == 0 else "NOT PROVED"
    if "BUILD FAILED" in output:
        return row, "build error"
    return row, "killed" if result.returncode != 0 else "SURVIVED"


def run(args):
    rows = read_table()
    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    os.makedirs(args.build, exist_ok=True)
    waived = read_pairs(WAIVERS)
    proofs = read_pairs(EQUIVALENT)
    # a row that builds the top-level testbench takes longest, so it starts first
    order = sorted(rows, key=lambda row: "dv/tb/run.sh" not in row["test"])
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.build, proofs), order))
    results.sort(key=lambda result: int(result[0]["id"]))
    failed = 0
    for row, verdict in results:
        note = ""
        if verdict not in PASSED and row["id"] in waived:
            note = f" (waived: {waived[row['id']]})"
        elif verdict not in PASSED:
            failed += 1
        print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}: {verdict}{note}")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("--control", type=int, required=True)
    draw_parser.add_argument("--data", type=int, required=True)
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--unit", nargs="*")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
