#!/usr/bin/env python3
"""Choose the tests that the coverage run leaves out, from a run of every test.

Usage: coverage_pick.py COVERAGE_DIR COVER_POINTS OUT

Every test named in the cover point list is kept, then tests are added by the most new points per
CPU second until the kept set hits every line and branch point of rtl/ and every cover point that
the whole run hits. OUT gets the others, one test name a line.
"""
import pathlib
import sys


def points(path):
    found = set()
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '") or line.endswith(" 0"):
            continue
        body, _, _ = line[3:].rpartition("' ")
        key = dict(pair.split("\x02", 1) for pair in body.split("\x01") if "\x02" in pair)
        kind = key.get("t")
        if kind in ("line", "branch") and "/rtl/" in key.get("f", ""):
            found.add((key["f"].split("/rtl/", 1)[1], key.get("l"), key.get("n"), kind, key.get("o")))
        elif kind in ("user", "covergroup") and key.get("f", "").endswith("dv/tb/ff_tb_cover.sv"):
            found.add(("cover", key.get("h")))
    return found


def main():
    run, plan, out = pathlib.Path(sys.argv[1]), pathlib.Path(sys.argv[2]), pathlib.Path(sys.argv[3])
    hits, cost = {}, {}
    for data in sorted(run.glob("*/coverage.dat")):
        name = data.parent.name
        if not (data.parent / "status").is_file():
            continue
        if (data.parent / "status").read_text().strip() != "pass":
            sys.exit(f"{name} did not pass")
        user, system = (float(x) for x in (data.parent / "cpu").read_text().split()[-2:])
        hits[name], cost[name] = points(data), max(user + system, 0.1)
    if not hits:
        sys.exit(f"no coverage data in {run}")

    named = set()
    for row in plan.read_text().splitlines()[1:]:
        fields = [field.strip() for field in row.split("|")]
        if len(fields) == 3 and fields[2] and not fields[2].startswith("excluded:"):
            named.add(fields[2])
    missing = named - hits.keys()
    if missing:
        sys.exit(f"named tests without data: {' '.join(sorted(missing))}")

    universe = set().union(*hits.values())
    chosen = set(named)
    reached = set().union(*(hits[name] for name in chosen))
    while reached != universe:
        name = max(hits.keys() - chosen, key=lambda n: (len(hits[n] - reached) / cost[n], n))
        chosen.add(name)
        reached |= hits[name]

    omitted = sorted(hits.keys() - chosen)
    header = (
        "# written by scripts/coverage_pick.py (make coverage-pick) from a run of every test: the\n"
        f"# {len(chosen)} tests that stay hit all of its {len(universe)} points, so these {len(omitted)} add none\n"
    )
    out.write_text(header + "".join(f"{name}\n" for name in omitted))
    total = sum(cost.values())
    picked = sum(cost[name] for name in chosen)
    print(f"{len(chosen)} of {len(hits)} tests kept, {picked:.0f} of {total:.0f} CPU s, {len(universe)} points")


if __name__ == "__main__":
    main()
