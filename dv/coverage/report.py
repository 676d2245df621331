#!/usr/bin/env python3
import argparse
import fnmatch
import glob
import os
import sys
from collections import defaultdict

TEST_PLAN_MODULE = "ery_tb_cover"


class CoverageError(Exception):
    pass


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        if not low.isdigit() or (high and not high.isdigit()):
            raise CoverageError(f"line range {text!r} not understood")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_dat(path, points):
    with open(path, encoding="utf-8", errors="surrogateescape") as handle:
        header = handle.readline().rstrip("\n")
        if header != "# SystemC::Coverage-3":
            raise CoverageError(f"{path}: not a Verilator coverage file")
        for number, line in enumerate(handle, start=2):
            line = line.rstrip("\n")
            if not line:
                continue
            if not line.startswith("C '") or "' " not in line:
                raise CoverageError(f"{path}:{number}: line not understood")
            body, _, count = line[3:].rpartition("' ")
            if not count.isdigit():
                raise CoverageError(f"{path}:{number}: count not understood")
            fields = {}
            for item in body.split("\x01"):
                if not item:
                    continue
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise CoverageError(f"{path}:{number}: field {item!r} not understood")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: field {key} missing")
            kind = fields["t"]
            module = fields.get("page", "").partition("/")[2]
            if kind == "user":
                key = (kind, module, fields.get("h", ""), fields.get("o", ""))
            else:
                key = (kind, fields["f"], fields["l"], fields.get("n", ""), fields.get("o", ""))
            point = points.get(key)
            if point is None:
                lines = parse_lines(fields["S"]) if fields.get("S") else {int(fields["l"])}
                point = points[key] = {"file": fields["f"], "line": int(fields["l"]),
                                       "lines": lines, "count": 0, "kind": kind,
                                       "module": module, "name": fields.get("o", ""),
                                       "hier": fields.get("h", "")}
            point["count"] += int(count)


# rows of fields separated by |, with blank lines and # comments skipped
def read_table(path, form):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, start=1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != form.count("|") + 1 or not all(parts):
                raise CoverageError(f"{path}:{number}: want '{form}'")
            rows.append((parts, f"{path}:{number}"))
    return rows


def read_exclusions(path):
    return [{"file": parts[0], "text": parts[1], "reason": parts[2], "used": 0, "where": where}
            for parts, where in read_table(path, "file | source text or * | reason")]


def source_line(cache, path, number):
    if path not in cache:
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                cache[path] = handle.read().splitlines()
        except OSError as error:
            raise CoverageError(f"source {path} not readable: {error}")
    lines = cache[path]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def excluded(rules, cache, path, number):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["file"]):
            continue
        if rule["text"] == "*" or rule["text"] in source_line(cache, path, number):
            rule["used"] += 1
            return True
    return False


def passing_runs(results):
    runs = []
    for path in sorted(glob.glob(os.path.join(results, "*"))):
        with open(path, encoding="utf-8") as handle:
            words = handle.read().split()
        if len(words) < 5:
            raise CoverageError(f"{path}: result line not understood")
        result, test, seed, _, bench = words[:5]
        if result in ("PASS", "KNOWN-PASS"):
            runs.append((bench, test, seed))
    return runs


# the coverage file of each run, which must be there
def coverage_files(sim_dir, runs):
    for bench, test, seed in runs:
        path = os.path.join(sim_dir, bench, "verilator", f"{test}.{seed}.dat")
        if not os.path.isfile(path):
            raise CoverageError(f"coverage file of {test} seed {seed} missing: {path}")
        yield (bench, test, seed), path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--sim-dir", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--scope", default="rtl/")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--report", required=True)
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--regress-points", help="cover points that only the regression must hit")
    args = parser.parse_args()

    runs = passing_runs(args.results)
    if not runs:
        raise CoverageError(f"no passing run in {args.results}")
    points = {}
    for _, path in coverage_files(args.sim_dir, runs):
        read_dat(path, points)

    rules = read_exclusions(args.exclusions)
    cache = {}

    # a line is hit only when every point that names it was hit
    line_hit = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    missed_branches = defaultdict(list)
    for point in points.values():
        if point["kind"] not in ("line", "branch") or not point["file"].startswith(args.scope):
            continue
        if point["kind"] == "branch":
            if excluded(rules, cache, point["file"], point["line"]):
                continue
            branches[point["file"]][0] += 1
            if point["count"]:
                branches[point["file"]][1] += 1
            else:
                missed_branches[point["file"]].append(point["line"])
        for number in point["lines"]:
            if excluded(rules, cache, point["file"], number):
                continue
            seen = line_hit[point["file"]]
            seen[number] = seen.get(number, True) and point["count"] > 0

    unused = [rule for rule in rules if not rule["used"]]
    if unused:
        raise CoverageError("exclusions that match nothing: " +
                            ", ".join(rule["where"] for rule in unused))

    rows = []
    total = [0, 0, 0, 0]
    for path in sorted(set(line_hit) | set(branches)):
        lines = line_hit.get(path, {})
        line_total, line_count = len(lines), sum(lines.values())
        branch_total, branch_count = branches.get(path, [0, 0])
        missed = sorted(number for number, hit in lines.items() if not hit)
        rows.append((path, line_count, line_total, branch_count, branch_total, missed))
        total = [total[0] + line_count, total[1] + line_total,
                 total[2] + branch_count, total[3] + branch_total]

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    def ranges(numbers):
        spans = []
        for number in numbers:
            if spans and number == spans[-1][1] + 1:
                spans[-1][1] = number
            else:
                spans.append([number, number])
        return ",".join(f"{low}" if low == high else f"{low}-{high}" for low, high in spans)

    out = []
    out.append(f"coverage of {args.scope} from {len(runs)} passing runs")
    out.append("")
    out.append(f"{'file':44} {'lines':>15} {'branches':>15}")
    for path, line_count, line_total, branch_count, branch_total, _ in rows:
        out.append(f"{path:44} {line_count:5}/{line_total:<5} {percent(line_count, line_total):5.1f}%"
                   f" {branch_count:5}/{branch_total:<5} {percent(branch_count, branch_total):5.1f}%")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    out.append(f"{'total':44} {total[0]:5}/{total[1]:<5} {line_percent:5.1f}%"
               f" {total[2]:5}/{total[3]:<5} {branch_percent:5.1f}%")

    out.append("")
    out.append("most missed lines")
    for path, line_count, line_total, _, _, missed in sorted(rows, key=lambda row: -len(row[5]))[:12]:
        if missed:
            out.append(f"  {path}: {len(missed)} lines, {ranges(missed)}")
    for rule in rules:
        out.append(f"excluded {rule['file']} '{rule['text']}': {rule['used']} points, {rule['reason']}")

    plan = sorted((point for point in points.values()
                   if point["kind"] == "user" and point["module"] == TEST_PLAN_MODULE),
                  key=lambda point: point["line"])
    design = sorted((point for point in points.values()
                     if point["kind"] == "user" and point["module"] != TEST_PLAN_MODULE),
                    key=lambda point: point["hier"])
    if not plan:
        raise CoverageError(f"no cover point of {TEST_PLAN_MODULE} in the coverage files")
    out.append("")
    out.append("test plan cover points")
    for point in plan:
        out.append(f"  {point['name']:24} {'hit' if point['count'] else 'not hit':8} {point['count']}")
    out.append("")
    out.append("design cover points (not part of the verdict)")
    for point in design:
        out.append(f"  {point['hier']:60} {'hit' if point['count'] else 'not hit':8} {point['count']}")

    # points left to the regression, each with its reason
    regress_points = {}
    if args.regress_points:
        regress_points = {parts[0]: parts[1] for parts, _ in
                          read_table(args.regress_points, "cover point | reason")}
        unknown = sorted(set(regress_points) - {point["name"] for point in plan})
        if unknown:
            raise CoverageError("regression cover points that match nothing: " + ", ".join(unknown))

    # a missed target listed in the known issues is reported, not failed
    known = set()
    if os.path.isfile(args.known):
        with open(args.known, encoding="utf-8") as handle:
            known = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    misses = []
    if line_percent < args.line_target:
        misses.append(("coverage_line", f"line coverage {line_percent:.1f}% is below {args.line_target:.0f}%"))
    if branch_percent < args.branch_target:
        misses.append(("coverage_branch",
                       f"branch coverage {branch_percent:.1f}% is below {args.branch_target:.0f}%"))
    left = []
    for point in plan:
        if point["count"]:
            continue
        if point["name"] in regress_points:
            left.append(f"left to make coverage {point['name']}: {regress_points[point['name']]}")
        else:
            misses.append((f"cover_{point['name']}", f"test plan cover point {point['name']} not hit"))
    # cover_points in the known issues stands for every unhit point of the test plan
    def is_known(name):
        return name in known or (name.startswith("cover_") and "cover_points" in known)

    failures = [text for name, text in misses if not is_known(name)]
    out.append("")
    out.extend(left)
    for name, text in misses:
        out.append(f"{'known issue' if is_known(name) else 'FAIL'} {name}: {text}")
    if not misses:
        out.append("coverage targets met" + (" but for the points left to make coverage" if left else ""))

    text = "\n".join(out) + "\n"
    with open(args.report, "w", encoding="utf-8") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        sys.exit(1)
