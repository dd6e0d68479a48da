#!/usr/bin/env python3
import argparse
import copy
import itertools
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
DUP_ENTRIES = 16
STATUS = {"found": 1, "failed": 2, "invalid": 6, "duplicate": 7}
MODE_FLIP = 0
MODE_LIST = 1
PAYLOAD_DIGITS = 35

# fixed-point T = 8 crossings of the 1% BLER point, Es/N0 in dB
TRACE_POINTS = ((40, 2, -0.14), (40, 8, -6.47), (64, 2, 1.51), (64, 8, -5.02))
TRACE_BLOCKS = {"dci": 12, "retry": 10, "short_t": 4, "noise": 4, "wrong": 6}
TRACE_DRAWS = 400
# noise at A = 12, whose first CRC bit is the sixth decision, gives flip lists shorter than T
TRACE_SHORT_LIST = (12, 4, 0.0)

# list mode: fixed-point list crossings of the 1% BLER point, then codes with frozen list leaves, the
# largest K, and shortening and puncturing at N = 128 and 256
LIST_TRACE_POINTS = (
    (40, 2, -0.75), (40, 8, -7.1), (64, 2, 0.8), (64, 8, -6.0),
    (12, 4, -4.0), (140, 16, -6.5), (24, 1, 1.5), (70, 2, 1.0),
)
LIST_TRACE_BLOCKS = {"dci": 4, "noise": 2, "wrong": 2}
# input LLRs drawn uniformly as for the noise-only figure, which the early stop ends at most offsets
LIST_STOP_CODES = ((40, 2), (40, 8), (64, 2), (64, 8), (12, 4), (140, 16))
LIST_STOP_OFFSETS = (decoder.LIST_STOP_RESET, 0, 96, decoder.LIST_STOP_OFF)
LIST_STOP_BLOCKS = 2
UNIFORM_MAX = 31

# directed cases
CLEAN_DB = 10.0
SEARCH_BATCH = 256
SEARCH_ROUNDS = 40
LAST_BIT_CODE = (24, 1)
LAST_BIT_START = 2
LAST_BIT_STEPS = (-3, -2, -1, 1, 2, 3)
LAST_BIT_ROUNDS = 1500
LAST_BIT_PAYLOADS = 6
PARITY_CODES = ((12, 1), (12, 2), (12, 8), (40, 1), (40, 2), (40, 4), (64, 4), (64, 8), (140, 4), (140, 8))
PARITY_ROUNDS = 4
PARITY_STRONG = (4.0, 24.0)
PARITY_WEAK = (-8.0, 2.0)
PARITY_SPREAD = 6.0
PAIRED_SIZES = (24, 40, 64, 140)
PAIRED_LEVELS = (1, 2, 4, 8)
PAIRED_KINDS = ("leaf", "live sibling", "g", "Rate-1")
MASK_CODES = ((12, 2), (40, 4), (64, 8), (100, 16), (140, 8))
MASK_FIRST_RETRIES = 2
SHORT_LIST_A = 12
SHORT_LIST_LEVELS = (1, 2, 4, 8)
RNTI_ABSENT_CODE = (140, 8)
RNTI_ABSENT_HYPS = 8
DUP_LEVEL = 16
DUP_SIZES = (12, 40, 64, 100, 140)
DUP_FULL_A = 40
DUP_DB = 0.0
DUP_DRAWS = 20
# codes and points where SC-flip with T = 0 often misses what the list decoder finds
LIST_RESCUE_POINTS = ((40, 4, -2.0), (64, 8, -6.0), (40, 2, 0.0))
WEAK_LLR = 4
STRONG_LLR = 24
# list early stop: uniform noise over the input range as in the noise statistics, a code whose first
# split comes after penalties enough to stop there, and codes whose last split is an RNTI bit well
# before N - 1
NOISE_INPUT_MAX = 31
STOP_FIRST_CODE = (140, 4)
STOP_LATER_CODE = (64, 8)
STOP_OFF_CODES = ((40, 4), (64, 8))
STOP_NEAR_CODES = ((24, 1), (40, 1), (64, 1))
STOP_NEAR_DB = (2.0, 10.0)
# a DCI beside a payload with the same CRC field under another entry, at the code where the last
# check comes after a frozen leaf that follows the last split
STOP_PAIR_CODE = (24, 1)
STOP_PAIR_LEAN = 5
STOP_PAIR_JUMP = 8
STOP_PAIR_DRAWS = 64
# entry X xor 2 enabled in place of X xor 1 flags the path of A at CRC bit 22, a check before the last
STOP_CHECK_NEAR = 2
# two payloads with the same CRC field under two entries, whose order at the last split the coded
# bits of the frozen leaf after it reverse
WINNER_ORDER_JUMPS = (8, 16)
# mode alternation: DCIs on three candidates of N = 512 and 256 and random bits on the fourth, four
# hypotheses in all, so that both input sets of every core take part and the reorder buffer never fills
ALTERNATE_CCES = 20
ALTERNATE_SIZES = (40, 64)
ALTERNATE_CANDIDATES = ((8, 0, 0b01), (4, 8, 0b10), (2, 12, 0b01), (4, 16, 0b01))
ALTERNATE_DCIS = 3
# list neighbours: DCIs under RNTIs that differ from the one enabled entry in its last three bits,
# and one under SI-RNTI with P-RNTI enabled, each occasion with a DCI under the enabled entry first
NEIGHBOUR_LEVELS = (4, 8, 16)
NEIGHBOUR_SIZES = (40, 64)
NEIGHBOUR_XORS = range(1, 8)
SI_RNTI = 0xFFFF
P_RNTI = 0xFFFE
SI_CODE = (40, 8)
# a coded 0 is sent as +8 and a 1 as -8, with Gaussian noise of standard deviation 8 on every LLR
HARD_MEAN = 8
HARD_SPREAD = 8.0


class Occasion:
    def __init__(self, cces):
        self.cces = cces
        self.retries = 0
        self.deadline = DEADLINE_MAX
        self.rntis = [(0, False)] * NUM_RNTI
        self.sizes = [(0, False)] * NUM_SIZES
        self.candidates = []
        self.dcis = []
        self.absent = []
        self.llrs = None
        self.case = None
        self.seed = 0
        self.mode = MODE_FLIP
        self.list_stop = decoder.LIST_STOP_RESET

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

    def sent(self):
        for level, start, size_index, rnti_index, payload in self.dcis:
            yield level, start, size_index, self.rntis[rnti_index][0], payload
        yield from self.absent

    def place(self, start, llrs):
        first = start * nr_polar.CCE_LLRS
        self.llrs[first : first + len(llrs)] = llrs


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


def alternate_occasions(args, rng):
    for _ in range(args.count):
        occasion = Occasion(ALTERNATE_CCES)
        occasion.retries = args.retries
        occasion.deadline = args.deadline
        values = rng.choice(1 << 16, size=NUM_RNTI, replace=False)
        occasion.rntis = [(int(v), True) for v in values]
        occasion.sizes = [(a, True) for a in ALTERNATE_SIZES] + [(0, False)] * (NUM_SIZES - len(ALTERNATE_SIZES))
        occasion.candidates = list(ALTERNATE_CANDIDATES)
        for level, start, mask in ALTERNATE_CANDIDATES[:ALTERNATE_DCIS]:
            size_index = mask.bit_length() - 1
            code = occasion.code(level, start, size_index)
            payload = rng.integers(0, 2, code.a).astype(np.uint8)
            occasion.dcis.append((level, start, size_index, int(rng.integers(NUM_RNTI)), payload))
        transmit(occasion, args.snr, False, rng)
        yield occasion


def rnti_arrays(table):
    return np.array([value for value, _ in table]), np.array([on for _, on in table])


def decode_row(code, llrs, table, retries):
    alpha = decoder.rate_recover(code, llrs, fixed=True)
    result = decoder.sc_flip(code, alpha, *rnti_arrays(table), retries, fixed=True, trace=True)
    return [{key: value[row] for key, value in result.items()} for row in range(len(alpha))]


def decode(occasion):
    # every attempt is taken to fit the deadline
    results = []
    for level, start, size_index in occasion.hypotheses():
        code = occasion.code(level, start, size_index)
        if code is None:
            results.append(None)
            continue
        first = start * nr_polar.CCE_LLRS
        llrs = occasion.llrs[first : first + code.e]
        if occasion.mode == MODE_LIST:
            results += list_decode_row(code, llrs, occasion.rntis, stop_offset=occasion.list_stop)
        else:
            results += decode_row(code, llrs, occasion.rntis, occasion.retries)
    return results


def list_decode_row(code, llrs, table, trace=True, stop_offset=decoder.LIST_STOP_RESET):
    # one list attempt a hypothesis, written as a single attempt of its trace
    alpha = decoder.rate_recover(code, llrs, fixed=True)
    result = decoder.scl(code, alpha, *rnti_arrays(table), True, trace=trace, stop_offset=stop_offset)
    rows = []
    for row in range(len(alpha)):
        entry = {key: value[row] for key, value in result.items() if key != "selections"}
        mask = sum(1 << r for r, on in enumerate(entry.get("winner_mask", ())) if on)
        entry["trace"] = [{"flip_bit": -1, "stop_bit": int(entry["stop_bit"]), "passed": bool(entry["found"]),
                           "mask": mask}]
        rows.append(entry)
    return rows


def mode_length(occasion, code, stop_bit):
    if occasion.mode == MODE_LIST:
        return decoder.list_length(code, stop_bit)
    return decoder.attempt_length(code, stop_bit)


def mode_full_length(occasion, code):
    if occasion.mode == MODE_LIST:
        return decoder.list_full_length(code)
    return decoder.full_length(code)


def model_lines(occasion, results):
    lines = []
    for hyp, ((level, start, size_index), result) in enumerate(zip(occasion.hypotheses(), results)):
        if result is None:
            lines.append(f"model {hyp} {STATUS['invalid']} 0 0 0 0 0 0 {payload_hex([])}")
            continue
        code = occasion.code(level, start, size_index)
        status = STATUS["found"] if result["found"] else STATUS["failed"]
        stop_bit = int(result["stop_bit"])
        lines.append(
            f"model {hyp} {status} {result['attempts']} {result['rnti_index']} {stop_bit} "
            f"{result['flip_bit']} {mode_full_length(occasion, code)} {mode_length(occasion, code, stop_bit)} "
            f"{payload_hex(result['payload'])}"
        )
    return lines


def duplicate_check(occasion, results):
    table = []
    records = []
    for hyp, ((level, start, size_index), result) in enumerate(zip(occasion.hypotheses(), results)):
        if result is None:
            records.append((STATUS["invalid"], 0, 0))
            continue
        if not result["found"]:
            records.append((STATUS["failed"], 0, 0))
            continue
        key = (size_index, int(result["rnti_index"]), payload_hex(result["payload"]))
        kept = [
            entry_hyp
            for entry_hyp, entry_key, entry_level, entry_start in table
            if entry_key == key and entry_level != level
            and start < entry_start + entry_level and entry_start < start + level
        ]
        if kept:
            records.append((STATUS["duplicate"], kept[0], 0))
        elif len(table) == DUP_ENTRIES:
            records.append((STATUS["found"], 0, 1))
        else:
            table.append((hyp, key, level, start))
            records.append((STATUS["found"], 0, 0))
    return records


def trailer_lines(occasion, results):
    lines = [f"case {occasion.case} {occasion.seed}"]
    lines += [
        f"sent {level} {start} {size_index} {rnti:04x} {payload_hex(payload)}"
        for level, start, size_index, rnti, payload in occasion.sent()
    ]
    records = duplicate_check(occasion, results)
    lines += [
        f"record {hyp} {status} {kept} {unchecked}" for hyp, (status, kept, unchecked) in enumerate(records)
    ]
    for hyp, ((level, start, size_index), result) in enumerate(zip(occasion.hypotheses(), results)):
        if result is None:
            continue
        code = occasion.code(level, start, size_index)
        for number, attempt in enumerate(result["trace"], start=1):
            stop_bit = attempt["stop_bit"]
            lines.append(
                f"attempt {hyp} {number} {max(attempt['flip_bit'], 0)} {stop_bit} {int(attempt['passed'])} "
                f"{attempt['mask']:02x} {mode_length(occasion, code, stop_bit)}"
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
    results = decode(occasion)
    models = model_lines(occasion, results)
    beats = beat_lines(occasion.llrs)
    lines = [
        f"occasion {index} {occasion.cces} {len(models)} {len(occasion.candidates)} "
        f"{len(occasion.dcis)} {len(beats)}",
        f"retries {occasion.retries}",
        f"deadline {occasion.deadline}",
    ]
    if occasion.mode == MODE_LIST:
        lines.append(f"mode {occasion.mode}")
        lines.append(f"list_stop {occasion.list_stop}")
    lines += [f"rnti {i} {int(on)} {value:04x}" for i, (value, on) in enumerate(occasion.rntis)]
    lines += [f"size {i} {int(valid)} {a}" for i, (a, valid) in enumerate(occasion.sizes)]
    lines += [f"cand {i} {level} {start} {mask}"
              for i, (level, start, mask) in enumerate(occasion.candidates)]
    lines += [
        f"dci {level} {start} {size_index} {rnti_index} {payload_hex(payload)}"
        for level, start, size_index, rnti_index, payload in occasion.dcis
    ]
    lines += models + beats + ["end"] + trailer_lines(occasion, results)
    return "\n".join(lines) + "\n"


def random_table(rng, enable_rate=0.8, keep=()):
    values = rng.choice(1 << 16, size=NUM_RNTI, replace=False)
    enabled = rng.random(NUM_RNTI) < enable_rate
    enabled[list(keep)] = True
    if not enabled.any():
        enabled[rng.integers(NUM_RNTI)] = True
    return [(int(v), bool(on)) for v, on in zip(values, enabled)]


def absent_rnti(rng, table):
    # a disabled entry, or one bit away from an enabled entry, so that the mask empties late
    values = {value for value, _ in table}
    disabled = [value for value, on in table if not on]
    if disabled and rng.random() < 0.5:
        return int(rng.choice(disabled))
    enabled = [value for value, on in table if on]
    while True:
        value = int(rng.choice(enabled)) ^ (1 << int(rng.integers(nr_polar.RNTI_BITS)))
        if value not in values:
            return value


def trace_batch(code, kind, esn0_db, rng):
    table = random_table(rng)
    enabled_entries = [index for index, (_, on) in enumerate(table) if on]
    draws = TRACE_DRAWS if kind in ("retry", "short_t") else TRACE_BLOCKS[kind]
    if kind == "noise":
        soft = channel.noise_only((draws, code.e), esn0_db, rng)
    else:
        payload = rng.integers(0, 2, (draws, code.a)).astype(np.uint8)
        if kind == "wrong":
            rntis = [absent_rnti(rng, table) for _ in range(draws)]
        else:
            rntis = [table[int(rng.choice(enabled_entries))][0] for _ in range(draws)]
        bits = np.array([code.encode(payload[b], rntis[b]) for b in range(draws)])
        soft = channel.transmit(bits, esn0_db, rng)
    llrs = channel.quantize(soft)

    retries = nr_polar.MAX_RETRIES
    if kind in ("retry", "short_t"):
        # keep the draws whose first attempt fails
        first = decoder.sc_flip(code, decoder.rate_recover(code, llrs, True), *rnti_arrays(table), 0, True)
        llrs = llrs[~first["found"]][: TRACE_BLOCKS[kind]]
        if kind == "short_t":
            retries = int(rng.integers(1, nr_polar.MAX_RETRIES))
    result = decoder.sc_flip(code, decoder.rate_recover(code, llrs, True), *rnti_arrays(table), retries, True,
                             trace=True)
    for row in range(len(llrs)):
        yield {"code": code, "kind": kind, "retries": retries, "table": table, "llrs": llrs[row],
               "result": {key: value[row] for key, value in result.items()}}


def trace_text(blocks):
    lines = [f"blocks {len(blocks)}"]
    for index, block in enumerate(blocks):
        code = block["code"]
        result = block["result"]
        cycles = decoder.decision_cycles(code.a, code.level)
        y = decoder.channel_llrs(code, block["llrs"], True)[0]
        lines.append(f"block {index} {code.a} {code.level} {block['retries']} {block['kind']}")
        lines += [f"rnti {i} {int(on)} {value:04x}" for i, (value, on) in enumerate(block["table"])]
        lines.append(f"e {code.e} " + " ".join(str(int(v)) for v in block["llrs"]))
        lines.append(f"y {code.n} " + " ".join(str(int(v)) for v in y))
        pairs = zip(result["list_bits"].tolist(), result["list_magnitudes"].tolist())
        lines.append(f"list {len(result['list_bits'])}" + "".join(f" {bit} {mag}" for bit, mag in pairs))
        for number, attempt in enumerate(result["trace"], start=1):
            lines.append(f"attempt {number} {attempt['flip_bit']} {len(attempt['decisions'])}")
            lines += [f"d {bit} {value} {info} {mag} {cycles[bit]}"
                      for bit, value, info, mag in attempt["decisions"]]
            stop_bit = attempt["stop_bit"]
            lines.append(
                f"stop {stop_bit} {cycles[stop_bit]} {decoder.attempt_length(code, stop_bit)} "
                f"{int(attempt['passed'])} {attempt['mask']:02x} {attempt['rnti_index']} "
                f"{payload_hex(attempt['payload'])}"
            )
        status = STATUS["found"] if result["found"] else STATUS["failed"]
        lines.append(
            f"outcome {status} {result['attempts']} {result['rnti_index']} {result['stop_bit']} "
            f"{result['flip_bit']} {payload_hex(result['payload'])}"
        )
    lines.append("end")
    return "\n".join(lines) + "\n"


def write_trace(args):
    rng = np.random.default_rng(args.seed)
    blocks = []
    for a, level, esn0_db in TRACE_POINTS:
        code = nr_polar.dci_code(a, level)
        for kind in TRACE_BLOCKS:
            blocks += list(trace_batch(code, kind, esn0_db, rng))
    a, level, esn0_db = TRACE_SHORT_LIST
    blocks += list(trace_batch(nr_polar.dci_code(a, level), "noise", esn0_db, rng))
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "trace.txt").write_text(trace_text(blocks))
    attempts = sum(len(block["result"]["trace"]) for block in blocks)
    print(f"trace: {len(blocks)} blocks, {attempts} attempts")
    write_list_trace(args)
    return blocks


def list_trace_batch(code, kind, esn0_db, rng, list_stop=decoder.LIST_STOP_RESET):
    table = random_table(rng)
    enabled_entries = [index for index, (_, on) in enumerate(table) if on]
    draws = LIST_STOP_BLOCKS if kind == "uniform" else LIST_TRACE_BLOCKS[kind]
    if kind == "uniform":
        llrs = rng.integers(-UNIFORM_MAX, UNIFORM_MAX + 1, size=(draws, code.e))
    elif kind == "noise":
        soft = channel.noise_only((draws, code.e), esn0_db, rng)
    else:
        payload = rng.integers(0, 2, (draws, code.a)).astype(np.uint8)
        if kind == "wrong":
            rntis = [absent_rnti(rng, table) for _ in range(draws)]
        else:
            rntis = [table[int(rng.choice(enabled_entries))][0] for _ in range(draws)]
        bits = np.array([code.encode(payload[b], rntis[b]) for b in range(draws)])
        soft = channel.transmit(bits, esn0_db, rng)
    if kind != "uniform":
        llrs = channel.quantize(soft)
    result = decoder.scl(code, decoder.rate_recover(code, llrs, True), *rnti_arrays(table), True, trace=True,
                         stop_offset=list_stop)
    for row in range(draws):
        yield {"code": code, "kind": kind, "table": table, "llrs": llrs[row], "list_stop": list_stop,
               "result": {key: value[row] for key, value in result.items()}}


def list_stop_reason(result):
    # read from the decoder's own last selection, not from its stop rule
    if result["found"]:
        return "last"
    return "flagged" if all(result["selections"][-1]["flag"]) else "offset"


def list_trace_text(blocks):
    lines = [f"list_blocks {len(blocks)}"]
    for index, block in enumerate(blocks):
        code = block["code"]
        result = block["result"]
        cycles = decoder.list_cycles(code.n, code.k)
        y = decoder.channel_llrs(code, block["llrs"], True)[0]
        leaves = [leaf for leaf in np.flatnonzero(~code.schedule) if leaf <= code.info[-1]]
        lines.append(f"block {index} {code.a} {code.level} {block['kind']} {block['list_stop']}")
        lines += [f"rnti {i} {int(on)} {value:04x}" for i, (value, on) in enumerate(block["table"])]
        lines.append(f"e {code.e} " + " ".join(str(int(v)) for v in block["llrs"]))
        lines.append(f"y {code.n} " + " ".join(str(int(v)) for v in y))
        lines.append(f"walk {decoder.list_full_length(code)} {len(leaves)}"
                     + "".join(f" {leaf} {cycles[leaf]}" for leaf in leaves))
        for sel in result["selections"]:
            slots = zip(sel["parent"], sel["bit_value"], sel["pm"], sel["flag"])
            lines.append(
                f"sel {sel['bit']} {int(sel['split'])} {cycles[sel['bit']]} {len(sel['llr'])} "
                + " ".join(str(v) for v in sel["llr"]) + f" {len(sel['parent'])} "
                + " ".join(f"{parent} {bit} {pm} {flag}" for parent, bit, pm, flag in slots)
            )
        stop_bit = int(result["stop_bit"])
        mask = sum(1 << r for r, on in enumerate(result["winner_mask"]) if on)
        lines.append(
            f"stop {stop_bit} {cycles[stop_bit]} {decoder.list_length(code, stop_bit)} {int(result['found'])} "
            f"{result['winner']} {mask:02x} {result['rnti_index']} {payload_hex(result['payload'])} "
            f"{list_stop_reason(result)}"
        )
    lines.append("end")
    return "\n".join(lines) + "\n"


def write_list_trace(args):
    # its own stream of draws, so that trace.txt does not depend on it
    rng = np.random.default_rng([args.seed, 1])
    blocks = []
    for a, level, esn0_db in LIST_TRACE_POINTS:
        code = nr_polar.dci_code(a, level)
        for kind in LIST_TRACE_BLOCKS:
            blocks += list(list_trace_batch(code, kind, esn0_db, rng))
    rng = np.random.default_rng([args.seed, 2])
    for a, level in LIST_STOP_CODES:
        code = nr_polar.dci_code(a, level)
        for list_stop in LIST_STOP_OFFSETS:
            blocks += list(list_trace_batch(code, "uniform", None, rng, list_stop))
    (args.out / "trace_list.txt").write_text(list_trace_text(blocks))
    selections = sum(len(block["result"]["selections"]) for block in blocks)
    print(f"list trace: {len(blocks)} blocks, {selections} selections")
    return blocks


def codeword_llrs(code, payloads, rnti, esn0_db, rng):
    bits = np.array([code.encode(payload, rnti) for payload in payloads])
    return channel.quantize(channel.transmit(bits, esn0_db, rng))


def random_payloads(code, count, rng):
    return rng.integers(0, 2, (count, code.a)).astype(np.uint8)


def role_of(code, bit):
    return int(code.roles[np.searchsorted(code.info, bit)])


def stop_kind(code, attempt):
    if attempt["passed"]:
        return "pass"
    if role_of(code, attempt["stop_bit"]) - code.a < nr_polar.CRC_PLAIN:
        return "parity"
    return "mask"


def case_occasion(cces, retries, table, a, candidates, esn0_db, rng):
    occasion = Occasion(cces)
    occasion.retries = retries
    occasion.rntis = table
    occasion.sizes = [(a, True)] + [(0, False)] * (NUM_SIZES - 1)
    occasion.candidates = [(level, start, 1) for level, start in candidates]
    bits = rng.integers(0, 2, cces * nr_polar.CCE_LLRS).astype(np.uint8)
    occasion.llrs = channel.quantize(channel.transmit(bits, esn0_db, rng))
    return occasion


def search(name, code, table, retries, draw, accept):
    for round_index in range(SEARCH_ROUNDS):
        llrs, extra = draw(SEARCH_BATCH)
        for row, result in enumerate(decode_row(code, llrs, table, retries)):
            if accept(result, extra[row]):
                return llrs[row], extra[row], result, round_index * SEARCH_BATCH + row
    raise SystemExit(f"{name}: nothing found in {SEARCH_ROUNDS * SEARCH_BATCH} draws")


def near_value(rng, rnti, crc_bit):
    # differs from rnti first at the RNTI bit that CRC bit crc_bit carries
    top = nr_polar.CRC_LEN - 1 - crc_bit
    return rnti ^ (1 << top) ^ int(rng.integers(0, 1 << top))


def near_table(rng, rnti, crc_bit):
    # a clean decode under rnti drops every entry by CRC bit crc_bit, the last one exactly there
    values = [near_value(rng, rnti, crc_bit)]
    while len(values) < NUM_RNTI:
        value = near_value(rng, rnti, int(rng.integers(nr_polar.CRC_PLAIN, crc_bit + 1)))
        if value not in values:
            values.append(value)
    table = [(value, True) for value in values]
    # rnti itself sits in a disabled entry, which must not count
    table[1] = (rnti, False)
    return [table[i] for i in rng.permutation(NUM_RNTI)]


def crc_bit_index(code, crc_bit):
    return int(code.info[list(code.roles).index(code.a + crc_bit)])


def describe(code, attempt):
    role = role_of(code, attempt["stop_bit"])
    where = f"payload bit {role}" if role < code.a else f"CRC bit {role - code.a}"
    return f"{stop_kind(code, attempt)} at bit {attempt['stop_bit']} ({where})"


def case_crc_flip(rng):
    a, level, esn0_db = TRACE_POINTS[int(rng.integers(len(TRACE_POINTS)))]
    code = nr_polar.dci_code(a, level)
    table = random_table(rng, 1.0)
    entry = int(rng.integers(NUM_RNTI))
    retries = nr_polar.MAX_RETRIES

    def draw(count):
        payloads = random_payloads(code, count, rng)
        return codeword_llrs(code, payloads, table[entry][0], esn0_db, rng), payloads

    def accept(result, payload):
        return (result["found"] and result["attempts"] > 1 and result["rnti_index"] == entry
                and (result["payload"] == payload).all() and role_of(code, result["flip_bit"]) >= a)

    llrs, payload, result, draw_index = search("crc_flip", code, table, retries, draw, accept)
    occasion = case_occasion(2 * level, retries, table, a, [(level, 0), (level, level)], esn0_db, rng)
    occasion.place(0, llrs)
    occasion.dcis.append((level, 0, 0, entry, payload))
    crc_bit = role_of(code, result["flip_bit"]) - a
    return occasion, (
        f"A={a} L={level} at {esn0_db} dB, draw {draw_index}: "
        f"first attempt {describe(code, result['trace'][0])}, "
        f"retry {result['attempts'] - 1} flips bit {result['flip_bit']} (CRC bit {crc_bit}) and passes "
        f"under RNTI entry {entry}"
    )


def weak_last_bit(code, payload, rnti, rng):
    # local search from a clean codeword: lower the reliability of the last decision until fewer than
    # eight earlier decisions are as unreliable, while every earlier decision stays right
    truth = nr_polar.crc_attach(payload, rnti)[code.roles]

    def cost(llrs):
        bits, leaf = decoder.first_decisions(code, decoder.rate_recover(code, llrs, True), True)
        wrong = (bits[:, code.info[:-1]] != truth[None, :-1]).sum(axis=1)
        magnitude = np.abs(leaf[:, code.info])
        rank = (magnitude[:, :-1] <= magnitude[:, -1:]).sum(axis=1)
        return 1000 * wrong + 20 * rank + magnitude[:, -1], wrong == 0, rank

    llrs = LAST_BIT_START * (1 - 2 * code.encode(payload, rnti).astype(np.int32))
    best = cost(llrs[None])[0][0]
    for round_index in range(LAST_BIT_ROUNDS):
        batch = np.repeat(llrs[None], SEARCH_BATCH, axis=0)
        changes = rng.integers(1, 5, SEARCH_BATCH)
        for m in range(4):
            rows = np.flatnonzero(changes > m)
            batch[rows, rng.integers(code.e, size=rows.size)] += rng.choice(LAST_BIT_STEPS, rows.size)
        np.clip(batch, channel.LLR_IN_MIN, channel.LLR_IN_MAX, out=batch)
        value, right, rank = cost(batch)
        row = int(np.argmin(value))
        if value[row] <= best:
            best, llrs = value[row], batch[row]
            if right[row] and rank[row] < nr_polar.MAX_RETRIES:
                return llrs, int(rank[row]) + 1, round_index
    return None, 0, LAST_BIT_ROUNDS


def case_last_bit_flip(rng):
    a, level = LAST_BIT_CODE
    code = nr_polar.dci_code(a, level)
    last = int(code.info[-1])
    for _ in range(LAST_BIT_PAYLOADS):
        payload = random_payloads(code, 1, rng)[0]
        rnti = int(rng.integers(1 << 16))
        llrs, retries, rounds = weak_last_bit(code, payload, rnti, rng)
        if llrs is None:
            continue

        # the DCI counts as sent under the RNTI whose codeword differs from the first attempt's decisions
        # in the last bit only, which carries RNTI bit 0
        bits, _ = decoder.first_decisions(code, decoder.rate_recover(code, llrs[None], True), True)
        truth = nr_polar.crc_attach(payload, rnti)[code.roles[-1]]
        sent = rnti ^ 1 if bits[0, last] == truth else rnti
        entry = int(rng.integers(NUM_RNTI))
        table = random_table(rng, 0.8, keep=(entry,))
        table = [(value ^ 2 if value in (sent, sent ^ 1) else value, on) for value, on in table]
        table[entry] = (sent, True)

        result = decode_row(code, llrs[None], table, retries)[0]
        if not (result["found"] and result["attempts"] == retries + 1 and result["flip_bit"] == last
                and result["rnti_index"] == entry and (result["payload"] == payload).all()):
            continue
        occasion = case_occasion(2, retries, table, a, [(level, 0), (level, 1)], 0.0, rng)
        occasion.place(0, llrs)
        occasion.dcis.append((level, 0, 0, entry, payload))
        return occasion, (
            f"A={a} L={level} after {rounds + 1} search rounds: "
            f"first attempt {describe(code, result['trace'][0])}, bit {last} is entry {retries} of the flip "
            f"list, retry {retries} passes under RNTI entry {entry}, "
            f"T = {retries}"
        )
    raise SystemExit(f"last_bit_flip: nothing found for {LAST_BIT_PAYLOADS} payloads")


def flip_llrs(code, bit, payload, rnti, rng):
    # the clean codeword, except that the positions where it differs from the codeword with bit
    # inverted are weak or lean the wrong way, with Gaussian spread on every position
    u = np.zeros(code.n, dtype=np.uint8)
    u[code.info] = nr_polar.crc_attach(payload, rnti)[code.roles]
    sent = code.rate_match(nr_polar.polar_transform(u))
    u[bit] ^= 1
    moved = sent != code.rate_match(nr_polar.polar_transform(u))
    strong = rng.uniform(*PARITY_STRONG, (SEARCH_BATCH, 1))
    weak = rng.uniform(*PARITY_WEAK, (SEARCH_BATCH, 1))
    spread = rng.uniform(0.0, PARITY_SPREAD, (SEARCH_BATCH, 1))
    mean = np.where(moved[None, :], weak, strong) * (1 - 2 * sent.astype(np.int32))[None, :]
    llrs = np.rint(mean + spread * rng.normal(size=(SEARCH_BATCH, code.e))).astype(np.int32)
    return np.clip(llrs, channel.LLR_IN_MIN, channel.LLR_IN_MAX)


def flip_hit(code, bit, table, entry, rng, stop_there):
    # a retry that flips bit passes with the payload sent, after a first attempt that stopped at bit
    # when stop_there is set
    for _ in range(PARITY_ROUNDS):
        payload = random_payloads(code, 1, rng)[0]
        llrs = flip_llrs(code, bit, payload, table[entry][0], rng)
        results = decode_row(code, llrs, table, nr_polar.MAX_RETRIES)
        hits = [
            row for row, result in enumerate(results)
            if result["found"] and result["attempts"] > 1 and result["flip_bit"] == bit
            and (result["trace"][0]["stop_bit"] == bit or not stop_there)
            and result["rnti_index"] == entry and (result["payload"] == payload).all()
        ]
        if hits:
            # the hit with the most retries before the passing one
            row = max(hits, key=lambda hit: results[hit]["attempts"])
            return llrs[row], payload, results[row]
    return None


def case_parity_flip(rng):
    # hypothesis i: the first attempt stops at the parity of CRC bit i, and a retry flips that bit and
    # passes; each hypothesis takes the first code of a random order for which the edit works
    table = random_table(rng, 1.0)
    sizes = sorted({a for a, _ in PARITY_CODES})
    found = []
    for crc_bit in range(nr_polar.CRC_PLAIN):
        entry = int(rng.integers(NUM_RNTI))
        for choice in rng.permutation(len(PARITY_CODES)):
            a, level = PARITY_CODES[choice]
            code = nr_polar.dci_code(a, level)
            hit = flip_hit(code, crc_bit_index(code, crc_bit), table, entry, rng, True)
            if hit is not None:
                found.append((code, crc_bit, entry) + hit)
                break
        else:
            raise SystemExit(f"parity_flip: no code gives a flip of CRC bit {crc_bit}")

    cces = sum(code.level for code, *_ in found)
    occasion = Occasion(cces)
    occasion.retries = nr_polar.MAX_RETRIES
    occasion.rntis = table
    occasion.sizes = [(a, True) for a in sizes] + [(0, False)] * (NUM_SIZES - len(sizes))
    bits = rng.integers(0, 2, cces * nr_polar.CCE_LLRS).astype(np.uint8)
    occasion.llrs = channel.quantize(channel.transmit(bits, CLEAN_DB, rng))
    start = 0
    notes = []
    for code, crc_bit, entry, llrs, payload, result in found:
        size_index = sizes.index(code.a)
        occasion.candidates.append((code.level, start, 1 << size_index))
        occasion.place(start, llrs)
        occasion.dcis.append((code.level, start, size_index, entry, payload))
        notes.append(f"CRC bit {crc_bit}: A={code.a} L={code.level} bit {result['flip_bit']}, "
                     f"retry {result['attempts'] - 1}")
        start += code.level
    return occasion, "; ".join(notes)


def step_kinds(code):
    # the kinds of absorbed step in the schedule of the code
    kinds = set()
    for step in decoder.schedule_steps(code.schedule):
        if not step["absorbed"]:
            continue
        if step["stage"] == 0:
            kinds.add("leaf")
        if step["live_children"] == 2:
            kinds.add("live sibling")
        if step["index"] % 2:
            kinds.add("g")
        if step["rate1"] and step["stage"] > 0:
            kinds.add("Rate-1")
    return kinds


def paired_bits(code, low, high):
    # information or CRC bits decided in a pair whose role lies in [low, high)
    paired = decoder.paired_leaves(code.schedule)
    return [int(bit) for bit, role in zip(code.info, code.roles) if paired[bit] and low <= role < high]


def case_paired_steps(rng):
    # three hypotheses around leaves decided in a pair: a first attempt that stops on an empty mask at
    # one, a retry flipping a paired CRC bit after a parity stop there, and a retry flipping a
    # paired payload bit in a code whose schedule holds every kind of pair
    codes = [nr_polar.dci_code(a, level) for a in PAIRED_SIZES for level in PAIRED_LEVELS]
    codes = [code for code in codes if code.valid]
    mask_codes = [(code, bit) for code in codes
                  for bit in paired_bits(code, code.a + nr_polar.CRC_PLAIN + 1, code.k - 1)]
    crc_codes = [(code, bit) for code in codes
                 for bit in paired_bits(code, code.a, code.a + nr_polar.CRC_PLAIN)]
    payload_codes = [(code, bit) for code in codes if step_kinds(code) >= set(PAIRED_KINDS)
                     for bit in paired_bits(code, 0, code.a)]
    if not (mask_codes and crc_codes and payload_codes):
        raise SystemExit("paired_steps: no code has every paired case")

    # the table drops every enabled entry by the paired CRC bit of the absent RNTI
    code, mask_bit = mask_codes[int(rng.integers(len(mask_codes)))]
    crc_bit = role_of(code, mask_bit) - code.a
    rnti = int(rng.integers(1 << 16))
    table = near_table(rng, rnti, crc_bit)
    enabled = [index for index, (_, on) in enumerate(table) if on]

    def draw(count):
        payloads = random_payloads(code, count, rng)
        return codeword_llrs(code, payloads, rnti, CLEAN_DB, rng), payloads

    def accept(result, _):
        first = result["trace"][0]
        return not first["passed"] and first["stop_bit"] == mask_bit and first["mask"] == 0

    llrs, payload, _, _ = search("paired_steps", code, table, nr_polar.MAX_RETRIES, draw, accept)
    hyps = [(code, llrs, None, payload, f"mask empties at CRC bit {crc_bit} (bit {mask_bit})")]

    for name, choices in (("CRC", crc_codes), ("payload", payload_codes)):
        for choice in rng.permutation(len(choices)):
            code, bit = choices[choice]
            entry = int(rng.choice(enabled))
            hit = flip_hit(code, bit, table, entry, rng, name == "CRC")
            if hit is not None:
                llrs, payload, result = hit
                role = role_of(code, bit)
                where = f"CRC bit {role - code.a}" if role >= code.a else f"payload bit {role}"
                hyps.append((code, llrs, entry, payload,
                             f"retry {result['attempts'] - 1} flips bit {bit} ({where}) and passes"))
                break
        else:
            raise SystemExit(f"paired_steps: no retry flips a paired {name} bit and passes")

    sizes = sorted({code.a for code, *_ in hyps})
    cces = sum(code.level for code, *_ in hyps)
    occasion = Occasion(cces)
    occasion.retries = nr_polar.MAX_RETRIES
    occasion.rntis = table
    occasion.sizes = [(a, True) for a in sizes] + [(0, False)] * (NUM_SIZES - len(sizes))
    occasion.llrs = np.zeros(cces * nr_polar.CCE_LLRS, dtype=np.int32)
    start = 0
    notes = []
    for code, llrs, entry, payload, note in hyps:
        size_index = sizes.index(code.a)
        occasion.candidates.append((code.level, start, 1 << size_index))
        occasion.place(start, llrs)
        if entry is None:
            occasion.absent.append((code.level, start, size_index, rnti, payload))
        else:
            occasion.dcis.append((code.level, start, size_index, entry, payload))
        notes.append(f"A={code.a} L={code.level}: {note}")
        start += code.level
    kinds = ", ".join(sorted(step_kinds(hyps[-1][0])))
    return occasion, "; ".join(notes) + f"; pairs of the last code: {kinds}"


def case_mask_empty_first(rng):
    a, level = MASK_CODES[int(rng.integers(len(MASK_CODES)))]
    code = nr_polar.dci_code(a, level)
    rnti = int(rng.integers(1 << 16))
    crc_bit = int(rng.integers(nr_polar.CRC_PLAIN + 1, nr_polar.CRC_LEN - 1))
    table = near_table(rng, rnti, crc_bit)
    stop_bit = crc_bit_index(code, crc_bit)
    retries = MASK_FIRST_RETRIES

    def draw(count):
        payloads = random_payloads(code, count, rng)
        return codeword_llrs(code, payloads, rnti, CLEAN_DB, rng), payloads

    def accept(result, _):
        first = result["trace"][0]
        return not first["passed"] and first["stop_bit"] == stop_bit and first["mask"] == 0

    llrs, payload, result, draw_index = search("mask_empty_first", code, table, retries, draw, accept)
    occasion = case_occasion(2 * level, retries, table, a, [(level, 0), (level, level)], CLEAN_DB, rng)
    occasion.place(0, llrs)
    occasion.absent.append((level, 0, 0, rnti, payload))
    retry_stops = "; ".join(describe(code, attempt) for attempt in result["trace"][1:])
    return occasion, (
        f"A={a} L={level}, RNTI {rnti:04x} not enabled, draw {draw_index}: the mask empties at CRC bit "
        f"{crc_bit} (bit {stop_bit}) of the first attempt; retries: {retry_stops or 'none'}"
    )


def case_mask_empty_retry(rng):
    a, level, esn0_db = TRACE_POINTS[int(rng.integers(len(TRACE_POINTS)))]
    code = nr_polar.dci_code(a, level)
    rnti = int(rng.integers(1 << 16))
    crc_bit = int(rng.integers(nr_polar.CRC_PLAIN + 1, nr_polar.CRC_LEN - 1))
    table = near_table(rng, rnti, crc_bit)
    retries = nr_polar.MAX_RETRIES
    last = code.info[-1]

    def draw(count):
        payloads = random_payloads(code, count, rng)
        return codeword_llrs(code, payloads, rnti, esn0_db, rng), payloads

    def accept(result, _):
        first, *rest = result["trace"]
        return stop_kind(code, first) == "parity" and any(
            stop_kind(code, attempt) == "mask" and attempt["stop_bit"] != last for attempt in rest)

    llrs, payload, result, draw_index = search("mask_empty_retry", code, table, retries, draw, accept)
    occasion = case_occasion(2 * level, retries, table, a, [(level, 0), (level, level)], esn0_db, rng)
    occasion.place(0, llrs)
    occasion.absent.append((level, 0, 0, rnti, payload))
    number = next(j for j, attempt in enumerate(result["trace"]) if j and stop_kind(code, attempt) == "mask")
    attempt = result["trace"][number]
    return occasion, (
        f"A={a} L={level} at {esn0_db} dB, RNTI {rnti:04x} not enabled, draw {draw_index}: first attempt "
        f"{describe(code, result['trace'][0])}, retry {number} flips bit {attempt['flip_bit']} and stops by "
        f"{describe(code, attempt)}, {result['attempts']} attempts in all"
    )


def case_short_list(rng):
    level = int(rng.choice(SHORT_LIST_LEVELS))
    a = SHORT_LIST_A
    code = nr_polar.dci_code(a, level)
    entry = int(rng.integers(NUM_RNTI))
    table = random_table(rng, keep=(entry,))
    retries = nr_polar.MAX_RETRIES

    def draw(count):
        return channel.quantize(channel.noise_only((count, code.e), 0.0, rng)), [None] * count

    def accept(result, _):
        return not result["found"] and len(result["list_bits"]) < retries

    llrs, _, result, draw_index = search("short_list", code, table, retries, draw, accept)
    occasion = case_occasion(2 * level, retries, table, a, [(level, 0), (level, level)], CLEAN_DB, rng)
    occasion.place(0, llrs)
    payload = random_payloads(code, 1, rng)
    occasion.place(level, codeword_llrs(code, payload, table[entry][0], CLEAN_DB, rng)[0])
    occasion.dcis.append((level, level, 0, entry, payload[0]))
    return occasion, (
        f"A={a} L={level}, noise draw {draw_index}: first attempt {describe(code, result['trace'][0])} after "
        f"{len(result['list_bits'])} information or CRC decisions, "
        f"FAILED after {result['attempts']} attempts "
        f"with T = {retries}"
    )


def case_rnti_absent(rng):
    a, level = RNTI_ABSENT_CODE
    code = nr_polar.dci_code(a, level)
    rnti = int(rng.integers(1 << 16))
    # entries one bit away in the RNTI bits decided last keep the mask alive up to the last bit
    table = [(rnti ^ (1 << bit), True) for bit in rng.permutation(NUM_RNTI)]
    retries = nr_polar.MAX_RETRIES
    starts = [level * index for index in range(RNTI_ABSENT_HYPS)]
    occasion = case_occasion(level * len(starts), retries, table, a, [(level, start) for start in starts],
                             CLEAN_DB, rng)
    payloads = random_payloads(code, len(starts), rng)
    for start, payload, llrs in zip(starts, payloads, codeword_llrs(code, payloads, rnti, CLEAN_DB, rng)):
        occasion.place(start, llrs)
        occasion.absent.append((level, start, 0, rnti, payload))

    cycles = []
    for result in decode(occasion):
        if result["found"]:
            raise SystemExit("rnti_absent: a DCI under an absent RNTI was found")
        lengths = [int(decoder.attempt_length(code, attempt["stop_bit"])) for attempt in result["trace"]]
        cycles.append(sum(lengths))
    return occasion, (
        f"A={a} L={level}, {len(starts)} hypotheses under RNTI {rnti:04x}, not in the table: "
        f"cycles of all attempts per hypothesis {cycles}, L_full {decoder.full_length(code)}"
    )


def dup_draws(name, build, expected):
    for _ in range(DUP_DRAWS):
        occasion = build()
        records = duplicate_check(occasion, decode(occasion))
        if [record[0] for record in records] == [STATUS[status] for status in expected]:
            return occasion, records
    raise SystemExit(f"{name}: the expected outcome was not reached in {DUP_DRAWS} draws")


def case_dup_levels(rng):
    a = int(rng.choice(DUP_SIZES))
    start = DUP_LEVEL * int(rng.integers(2))
    entry = int(rng.integers(NUM_RNTI))
    table = random_table(rng, keep=(entry,))
    code = nr_polar.dci_code(a, DUP_LEVEL)
    pair = [(DUP_LEVEL, start), (DUP_LEVEL // 2, start)]
    if rng.random() < 0.5:
        pair.reverse()
    candidates = pair + [(DUP_LEVEL // 2, start + DUP_LEVEL // 2), (4, 2 * DUP_LEVEL)]

    def build():
        occasion = case_occasion(2 * DUP_LEVEL + 4, 0, table, a, candidates, DUP_DB, rng)
        payload = random_payloads(code, 1, rng)
        occasion.place(start, codeword_llrs(code, payload, table[entry][0], DUP_DB, rng)[0])
        occasion.dcis.append((DUP_LEVEL, start, 0, entry, payload[0]))
        return occasion

    occasion, records = dup_draws("dup_levels", build, ["found", "duplicate", "failed", "failed"])
    return occasion, (
        f"A={a}, DCI at L={DUP_LEVEL} CCE {start}; hypothesis 0 is L={pair[0][0]} and FOUND, hypothesis 1 is "
        f"L={pair[1][0]} and DUPLICATE of {records[1][1]}"
    )


def case_dup_disjoint(rng):
    a = int(rng.choice(DUP_SIZES))
    entry = int(rng.integers(NUM_RNTI))
    table = random_table(rng, keep=(entry,))
    levels = [DUP_LEVEL, DUP_LEVEL // 2]
    if rng.random() < 0.5:
        levels.reverse()
    # adjacent ranges, the closest that do not overlap
    pair = [(levels[0], 0), (levels[1], levels[0])]
    candidates = pair + [(4, 2 * DUP_LEVEL)]

    def build():
        occasion = case_occasion(2 * DUP_LEVEL + 4, 0, table, a, candidates, DUP_DB, rng)
        payload = random_payloads(nr_polar.dci_code(a, DUP_LEVEL), 1, rng)
        for level, start in pair:
            code = nr_polar.dci_code(a, level)
            occasion.place(start, codeword_llrs(code, payload, table[entry][0], DUP_DB, rng)[0])
            occasion.dcis.append((level, start, 0, entry, payload[0]))
        return occasion

    occasion, _ = dup_draws("dup_disjoint", build, ["found", "found", "failed"])
    return occasion, (
        f"A={a}, one payload at L={pair[0][0]} CCEs 0 to {pair[0][0] - 1} and at L={pair[1][0]} from CCE "
        f"{pair[1][1]}: both FOUND"
    )


def case_dup_other_rnti(rng):
    a = int(rng.choice(DUP_SIZES))
    entries = [int(entry) for entry in rng.choice(NUM_RNTI, 2, replace=False)]
    table = random_table(rng, keep=entries)
    long_code = nr_polar.dci_code(a, DUP_LEVEL)
    short_code = nr_polar.dci_code(a, DUP_LEVEL // 2)
    pair = [(DUP_LEVEL, 0), (DUP_LEVEL // 2, 0)]
    if rng.random() < 0.5:
        pair.reverse()
    candidates = pair + [(4, DUP_LEVEL)]

    # the L = 8 candidate sees a weak codeword under one RNTI, and the L = 16 candidate mostly the strong
    # second half, which carries the codeword of the same payload under the other RNTI
    def build():
        occasion = case_occasion(DUP_LEVEL + 4, 0, table, a, candidates, DUP_DB, rng)
        payload = random_payloads(long_code, 1, rng)[0]
        weak = 1 - 2 * short_code.encode(payload, table[entries[0]][0]).astype(np.int32)
        strong = 1 - 2 * long_code.encode(payload, table[entries[1]][0]).astype(np.int32)
        llrs = np.concatenate([WEAK_LLR * weak, STRONG_LLR * strong[short_code.e :]])
        llrs = llrs + np.rint(rng.normal(scale=WEAK_LLR / 4, size=llrs.size)).astype(np.int32)
        occasion.place(0, np.clip(llrs, channel.LLR_IN_MIN, channel.LLR_IN_MAX))
        occasion.dcis.append((DUP_LEVEL // 2, 0, 0, entries[0], payload))
        occasion.dcis.append((DUP_LEVEL, 0, 0, entries[1], payload))
        return occasion

    occasion, _ = dup_draws("dup_other_rnti", build, ["found", "found", "failed"])
    results = decode(occasion)
    seen = [int(results[hyp]["rnti_index"]) for hyp in range(2)]
    return occasion, (
        f"A={a}, one payload at L={pair[0][0]} and L={pair[1][0]} from CCE 0 under RNTI entries {seen[0]} "
        f"and {seen[1]}: both FOUND"
    )


def case_dup_full(rng):
    a = DUP_FULL_A
    table = random_table(rng)
    enabled = [index for index, (_, on) in enumerate(table) if on]
    small = DUP_ENTRIES - 2
    first_pair = [(DUP_LEVEL, 2 * DUP_LEVEL), (DUP_LEVEL // 2, 2 * DUP_LEVEL)]
    late_pair = [(DUP_LEVEL, DUP_LEVEL), (DUP_LEVEL // 2, DUP_LEVEL)]
    candidates = first_pair + [(1, cce) for cce in range(small)] + late_pair + [(1, small)]
    expected = ["found", "duplicate"] + ["found"] * (small + 1) + ["duplicate", "found"]

    def build():
        occasion = case_occasion(3 * DUP_LEVEL, 0, table, a, candidates, CLEAN_DB, rng)
        for level, start in [first_pair[0], late_pair[0]] + [(1, cce) for cce in range(small + 1)]:
            code = nr_polar.dci_code(a, level)
            entry = int(rng.choice(enabled))
            payload = random_payloads(code, 1, rng)
            occasion.place(start, codeword_llrs(code, payload, table[entry][0], CLEAN_DB, rng)[0])
            occasion.dcis.append((level, start, 0, entry, payload[0]))
        return occasion

    occasion, records = dup_draws("dup_full", build, expected)
    unchecked = [hyp for hyp, record in enumerate(records) if record[2]]
    late = len(records) - 2
    return occasion, (
        f"A={a}, {len(records)} hypotheses all found: hypothesis 1 is a DUPLICATE of 0, "
        f"hypothesis {late} is a DUPLICATE of {records[late][1]} found in the full table of "
        f"{DUP_ENTRIES} DCIs, and hypotheses {unchecked} pass unchecked"
    )


def case_list_rescue(rng):
    # a DCI that the first attempt of SC-flip misses and the list decoder finds under its own RNTI
    for a, level, esn0_db in LIST_RESCUE_POINTS:
        code = nr_polar.dci_code(a, level)
        entry = int(rng.integers(NUM_RNTI))
        table = random_table(rng, keep=(entry,))
        for round_index in range(SEARCH_ROUNDS):
            payloads = random_payloads(code, SEARCH_BATCH, rng)
            llrs = codeword_llrs(code, payloads, table[entry][0], esn0_db, rng)
            flip = decode_row(code, llrs, table, 0)
            listed = list_decode_row(code, llrs, table, trace=False)
            for row in range(SEARCH_BATCH):
                if flip[row]["found"] or not listed[row]["found"] or listed[row]["rnti_index"] != entry:
                    continue
                if not (listed[row]["payload"] == payloads[row]).all():
                    continue
                occasion = case_occasion(2 * level, 0, table, a, [(level, 0), (level, level)], esn0_db, rng)
                occasion.mode = MODE_LIST
                occasion.place(0, llrs[row])
                occasion.dcis.append((level, 0, 0, entry, payloads[row]))
                return occasion, (
                    f"A={a} L={level} at {esn0_db} dB, draw {round_index * SEARCH_BATCH + row}: SC-flip with "
                    f"T = 0 {describe(code, flip[row]['trace'][0])}, list mode finds the DCI under RNTI entry "
                    f"{entry}"
                )
    raise SystemExit("list_rescue: nothing found")


def noise_llrs(shape, rng):
    return rng.integers(-NOISE_INPUT_MAX, NOISE_INPUT_MAX + 1, size=shape)


def noise_occasion(cces, table, rng):
    occasion = Occasion(cces)
    occasion.mode = MODE_LIST
    occasion.rntis = table
    occasion.llrs = noise_llrs(cces * nr_polar.CCE_LLRS, rng)
    return occasion


def split_gaps(selections):
    # smallest PM of an unflagged slot less the bit index, after every split; None when all are flagged
    gaps = []
    for selection in selections:
        if not selection["split"]:
            continue
        open_pms = [pm for pm, flag in zip(selection["pm"], selection["flag"]) if not flag]
        gaps.append(min(open_pms) - selection["bit"] if open_pms else None)
    return gaps


def case_stop_first(rng):
    # uniform noise that the early stop ends at the first split of the code, before any CRC bit
    a, level = STOP_FIRST_CODE
    code = nr_polar.dci_code(a, level)
    table = random_table(rng, 1.0)
    first = int(code.info[0])
    for round_index in range(SEARCH_ROUNDS):
        llrs = noise_llrs((SEARCH_BATCH, code.e), rng)
        for row, result in enumerate(list_decode_row(code, llrs, table, trace=False)):
            if result["found"] or int(result["stop_bit"]) != first:
                continue
            occasion = noise_occasion(2 * level, table, rng)
            occasion.sizes = [(a, True)] + [(0, False)] * (NUM_SIZES - 1)
            occasion.candidates = [(level, 0, 1), (level, level, 1)]
            occasion.place(0, llrs[row])
            return occasion, (
                f"A={a} L={level}, draw {round_index * SEARCH_BATCH + row}: the early stop at LIST_STOP "
                f"{decoder.LIST_STOP_RESET} ends the attempt at bit {first}, its first split"
            )
    raise SystemExit("stop_first: nothing found")


def case_stop_later(rng):
    # uniform noise that the early stop ends at a split after the first and before the last, with an
    # unflagged path left over the bound
    a, level = STOP_LATER_CODE
    code = nr_polar.dci_code(a, level)
    table = random_table(rng, 1.0)
    first, last = int(code.info[0]), int(code.info[-1])
    for round_index in range(SEARCH_ROUNDS):
        llrs = noise_llrs((SEARCH_BATCH, code.e), rng)
        alpha = decoder.rate_recover(code, llrs, fixed=True)
        traced = decoder.scl(code, alpha, *rnti_arrays(table), True, trace=True)
        for row in range(SEARCH_BATCH):
            stop = int(traced["stop_bit"][row])
            if traced["found"][row] or stop in (first, last):
                continue
            gaps = split_gaps(traced["selections"][row])
            if gaps[-1] is None:
                continue
            occasion = noise_occasion(2 * level, table, rng)
            occasion.sizes = [(a, True)] + [(0, False)] * (NUM_SIZES - 1)
            occasion.candidates = [(level, 0, 1), (level, level, 1)]
            occasion.place(0, llrs[row])
            return occasion, (
                f"A={a} L={level}, draw {round_index * SEARCH_BATCH + row}: the early stop at LIST_STOP "
                f"{decoder.LIST_STOP_RESET} ends the attempt at bit {stop}, split {len(gaps)} of {code.k}, "
                f"with the smallest unflagged PM {gaps[-1]} over the bit index"
            )
    raise SystemExit("stop_later: nothing found")


def crc_change(a, rng):
    # a payload change of one to three bits, of the smallest weight that has one, which leaves CRC
    # bits 0 to 7 as they are, and the RNTI change that gives the changed payload the same CRC field
    columns = nr_polar.crc_columns()
    plain = (1 << nr_polar.CRC_PLAIN) - 1
    for weight in range(1, 4):
        picks = []
        for bits in itertools.combinations(range(a), weight):
            field = 0
            for bit in bits:
                field ^= columns[a + nr_polar.CRC_LEN - 1 - bit]
            if field and not field & plain:
                picks.append((bits, field >> nr_polar.CRC_PLAIN))
        if picks:
            bits, field = picks[int(rng.integers(len(picks)))]
            change = np.zeros(a, dtype=np.uint8)
            change[list(bits)] = 1
            rnti = sum((field >> i & 1) << (nr_polar.RNTI_BITS - 1 - i) for i in range(nr_polar.RNTI_BITS))
            return change, rnti
    raise SystemExit(f"no payload change of at most three bits keeps CRC bits 0 to 7 at A = {a}")


def jump_bits(code):
    # coded bits whose inversion moves the hard decisions by the first frozen leaf between the last
    # split and the last check alone, so every path pays that leaf's penalty after the list has been cut
    roles = np.asarray(code.roles) - code.a
    last_split = int(code.info[roles < nr_polar.CRC_PLAIN].max())
    leaves = [leaf for leaf in range(last_split + 1, int(code.info[-1])) if code.frozen[leaf]]
    if not leaves:
        raise SystemExit(f"A={code.a} L={code.level}: no frozen leaf after the last split")
    u = np.zeros(code.n, dtype=np.uint8)
    u[leaves[0]] = 1
    bits = code.rate_match(nr_polar.polar_transform(u))
    if bits.sum() != nr_polar.polar_transform(u).sum():
        raise SystemExit(f"A={code.a} L={code.level}: a coded bit of frozen leaf {leaves[0]} is not sent")
    return leaves[0], bits == 1


def pair_draws(rng, jump, near=1):
    # codeword A under an absent RNTI X, with entry X xor near enabled, so that the path of A holds an
    # unflagged slot near PM 0 up to the CRC bit of the lowest set bit of near (CRC bit 23 for
    # near = 1) and is flagged there, and codeword B, a payload with
    # the same CRC field under another entry; LLRs strong where the two agree and leaning toward A
    # where they differ, so that B carries the lean as its PM and wins at the last check, and with
    # jump, bits against B that charge it more at a frozen leaf after the last split
    a, level = STOP_PAIR_CODE
    code = nr_polar.dci_code(a, level)
    leaf, against = jump_bits(code)
    for draw in range(STOP_PAIR_DRAWS):
        sent = int(rng.integers(1 << nr_polar.RNTI_BITS))
        change, rnti_change = crc_change(a, rng)
        near_entry, other_entry = (int(entry) for entry in rng.choice(NUM_RNTI, 2, replace=False))
        table = random_table(rng, 1.0)
        table[near_entry] = (sent ^ near, True)
        table[other_entry] = (sent ^ rnti_change, True)
        values = [value for value, _ in table]
        if sent in values or len(set(values)) < NUM_RNTI:
            continue
        payload = random_payloads(code, 1, rng)[0]
        first = code.encode(payload, sent)
        second = code.encode(payload ^ change, table[other_entry][0])
        llrs = np.where(first == second, STRONG_LLR, STOP_PAIR_LEAN) * (1 - 2 * first.astype(np.int32))
        if jump:
            llrs[against] = jump * (2 * second[against].astype(np.int32) - 1)
        yield draw, code, table, other_entry, (sent, payload), payload ^ change, llrs, leaf


def pair_result(code, llrs, table, stop_offset):
    alpha = decoder.rate_recover(code, llrs[None, :], fixed=True)
    result = decoder.scl(code, alpha, *rnti_arrays(table), True, trace=True, stop_offset=stop_offset)
    last = result["selections"][0][-1]
    open_pms = [pm for pm, flag in zip(last["pm"], last["flag"]) if not flag]
    return result, min(open_pms) if open_pms else None


def pair_occasion(code, table, entry, sent, payload, llrs, list_stop, rng):
    occasion = case_occasion(2 * code.level, 0, table, code.a, [(code.level, 0), (code.level, code.level)],
                             CLEAN_DB, rng)
    occasion.mode = MODE_LIST
    occasion.list_stop = list_stop
    occasion.place(0, llrs)
    occasion.dcis.append((code.level, 0, 0, entry, payload))
    occasion.absent.append((code.level, 0, 0, *sent))
    return occasion


def pair_found(result, entry, payload):
    found = result["found"][0] and int(result["rnti_index"][0]) == entry
    return found and (result["payload"][0] == payload).all()


def case_stop_last(rng):
    # a DCI that passes without the early stop, and that the rule at its reset value stops at the last
    # check only, with the path of B unflagged over the bound
    offset = decoder.LIST_STOP_RESET
    for draw, code, table, entry, sent, payload, llrs, leaf in pair_draws(rng, STOP_PAIR_JUMP):
        last = int(code.info[-1])
        free, winner_pm = pair_result(code, llrs, table, decoder.LIST_STOP_OFF)
        if not pair_found(free, entry, payload):
            continue
        stopped, open_pm = pair_result(code, llrs, table, offset)
        if stopped["found"][0] or int(stopped["stop_bit"][0]) != last or open_pm is None:
            continue
        occasion = pair_occasion(code, table, entry, sent, payload, llrs, offset, rng)
        return occasion, (
            f"A={code.a} L={code.level}, draw {draw}: the DCI under entry {entry} wins without the rule with "
            f"PM {winner_pm}, {winner_pm - last} over bit {last} after frozen leaf {leaf}, and LIST_STOP "
            f"{offset} stops the attempt at that last check with an unflagged slot at PM {open_pm}"
        )
    raise SystemExit(f"stop_last: nothing found in {STOP_PAIR_DRAWS} draws")


def case_stop_check(rng):
    # the construction of stop_last with the path of A flagged at an earlier check, where B is already
    # over the bound after the frozen leaf, so that the rule stops the attempt there
    offset = decoder.LIST_STOP_RESET
    crc_bit = nr_polar.CRC_LEN - STOP_CHECK_NEAR.bit_length()
    for draw, code, table, entry, sent, payload, llrs, leaf in pair_draws(rng, STOP_PAIR_JUMP, STOP_CHECK_NEAR):
        check = crc_bit_index(code, crc_bit)
        free, winner_pm = pair_result(code, llrs, table, decoder.LIST_STOP_OFF)
        if not pair_found(free, entry, payload):
            continue
        stopped, open_pm = pair_result(code, llrs, table, offset)
        if stopped["found"][0] or int(stopped["stop_bit"][0]) != check or open_pm is None:
            continue
        if check == int(code.info[-1]) or open_pm <= check + offset:
            continue
        occasion = pair_occasion(code, table, entry, sent, payload, llrs, offset, rng)
        return occasion, (
            f"A={code.a} L={code.level}, draw {draw}: the DCI under entry {entry} wins without the rule with "
            f"PM {winner_pm} after frozen leaf {leaf}, and LIST_STOP {offset} stops the attempt at CRC bit "
            f"{crc_bit}, bit {check}, with an unflagged slot at PM {open_pm}"
        )
    raise SystemExit(f"stop_check: nothing found in {STOP_PAIR_DRAWS} draws")


def case_stop_flagged(rng):
    # a clean DCI under an absent RNTI, with one table entry that differs from it in the last
    # information or CRC bit only, where no path is left unflagged after the last split
    for round_index in range(SEARCH_ROUNDS):
        a, level = STOP_NEAR_CODES[round_index % len(STOP_NEAR_CODES)]
        code = nr_polar.dci_code(a, level)
        crc_bit = int(code.roles[-1]) - code.a
        last = int(code.info[-1])
        entry = int(rng.integers(NUM_RNTI))
        table = random_table(rng, 1.0)
        rnti = int(rng.integers(1 << 16))
        near = rnti ^ (1 << (nr_polar.CRC_LEN - 1 - crc_bit))
        if any(value in (rnti, near) for value, _ in table):
            continue
        table[entry] = (near, True)
        esn0_db = float(rng.uniform(*STOP_NEAR_DB))
        payloads = random_payloads(code, SEARCH_BATCH, rng)
        llrs = codeword_llrs(code, payloads, rnti, esn0_db, rng)
        alpha = decoder.rate_recover(code, llrs, fixed=True)
        traced = decoder.scl(code, alpha, *rnti_arrays(table), True, trace=True)
        for row in range(SEARCH_BATCH):
            gaps = split_gaps(traced["selections"][row])
            if traced["found"][row] or int(traced["stop_bit"][row]) != last or gaps[-1] is not None:
                continue
            if any(gap is None for gap in gaps[:-1]):
                continue
            occasion = case_occasion(2 * level, 0, table, a, [(level, 0), (level, level)], esn0_db, rng)
            occasion.mode = MODE_LIST
            occasion.place(0, llrs[row])
            return occasion, (
                f"A={a} L={level} at {esn0_db:.2f} dB, draw {round_index * SEARCH_BATCH + row}: entry {entry} "
                f"differs from the sent RNTI in CRC bit {crc_bit}, and every live path is flagged after the "
                f"last split, bit {last}"
            )
    raise SystemExit("stop_flagged: nothing found")


def case_stop_edge(rng):
    # one DCI twice: LIST_STOP equal to the winner's final PM less the last bit index, where it
    # passes on the bound, then one lower, where the rule stops it at the last check
    for draw, code, table, entry, sent, payload, llrs, _ in pair_draws(rng, 0):
        last = int(code.info[-1])
        free, winner_pm = pair_result(code, llrs, table, decoder.LIST_STOP_OFF)
        if not pair_found(free, entry, payload) or winner_pm <= last:
            continue
        edge = winner_pm - last
        at_edge, _ = pair_result(code, llrs, table, edge)
        below, open_pm = pair_result(code, llrs, table, edge - 1)
        if not pair_found(at_edge, entry, payload) or below["found"][0]:
            continue
        if int(below["stop_bit"][0]) != last or open_pm != winner_pm:
            continue
        occasions = [pair_occasion(code, table, entry, sent, payload, llrs, edge, rng)]
        occasions.append(copy.copy(occasions[0]))
        occasions[1].list_stop = edge - 1
        return occasions, (
            f"A={code.a} L={code.level}, draw {draw}: the DCI under entry {entry} wins with PM {winner_pm}, "
            f"on the bound at LIST_STOP {edge}, and LIST_STOP {edge - 1} stops the attempt at its last "
            f"check, bit {last}"
        )
    raise SystemExit(f"stop_edge: nothing found in {STOP_PAIR_DRAWS} draws")


def order_draws(rng):
    # codewords B and C, payloads with the same CRC field under two enabled entries, with LLRs strong
    # where the two agree and zero where they differ, then every sign of the coded bits of the frozen
    # leaf after the last split at each magnitude of WINNER_ORDER_JUMPS
    a, level = STOP_PAIR_CODE
    code = nr_polar.dci_code(a, level)
    leaf, jump = jump_bits(code)
    positions = np.flatnonzero(jump)
    for draw in range(STOP_PAIR_DRAWS):
        rnti = int(rng.integers(1 << nr_polar.RNTI_BITS))
        change, rnti_change = crc_change(a, rng)
        entries = [int(entry) for entry in rng.choice(NUM_RNTI, 2, replace=False)]
        table = random_table(rng, 1.0)
        table[entries[0]] = (rnti, True)
        table[entries[1]] = (rnti ^ rnti_change, True)
        if len({value for value, _ in table}) < NUM_RNTI:
            continue
        payload = random_payloads(code, 1, rng)[0]
        sent = [payload, payload ^ change]
        first = code.encode(sent[0], rnti)
        second = code.encode(sent[1], rnti ^ rnti_change)
        base = np.where(first == second, STRONG_LLR, 0) * (1 - 2 * first.astype(np.int32))
        for size in WINNER_ORDER_JUMPS:
            for signs in itertools.product((1, -1), repeat=len(positions)):
                llrs = base.copy()
                llrs[positions] = size * np.array(signs)
                yield draw, code, table, entries, sent, llrs, leaf


def case_winner_order(rng):
    # a pass whose winner, the unflagged slot of smallest PM, is not the lowest unflagged slot, because
    # the frozen leaf after the last split charges the path ranked first there more than the other
    offset = decoder.LIST_STOP_RESET
    for draw, code, table, entries, sent, llrs, leaf in order_draws(rng):
        result, winner_pm = pair_result(code, llrs, table, offset)
        if not result["found"][0]:
            continue
        last = result["selections"][0][-1]
        open_slots = [slot for slot, flag in enumerate(last["flag"]) if not flag]
        winner = int(result["winner"][0])
        if winner == open_slots[0]:
            continue
        side = [bool(pair_found(result, entry, payload)) for entry, payload in zip(entries, sent)]
        if not any(side):
            continue
        entry, payload = entries[side[1]], sent[side[1]]
        other, other_payload = entries[side[0]], sent[side[0]]
        occasion = pair_occasion(code, table, entry, (table[other][0], other_payload), payload, llrs, offset, rng)
        return occasion, (
            f"A={code.a} L={code.level}, draw {draw}: the DCI under entry {entry} wins from slot {winner} with "
            f"PM {winner_pm} after frozen leaf {leaf}, below slot {open_slots[0]} at PM "
            f"{last['pm'][open_slots[0]]} under entry {other}"
        )
    raise SystemExit(f"winner_order: nothing found in {STOP_PAIR_DRAWS} draws")


def case_stop_off(rng):
    # uniform noise with the rule off, where the reset value would have stopped an attempt earlier
    occasion = noise_occasion(16, random_table(rng, 1.0), rng)
    occasion.list_stop = decoder.LIST_STOP_OFF
    sizes = sorted({a for a, _ in STOP_OFF_CODES})
    occasion.sizes = [(a, True) for a in sizes] + [(0, False)] * (NUM_SIZES - len(sizes))
    occasion.candidates = [(level, 8 * index, 1 << sizes.index(a)) for index, (a, level) in enumerate(STOP_OFF_CODES)]
    earlier = 0
    for level, start, size_index in occasion.hypotheses():
        code = occasion.code(level, start, size_index)
        llrs = occasion.llrs[None, start * nr_polar.CCE_LLRS : start * nr_polar.CCE_LLRS + code.e]
        free = list_decode_row(code, llrs, occasion.rntis, trace=False, stop_offset=decoder.LIST_STOP_OFF)[0]
        stopped = list_decode_row(code, llrs, occasion.rntis, trace=False)[0]
        earlier += int(stopped["stop_bit"]) < int(free["stop_bit"])
    if earlier == 0:
        raise SystemExit("stop_off: the reset value stops no attempt earlier")
    return occasion, f"{earlier} of {len(STOP_OFF_CODES)} attempts go on past the stop of the reset value"


def hard_llrs(bits, rng):
    soft = HARD_MEAN * (1 - 2 * bits.astype(np.int32)) + rng.normal(scale=HARD_SPREAD, size=bits.shape)
    return np.clip(np.rint(soft), channel.LLR_IN_MIN, channel.LLR_IN_MAX).astype(np.int32)


def neighbour_occasion(rnti, level, own_size, neighbours, rng):
    # candidate 0 carries the DCI under rnti, every later candidate one neighbour (size index, RNTI sent)
    entry = int(rng.integers(NUM_RNTI))
    near = {rnti ^ xor for xor in range(1 << 3)}
    others = [int(value) for value in rng.permutation(1 << 16) if int(value) not in near][:NUM_RNTI]
    table = [(value, False) for value in others]
    table[entry] = (rnti, True)

    sent = [(own_size, rnti)] + list(neighbours)
    occasion = Occasion(level * len(sent))
    occasion.mode = MODE_LIST
    occasion.rntis = table
    occasion.sizes = [(a, True) for a in NEIGHBOUR_SIZES] + [(0, False)] * (NUM_SIZES - len(NEIGHBOUR_SIZES))
    occasion.llrs = np.zeros(occasion.cces * nr_polar.CCE_LLRS, dtype=np.int32)
    for index, (size_index, value) in enumerate(sent):
        start = level * index
        code = occasion.code(level, start, size_index)
        payload = random_payloads(code, 1, rng)[0]
        occasion.candidates.append((level, start, 1 << size_index))
        occasion.place(start, hard_llrs(code.encode(payload, value), rng))
        if value == rnti:
            occasion.dcis.append((level, start, size_index, entry, payload))
        else:
            occasion.absent.append((level, start, size_index, value, payload))
    return occasion


def case_list_neighbour(rng):
    # the neighbours of one level spread evenly over the fewest occasions that hold them in 96 CCEs
    rnti = int(rng.integers(1 << 16))
    occasions = []
    for level in NEIGHBOUR_LEVELS:
        neighbours = [(size_index, rnti ^ xor)
                      for size_index in range(len(NEIGHBOUR_SIZES)) for xor in NEIGHBOUR_XORS]
        parts = -(-len(neighbours) // (MAX_CCE // level - 1))
        for part in range(parts):
            occasions.append(neighbour_occasion(rnti, level, len(occasions) % 2, neighbours[part::parts], rng))
    a, level = SI_CODE
    size_index = NEIGHBOUR_SIZES.index(a)
    occasions.append(neighbour_occasion(P_RNTI, level, size_index, [(size_index, SI_RNTI)], rng))

    # by candidate 0 or not
    counts = [0, 0]
    found = [0, 0]
    for occasion in occasions:
        for (_, start, _), result in zip(occasion.hypotheses(), decode(occasion)):
            counts[start == 0] += 1
            found[start == 0] += int(result["found"])
    return occasions, (
        f"RNTI {rnti:04x} and P-RNTI in {len(occasions)} occasions: the list decoder finds {found[1]} of "
        f"{counts[1]} DCIs under the enabled entry and {found[0]} of {counts[0]} under its neighbours"
    )


CASES = {
    "crc_flip": case_crc_flip,
    "last_bit_flip": case_last_bit_flip,
    "parity_flip": case_parity_flip,
    "paired_steps": case_paired_steps,
    "mask_empty_first": case_mask_empty_first,
    "mask_empty_retry": case_mask_empty_retry,
    "short_list": case_short_list,
    "rnti_absent": case_rnti_absent,
    "dup_levels": case_dup_levels,
    "dup_disjoint": case_dup_disjoint,
    "dup_other_rnti": case_dup_other_rnti,
    "dup_full": case_dup_full,
    "list_rescue": case_list_rescue,
    "stop_first": case_stop_first,
    "stop_later": case_stop_later,
    "stop_last": case_stop_last,
    "stop_check": case_stop_check,
    "stop_flagged": case_stop_flagged,
    "stop_edge": case_stop_edge,
    "stop_off": case_stop_off,
    "winner_order": case_winner_order,
    "list_neighbour": case_list_neighbour,
}


def write_case(args):
    rng = np.random.default_rng(args.seed)
    occasions, found = CASES[args.case](rng)
    if isinstance(occasions, Occasion):
        occasions = [occasions]
    for occasion in occasions:
        occasion.case = args.case
        occasion.seed = args.seed
    print(f"{args.case}: {found}")
    return occasions

def write(args):
    if args.mode == "trace" and not args.case:
        return write_trace(args)
    rng = np.random.default_rng(args.seed)
    if args.case:
        occasions = write_case(args)
    elif args.mode == "random":
        occasions = [random_occasion(args, rng) for _ in range(args.count)]
    elif args.mode == "alternate":
        occasions = list(alternate_occasions(args, rng))
    else:
        occasions = list(directed_occasions(args, rng))
    for index, occasion in enumerate(occasions):
        occasion.case = occasion.case or args.mode
        occasion.seed = args.seed
        if args.list:
            occasion.mode = MODE_LIST
        if args.modes:
            occasion.mode = MODE_LIST if args.modes[index % len(args.modes)] == "list" else MODE_FLIP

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
    parser.add_argument("--mode", choices=("random", "directed", "trace", "alternate"), default="random")
    parser.add_argument("--case", choices=sorted(CASES), help="one directed occasion instead of --mode")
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
    parser.add_argument("--list", action="store_true", help="decode every occasion in list mode")
    parser.add_argument("--modes", nargs="+", choices=("flip", "list"),
                        help="decoding modes of the occasions in turn, in place of --list")
    return parser


def main():
    write(parser().parse_args())


if __name__ == "__main__":
    main()
