#!/usr/bin/env python3
"""Check one synthesis run's figures: scripts/synth_report.py RUN_DIR TOP [REGISTER_BUDGET]."""

import math
import sys
from pathlib import Path

PERIOD = 2083.0
KEYS = ("period", "worst_slack", "registers", "cells", "area")


def read_figures(path):
    if not path.is_file():
        raise FileNotFoundError(f"missing report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        words = line.split()
        try:
            if len(words) != 2 or words[0] not in KEYS:
                raise ValueError
            value = float(words[1])
            if not math.isfinite(value):
                raise ValueError
        except ValueError:
            raise ValueError(f"unparsed line in {path}: {line!r}") from None
        figures[words[0]] = value
    missing = [key for key in KEYS if key not in figures]
    if missing:
        raise ValueError(f"no {', '.join(missing)} line in {path}")
    return figures


def main(run, top, budget=None):
    figures = read_figures(Path(run) / "figures.txt")
    period = figures["period"]
    slack = figures["worst_slack"]
    registers = int(figures["registers"])
    failures = []

    print(f"{top}: worst slack {slack:+.1f} ps at {period:.0f} ps, {registers:,} registers, "
          f"{int(figures['cells']):,} cells, area {figures['area']:,.0f} um2")

    if period != PERIOD:
        failures.append(f"period {period} ps, not {PERIOD}")
    if slack < 0:
        failures.append(f"negative worst slack {slack:.1f} ps")
    elif slack > period:
        failures.append(f"worst slack {slack} ps, so no path was timed")
    if budget is not None:
        limit = int(budget)
        print(f"{top}: register budget {limit:,}")
        if registers > limit:
            failures.append(f"{registers:,} registers over the budget of {limit:,}")

    for failure in failures:
        print(f"FAIL {top}: {failure}")
    print(f"{top}: {'FAIL' if failures else 'PASS'}")
    return not failures


if __name__ == "__main__":
    if len(sys.argv) not in (3, 4):
        sys.exit(__doc__)
    try:
        sys.exit(0 if main(*sys.argv[1:]) else 1)
    except (FileNotFoundError, ValueError) as error:
        print(f"FAIL {sys.argv[2]}: {error}")
        sys.exit(1)
