import argparse
import concurrent.futures
import sys
import time

import cores  # before NumPy
import numpy as np

import decoder
import nr_polar

POINTS = ((40, 2), (40, 8), (64, 2), (64, 8))
TARGET = 0.60
SIGMAS = 3
CHUNK = 5000
NUM_RNTI = 8
INPUT_MAX = 31


# a correct CA-SCL with eight paths expects well under one false FOUND in these draws
LIST_FOUND_MAX = 3
LIST_CHUNK = 1000


def parser():
    p = argparse.ArgumentParser(description="noise-only mean attempt length over L_full at T = 0")
    p.add_argument("--draws", type=int, default=200000, help="draws per point")
    p.add_argument("--jobs", type=int, help="worker processes, at most the usable cores (the default)")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--mode", choices=("flip", "list"), default="flip",
                   help="SC-flip at T = 0, or the list mode, whose FOUND count is also judged")
    p.add_argument("--list-stop", type=int, default=decoder.LIST_STOP_RESET,
                   help=f"early-stop offset of the list mode, {decoder.LIST_STOP_OFF} for none")
    p.add_argument("--found-only", action="store_true",
                   help="list mode: judge the FOUND count alone, for a run with the early stop off")
    return p


# sums of the attempt length and its square over one chunk of draws, and the FOUND count
def chunk_sums(job):
    point, chunk, count, seed, mode, list_stop = job
    a, level = POINTS[point]
    code = nr_polar.dci_code(a, level)
    rng = np.random.default_rng([seed, point, chunk])
    e_llr = rng.integers(-INPUT_MAX, INPUT_MAX + 1, size=(count, code.e))
    rntis = rng.integers(0, 1 << 16, size=(count, NUM_RNTI))
    alpha = decoder.rate_recover(code, e_llr, True)
    if mode == "list":
        result = decoder.scl(code, alpha, rntis, [True] * NUM_RNTI, True, stop_offset=list_stop)
        length = decoder.list_length(code, result["stop_bit"]).astype(np.int64)
    else:
        result = decoder.sc_flip(code, alpha, rntis, [True] * NUM_RNTI, 0, True)
        length = decoder.attempt_length(code, result["stop_bit"]).astype(np.int64)
    found = int(np.count_nonzero(result["found"]))
    return point, count, int(length.sum()), int((length * length).sum()), found


def list_report(totals, draws, judge_lengths):
    found = int(totals[:, 3].sum())
    verdict = "ok" if found <= LIST_FOUND_MAX else "MISSED"
    print(f"list mode: {found} FOUND in {int(totals[:, 0].sum())} noise-only draws, at most {LIST_FOUND_MAX}  "
          f"{verdict}")
    print("   A   L    N  L_full    draws    mean  std err  mean+3se  target  FOUND")
    failed = found > LIST_FOUND_MAX
    lengths_failed = False
    for point, (a, level) in enumerate(POINTS):
        code = nr_polar.dci_code(a, level)
        full = decoder.list_full_length(code)
        count, total, squares, hits = (int(value) for value in totals[point])
        if count != draws:
            print(f"A = {a}, L = {level}: {count} draws measured of {draws}")
            failed = True
            continue
        mean = total / count
        variance = (squares - count * mean * mean) / (count - 1) if count > 1 else float("inf")
        ratio = mean / full
        error = np.sqrt(variance / count) / full
        bound = ratio + SIGMAS * error
        if judge_lengths:
            verdict = "ok" if bound <= TARGET else "MISSED"
            lengths_failed |= not bound <= TARGET
        else:
            verdict = "not judged"
        print(f"{a:4d} {level:3d} {code.n:4d} {full:7d} {count:8d}  {ratio:.4f}   {error:.4f}    "
              f"{bound:.4f}    {TARGET:.2f}  {hits:5d}  {verdict}")
    return 1 if failed or lengths_failed else 0


def main():
    args = parser().parse_args()
    if args.jobs is not None and args.jobs < 1 or args.draws < 1:
        print("nothing to measure")
        return 1
    args.jobs = cores.workers(args.jobs)
    if not 0 <= args.list_stop <= decoder.LIST_STOP_OFF:
        print(f"early-stop offset {args.list_stop} outside 0 to {decoder.LIST_STOP_OFF}")
        return 1
    if args.found_only and args.mode != "list":
        print("only the list mode has a FOUND count to judge")
        return 1

    size = LIST_CHUNK if args.mode == "list" else CHUNK
    jobs = []
    for point in range(len(POINTS)):
        for chunk, start in enumerate(range(0, args.draws, size)):
            jobs.append((point, chunk, min(size, args.draws - start), args.seed, args.mode, args.list_stop))

    began = time.monotonic()
    # a worker that dies raises here rather than leaving the run waiting
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        results = list(pool.map(chunk_sums, jobs))
    seconds = time.monotonic() - began

    totals = np.zeros((len(POINTS), 4), dtype=np.int64)
    for point, count, total, squares, found in results:
        totals[point] += (count, total, squares, found)

    if args.mode == "list":
        stop = "none" if args.list_stop >= decoder.LIST_STOP_OFF else args.list_stop
        judged = "FOUND count only" if args.found_only else "lengths and FOUND count"
        print(f"noise-only mean list attempt length over L_full(list), {NUM_RNTI} enabled RNTIs, early-stop offset "
              f"{stop}, {judged} judged, seed {args.seed}, {seconds:.0f} s on {args.jobs} processes")
        return list_report(totals, args.draws, not args.found_only)

    print(f"noise-only mean attempt length over L_full, T = 0, {NUM_RNTI} enabled RNTIs, seed {args.seed}, "
          f"{seconds:.0f} s on {args.jobs} processes")
    print("   A   L    N  L_full    draws    mean  std err  mean+3se  target")
    failed = False
    for point, (a, level) in enumerate(POINTS):
        code = nr_polar.dci_code(a, level)
        full = decoder.full_length(code)
        count, total, squares, _ = (int(value) for value in totals[point])
        if count != args.draws:
            print(f"A = {a}, L = {level}: {count} draws measured of {args.draws}")
            failed = True
            continue
        mean = total / count
        variance = (squares - count * mean * mean) / (count - 1) if count > 1 else float("inf")
        ratio = mean / full
        error = np.sqrt(variance / count) / full
        bound = ratio + SIGMAS * error
        verdict = "ok" if bound <= TARGET else "MISSED"
        failed |= not bound <= TARGET
        print(f"{a:4d} {level:3d} {code.n:4d} {full:7d} {count:8d}  {ratio:.4f}   {error:.4f}    {bound:.4f}"
              f"    {TARGET:.2f}  {verdict}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
