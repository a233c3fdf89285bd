#!/usr/bin/env python3
"""Merge the coverage data of make test and check it against the limits.

Every unit and top-level run of an instrumented build leaves one .dat file under a cov/ folder
of the build tree. verilator_coverage merges them and writes an annotated copy of the RTL and an
LCOV file. The figures are counted here from the merged points, over rtl/ only: a line is hit
when one of the points that span it is hit, and every arm of an if or case is one branch. The
same source point is counted once over all builds and instances.
"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
LIMIT = 90.0

# points that open a process or a block and are not a decision arm
NOT_BRANCH = {"block"}


def normal(text):
    return " ".join(text.split())


def indent(text):
    return len(text) - len(text.lstrip())


def resolve(source, text, extra):
    found = [index for index, line in enumerate(source) if normal(line) == normal(text)]
    if len(found) != 1:
        return f"'{normal(text)}' is on {len(found)} lines, not exactly one"
    first = found[0]
    if not extra or re.fullmatch(r"\+\d+", extra):
        last = first + int(extra or "0")
        return (first, last) if last < len(source) else f"the file ends within '{text}' {extra}"

    # take only the next arm of the same case, so that a removed arm fails the row instead of
    # sliding to a like line further down
    level = indent(source[first])
    for index in range(first + 1, len(source)):
        line = source[index]
        if line.strip() and indent(line) <= level and normal(line) != "end":
            if indent(line) == level and normal(line) == normal(extra):
                return (index, index)
            break
    return f"'{normal(extra)}' is not the next line at the level of '{normal(text)}'"


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = [field.strip() for field in raw.split(" | ")]
        where = f"FAIL coverage: {path.name}:{number}:"
        if len(fields) not in (3, 4):
            sys.exit(f"{where} a row is a file, a line text, an optional count or second text, "
                     f"and a reason, separated by ' | '")
        name = fields[0]
        if not (ROOT / name).is_file():
            sys.exit(f"{where} no file {name}")
        lines = None
        if fields[1] != "*":
            extra = fields[2] if len(fields) == 4 else ""
            span = resolve((ROOT / name).read_text().splitlines(), fields[1], extra)
            if isinstance(span, str):
                sys.exit(f"{where} {span} in {name}, so the exclusion no longer fits the code")
            lines = range(span[0] + 1, span[1] + 2)
        rules.append({"file": name, "lines": lines, "row": f"{path.name}:{number}", "used": 0})
    return rules


def parse_keys(text):
    keys = {}
    for item in text.split("\x01"):
        if "\x02" in item:
            key, value = item.split("\x02", 1)
            keys[key] = value
    return keys


def span_lines(span, line):
    if not span:
        return [line]
    lines = []
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.extend(range(int(first), int(last) + 1))
        elif part:
            lines.append(int(part))
    return lines or [line]


def rtl_name(path):
    index = path.rfind("rtl/")
    return path[index:] if index >= 0 else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", nargs="?", default="build")
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--limit", type=float, default=LIMIT)
    args = parser.parse_args()

    rules = read_exclusions(Path(args.exclusions))
    build = Path(args.build)
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    unit_files = sorted(build.glob("unit/**/cov/*.dat"))
    top_files = sorted(build.glob("top/cov/*.dat"))
    if not top_files or not unit_files:
        print(f"no coverage data: {len(unit_files)} unit and {len(top_files)} top-level runs "
              f"under {build} (run make test with COVERAGE=1 first)")
        return 1
    print(f"coverage data: {len(unit_files)} unit runs, {len(top_files)} top-level runs")

    # merge and annotate
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in unit_files + top_files],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotate"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    def excluded(name, line):
        for rule in rules:
            if name == rule["file"] and (rule["lines"] is None or line in rule["lines"]):
                rule["used"] += 1
                return True
        return False

    # one entry per source point, summed over builds and instances
    points = {}
    covers = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for text in merged.read_text(errors="replace").splitlines():
        match = pattern.match(text)
        if not match:
            continue
        keys = parse_keys(match.group(1))
        count = int(match.group(2))
        kind = keys.get("t")
        if kind == "user":
            page = keys.get("page", "")
            # one name for every parameterization of a module
            module = re.sub(r"__P\d+$", "", page.split("/", 1)[-1])
            name = f"{module}.{keys.get('o', '?')}"
            where = rtl_name(keys.get("f", "")) or keys.get("f", "").split("dv/", 1)[-1]
            entry = covers.setdefault(name, {"count": 0, "where": where})
            entry["count"] += count
            continue
        if kind != "line":
            continue
        name = rtl_name(keys.get("f", ""))
        if name is None:
            continue
        line = int(keys.get("l", "0"))
        if excluded(name, line):
            continue
        key = (name, line, keys.get("n", ""), keys.get("o", ""))
        entry = points.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"].update(span_lines(keys.get("S", ""), line))

    files = {}
    for (name, line, _, kind), entry in points.items():
        info = files.setdefault(name, {"lines": {}, "branches": [0, 0], "missed": []})
        for number in entry["lines"]:
            if excluded(name, number):
                continue
            info["lines"][number] = info["lines"].get(number, 0) + entry["count"]
        if kind not in NOT_BRANCH:
            info["branches"][1] += 1
            if entry["count"]:
                info["branches"][0] += 1
            else:
                info["missed"].append(line)

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    # per-file table
    print()
    print(f"{'file':32} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}")

    def row(name, hit, total, b_hit, b_total):
        print(f"{name:32} {f'{hit}/{total}':>13} {percent(hit, total):6.1f} {f'{b_hit}/{b_total}':>13} "
              f"{percent(b_hit, b_total):6.1f}")

    line_hit = line_total = branch_hit = branch_total = 0
    for name in sorted(files):
        info = files[name]
        hit = sum(1 for count in info["lines"].values() if count)
        total = len(info["lines"])
        b_hit, b_total = info["branches"]
        line_hit += hit
        line_total += total
        branch_hit += b_hit
        branch_total += b_total
        row(name, hit, total, b_hit, b_total)
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    row("total", line_hit, line_total, branch_hit, branch_total)

    # files of the design without any point
    listed = [line.strip() for line in (ROOT / "rtl/ct_switch.f").read_text().splitlines()
              if line.strip() and not line.startswith("+")]
    silent = [name for name in listed if name not in files and not excluded(name, 1)]
    if silent:
        print("files of rtl/ct_switch.f without a counted line: " + " ".join(silent))

    # lines never reached, for the annotated sources in build/coverage/annotate
    report = out / "missed.txt"
    with report.open("w") as handle:
        for name in sorted(files):
            lines = sorted(number for number, count in files[name]["lines"].items() if not count)
            branches = sorted(set(files[name]["missed"]))
            handle.write(f"{name} lines {compress(lines)}\n")
            handle.write(f"{name} branches {compress(branches)}\n")

    # cover points
    print()
    print(f"{'cover point':56} {'count':>10}  where")
    never = []
    for name in sorted(covers):
        entry = covers[name]
        print(f"{name:56} {entry['count']:10}  {entry['where']}")
        if not entry["count"]:
            never.append(name)

    status = 0
    for rule in rules:
        if rule["lines"] is not None and not rule["used"]:
            print(f"FAIL coverage: {rule['row']}: the exclusion matches no point of {rule['file']}")
            status = 1
    print()
    print(f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%, limit {args.limit:.0f}%")
    print(f"cover points: {len(covers) - len(never)} of {len(covers)} hit")
    print(f"merged data, LCOV file and annotated sources in {out}, lines missed in {report}")
    if line_pct < args.limit or branch_pct < args.limit:
        print("FAIL coverage: lines or branches below the limit")
        status = 1
    if never:
        print("FAIL coverage: cover points never hit: " + " ".join(never))
        status = 1
    if status == 0:
        print("PASS coverage")
    return status


def compress(numbers):
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)


if __name__ == "__main__":
    sys.exit(main())
