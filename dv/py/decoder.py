import collections.abc
import functools

import numpy as np
from py3gpp.nrPolarDecode import nrPolarDecode
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

import channel
import nr_polar

LLR_MAX = 127
SIGN_SHIFT_16 = 15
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


# steps of the SC walk, in the order of visit
_F, _G, _LEAF, _KEEP_LEFT, _COMBINE, _ZERO = range(6)


class _Tree:
    def __init__(self, code, fixed):
        self.fixed = fixed
        self.n = code.n
        self.log_n = code.n.bit_length() - 1
        rate0 = [np.asarray(code.schedule, dtype=bool)]
        for _ in range(self.log_n):
            below = rate0[-1]
            rate0.append(below[0::2] & below[1::2])
        self.plan = []
        if not rate0[self.log_n][0]:
            self._walk(rate0, code.frozen, self.log_n, 0)

    def _walk(self, rate0, frozen, stage, index):
        # a Rate-0 child gives zero partial sums, and its leaves keep their zero LLRs and decisions
        for side in (0, 1):
            child = 2 * index + side
            if rate0[stage - 1][child]:
                self.plan.append((_ZERO, stage, side))
                continue
            self.plan.append((_G if side else _F, stage, 0))
            if stage == 1:
                self.plan.append((_LEAF, child, bool(frozen[child])))
            else:
                self._walk(rate0, frozen, stage - 1, child)
            self.plan.append((_COMBINE if side else _KEEP_LEFT, stage, 0))

    def decode(self, alpha, flip):
        batch = alpha.shape[0]
        dtype = alpha.dtype
        # 16-bit words hold every fixed-point value, since g saturates right after its sum
        if self.fixed and np.abs(alpha).max(initial=0) <= LLR_MAX:
            dtype = np.int16
        integer = np.issubdtype(dtype, np.integer)
        sign_shift = np.iinfo(dtype).bits - 1 if integer else 0

        # one row a bit position, so that every half of a node is a contiguous block
        llrs = [np.empty((1 << stage, batch), dtype=dtype) for stage in range(self.log_n + 1)]
        sums = [np.zeros((1 << stage, batch), dtype=np.uint8) for stage in range(self.log_n + 1)]
        spare = [(np.empty((1 << stage, batch), dtype=dtype), np.empty((1 << stage, batch), dtype=dtype))
                 for stage in range(self.log_n)]
        llrs[self.log_n][:] = alpha.T
        bits = np.zeros((self.n, batch), dtype=np.uint8)
        leaf = np.zeros((self.n, batch), dtype=alpha.dtype)
        flip = np.asarray(flip)
        flipped = set(flip.tolist())

        # masked ufuncs and np.where are slow, so signs are applied by arithmetic: for integers
        # (x ^ s) - s negates x where s = -1, and for floats a product with -1.0 is exact
        for op, stage, value in self.plan:
            if op == _F:
                half = 1 << (stage - 1)
                a = llrs[stage][:half]
                b = llrs[stage][half:]
                out = llrs[stage - 1]
                first, second = spare[stage - 1]
                np.abs(a, out=first)
                np.abs(b, out=second)
                np.minimum(first, second, out=out)
                if integer:
                    np.bitwise_xor(a, b, out=first)
                    np.right_shift(first, sign_shift, out=first)
                    np.bitwise_xor(out, first, out=out)
                    np.subtract(out, first, out=out)
                else:
                    negative = (a < 0) ^ (b < 0)
                    np.multiply(out, 1.0 - 2.0 * negative, out=out)
            elif op == _G:
                half = 1 << (stage - 1)
                a = llrs[stage][:half]
                b = llrs[stage][half:]
                out = llrs[stage - 1]
                first, second = spare[stage - 1]
                if integer:
                    np.subtract(0, sums[stage][:half], out=first, dtype=dtype, casting="unsafe")
                    np.bitwise_xor(a, first, out=second)
                    np.subtract(second, first, out=second)
                    np.add(b, second, out=out)
                else:
                    np.multiply(a, 1.0 - 2.0 * sums[stage][:half], out=second)
                    np.add(b, second, out=out)
                if self.fixed:
                    np.minimum(out, LLR_MAX, out=out)
                    np.maximum(out, -LLR_MAX, out=out)
            elif op == _LEAF:
                llr = llrs[0][0]
                leaf[stage] = llr
                if value:
                    sums[0][0] = 0
                else:
                    bit = llr < 0
                    if stage in flipped:
                        bit ^= flip == stage
                    sums[0][0] = bit
                    bits[stage] = bit
            elif op == _KEEP_LEFT:
                sums[stage][: 1 << (stage - 1)] = sums[stage - 1]
            elif op == _COMBINE:
                half = 1 << (stage - 1)
                sums[stage][half:] = sums[stage - 1]
                sums[stage][:half] ^= sums[stage - 1]
            else:
                half = 1 << (stage - 1)
                sums[stage][half * value : half * (value + 1)] = 0

        return np.ascontiguousarray(bits.T), np.ascontiguousarray(leaf.T)


@functools.lru_cache(maxsize=None)
def _crc_checks(a, level):
    # the column that each payload decision adds to the syndrome, 0 at a CRC decision, and the decision
    # index and CRC bit of every CRC decision in decision order
    code = nr_polar.dci_code(a, level)
    columns = nr_polar.crc_columns()
    weights = np.zeros(code.k, dtype=np.int64)
    checks = []
    for k, role in enumerate(code.roles):
        if role < code.a:
            weights[k] = columns[code.a + 23 - role]
        else:
            checks.append((k, int(role) - code.a))
    return weights, tuple(checks)


def crc_verdict(code, info_bits, rntis, enabled):
    batch = info_bits.shape[0]
    weights, checks = _crc_checks(code.a, code.level)
    # one RNTI table for the batch, or one a row
    rntis = np.broadcast_to(np.asarray(rntis, dtype=np.int64), (batch, len(enabled)))

    # syndrome at every decision, from the payload decisions before it
    syndromes = np.bitwise_xor.accumulate(info_bits * weights, axis=1) ^ nr_polar.crc_ones(code.a)
    mask = np.tile(np.asarray(enabled, dtype=bool), (batch, 1))
    stop = np.full(batch, code.k - 1)
    failed = np.zeros(batch, dtype=bool)

    for k, i in checks:
        parity = ((syndromes[:, k] >> i) & 1) ^ info_bits[:, k].astype(np.int64)
        if i < nr_polar.CRC_PLAIN:
            newly = ~failed & (parity == 1)
        else:
            rnti_bit = (rntis >> (15 - (i - nr_polar.CRC_PLAIN))) & 1
            mask &= (rnti_bit == parity[:, None]) | failed[:, None]
            newly = ~failed & ~mask.any(axis=1)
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


class _Decisions(collections.abc.Sequence):
    # the decisions of one attempt up to its stop bit, as (bit, value, information flag, magnitude), made
    # only when first read because most searches look at the stop alone
    def __init__(self, leaves, information, bits, leaf):
        self._arrays = (leaves, information, bits, leaf)
        self._items = None

    def __len__(self):
        return len(self._arrays[0])

    def __getitem__(self, index):
        if self._items is None:
            leaves, information, bits, leaf = self._arrays
            self._items = list(zip(leaves.tolist(), bits[leaves].tolist(), information.tolist(),
                                   np.abs(leaf[leaves]).astype(int).tolist()))
        return self._items[index]


@functools.lru_cache(maxsize=None)
def _decided_leaves(a, level):
    code = nr_polar.dci_code(a, level)
    leaves = np.flatnonzero(~code.schedule)
    return leaves, (~code.frozen[leaves]).astype(int)


def _trace_attempts(code, attempt, flips):
    leaves, information = _decided_leaves(code.a, code.level)
    stop_bits = code.info[attempt["stop"]]
    counts = np.searchsorted(leaves, stop_bits, side="right").tolist()
    masks = (attempt["mask"].astype(np.int64) << np.arange(attempt["mask"].shape[1])).sum(axis=1).tolist()
    passed = attempt["passed"].tolist()
    rnti_index = attempt["rnti_index"].tolist()
    return [{
        "flip_bit": flip,
        "decisions": _Decisions(leaves[:count], information[:count], attempt["bits"][row], attempt["leaf"][row]),
        "stop_bit": stop_bit,
        "passed": passed[row],
        "mask": masks[row],
        "rnti_index": rnti_index[row],
        "payload": attempt["payload"][row],
    } for row, (flip, stop_bit, count) in enumerate(zip(flips, stop_bits.tolist(), counts))]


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
        result["trace"] = [[entry] for entry in _trace_attempts(code, first, [-1] * batch)]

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
            for row, entry in zip(rows, _trace_attempts(code, retry, flip.tolist())):
                result["trace"][row].append(entry)

    result["payload"] = code.payload_from_bits(result["info_bits"])
    result["payload"][~result["found"]] = 0
    return result


def peer_decode(code, e_llr, rntis, enabled, paths=1):
    # nrPolarDecode takes the frozen set for N = 2^nmax without pre-freezing, and nrRateRecoverPolar
    # undoes repetition only, so py3gpp serves only N = 512 with repetition
    if code.n != 512 or code.mode != "repetition":
        raise ValueError("py3gpp decodes only N = 512 with repetition")
    rec = nrRateRecoverPolar(np.asarray(e_llr, dtype=np.float64), code.k, code.n, discardRepetition=False)
    c = nrPolarDecode(rec, code.k, code.e, paths, nmax=9, iil=True)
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


NUM_SLOTS = 8
SELECT_CYCLES = 2
SLOT_PE = NUM_PE // NUM_SLOTS
PM_MAX = (1 << 16) - 1
# reset value of the early-stop offset, and the value that turns the rule off
LIST_STOP_RESET = 32
LIST_STOP_OFF = (1 << 16) - 1


class _ListStop(Exception):
    pass


def _gather(values, parent):
    # row copy of slot parent[b, r] of block b into slot r, for any trailing shape
    batch, live = values.shape[:2]
    rows = (np.arange(batch)[:, None] * live + parent).ravel()
    return values.reshape(batch * live, *values.shape[2:])[rows].reshape(batch, parent.shape[1], *values.shape[2:])


class _ListTree:
    def __init__(self, code, fixed):
        self.code = code
        self.fixed = fixed
        self.log_n = code.n.bit_length() - 1
        self.rate0 = [np.asarray(code.schedule, dtype=bool)]
        for _ in range(self.log_n):
            below = self.rate0[-1]
            self.rate0.append(below[0::2] & below[1::2])
        self.last_leaf = int(code.info[-1])
        self.position = np.full(code.n, -1)
        self.position[code.info] = np.arange(code.k)
        # leaves of CRC bits 8 to 23, which the RNTI scrambles
        self.check = np.zeros(code.n, dtype=bool)
        self.check[code.info] = np.asarray(code.roles) - code.a >= nr_polar.CRC_PLAIN
        self.columns = np.asarray(nr_polar.crc_columns(), dtype=np.int64)

    def decode(self, alpha, rntis, enabled, trace=False, stop_offset=LIST_STOP_RESET, llr_scale=channel.LLR_SCALE):
        code = self.code
        batch = alpha.shape[0]
        # early stop at split b when no unflagged path has PM <= b + offset, in PM units of the 8-bit LLRs
        self.stop_offset = None if stop_offset >= LIST_STOP_OFF else stop_offset
        self.stop_unit = 1 if self.fixed else 1.0 / llr_scale
        rntis = np.broadcast_to(np.asarray(rntis, dtype=np.int64), (batch, len(enabled)))
        self.rnti_bits = [(rntis >> (nr_polar.RNTI_BITS - 1 - j)) & 1 for j in range(nr_polar.RNTI_BITS)]

        # every per-slot array has the live slots on axis 1
        dtype = np.int16 if self.fixed else np.float64
        self.alpha = [None] * (self.log_n + 1)
        self.alpha[self.log_n] = alpha.astype(dtype)[:, None, :]
        self.left = [None] * (self.log_n + 1)
        # slot moves of each stage entry since it was last copied, applied when it is next read
        self.alpha_moves = [None] * (self.log_n + 1)
        self.left_moves = [None] * (self.log_n + 1)
        self.pm = np.zeros((batch, 1), dtype=np.int64 if self.fixed else np.float64)
        self.flag = np.zeros((batch, 1), dtype=bool)
        self.syndrome = np.full((batch, 1), nr_polar.crc_ones(code.a), dtype=np.int64)
        self.mask = np.tile(np.asarray(enabled, dtype=bool), (batch, 1, 1))
        self.decisions = []
        self.reached = False

        self.done = np.zeros(batch, dtype=bool)
        self.stop_bit = np.full(batch, self.last_leaf)
        self.passed = np.zeros(batch, dtype=bool)
        self.rnti_index = np.zeros(batch, dtype=int)
        self.winner = np.zeros(batch, dtype=int)
        self.winner_mask = np.zeros((batch, len(enabled)), dtype=bool)
        self.info_bits = np.zeros((batch, code.k), dtype=np.uint8)
        self.trace = [] if trace else None

        try:
            self._visit(self.log_n, 0)
        except _ListStop:
            pass
        if not self.done.all():
            raise RuntimeError("list decoding ended before the last information or CRC bit")
        if self.fixed and self.pm.max() > PM_MAX:
            raise RuntimeError("a path metric passed 16 bits")
        return self

    def _read(self, memory, moves, stage):
        if moves[stage] is not None:
            memory[stage] = _gather(memory[stage], moves[stage])
            moves[stage] = None
        return memory[stage]

    def _step(self, stage, side):
        # signs by arithmetic as in the SC walk, for 16-bit words in fixed point
        parent = self._read(self.alpha, self.alpha_moves, stage)
        half = parent.shape[2] // 2
        a = parent[:, :, :half]
        b = parent[:, :, half:]
        if side == 0:
            out = np.minimum(np.abs(a), np.abs(b))
            if self.fixed:
                sign = (a ^ b) >> SIGN_SHIFT_16
                out ^= sign
                out -= sign
            else:
                out *= 1.0 - 2.0 * ((a < 0) ^ (b < 0))
            return out
        left = self._read(self.left, self.left_moves, stage)
        if not self.fixed:
            return b + a * (1.0 - 2.0 * left)
        sign = np.negative(left, dtype=np.int16)
        right = b + ((a ^ sign) - sign)
        np.minimum(right, LLR_MAX, out=right)
        np.maximum(right, -LLR_MAX, out=right)
        return right

    def _visit(self, stage, index):
        for side in (0, 1):
            child = 2 * index + side
            rate0 = self.rate0[stage - 1][child]
            if rate0 and not self.reached:
                beta = np.zeros((self.pm.shape[0], self.pm.shape[1], 1 << (stage - 1)), dtype=np.uint8)
            else:
                llr = self._step(stage, side)
                if rate0:
                    self.pm += np.maximum(-llr, 0).sum(axis=2, dtype=self.pm.dtype)
                    beta = np.zeros(llr.shape, dtype=np.uint8)
                elif stage == 1:
                    self.reached = True
                    beta = self._leaf(child, llr[:, :, 0])
                else:
                    self.alpha[stage - 1] = llr
                    self.alpha_moves[stage - 1] = None
                    beta = self._visit(stage - 1, child)
            if side == 0:
                self.left[stage] = beta
                self.left_moves[stage] = None
        right = beta
        return np.concatenate([self._read(self.left, self.left_moves, stage) ^ right, right], axis=2)

    def _leaf(self, leaf, llr):
        batch, live = llr.shape
        if self.code.frozen[leaf]:
            self.pm += np.maximum(-llr, 0)
            parent = np.broadcast_to(np.arange(live), (batch, live))
            bit = np.zeros((batch, live), dtype=np.uint8)
            self._record(leaf, llr, parent, bit)
            return bit[:, :, None]

        code = self.code
        position = self.position[leaf]
        role = int(code.roles[position])
        if self.check[leaf]:
            return self._check(leaf, llr, position, role - code.a)
        bit = np.array([0, 1], dtype=np.int64)

        # both children of every live slot, candidate 2p + d
        pm = self.pm[:, :, None] + np.stack([np.maximum(-llr, 0), np.maximum(llr, 0)], axis=2)
        syndrome = np.repeat(self.syndrome[:, :, None], 2, axis=2)
        mask = np.repeat(self.mask[:, :, None, :], 2, axis=2)
        if role < code.a:
            fail = np.zeros((batch, live, 2), dtype=bool)
            syndrome ^= bit * self.columns[code.a + 23 - role]
        else:
            fail = (((syndrome >> (role - code.a)) & 1) ^ bit) == 1
        flag = self.flag[:, :, None] | fail

        # rank by path metric, ties in candidate order, and rank r to slot r
        kept = min(NUM_SLOTS, 2 * live)
        pm = pm.reshape(batch, 2 * live)
        order = np.argsort(pm, axis=1, kind="stable")[:, :kept]
        parent = order // 2
        child_bit = (order % 2).astype(np.uint8)
        self.pm = np.take_along_axis(pm, order, axis=1)
        self.flag = np.take_along_axis(flag.reshape(batch, 2 * live), order, axis=1)
        self.syndrome = np.take_along_axis(syndrome.reshape(batch, 2 * live), order, axis=1)
        self.mask = _gather(mask.reshape(batch, 2 * live, -1), order)
        self.decisions.append((position, parent, child_bit))
        # stage LLRs and left partial sums follow their path; stale entries are rewritten before use
        for memory, moves, top in ((self.alpha, self.alpha_moves, self.log_n),
                                   (self.left, self.left_moves, self.log_n + 1)):
            for stage in range(1, top):
                if memory[stage] is None:
                    continue
                if moves[stage] is None:
                    if memory[stage].shape[1] == live:
                        moves[stage] = parent
                elif moves[stage].shape[1] == live:
                    moves[stage] = np.take_along_axis(moves[stage], parent, axis=1)
        self._record(leaf, llr, parent, child_bit)
        self._verdict(leaf)
        return child_bit[:, :, None]

    def _check(self, leaf, llr, position, crc):
        # an RNTI bit is checked in every slot at its hard decision, never chosen by a split, and the
        # slots keep their places and metrics
        batch, live = llr.shape
        bit = (llr < 0).astype(np.uint8)
        parity = ((self.syndrome >> crc) & 1) ^ bit
        rnti_bit = self.rnti_bits[crc - nr_polar.CRC_PLAIN]
        self.mask = self.mask & (rnti_bit[:, None, :] == parity[:, :, None])
        self.flag = self.flag | ~self.mask.any(axis=2)
        parent = np.broadcast_to(np.arange(live), (batch, live))
        self.decisions.append((position, parent, bit))
        self._record(leaf, llr, parent, bit)
        self._verdict(leaf)
        return bit[:, :, None]

    def _verdict(self, leaf):
        # no unflagged path within the early-stop bound, or the last information or CRC bit
        live_rows = ~self.done
        beaten = self.flag
        if self.stop_offset is not None:
            beaten = beaten | (self.pm > (leaf + self.stop_offset) * self.stop_unit)
        failed = live_rows & beaten.all(axis=1)
        self.stop_bit[failed] = leaf
        self.done |= failed
        if leaf == self.last_leaf:
            # penalties after the last split leave the slots out of metric order, so the winner is
            # searched for rather than taken as the lowest unflagged slot
            rows = np.flatnonzero(~self.done)
            winner = np.argmin(np.where(self.flag[rows], np.inf, self.pm[rows]), axis=1)
            self.passed[rows] = True
            self.stop_bit[rows] = leaf
            self.winner[rows] = winner
            self.winner_mask[rows] = self.mask[rows, winner]
            self.rnti_index[rows] = np.argmax(self.mask[rows, winner], axis=1)
            self.info_bits[rows] = self._path_bits(rows, winner)
            self.done[:] = True
        if self.done.all():
            raise _ListStop

    def _path_bits(self, rows, slot):
        # decisions of the path in slot, traced back through its parents
        bits = np.zeros((len(rows), self.code.k), dtype=np.uint8)
        for position, parent, child_bit in reversed(self.decisions):
            bits[:, position] = child_bit[rows, slot]
            slot = parent[rows, slot]
        return bits

    def _record(self, leaf, llr, parent, bit):
        if self.trace is None:
            return
        self.trace.append({
            "bit": leaf,
            "split": not self.code.frozen[leaf],
            "check": bool(self.check[leaf]),
            "live": ~self.done,
            "llr": llr.copy(),
            "parent": parent.copy(),
            "bit_value": bit.copy(),
            "pm": self.pm.copy(),
            "flag": self.flag.copy(),
        })


@functools.lru_cache(maxsize=None)
def _list_tree(a, level, fixed):
    return _ListTree(nr_polar.dci_code(a, level), fixed)


def _list_selections(trace, fixed, row):
    selections = []
    for entry in trace:
        if not entry["live"][row]:
            break
        pm = entry["pm"][row]
        selections.append({
            "bit": entry["bit"],
            "split": entry["split"],
            "check": entry["check"],
            "llr": (entry["llr"][row].astype(int) if fixed else entry["llr"][row]).tolist(),
            "parent": entry["parent"][row].tolist(),
            "bit_value": entry["bit_value"][row].tolist(),
            "pm": (pm.astype(int) if fixed else pm).tolist(),
            "flag": entry["flag"][row].astype(int).tolist(),
        })
    return selections


class _Rows(collections.abc.Sequence):
    # one value a block, made when first read
    def __init__(self, count, make):
        self._count = count
        self._make = make
        self._made = {}

    def __len__(self):
        return self._count

    def __getitem__(self, row):
        row = range(self._count)[row]
        if row not in self._made:
            self._made[row] = self._make(row)
        return self._made[row]


def scl(code, alpha, rntis, enabled, fixed, trace=False, stop_offset=LIST_STOP_RESET, llr_scale=channel.LLR_SCALE):
    # CA-SCL with eight paths by the list-mode rules, one attempt a block; the double-precision
    # model compares its metrics with the early-stop bound divided by the input steps per LLR unit
    tree = _list_tree(code.a, code.level, fixed)
    tree.decode(alpha, rntis, enabled, trace, stop_offset, llr_scale)
    result = {
        "found": tree.passed.copy(),
        "rnti_index": np.where(tree.passed, tree.rnti_index, 0),
        "attempts": np.ones(alpha.shape[0], dtype=int),
        "stop_bit": tree.stop_bit.copy(),
        "flip_bit": np.zeros(alpha.shape[0], dtype=int),
        "info_bits": tree.info_bits.copy(),
    }
    result["payload"] = code.payload_from_bits(result["info_bits"])
    result["payload"][~result["found"]] = 0
    if trace:
        result["selections"] = _Rows(alpha.shape[0], functools.partial(_list_selections, tree.trace, fixed))
        result["winner"] = np.where(tree.passed, tree.winner, 0)
        result["winner_mask"] = tree.winner_mask & tree.passed[:, None]
    tree.trace = None
    return result


def list_steps(schedule):
    # every step in visit order under the list-mode walk, with its cycles; a list leaf's step is
    # followed by its selection cycles
    n = len(schedule)
    log_n = n.bit_length() - 1
    rate0 = [np.asarray(schedule, dtype=bool)]
    for _ in range(log_n):
        rate0.append(rate0[-1][0::2] & rate0[-1][1::2])

    steps = []
    reached = False

    def visit(stage, index):
        nonlocal reached
        for side in (0, 1):
            child_stage = stage - 1
            child = 2 * index + side
            skip = rate0[child_stage][child]
            if skip and not reached:
                continue
            width = NUM_PE if not reached else SLOT_PE
            leaf = child_stage == 0 and not skip
            reached |= leaf
            steps.append({
                "stage": child_stage,
                "index": child,
                "cycles": -(-(1 << child_stage) // width),
                "rate0": bool(skip),
                "select": SELECT_CYCLES if leaf else 0,
            })
            if not skip and child_stage > 0:
                visit(child_stage, child)

    visit(log_n, 0)
    return steps


def list_schedule_cycles(schedule):
    # q of every list leaf, from the first step cycle to its second selection cycle
    cycles = np.full(len(schedule), -1)
    elapsed = 0
    for step in list_steps(schedule):
        elapsed += step["cycles"] + step["select"]
        if step["select"]:
            cycles[step["index"]] = elapsed
    return cycles


@functools.lru_cache(maxsize=None)
def list_cycles(n, k):
    code = _code_of(n, k)
    cycles = list_schedule_cycles(code.schedule)
    cycles.flags.writeable = False
    return cycles


@functools.lru_cache(maxsize=None)
def _code_of(n, k):
    # the schedule mask depends on N and K only, so any valid level with this N stands for all of them
    for level in nr_polar.LEVELS:
        code = nr_polar.dci_code(k - nr_polar.CRC_LEN, level)
        if code.valid and code.n == n:
            return code
    raise ValueError(f"no code with N = {n} and K = {k}")


def list_length(code, stop_bit):
    q = list_cycles(code.n, code.k)[stop_bit]
    if np.any(q < 0):
        raise ValueError("a list attempt stops only at a leaf outside the schedule mask")
    return SETUP_CYCLES + q + DRAIN_CYCLES


def list_full_length(code):
    return list_length(code, int(np.flatnonzero(~code.schedule)[-1]))
