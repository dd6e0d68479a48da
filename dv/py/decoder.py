import functools

import numpy as np
from py3gpp.nrPolarDecode import nrPolarDecode
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar

import channel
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
        self.pm = np.zeros((batch, 1), dtype=np.int64 if self.fixed else np.float64)
        self.flag = np.zeros((batch, 1), dtype=bool)
        self.syndrome = np.full((batch, 1), nr_polar.crc_ones(code.a), dtype=np.int64)
        self.mask = np.tile(np.asarray(enabled, dtype=bool), (batch, 1, 1))
        self.bits = np.zeros((batch, 1, code.k), dtype=np.uint8)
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

    def _step(self, stage, side):
        parent = self.alpha[stage]
        half = parent.shape[2] // 2
        a = parent[:, :, :half]
        b = parent[:, :, half:]
        if side == 0:
            magnitude = np.minimum(np.abs(a), np.abs(b))
            return np.where((a < 0) ^ (b < 0), -magnitude, magnitude)
        right = np.where(self.left[stage] == 1, b - a, b + a)
        if self.fixed:
            np.clip(right, -LLR_MAX, LLR_MAX, out=right)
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
                    beta = self._visit(stage - 1, child)
            if side == 0:
                self.left[stage] = beta
        right = beta
        return np.concatenate([self.left[stage] ^ right, right], axis=2)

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
        bit = np.array([0, 1], dtype=np.int64)

        # both children of every live slot, candidate 2p + d
        pm = self.pm[:, :, None] + np.stack([np.maximum(-llr, 0), np.maximum(llr, 0)], axis=2)
        syndrome = np.repeat(self.syndrome[:, :, None], 2, axis=2)
        mask = np.repeat(self.mask[:, :, None, :], 2, axis=2)
        if role < code.a:
            fail = np.zeros((batch, live, 2), dtype=bool)
            syndrome ^= bit * self.columns[code.a + 23 - role]
        else:
            crc = role - code.a
            parity = ((syndrome >> crc) & 1) ^ bit
            if crc < nr_polar.CRC_PLAIN:
                fail = parity == 1
            else:
                rnti_bit = self.rnti_bits[crc - nr_polar.CRC_PLAIN]
                mask &= rnti_bit[:, None, None, :] == parity[:, :, :, None]
                fail = ~mask.any(axis=3)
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
        self.bits = _gather(self.bits, parent)
        self.bits[:, :, position] = child_bit
        # stage LLRs and left partial sums follow their path; stale entries are rewritten before use
        for memory, top in ((self.alpha, self.log_n), (self.left, self.log_n + 1)):
            for stage in range(1, top):
                if memory[stage] is not None and memory[stage].shape[1] == live:
                    memory[stage] = _gather(memory[stage], parent)
        self._record(leaf, llr, parent, child_bit)

        # no unflagged path within the early-stop bound, or the last information or CRC bit
        live_rows = ~self.done
        beaten = self.flag
        if self.stop_offset is not None:
            beaten = beaten | (self.pm > (leaf + self.stop_offset) * self.stop_unit)
        failed = live_rows & beaten.all(axis=1)
        self.stop_bit[failed] = leaf
        self.done |= failed
        if leaf == self.last_leaf:
            rows = np.flatnonzero(~self.done)
            winner = np.argmin(self.flag[rows], axis=1)
            self.passed[rows] = True
            self.stop_bit[rows] = leaf
            self.winner[rows] = winner
            self.winner_mask[rows] = self.mask[rows, winner]
            self.rnti_index[rows] = np.argmax(self.mask[rows, winner], axis=1)
            self.info_bits[rows] = self.bits[rows, winner]
            self.done[:] = True
        if self.done.all():
            raise _ListStop
        return child_bit[:, :, None]

    def _record(self, leaf, llr, parent, bit):
        if self.trace is None:
            return
        self.trace.append({
            "bit": leaf,
            "split": not self.code.frozen[leaf],
            "rows": np.flatnonzero(~self.done),
            "llr": llr.copy(),
            "parent": parent.copy(),
            "bit_value": bit.copy(),
            "pm": self.pm.copy(),
            "flag": self.flag.copy(),
        })


@functools.lru_cache(maxsize=None)
def _list_tree(a, level, fixed):
    return _ListTree(nr_polar.dci_code(a, level), fixed)


def _list_selections(tree, row):
    selections = []
    for entry in tree.trace:
        if not np.isin(row, entry["rows"]):
            break
        pm = entry["pm"][row]
        selections.append({
            "bit": entry["bit"],
            "split": entry["split"],
            "llr": (entry["llr"][row].astype(int) if tree.fixed else entry["llr"][row]).tolist(),
            "parent": entry["parent"][row].tolist(),
            "bit_value": entry["bit_value"][row].tolist(),
            "pm": (pm.astype(int) if tree.fixed else pm).tolist(),
            "flag": entry["flag"][row].astype(int).tolist(),
        })
    return selections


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
        result["selections"] = [_list_selections(tree, row) for row in range(alpha.shape[0])]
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
