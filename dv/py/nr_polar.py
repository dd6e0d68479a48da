import functools
import importlib

import numpy as np
from py3gpp.helper import frozen_pos_table, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode

K_MAX = 164
CRC_LEN = 24
CRC_PLAIN = 8
RNTI_BITS = 16
CCE_LLRS = 108
N_MIN_LOG = 5
N_MAX_LOG = 9
CRC24C_POLY = (1 << 24) | 0xB2B117
LEVELS = (1, 2, 4, 8, 16)
MAX_RETRIES = 8

RELIABILITY = np.asarray(frozen_pos_table, dtype=int)
_rate_match = importlib.import_module("py3gpp.nrRateMatchPolar")


def mother_length(k, e):
    log_e = int(np.ceil(np.log2(e)))
    if 8 * e <= 9 * 2 ** (log_e - 1) and 16 * k < 9 * e:
        n1 = log_e - 1
    else:
        n1 = log_e
    n2 = int(np.ceil(np.log2(8 * k)))
    return 2 ** max(min(n1, n2, N_MAX_LOG), N_MIN_LOG)


def rate_match_mode(k, e, n):
    if e >= n:
        return "repetition"
    if 16 * k <= 7 * e:
        return "puncturing"
    return "shortening"


@functools.lru_cache(maxsize=None)
def subblock_indices(n):
    return np.asarray(_rate_match.subblock_interleaving(np.arange(n)), dtype=int)


@functools.lru_cache(maxsize=None)
def frozen_mask(k, e, n):
    order = RELIABILITY[RELIABILITY < n]
    jn = subblock_indices(n)
    pre = np.zeros(n, dtype=bool)
    mode = rate_match_mode(k, e, n)
    if mode == "puncturing":
        pre[jn[: n - e]] = True
        if 4 * e >= 3 * n:
            pre[: -(-(6 * n - 4 * e) // 8)] = True
        else:
            pre[: -(-(9 * n - 4 * e) // 16)] = True
    elif mode == "shortening":
        pre[jn[e:]] = True

    available = order[~pre[order]]
    if len(available) < k:
        return None
    frozen = np.ones(n, dtype=bool)
    frozen[available[-k:]] = False
    frozen.flags.writeable = False
    return frozen


@functools.lru_cache(maxsize=None)
def schedule_mask(k, e, n):
    if n < 512:
        return frozen_mask(k, e, n)
    punctured = frozen_mask(k, 4 * CCE_LLRS, n)
    repeated = frozen_mask(k, 8 * CCE_LLRS, n)
    mask = punctured & repeated
    mask.flags.writeable = False
    return mask


@functools.lru_cache(maxsize=None)
def dci_interleaver(k):
    return np.asarray(polar_precode_interleave(k), dtype=int)


@functools.lru_cache(maxsize=None)
def crc_columns():
    columns = []
    for m in range(K_MAX + CRC_LEN):
        remainder = 1 << m
        for bit in range(m, CRC_LEN - 1, -1):
            if (remainder >> bit) & 1:
                remainder ^= CRC24C_POLY << (bit - CRC_LEN)
        columns.append(int(f"{remainder:024b}"[::-1], 2))
    return tuple(columns)


@functools.lru_cache(maxsize=None)
def crc_ones(a):
    columns = crc_columns()
    value = 0
    for m in range(CRC_LEN):
        value ^= columns[a + 47 - m]
    return value


def crc_attach(payload, rnti):
    a = len(payload)
    prefixed = np.concatenate([np.ones(CRC_LEN, dtype=int), np.asarray(payload, dtype=int)])
    coded = nrCRCEncode(prefixed, "24C", mask=int(rnti))[:, 0]
    return coded[CRC_LEN:].astype(np.uint8)


def polar_transform(u):
    x = np.array(u, dtype=np.uint8)
    n = x.shape[-1]
    half = 1
    while half < n:
        x = x.reshape(*x.shape[:-1], n // (2 * half), 2, half)
        x[..., 0, :] ^= x[..., 1, :]
        x = x.reshape(*x.shape[:-3], n)
        half *= 2
    return x


class DciCode:
    def __init__(self, a, level):
        self.a = a
        self.level = level
        self.k = a + CRC_LEN
        self.e = CCE_LLRS * level
        self.n = mother_length(self.k, self.e)
        self.mode = rate_match_mode(self.k, self.e, self.n)
        self.frozen = frozen_mask(self.k, self.e, self.n)
        self.valid = level in LEVELS and self.frozen is not None
        if not self.valid:
            return
        self.schedule = schedule_mask(self.k, self.e, self.n)
        self.info = np.flatnonzero(~self.frozen)
        self.roles = dci_interleaver(self.k)
        self.subblock = subblock_indices(self.n)

    # py3gpp 0.6.0 encodes with N = 2^nmax and no pre-frozen bits and rate-matches by repetition only,
    # so u, the transform and the bit selection are built here
    def encode(self, payload, rnti):
        c = crc_attach(payload, rnti)
        u = np.zeros(self.n, dtype=np.uint8)
        u[self.info] = c[self.roles]
        return self.rate_match(polar_transform(u))

    def rate_match(self, d):
        y = d[self.subblock]
        if self.mode == "repetition":
            return y[np.arange(self.e) % self.n]
        if self.mode == "puncturing":
            return y[self.n - self.e :]
        return y[: self.e]

    def payload_from_bits(self, info_bits):
        c = np.zeros(info_bits.shape[:-1] + (self.k,), dtype=np.uint8)
        c[..., self.roles] = info_bits
        return c[..., : self.a]


@functools.lru_cache(maxsize=None)
def dci_code(a, level):
    return DciCode(a, level)
