#!/usr/bin/env python3
import argparse
import pathlib

import numpy as np

import channel
import decoder
import nr_polar

NUM_RNTI = 8
NUM_SIZES = 4
MAX_HYP = 64
MAX_CCE = 96
BEAT_LLRS = 8
DEADLINE_MAX = 0xFFFFF
STATUS = {"found": 1, "failed": 2, "invalid": 6}
PAYLOAD_DIGITS = 35


class Occasion:
    def __init__(self, cces):
        self.cces = cces
        self.retries = 0
        self.deadline = DEADLINE_MAX
        self.rntis = [(0, False)] * NUM_RNTI
        self.sizes = [(0, False)] * NUM_SIZES
        self.candidates = []
        self.dcis = []
        self.llrs = None

    def hypotheses(self):
        for level, start, mask in self.candidates:
            for size_index in range(NUM_SIZES):
                if mask >> size_index & 1:
                    yield level, start, size_index

    def code(self, level, start, size_index):
        a, valid = self.sizes[size_index]
        if not valid or level not in nr_polar.LEVELS or start + level > self.cces:
            return None
        code = nr_polar.dci_code(a, level)
        return code if code.valid else None


def payload_hex(bits):
    value = sum(int(bit) << j for j, bit in enumerate(bits))
    return f"{value:0{PAYLOAD_DIGITS}x}"


def place_dcis(occasion, rng, count):
    used = np.zeros(MAX_CCE + 16, dtype=bool)
    enabled = [index for index, (_, on) in enumerate(occasion.rntis) if on]
    hypotheses = list(occasion.hypotheses())
    for choice in rng.permutation(len(hypotheses)):
        if len(occasion.dcis) == count:
            break
        level, start, size_index = hypotheses[choice]
        code = occasion.code(level, start, size_index)
        if code is None or used[start : start + level].any():
            continue
        used[start : start + level] = True
        rnti_index = int(rng.choice(enabled))
        payload = rng.integers(0, 2, code.a).astype(np.uint8)
        occasion.dcis.append((level, start, size_index, rnti_index, payload))


def transmit(occasion, esn0_db, noise_only, rng):
    total = occasion.cces * nr_polar.CCE_LLRS
    if noise_only:
        soft = channel.noise_only((total,), esn0_db, rng)
    else:
        bits = rng.integers(0, 2, total).astype(np.uint8)
        for level, start, size_index, rnti_index, payload in occasion.dcis:
            code = occasion.code(level, start, size_index)
            first = start * nr_polar.CCE_LLRS
            bits[first : first + code.e] = code.encode(payload, occasion.rntis[rnti_index][0])
        soft = channel.transmit(bits, esn0_db, rng)
    occasion.llrs = channel.quantize(soft)


def random_occasion(args, rng):
    occasion = Occasion(args.cces or int(rng.integers(max(16, max(args.levels)), MAX_CCE + 1)))
    occasion.retries = args.retries
    occasion.deadline = args.deadline

    values = rng.choice(1 << 16, size=NUM_RNTI, replace=False)
    enabled = rng.random(NUM_RNTI) < 0.9
    enabled[rng.integers(NUM_RNTI)] = True
    occasion.rntis = [(int(v), bool(on)) for v, on in zip(values, enabled)]

    sizes = rng.permutation(args.sizes)[:NUM_SIZES]
    occasion.sizes = [(int(a), True) for a in sizes] + [(0, False)] * (NUM_SIZES - len(sizes))
    valid_mask = (1 << len(sizes)) - 1

    hypotheses = 0
    for _ in range(int(rng.integers(1, 33))):
        level = int(rng.choice(args.levels))
        start = level * int(rng.integers(0, max(1, occasion.cces // level)))
        mask = int(rng.integers(1, valid_mask + 1)) & valid_mask or 1
        if rng.random() < args.invalid_rate:
            unused = 1 << len(sizes) if len(sizes) < NUM_SIZES else mask
            level, start, mask = [(3, start, mask), (level, occasion.cces, mask), (level, start, unused)][
                int(rng.integers(3))
            ]
        if hypotheses + bin(mask).count("1") > MAX_HYP:
            break
        hypotheses += bin(mask).count("1")
        occasion.candidates.append((level, start, mask))

    if not args.noise_only:
        place_dcis(occasion, rng, int(rng.integers(1, 5)))
    transmit(occasion, args.snr, args.noise_only, rng)
    return occasion


def directed_occasions(args, rng):
    for level in args.levels:
        for a in args.sizes:
            occasion = Occasion(2 * level)
            occasion.retries = args.retries
            occasion.deadline = args.deadline
            values = rng.choice(1 << 16, size=NUM_RNTI, replace=False)
            occasion.rntis = [(int(v), True) for v in values]
            occasion.sizes = [(int(a), True)] + [(0, False)] * (NUM_SIZES - 1)
            occasion.candidates = [(level, 0, 1), (level, level, 1)]
            code = occasion.code(level, 0, 0)
            if code is not None and not args.noise_only:
                payload = rng.integers(0, 2, code.a).astype(np.uint8)
                occasion.dcis.append((level, 0, 0, 0, payload))
            transmit(occasion, args.snr, args.noise_only, rng)
            yield occasion


def model_lines(occasion):
    # every attempt is taken to fit the deadline
    rntis = np.array([value for value, _ in occasion.rntis])
    enabled = np.array([on for _, on in occasion.rntis])
    lines = []
    for hyp, (level, start, size_index) in enumerate(occasion.hypotheses()):
        code = occasion.code(level, start, size_index)
        if code is None:
            lines.append(f"model {hyp} {STATUS['invalid']} 0 0 0 0 0 0 {payload_hex([])}")
            continue
        first = start * nr_polar.CCE_LLRS
        alpha = decoder.rate_recover(code, occasion.llrs[first : first + code.e], fixed=True)
        result = decoder.sc_flip(code, alpha, rntis, enabled, occasion.retries, fixed=True)
        status = STATUS["found"] if result["found"][0] else STATUS["failed"]
        stop_bit = int(result["stop_bit"][0])
        lines.append(
            f"model {hyp} {status} {result['attempts'][0]} {result['rnti_index'][0]} {stop_bit} "
            f"{result['flip_bit'][0]} {decoder.full_length(code)} {decoder.attempt_length(code, stop_bit)} "
            f"{payload_hex(result['payload'][0])}"
        )
    return lines


def beat_lines(llrs):
    padded = np.zeros(-(-len(llrs) // BEAT_LLRS) * BEAT_LLRS, dtype=np.int64)
    padded[: len(llrs)] = llrs
    beats = padded.reshape(-1, BEAT_LLRS) & 0x3F
    lines = []
    for index, lanes in enumerate(beats):
        tdata = sum(int(value) << (6 * lane) for lane, value in enumerate(lanes))
        last = int(index == len(beats) - 1)
        lines.append(f"beat {int(index == 0)} {last} {tdata:012x}")
    return lines


def occasion_text(index, occasion):
    models = model_lines(occasion)
    beats = beat_lines(occasion.llrs)
    lines = [
        f"occasion {index} {occasion.cces} {len(models)} {len(occasion.candidates)} "
        f"{len(occasion.dcis)} {len(beats)}",
        f"retries {occasion.retries}",
        f"deadline {occasion.deadline}",
    ]
    lines += [f"rnti {i} {int(on)} {value:04x}" for i, (value, on) in enumerate(occasion.rntis)]
    lines += [f"size {i} {int(valid)} {a}" for i, (a, valid) in enumerate(occasion.sizes)]
    lines += [f"cand {i} {level} {start} {mask}"
              for i, (level, start, mask) in enumerate(occasion.candidates)]
    lines += [
        f"dci {level} {start} {size_index} {rnti_index} {payload_hex(payload)}"
        for level, start, size_index, rnti_index, payload in occasion.dcis
    ]
    lines += models + beats + ["end"]
    return "\n".join(lines) + "\n"


def write(args):
    rng = np.random.default_rng(args.seed)
    if args.mode == "random":
        occasions = [random_occasion(args, rng) for _ in range(args.count)]
    else:
        occasions = list(directed_occasions(args, rng))

    args.out.mkdir(parents=True, exist_ok=True)
    paths = []
    for index, occasion in enumerate(occasions):
        paths.append(args.out / f"occ_{index:04d}.txt")
        paths[-1].write_text(occasion_text(index, occasion))
    (args.out / "manifest.txt").write_text(f"occasions {len(occasions)}\n")
    return occasions, paths


def parser():
    parser = argparse.ArgumentParser(description="PDCCH occasion vectors for the testbench")
    parser.add_argument("out", type=pathlib.Path, help="build folder to write into")
    parser.add_argument("--mode", choices=("random", "directed"), default="random")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4, help="occasions in random mode")
    parser.add_argument("--snr", type=float, default=10.0, help="Es/N0 in dB")
    parser.add_argument("--levels", type=int, nargs="+", default=list(nr_polar.LEVELS))
    parser.add_argument("--sizes", type=int, nargs="+", default=[12, 40, 64, 100, 140])
    parser.add_argument("--noise-only", action="store_true")
    parser.add_argument("--retries", type=int, default=0)
    parser.add_argument("--deadline", type=int, default=DEADLINE_MAX)
    parser.add_argument("--cces", type=int, help="CCEs per occasion, random when not given")
    parser.add_argument("--invalid-rate", type=float, default=0.05, help="share of invalid candidates")
    return parser


def main():
    write(parser().parse_args())


if __name__ == "__main__":
    main()
