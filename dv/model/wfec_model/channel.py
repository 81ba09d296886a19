import numpy as np

LLR_MAX = 31
LLR_SCALE = 4.0


def sigma_for(ebn0_db, rate):
    return np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def awgn_llr(bits, ebn0_db, rate, rng):
    sigma = sigma_for(ebn0_db, rate)
    y = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    y = y + sigma * rng.standard_normal(y.shape)
    return 2.0 * y / sigma ** 2


def quantize(llr, scale=LLR_SCALE):
    return np.rint(np.clip(scale * llr, -LLR_MAX, LLR_MAX)).astype(np.int64)
