import numpy as np

LLR_IN_MIN = -32
LLR_IN_MAX = 31

# two fractional bits, so the 6-bit input spans +/-8 LLR units, which covers the operating range of
# every aggregation level with little clipping and few zeros
LLR_SCALE = 4.0


def qpsk_modulate(bits):
    # unit symbol energy, mapping of TS 38.211 clause 5.1.3
    bits = np.asarray(bits)
    pairs = 1.0 - 2.0 * bits.reshape(*bits.shape[:-1], -1, 2)
    return (pairs[..., 0] + 1j * pairs[..., 1]) / np.sqrt(2.0)


def awgn(symbols, esn0_db, rng):
    n0 = 10.0 ** (-esn0_db / 10.0)
    noise = rng.normal(scale=np.sqrt(n0 / 2.0), size=symbols.shape + (2,))
    return symbols + noise[..., 0] + 1j * noise[..., 1], n0


def qpsk_llr(received, n0):
    scale = 2.0 * np.sqrt(2.0) / n0
    llr = np.stack([received.real, received.imag], axis=-1) * scale
    return llr.reshape(*received.shape[:-1], -1)


def quantize(llr, scale=LLR_SCALE):
    return np.clip(np.floor(llr * scale + 0.5), LLR_IN_MIN, LLR_IN_MAX).astype(np.int32)


def transmit(bits, esn0_db, rng):
    received, n0 = awgn(qpsk_modulate(bits), esn0_db, rng)
    return qpsk_llr(received, n0)


def noise_only(shape, esn0_db, rng):
    # llrs of a receiver tuned to this es/n0 when nothing was sent
    received, n0 = awgn(np.zeros(shape[:-1] + (shape[-1] // 2,), dtype=complex), esn0_db, rng)
    return qpsk_llr(received, n0)
