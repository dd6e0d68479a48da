import argparse
import concurrent.futures
import sys
import time

import cores  # before NumPy
import numpy as np

import channel
import decoder
import nr_polar

# Es/N0 about 1 dB above the list mode's 1% point with one enabled RNTI, and 4 dB above that. A list
# that chose the RNTI bits by splitting kept the sibling with the last RNTI bits inverted far more often
# at the higher one, where every other path is far behind in metric.
ESN0_DB = {(40, 4): -3.0, (40, 8): -6.0, (40, 16): -9.0, (64, 4): -2.0, (64, 8): -5.0, (64, 16): -8.0}
ESN0_STEPS_DB = (0.0, 4.0)
CASES = tuple((a, level, ESN0_DB[(a, level)] + step) for step in ESN0_STEPS_DB for a, level in ESN0_DB)
OFFSETS = tuple(range(1, 8))
SI_RNTI = 0xFFFF
P_RNTI = 0xFFFE
# own: the DCI under the enabled RNTI; d: under X xor d; SI/P: under SI-RNTI with P-RNTI enabled
KINDS = ("own",) + tuple(f"d={d}" for d in OFFSETS) + ("SI/P",)
OWN_BLER_MAX = 0.01
CHUNK = 250


def parser():
    p = argparse.ArgumentParser(description="false FOUND of list mode for DCIs sent to a neighbouring RNTI")
    p.add_argument("--draws", type=int, default=1000, help="draws per point")
    p.add_argument("--jobs", type=int, help="worker processes, at most the usable cores (the default)")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--shift", type=float, default=0.0, help="dB added to the Es/N0 of every point")
    p.add_argument("--list-stop", type=int, default=decoder.LIST_STOP_RESET,
                   help=f"early-stop offset of the list mode, {decoder.LIST_STOP_OFF} for none")
    return p


def chunk_counts(job):
    case, kind, chunk, count, seed, shift, list_stop = job
    a, level, esn0_db = CASES[case]
    code = nr_polar.dci_code(a, level)
    rng = np.random.default_rng([seed, case, kind, chunk])
    payload = rng.integers(0, 2, (count, a)).astype(np.uint8)
    if KINDS[kind] == "SI/P":
        enabled_rnti = np.full(count, P_RNTI)
        sent = np.full(count, SI_RNTI)
    else:
        enabled_rnti = rng.integers(0, 1 << 16, count)
        sent = enabled_rnti ^ (OFFSETS[kind - 1] if kind else 0)
    bits = np.array([code.encode(payload[b], int(sent[b])) for b in range(count)])
    llr = channel.quantize(channel.transmit(bits, esn0_db + shift, rng))
    alpha = decoder.rate_recover(code, llr, True)
    result = decoder.scl(code, alpha, enabled_rnti[:, None], [True], True, stop_offset=list_stop)
    found = result["found"]
    correct = found & (result["payload"] == payload).all(axis=1)
    return case, kind, count, int(np.count_nonzero(found)), int(np.count_nonzero(correct))


def main():
    args = parser().parse_args()
    if args.draws < 1 or args.jobs is not None and args.jobs < 1:
        print("nothing to measure")
        return 1
    args.jobs = cores.workers(args.jobs)

    jobs = []
    for case in range(len(CASES)):
        for kind in range(len(KINDS)):
            for chunk, start in enumerate(range(0, args.draws, CHUNK)):
                jobs.append((case, kind, chunk, min(CHUNK, args.draws - start), args.seed, args.shift,
                             args.list_stop))

    began = time.monotonic()
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        results = list(pool.map(chunk_counts, jobs))
    seconds = time.monotonic() - began

    totals = np.zeros((len(CASES), len(KINDS), 3), dtype=np.int64)
    for case, kind, count, found, correct in results:
        totals[case, kind] += (count, found, correct)

    stop = "none" if args.list_stop >= decoder.LIST_STOP_OFF else args.list_stop
    print(f"list mode, one enabled RNTI, FOUND of DCIs sent to another RNTI, early-stop offset {stop}, "
          f"{args.draws} draws a point, seed {args.seed}, {seconds:.0f} s on {args.jobs} processes")
    print("   A   L  Es/N0  own BLER  " + " ".join(f"{kind:>5}" for kind in KINDS[1:]))
    failed = False
    false_found = 0
    for case, (a, level, esn0_db) in enumerate(CASES):
        counts = totals[case, :, 0]
        if (counts != args.draws).any():
            print(f"A = {a}, L = {level}: {int(counts.min())} draws measured of {args.draws}")
            failed = True
            continue
        own_bler = 1.0 - totals[case, 0, 2] / args.draws
        finds = totals[case, 1:, 1]
        false_found += int(finds.sum())
        verdict = []
        if own_bler > OWN_BLER_MAX:
            verdict.append(f"own BLER above {OWN_BLER_MAX}")
        if finds.any():
            verdict.append("FOUND")
        failed |= bool(verdict)
        print(f"{a:4d} {level:3d} {esn0_db + args.shift:6.1f}    {own_bler:.4f}  "
              + " ".join(f"{int(value):5d}" for value in finds) + "  " + (", ".join(verdict) or "ok"))
    print(f"{false_found} FOUND in {len(CASES) * (len(KINDS) - 1) * args.draws} draws to other RNTIs, none allowed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
