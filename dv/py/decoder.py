import functools

import numpy as np
from py3gpp.nrPolarDecode import nrPolarDecode
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

import nr_polar

LLR_MAX = 127
# shortened bits are known zeros; a large finite value keeps b - a defined where infinity would not
SHORTENED_FLOAT = 1.0e4
SETUP_CYCLES = 1
DRAIN_CYCLES = 1
NUM_PE = 64
PAIR_STAGE_MAX = 5


def channel_llrs(code, e_llr, fixed):
    e_llr = np.atleast_2d(e_llr)
    batch = e_llr.shape[0]
    dtype = np.int32 if fixed else np.float64
    y = np.zeros((batch, code.n), dtype=dtype)
    if code.mode == "repetition":
        for start in range(0, code.e, code.n):
            chunk = e_llr[:, start : start + code.n]
            y[:, : chunk.shape[1]] += chunk
        # at most four inputs of magnitude 32 meet, so one clip equals saturating every addition
        if fixed:
            np.clip(y, -LLR_MAX, LLR_MAX, out=y)
    elif code.mode == "puncturing":
        y[:, code.n - code.e :] = e_llr
    else:
        y[:, : code.e] = e_llr
        y[:, code.e :] = LLR_MAX if fixed else SHORTENED_FLOAT
    return y


def rate_recover(code, e_llr, fixed):
    y = channel_llrs(code, e_llr, fixed)
    alpha = np.empty_like(y)
    alpha[:, code.subblock] = y
    return alpha


class _Tree:
    def __init__(self, code, fixed):
        self.frozen = code.frozen
        self.fixed = fixed
        self.log_n = code.n.bit_length() - 1
        self.rate0 = [code.schedule]
        for _ in range(self.log_n):
            below = self.rate0[-1]
            self.rate0.append(below[0::2] & below[1::2])

    def decode(self, alpha, flip):
        batch = alpha.shape[0]
        self.flip = flip
        self.bits = np.zeros((batch, alpha.shape[1]), dtype=np.uint8)
        self.leaf = np.zeros(alpha.shape, dtype=alpha.dtype)
        self._visit(alpha, self.log_n, 0)
        return self.bits, self.leaf

    def _visit(self, alpha, stage, index):
        if self.rate0[stage][index]:
            return np.zeros(alpha.shape, dtype=np.uint8)

        if stage == 0:
            llr = alpha[:, 0]
            self.leaf[:, index] = llr
            if self.frozen[index]:
                bit = np.zeros(llr.shape, dtype=np.uint8)
            else:
                bit = (llr < 0).astype(np.uint8) ^ (self.flip == index)
            self.bits[:, index] = bit
            return bit[:, None]

        half = alpha.shape[1] // 2
        a = alpha[:, :half]
        b = alpha[:, half:]

        magnitude = np.minimum(np.abs(a), np.abs(b))
        left = np.where((a < 0) ^ (b < 0), -magnitude, magnitude)
        beta_left = self._visit(left, stage - 1, 2 * index)

        right = np.where(beta_left == 1, b - a, b + a)
        if self.fixed:
            np.clip(right, -LLR_MAX, LLR_MAX, out=right)
        beta_right = self._visit(right, stage - 1, 2 * index + 1)

        return np.concatenate([beta_left ^ beta_right, beta_right], axis=1)


def crc_verdict(code, info_bits, rntis, enabled):
    batch = info_bits.shape[0]
    columns = nr_polar.crc_columns()
    # one RNTI table for the batch, or one a row
    rntis = np.broadcast_to(np.asarray(rntis, dtype=np.int64), (batch, len(enabled)))

    syndrome = np.full(batch, nr_polar.crc_ones(code.a), dtype=np.int64)
    mask = np.tile(np.asarray(enabled, dtype=bool), (batch, 1))
    stop = np.full(batch, code.k - 1)
    failed = np.zeros(batch, dtype=bool)

    for k, role in enumerate(code.roles):
        bit = info_bits[:, k].astype(np.int64)
        if role < code.a:
            syndrome ^= bit * columns[code.a + 23 - role]
            continue

        i = role - code.a
        parity = ((syndrome >> i) & 1) ^ bit
        if i < nr_polar.CRC_PLAIN:
            newly = ~failed & (parity == 1)
        else:
            rnti_bit = (rntis >> (15 - (i - nr_polar.CRC_PLAIN))) & 1
            live = ~failed
            mask[live] &= rnti_bit[live] == parity[live, None]
            newly = live & ~mask.any(axis=1)
        stop[newly] = k
        failed |= newly

    passed = ~failed
    rnti_index = np.where(passed, np.argmax(mask, axis=1), 0)
    return stop, passed, rnti_index, mask


@functools.lru_cache(maxsize=None)
def _tree(a, level, fixed):
    return _Tree(nr_polar.dci_code(a, level), fixed)


def first_decisions(code, alpha, fixed):
    return _tree(code.a, code.level, fixed).decode(alpha, np.full(alpha.shape[0], -1))


def _attempt(code, tree, alpha, flip, rntis, enabled):
    bits, leaf = tree.decode(alpha, flip)
    info_bits = bits[:, code.info]
    stop, passed, rnti_index, mask = crc_verdict(code, info_bits, rntis, enabled)
    decided = np.arange(code.k)[None, :] <= stop[:, None]
    return {
        "bits": bits,
        "leaf": leaf,
        "info_bits": info_bits,
        "stop": stop,
        "passed": passed,
        "rnti_index": rnti_index,
        "mask": mask,
        "payload": code.payload_from_bits(info_bits * decided),
    }


def _trace_attempt(code, attempt, row, flip):
    stop_bit = int(code.info[attempt["stop"][row]])
    leaves = np.flatnonzero(~code.schedule)
    leaves = leaves[leaves <= stop_bit]
    magnitude = np.abs(attempt["leaf"][row, leaves]).astype(int)
    return {
        "flip_bit": flip,
        "decisions": list(zip(leaves.tolist(), attempt["bits"][row, leaves].tolist(),
                              (~code.frozen[leaves]).astype(int).tolist(), magnitude.tolist())),
        "stop_bit": stop_bit,
        "passed": bool(attempt["passed"][row]),
        "mask": sum(1 << r for r, on in enumerate(attempt["mask"][row]) if on),
        "rnti_index": int(attempt["rnti_index"][row]),
        "payload": attempt["payload"][row],
    }


def sc_flip(code, alpha, rntis, enabled, retries, fixed, trace=False):
    tree = _tree(code.a, code.level, fixed)
    batch = alpha.shape[0]

    first = _attempt(code, tree, alpha, np.full(batch, -1), rntis, enabled)
    stop = first["stop"]
    result = {
        "found": first["passed"].copy(),
        "rnti_index": first["rnti_index"].copy(),
        "attempts": np.ones(batch, dtype=int),
        "stop_bit": code.info[stop],
        "flip_bit": np.zeros(batch, dtype=int),
        "info_bits": first["info_bits"].copy(),
    }

    # flip list of the first attempt, earlier decision first on equal magnitude
    magnitude = np.abs(first["leaf"][:, code.info]).astype(np.float64)
    magnitude[np.arange(code.k)[None, :] > stop[:, None]] = np.inf
    order = np.argsort(magnitude, axis=1, kind="stable")[:, :retries]
    listed = np.take_along_axis(magnitude, order, axis=1) < np.inf
    result["list_bits"] = [code.info[order[b, listed[b]]] for b in range(batch)]
    result["list_magnitudes"] = [magnitude[b, order[b, listed[b]]].astype(int) for b in range(batch)]
    if trace:
        result["trace"] = [[_trace_attempt(code, first, b, -1)] for b in range(batch)]

    for r in range(retries):
        rows = np.flatnonzero(~result["found"] & listed[:, r])
        if rows.size == 0:
            break
        flip = code.info[order[rows, r]]
        retry_rntis = np.asarray(rntis)[rows] if np.ndim(rntis) == 2 else rntis
        retry = _attempt(code, tree, alpha[rows], flip, retry_rntis, enabled)

        result["found"][rows] = retry["passed"]
        result["rnti_index"][rows] = retry["rnti_index"]
        result["attempts"][rows] = r + 2
        result["stop_bit"][rows] = code.info[retry["stop"]]
        result["flip_bit"][rows] = flip
        result["info_bits"][rows] = retry["info_bits"]
        if trace:
            for position, row in enumerate(rows):
                result["trace"][row].append(_trace_attempt(code, retry, position, int(flip[position])))

    result["payload"] = code.payload_from_bits(result["info_bits"])
    result["payload"][~result["found"]] = 0
    return result


def peer_decode(code, e_llr, rntis, enabled):
    # nrPolarDecode takes the frozen set for N = 2^nmax without pre-freezing, and nrRateRecoverPolar
    # undoes repetition only, so py3gpp serves only N = 512 with repetition
    if code.n != 512 or code.mode != "repetition":
        raise ValueError("py3gpp decodes only N = 512 with repetition")
    rec = nrRateRecoverPolar(np.asarray(e_llr, dtype=np.float64), code.k, code.n, discardRepetition=False)
    c = nrPolarDecode(rec, code.k, code.e, 1, nmax=9, iil=True)
    payload = c[: code.a].astype(np.uint8)
    received = c[code.a :]
    expected = nr_polar.crc_attach(payload, 0)[code.a :]
    syndrome = received ^ expected
    if syndrome[: nr_polar.CRC_PLAIN].any():
        return False, 0, payload
    rnti = int("".join(str(int(bit)) for bit in syndrome[nr_polar.CRC_PLAIN :]), 2)
    for index, (value, on) in enumerate(zip(rntis, enabled)):
        if on and value == rnti:
            return True, index, payload
    return False, 0, payload


def schedule_steps(schedule, pairs=True):
    # every step in visit order, with the stage and index of the node it enters, its own cycles, and
    # whether it is absorbed into the step into its parent
    n = len(schedule)
    log_n = n.bit_length() - 1
    rate0 = [np.asarray(schedule, dtype=bool)]
    rate1 = [~rate0[0]]
    for _ in range(log_n):
        rate0.append(rate0[-1][0::2] & rate0[-1][1::2])
        rate1.append(rate1[-1][0::2] & rate1[-1][1::2])

    steps = []

    def visit(stage, index, absorbed):
        if stage == 0:
            return
        pair_node = pairs and stage <= PAIR_STAGE_MAX and stage < log_n and not rate1[stage][index]
        children = [(stage - 1, 2 * index + side) for side in (0, 1)]
        live = [child for child in children if not rate0[child[0]][child[1]]]
        for position, (child_stage, child_index) in enumerate(live):
            take = pair_node and position == 0 and not absorbed
            steps.append({
                "stage": child_stage,
                "index": child_index,
                "cycles": 0 if take else -(-(1 << child_stage) // NUM_PE),
                "absorbed": take,
                "live_children": len(live),
                "rate1": bool(rate1[child_stage][child_index]),
            })
            visit(child_stage, child_index, take)

    visit(log_n, 0, False)
    return steps


def schedule_cycles(schedule, pairs=True):
    cycles = np.full(len(schedule), -1)
    elapsed = 0
    for step in schedule_steps(schedule, pairs):
        elapsed += step["cycles"]
        if step["stage"] == 0:
            cycles[step["index"]] = elapsed
    return cycles


def paired_leaves(schedule):
    # leaves decided in the cycles of the step into their parent
    paired = np.zeros(len(schedule), dtype=bool)
    for step in schedule_steps(schedule):
        if step["stage"] == 0 and step["absorbed"]:
            paired[step["index"]] = True
    return paired


@functools.lru_cache(maxsize=None)
def decision_cycles(a, level, pairs=True):
    return schedule_cycles(nr_polar.dci_code(a, level).schedule, pairs)


def attempt_length(code, stop_bit, pairs=True):
    return SETUP_CYCLES + decision_cycles(code.a, code.level, pairs)[stop_bit] + DRAIN_CYCLES


def full_length(code, pairs=True):
    return attempt_length(code, code.info[-1], pairs)
