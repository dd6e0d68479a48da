#!/usr/bin/env python3
import argparse
import concurrent.futures
import multiprocessing
import sys
import threading
import time

import cores  # before NumPy
import numpy as np

import channel
import decoder
import nr_polar

CASES = ((40, 2), (40, 8), (64, 2), (64, 8))
MODELS = (("double", 0), ("double", 8), ("fixed", 0), ("fixed", 8))
TARGET = 0.01
GAP_FIXED = 0.2
GAIN_FLIP = 0.2

# a short run is judged against looser limits, since its crossings move by a few tenths of a dB
SHORT_SLACK = 0.3
FULL_BLOCKS = 20000
STEP_DB = 0.25
BATCH = 1000

MAX_POINTS = 24

# sweeps start between the T = 0 and T = 8 crossings and widen until every model is bracketed
START_DB = {(40, 2): 0.5, (40, 8): -6.0, (64, 2): 1.75, (64, 8): -5.0}

# list mode: both list models with the early stop, the fixed-point list without it, SC-flip with T = 8
# and py3gpp's decoder asked for a list of eight, which runs in pure Python and so decodes only the
# first blocks of each point
LIST_MODELS = ("double list", "fixed list", "fixed T=8", "fixed no stop", "py3gpp L=8")
LIST_START_DB = {(40, 2): -0.5, (40, 8): -7.0, (64, 2): 1.0, (64, 8): -5.75}
PEER_PATHS = 8
PEER_FULL_BLOCKS = 2000
PEER_CHUNK = 100


def block_errors(code, esn0_db, blocks, seed, scale):
    rng = np.random.default_rng(seed)
    rntis = rng.choice(1 << 16, size=8, replace=False)
    enabled = np.ones(8, dtype=bool)
    errors = dict.fromkeys(MODELS, 0)

    for start in range(0, blocks, BATCH):
        count = min(BATCH, blocks - start)
        payload = rng.integers(0, 2, (count, code.a)).astype(np.uint8)
        rnti_index = rng.integers(0, 8, count)
        bits = np.array([code.encode(payload[b], rntis[rnti_index[b]]) for b in range(count)])
        llr = channel.transmit(bits, esn0_db, rng)

        inputs = {
            "double": decoder.rate_recover(code, llr, fixed=False),
            "fixed": decoder.rate_recover(code, channel.quantize(llr, scale), fixed=True),
        }
        for model, retries in MODELS:
            result = decoder.sc_flip(code, inputs[model], rntis, enabled, retries, model == "fixed")
            correct = (
                result["found"]
                & (result["rnti_index"] == rnti_index)
                & (result["payload"] == payload).all(axis=1)
            )
            errors[(model, retries)] += int(np.count_nonzero(~correct))
    return errors


def crossing(points):
    # log-linear interpolation between the points that bracket the target
    for (snr_low, bler_low), (snr_high, bler_high) in zip(points, points[1:]):
        if bler_low >= TARGET > bler_high:
            if bler_high == 0:
                return snr_high
            slope = (np.log10(bler_high) - np.log10(bler_low)) / (snr_high - snr_low)
            return snr_low + (np.log10(TARGET) - np.log10(bler_low)) / slope
    return None


def sweep(a, level, blocks, seed, scale, log):
    code = nr_polar.dci_code(a, level)
    curves = {model: [] for model in MODELS}
    esn0 = START_DB[(a, level)]
    for _ in range(MAX_POINTS):
        errors = block_errors(code, esn0, blocks, seed, scale)
        for model in MODELS:
            curves[model].append((esn0, errors[model] / blocks))
        log(f"A={a:3d} L={level:2d} Es/N0={esn0:6.2f} dB  " + "  ".join(
            f"{name}/T={retries}: {errors[(name, retries)] / blocks:.4f}" for name, retries in MODELS))

        highest = max(bler for model in MODELS for _, bler in curves[model][-1:])
        lowest = min(bler for model in MODELS for _, bler in curves[model][:1])
        if lowest < TARGET:
            esn0 = min(snr for snr, _ in curves[MODELS[0]]) - STEP_DB
        elif highest >= TARGET:
            esn0 = max(snr for snr, _ in curves[MODELS[0]]) + STEP_DB
        else:
            break
        for model in MODELS:
            curves[model].sort()
    else:
        return dict.fromkeys(MODELS)

    return {model: crossing(sorted(curves[model])) for model in MODELS}


def list_blocks(code, esn0_db, seed, chunk, count):
    # the same payloads, RNTIs and noise shape at every Es/N0 of a point
    rntis = np.random.default_rng(seed).choice(1 << 16, size=8, replace=False)
    rng = np.random.default_rng([seed, chunk])
    payload = rng.integers(0, 2, (count, code.a)).astype(np.uint8)
    rnti_index = rng.integers(0, 8, count)
    bits = np.array([code.encode(payload[b], rntis[rnti_index[b]]) for b in range(count)])
    return rntis, payload, rnti_index, channel.transmit(bits, esn0_db, rng)


def list_chunk(job):
    a, level, esn0_db, seed, chunk, count, scale, list_stop = job
    code = nr_polar.dci_code(a, level)
    rntis, payload, rnti_index, llr = list_blocks(code, esn0_db, seed, chunk, count)
    enabled = np.ones(8, dtype=bool)
    fixed = decoder.rate_recover(code, channel.quantize(llr, scale), fixed=True)
    results = {
        "double list": decoder.scl(code, decoder.rate_recover(code, llr, fixed=False), rntis, enabled, False,
                                   stop_offset=list_stop, llr_scale=scale),
        "fixed list": decoder.scl(code, fixed, rntis, enabled, True, stop_offset=list_stop),
        "fixed T=8": decoder.sc_flip(code, fixed, rntis, enabled, nr_polar.MAX_RETRIES, True),
        "fixed no stop": decoder.scl(code, fixed, rntis, enabled, True, stop_offset=decoder.LIST_STOP_OFF),
    }
    errors = {}
    for model, result in results.items():
        correct = result["found"] & (result["rnti_index"] == rnti_index) & (result["payload"] == payload).all(axis=1)
        errors[model] = (int(np.count_nonzero(~correct)), count)
    return errors


def peer_chunk(job):
    a, level, esn0_db, seed, chunk, first, count = job
    code = nr_polar.dci_code(a, level)
    rntis, payload, rnti_index, llr = list_blocks(code, esn0_db, seed, chunk, first + count)
    enabled = np.ones(8, dtype=bool)
    errors = 0
    for b in range(first, first + count):
        found, index, decoded = decoder.peer_decode(code, llr[b], rntis, enabled, PEER_PATHS)
        errors += not (found and index == rnti_index[b] and np.array_equal(decoded, payload[b]))
    return {"py3gpp L=8": (errors, count)}


def list_rates(pool, a, level, esn0_db, blocks, peer_blocks, seed, scale, list_stop):
    jobs = []
    for chunk, start in enumerate(range(0, blocks, BATCH)):
        count = min(BATCH, blocks - start)
        jobs.append(pool.submit(list_chunk, (a, level, esn0_db, seed, chunk, count, scale, list_stop)))
        for first in range(0, min(count, peer_blocks - start), PEER_CHUNK):
            share = min(PEER_CHUNK, min(count, peer_blocks - start) - first)
            jobs.append(pool.submit(peer_chunk, (a, level, esn0_db, seed, chunk, first, share)))
    totals = {}
    for job in jobs:
        for model, (errors, count) in job.result().items():
            done = totals.get(model, (0, 0))
            totals[model] = (done[0] + errors, done[1] + count)
    return {model: errors / count for model, (errors, count) in totals.items()}


def list_sweep(pool, a, level, blocks, peer_blocks, seed, scale, list_stop, log):
    models = LIST_MODELS if peer_blocks and level >= 8 else LIST_MODELS[:-1]
    curves = {model: [] for model in models}
    esn0 = LIST_START_DB[(a, level)]
    for _ in range(MAX_POINTS):
        rates = list_rates(pool, a, level, esn0, blocks, peer_blocks if len(models) == len(LIST_MODELS) else 0, seed,
                           scale, list_stop)
        for model in models:
            curves[model].append((esn0, rates[model]))
            curves[model].sort()
        log(f"A={a:3d} L={level:2d} Es/N0={esn0:6.2f} dB  " + "  ".join(f"{model}: {rates[model]:.4f}"
                                                                       for model in models))
        snrs = [snr for snr, _ in curves[models[0]]]
        if min(curve[0][1] for curve in curves.values()) < TARGET:
            esn0 = min(snrs) - STEP_DB
        elif max(curve[-1][1] for curve in curves.values()) >= TARGET:
            esn0 = max(snrs) + STEP_DB
        else:
            return {model: crossing(curves[model]) for model in models}
    return dict.fromkeys(models)


def list_main(args, blocks, slack, log):
    peer_blocks = args.peer_blocks if args.peer_blocks is not None else (PEER_FULL_BLOCKS if args.full else 0)
    stop = "none" if args.list_stop >= decoder.LIST_STOP_OFF else args.list_stop
    print(f"list mode: Es/N0 in dB at {TARGET:.0%} BLER, {blocks} blocks a point ({peer_blocks} for py3gpp), "
          f"LLR scale {args.scale}, early-stop offset {stop}")
    print(f"{'A':>4} {'L':>3} {'double list':>12} {'fixed list':>11} {'fixed T=8':>10} {'no stop':>8} "
          f"{'py3gpp L=8':>11} {'fix-dbl':>8} {'list gain':>10} {'stop cost':>10}")
    began = time.monotonic()
    context = multiprocessing.get_context("fork")
    with concurrent.futures.ProcessPoolExecutor(args.jobs, mp_context=context) as pool:
        with concurrent.futures.ThreadPoolExecutor(len(CASES)) as threads:
            sweeps = [threads.submit(list_sweep, pool, a, level, blocks, peer_blocks, args.seed + 100 * a + level,
                                     args.scale, args.list_stop, log) for a, level in CASES]
            points = [sweep_job.result() for sweep_job in sweeps]

    misses = []
    for (a, level), point in zip(CASES, points):
        needed = [point[model] for model in LIST_MODELS[:4]]
        if any(value is None for value in needed):
            print(f"{a:4d} {level:3d}  no crossing found")
            misses.append(f"A={a} L={level}: no crossing")
            continue
        gap = point["fixed list"] - point["double list"]
        gain = point["fixed T=8"] - point["fixed list"]
        cost = point["fixed list"] - point["fixed no stop"]
        peer = point.get("py3gpp L=8")
        peer_text = f"{peer:11.2f}" if peer is not None else f"{'-':>11}"
        print(f"{a:4d} {level:3d} {point['double list']:12.2f} {point['fixed list']:11.2f} {point['fixed T=8']:10.2f} "
              f"{point['fixed no stop']:8.2f} {peer_text} {gap:8.2f} {gain:10.2f} {cost:10.2f}")
        if gap > GAP_FIXED + slack:
            misses.append(f"A={a} L={level}: fixed-point list {gap:.2f} dB behind double")
        if gain <= -slack:
            misses.append(f"A={a} L={level}: list {-gain:.2f} dB behind SC-flip with T=8")

    print(f"{time.monotonic() - began:.0f} s on {args.jobs} processes")
    for miss in misses:
        print(f"miss: {miss}")
    if slack:
        print(f"short run, limits widened by {slack} dB")
    return 1 if misses else 0


def main():
    parser = argparse.ArgumentParser(description="BLER of the fixed-point and double-precision models")
    parser.add_argument("--full", action="store_true", help="20,000 blocks a point instead of 400")
    parser.add_argument("--blocks", type=int, help="blocks a point")
    parser.add_argument("--mode", choices=("flip", "list"), default="flip")
    parser.add_argument("--peer-blocks", type=int, help="blocks a point for py3gpp in list mode")
    parser.add_argument("--jobs", type=int, help="worker processes, at most the usable cores (the default)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=channel.LLR_SCALE, help="input steps per LLR unit")
    parser.add_argument("--list-stop", type=int, default=decoder.LIST_STOP_RESET,
                        help=f"early-stop offset of the list mode, {decoder.LIST_STOP_OFF} for none")
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args()
    args.jobs = cores.workers(args.jobs)

    blocks = args.blocks or (FULL_BLOCKS if args.full else 400)
    slack = 0.0 if blocks >= FULL_BLOCKS else SHORT_SLACK
    lock = threading.Lock()

    def log(text):
        if not args.quiet:
            with lock:
                print(text, flush=True)

    if args.mode == "list":
        return list_main(args, blocks, slack, log)

    print(f"Es/N0 in dB at {TARGET:.0%} BLER, {blocks} blocks a point, LLR scale {args.scale}")
    print(f"{'A':>4} {'L':>3} {'double T=0':>11} {'double T=8':>11} {'fixed T=0':>10} {'fixed T=8':>10} "
          f"{'fix-dbl T=0':>12} {'fix-dbl T=8':>12} {'gain dbl':>9} {'gain fix':>9}")
    misses = []
    for a, level in CASES:
        point = sweep(a, level, blocks, args.seed + 100 * a + level, args.scale, log)
        if any(value is None for value in point.values()):
            print(f"{a:4d} {level:3d}  no crossing found")
            misses.append(f"A={a} L={level}: no crossing")
            continue
        gaps = {retries: point[("fixed", retries)] - point[("double", retries)] for retries in (0, 8)}
        gains = {model: point[(model, 0)] - point[(model, 8)] for model in ("double", "fixed")}
        print(f"{a:4d} {level:3d} {point[('double', 0)]:11.2f} {point[('double', 8)]:11.2f} "
              f"{point[('fixed', 0)]:10.2f} {point[('fixed', 8)]:10.2f} {gaps[0]:12.2f} {gaps[8]:12.2f} "
              f"{gains['double']:9.2f} {gains['fixed']:9.2f}")
        for retries, gap in gaps.items():
            if gap > GAP_FIXED + slack:
                misses.append(f"A={a} L={level} T={retries}: fixed point {gap:.2f} dB behind double")
        if gains["fixed"] < GAIN_FLIP - slack:
            misses.append(f"A={a} L={level}: T=8 gains {gains['fixed']:.2f} dB over T=0")

    for miss in misses:
        print(f"miss: {miss}")
    if slack:
        print(f"short run, limits widened by {slack} dB")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
