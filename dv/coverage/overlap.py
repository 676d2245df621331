#!/usr/bin/env python3
import argparse
import sys

from report import CoverageError, coverage_files, passing_runs, read_dat

# A top-level run adds nothing to the CI coverage when every point it hits (line, branch and
# cover point, design and test plan alike) is also hit by the other runs that stay. The runs
# are taken longest first, so the ones that cost most go first when they can.


def hit_points(path):
    points = {}
    read_dat(path, points)
    return {key for key, point in points.items() if point["count"]}


def seconds_of(times, bench, test, seed):
    return times.get((bench, test, seed), 0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", required=True)
    parser.add_argument("--sim-dir", required=True)
    parser.add_argument("--run-times", required=True)
    parser.add_argument("--keep", default="", help="tests that stay in CI whatever they cover")
    args = parser.parse_args()

    times = {}
    with open(args.run_times, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if len(words) == 4 and not line.startswith("#"):
                times[(words[0], words[1], words[2])] = int(words[3])

    runs = passing_runs(args.results)
    if not runs:
        raise CoverageError(f"no passing run in {args.results}")
    hits = {run: hit_points(path) for run, path in coverage_files(args.sim_dir, runs)}

    # how many kept runs hit each point
    count = {}
    for points in hits.values():
        for key in points:
            count[key] = count.get(key, 0) + 1

    keep = set(args.keep.split())
    candidates = sorted((run for run in runs if run[0] == "top" and run[1] not in keep),
                        key=lambda run: -seconds_of(times, *run))
    moved = []
    for run in candidates:
        if all(count[key] > 1 for key in hits[run]):
            for key in hits[run]:
                count[key] -= 1
            moved.append(run)

    total = sum(seconds_of(times, *run) for run in runs if run[0] == "top")
    saved = sum(seconds_of(times, *run) for run in moved)
    for bench, test, seed in moved:
        print(f"{test} {seed} {seconds_of(times, bench, test, seed)} s, "
              f"{len(hits[(bench, test, seed)])} points, each hit by another run")
    print(f"{len(moved)} of {sum(1 for run in runs if run[0] == 'top')} top-level runs add no point, "
          f"{saved} of {total} s")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError) as error:
        print(f"overlap: {error}", file=sys.stderr)
        sys.exit(1)
