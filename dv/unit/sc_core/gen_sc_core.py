#!/usr/bin/env python3
"""Input LLRs of the core unit test, coded DCIs over QPSK in AWGN and noise alone, each with the
attempts that the Python fixed-point SC-flip decoder makes on it, or in list mode its one list
attempt with every selection."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "py"))

import channel  # noqa: E402
import decoder  # noqa: E402
import nr_polar  # noqa: E402

NUM_RNTI = 8

# level, A, kind, Es/N0 in dB; kind: dci (enabled RNTI), stranger (RNTI not enabled), noise, flip
# (a DCI whose first attempt fails and whose first retry passes) and deep (a DCI that passes on
# retry 3 or later)
CASES = [
    (1, 12, "dci", 6.0),
    (1, 40, "dci", 8.0),
    (1, 60, "noise", 0.0),
    (2, 40, "dci", 4.0),
    (2, 100, "dci", 8.0),
    (2, 64, "noise", 0.0),
    (4, 64, "dci", 2.0),
    (4, 12, "noise", 0.0),
    (8, 40, "dci", -1.0),
    (8, 64, "noise", 0.0),
    (8, 64, "stranger", 4.0),
    (16, 140, "dci", 10.0),
    (16, 20, "noise", 0.0),
    (4, 140, "dci", 0.5),
    (2, 84, "noise", 0.0),
    (1, 84, "dci", 1.0),
    (1, 23, "dci", 3.0),
    (1, 24, "dci", 3.0),
    (2, 70, "dci", 2.0),
    (2, 71, "noise", 0.0),
    (2, 40, "flip", 0.0),
    (1, 24, "flip", 2.0),
    (8, 64, "flip", -4.0),
    (2, 40, "deep", 0.0),
    (1, 24, "deep", 2.0),
    (4, 64, "deep", -5.0),
    (8, 40, "deep", -8.0),
]
FLIP_BATCH = 400
FLIP_TRIES = 20
LEVELS = (1, 2, 4, 8, 16)
KINDS = ("dci", "stranger", "noise")

# list mode cases, same columns and the early-stop offset; kind list_win is a DCI that SC-flip with
# T = 0 misses and the list decoder finds, and uniform is noise drawn evenly over the input range,
# which the early stop ends at its reset value
LIST_CASES = [
    (1, 12, "dci", 4.0, decoder.LIST_STOP_RESET),
    (1, 40, "dci", 2.0, decoder.LIST_STOP_RESET),
    (2, 40, "noise", 0.0, decoder.LIST_STOP_RESET),
    (2, 64, "dci", 1.0, decoder.LIST_STOP_RESET),
    (4, 64, "dci", -1.0, decoder.LIST_STOP_OFF),
    (4, 140, "dci", 1.0, decoder.LIST_STOP_RESET),
    (8, 40, "noise", 0.0, decoder.LIST_STOP_OFF),
    (8, 64, "stranger", 2.0, decoder.LIST_STOP_RESET),
    (16, 140, "dci", 6.0, 0),
    (16, 20, "noise", 0.0, decoder.LIST_STOP_RESET),
    (2, 40, "list_win", 1.0, decoder.LIST_STOP_OFF),
    (8, 64, "list_win", -4.0, decoder.LIST_STOP_RESET),
    (2, 40, "uniform", 0.0, decoder.LIST_STOP_RESET),
    (8, 64, "uniform", 0.0, decoder.LIST_STOP_RESET),
    (2, 64, "uniform", 0.0, 8),
    (1, 84, "uniform", 0.0, decoder.LIST_STOP_OFF),
]


def random_cases(rng, count):
    cases = []
    for _ in range(count):
        level = int(rng.choice(LEVELS))
        a = int(rng.integers(12, (84 if level == 1 else 140) + 1))
        kind = str(rng.choice(KINDS))
        cases.append((level, a, kind, float(rng.uniform(-1.0, 6.0))))
    return cases


def flip_case(code, rntis, enabled, target, esn0, rng, retries, deep):
    """Searches noisy codewords for one that the first retry decodes, or for a deep case one that
    a retry from the third on decodes."""
    for _ in range(FLIP_TRIES):
        payload = rng.integers(0, 2, (FLIP_BATCH, code.a)).astype(np.uint8)
        bits = np.stack([code.encode(p, rntis[target]) for p in payload])
        llr = channel.quantize(channel.transmit(bits, esn0, rng))
        alpha = decoder.rate_recover(code, llr, True)
        if deep:
            result = decoder.sc_flip(code, alpha, rntis, enabled, retries, True)
            wins = np.flatnonzero((result["attempts"] >= 4) & result["found"])
        else:
            result = decoder.sc_flip(code, alpha, rntis, enabled, 1, True)
            wins = np.flatnonzero((result["attempts"] == 2) & result["found"])
        if wins.size:
            return llr[wins[0]]
    raise RuntimeError(f"no retry win for L {code.level} A {code.a}")


def list_win_case(code, rntis, enabled, target, esn0, rng, stop_offset):
    """Searches noisy codewords for one that the list decoder finds and SC with T = 0 misses."""
    for _ in range(FLIP_TRIES):
        payload = rng.integers(0, 2, (FLIP_BATCH, code.a)).astype(np.uint8)
        bits = np.stack([code.encode(p, rntis[target]) for p in payload])
        llr = channel.quantize(channel.transmit(bits, esn0, rng))
        alpha = decoder.rate_recover(code, llr, True)
        flip = decoder.sc_flip(code, alpha, rntis, enabled, 0, True)
        listed = decoder.scl(code, alpha, rntis, enabled, True, stop_offset=stop_offset)
        wins = np.flatnonzero(listed["found"] & ~flip["found"])
        if wins.size:
            return llr[wins[0]]
    raise RuntimeError(f"no list win for L {code.level} A {code.a}")


def list_lines(code, llr, rntis, enabled, stop_offset):
    """The list attempt: pass, stop bit, RNTI index, payload, length, full length and the number
    of selections, then one line a selection with its bit, its cycle offset from the start and
    parent, bit, path metric and flag of every live slot."""
    alpha = decoder.rate_recover(code, llr, True)
    result = decoder.scl(code, alpha, rntis, enabled, True, trace=True, stop_offset=stop_offset)
    passed = bool(result["found"][0])
    stop = int(result["stop_bit"][0])
    payload = 0
    if passed:
        for j, bit in enumerate(result["payload"][0]):
            payload |= int(bit) << j
    cycles = decoder.list_cycles(code.n, code.k)
    selections = result["selections"][0]
    lines = [
        f"list {int(passed)} {stop} {int(result['rnti_index'][0])} {payload:x} "
        f"{decoder.list_length(code, stop)} {decoder.list_full_length(code)} {len(selections)}"
    ]
    for entry in selections:
        slots = " ".join(
            f"{parent} {bit} {pm} {flag}"
            for parent, bit, pm, flag in zip(entry["parent"], entry["bit_value"], entry["pm"],
                                             entry["flag"]))
        lines.append(f"select {entry['bit']} {int(cycles[entry['bit']])} {len(entry['parent'])} "
                     f"{slots}")
    return lines


def attempt_lines(code, llr, rntis, enabled, retries):
    """One line for each attempt of the hypothesis: flipped bit, pass, stop bit, RNTI index,
    payload and the decisions up to the stop bit."""
    alpha = decoder.rate_recover(code, llr, True)
    result = decoder.sc_flip(code, alpha, rntis, enabled, retries, True, trace=True)
    lines = []
    for attempt in result["trace"][0]:
        payload = 0
        if attempt["passed"]:
            for j, bit in enumerate(attempt["payload"]):
                payload |= int(bit) << j
        decisions = " ".join(f"{i} {v} {info} {m}" for i, v, info, m in attempt["decisions"])
        lines.append(
            f"attempt {attempt['flip_bit']} {int(attempt['passed'])} {attempt['stop_bit']} "
            f"{attempt['rnti_index']} {payload:x} {len(attempt['decisions'])} {decisions}"
        )
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=0, help="random cases after the fixed ones")
    parser.add_argument("--retries", type=int, default=nr_polar.MAX_RETRIES, help="T")
    parser.add_argument("--list", type=int, default=-1,
                        help="list mode: the fixed list cases and this many random ones, "
                        "interleaved with the SC-flip cases")
    parser.add_argument("--modes", action="store_true",
                        help="every case with its attempts in both modes, for a test that decodes "
                        "each input set in SC-flip and in list mode")
    parser.add_argument("--out", default="sc_core_vectors.txt")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    lines = [f"retries {args.retries}"]
    cases = [(*case, decoder.LIST_STOP_RESET, False) for case in CASES + random_cases(rng, args.random)]
    if args.list >= 0:
        # offsets of the random list cases from a stream of their own, which leaves the other
        # draws of a seed as they were
        offset_rng = np.random.default_rng([args.seed, 1])
        offsets = [int(offset_rng.choice([decoder.LIST_STOP_RESET, decoder.LIST_STOP_OFF,
                                          int(offset_rng.integers(0, 200))]))
                   for _ in range(args.list)]
        randoms = [(*case, offset) for case, offset in zip(random_cases(rng, args.list), offsets)]
        listed = [(*case, True) for case in LIST_CASES + randoms]
        mixed = []
        for i in range(max(len(cases), len(listed))):
            mixed.extend(group[i] for group in (listed, cases) if i < len(group))
        cases = mixed
    if args.modes:
        # list offsets of the SC-flip cases from a third stream, so the inputs are those of the same
        # seed without this option
        modes_rng = np.random.default_rng([args.seed, 2])
        cases = [case if case[5] else
                 (*case[:4], int(modes_rng.choice([decoder.LIST_STOP_RESET, decoder.LIST_STOP_OFF,
                                                   int(modes_rng.integers(0, 200))])), False)
                 for case in cases]
    for level, a, kind, esn0, stop_offset, list_mode in cases:
        code = nr_polar.dci_code(a, level)
        rntis = [int(value) for value in rng.integers(0, 1 << 16, NUM_RNTI)]
        enabled = [bool(on) for on in rng.integers(0, 2, NUM_RNTI)]
        target = int(rng.integers(0, NUM_RNTI))
        enabled[target] = True
        if kind == "noise":
            quantized = channel.quantize(channel.noise_only((code.e,), esn0, rng))
        elif kind == "uniform":
            quantized = rng.integers(channel.LLR_IN_MIN + 1, channel.LLR_IN_MAX + 1, code.e)
        elif kind == "list_win":
            quantized = list_win_case(code, rntis, enabled, target, esn0, rng, stop_offset)
        elif kind in ("flip", "deep"):
            quantized = flip_case(code, rntis, enabled, target, esn0, rng, args.retries,
                                  kind == "deep")
        else:
            payload = rng.integers(0, 2, a).astype(np.uint8)
            rnti = rntis[target]
            if kind == "stranger":
                rnti ^= 0x0100
                rntis = [value if value != rnti else value ^ 1 for value in rntis]
            quantized = channel.quantize(channel.transmit(code.encode(payload, rnti), esn0, rng))
        table = " ".join(f"{int(on)} {value:04x}" for on, value in zip(enabled, rntis))
        # mode field: 0 SC-flip, 1 list, 2 both
        mode_field = 2 if args.modes else int(list_mode)
        lines.append(f"case {level} {a} {mode_field} {stop_offset} {table}")
        lines.append(" ".join(str(int(v)) for v in quantized))
        if args.modes or not list_mode:
            lines.extend(attempt_lines(code, quantized, rntis, enabled, args.retries))
        if args.modes or list_mode:
            lines.extend(list_lines(code, quantized, rntis, enabled, stop_offset))
    lines.append("end")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
