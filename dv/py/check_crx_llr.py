#!/usr/bin/env python3
# Demapper LLR formulas against a direct max-log over the four levels

import sys
from fractions import Fraction

import numpy as np

L = 32
LEVELS = np.array([-3 * L, -L, L, 3 * L], dtype=np.int64)
# Gray labels of the microarchitecture conventions: sign bit 0 for positive, amplitude bit 0 inner
SIGN_BIT = np.array([1, 1, 0, 0])
AMP_BIT = np.array([1, 0, 0, 1])
VALUES = np.arange(-511, 512, dtype=np.int64)
LLR_MAX = 15
MAGNITUDE_CAP = 31
F_SIGN_MAX = 958
F_AMP_MAX = 447
SCALE_MAX = 129540
GAIN_MAX = 255
PRIOR_MAX = 15

# Noise estimates, gains and priors of the grid
NOISE = [0, 1, 2, 3, 5, 7, 8, 33, 63, 64, 65, 100, 127, 128, 129, 255, 256, 300, 511, 512, 513, 700,
         1000, 1023, 1024, 2047, 2048, 3000, 4095, 4096, 10000, 20000, 32767, 32768, 50000, 65535]
GAINS = [1, 2, 8, 15, 16, 17, 32, 64, 100, 128, 200, 255]
PRIORS = [0, 1, 4, 7, 15]

# The chapter's accuracy of the reciprocal, with room for the rounding of q and M
RELATIVE = 0.011
ABSOLUTE = 1.0


def direct_max_log(values, labels):
    """D1 - D0 per value: squared distance to the nearest level with bit 1 minus that with bit 0."""
    distance = (values[:, None] - LEVELS[None, :]) ** 2
    d0 = np.where(labels[None, :] == 0, distance, np.iinfo(np.int64).max).min(axis=1)
    d1 = np.where(labels[None, :] == 1, distance, np.iinfo(np.int64).max).min(axis=1)
    return d1 - d0


def closed_forms(values):
    """The demapper chapter's closed forms f_s and f_a (section LLR arithmetic)."""
    magnitude = np.abs(values)
    f_sign = np.where(magnitude <= 2 * L, values, 2 * values - 2 * L * np.sign(values))
    f_amp = 2 * L - magnitude
    return f_sign, f_amp


def reciprocal(noise):
    """T[j] and p of the demapper chapter, section Reciprocal table."""
    clipped = max(noise, 1)
    p = clipped.bit_length() - 1
    j = (clipped * 64) // (1 << p) - 64
    divisor = 129 + 2 * j
    table = (2 * 65536 + divisor) // (2 * divisor)
    return table, p, j


def fixed_llr(f, noise, gain, prior):
    """Steps 1 to 4 of the demapper chapter, section LLR arithmetic, for one array of f."""
    table, p, _ = reciprocal(noise)
    scale = gain * table
    shift = p + 5
    q = (np.abs(f) * scale) >> shift
    magnitude = np.minimum(MAGNITUDE_CAP, (q + 1) >> 1)
    v = np.where(f >= 0, magnitude, -magnitude)
    return np.clip(v, -LLR_MAX, LLR_MAX), np.clip(v + prior, -LLR_MAX, LLR_MAX), np.abs(f) * scale


def check_closed_forms():
    errors = []
    f_sign, f_amp = closed_forms(VALUES)
    for name, f, labels in (("sign", f_sign, SIGN_BIT), ("amplitude", f_amp, AMP_BIT)):
        direct = direct_max_log(VALUES, labels)
        wrong = np.flatnonzero(direct != 4 * L * f)
        if wrong.size:
            r = VALUES[wrong[0]]
            errors.append(f"{name} bit: 4L f differs from the direct max-log at {wrong.size} values, "
                          f"first r = {r}")
        else:
            print(f"{name} bit: 4L f equals the direct max-log for every r in -511..511", flush=True)
    if np.abs(f_sign).max() != F_SIGN_MAX or np.abs(f_amp).max() != F_AMP_MAX:
        errors.append(f"|f_s| reaches {np.abs(f_sign).max()} and |f_a| {np.abs(f_amp).max()}, "
                      f"the chapter states {F_SIGN_MAX} and {F_AMP_MAX}")
    largest_scale = GAIN_MAX * max(reciprocal(n)[0] for n in range(1, 65536))
    if largest_scale != SCALE_MAX:
        errors.append(f"the largest scale is {largest_scale}, the chapter states {SCALE_MAX}")
    tables = [reciprocal(n)[0] for n in range(1, 65536)]
    if min(tables) < 257 or max(tables) > 508 or max(tables) >= 512:
        errors.append(f"reciprocal entries span {min(tables)}..{max(tables)}, not 257..508 in 9 bits")
    return errors


def check_reciprocal_accuracy():
    """T[j] / 2^(p+2) against 128 / N' over every estimate."""
    worst = 0.0
    for noise in range(1, 65536):
        table, p, _ = reciprocal(noise)
        error = abs(Fraction(table, 1 << (p + 2)) / Fraction(128, noise) - 1)
        worst = max(worst, float(error))
    print(f"reciprocal: T[j] / 2^(p+2) is within {100 * worst:.3f}% of 128 / N for N = 1..65535", flush=True)
    return [] if worst <= 0.01 else [f"the reciprocal is off by {100 * worst:.3f}%, more than the chapter's 1%"]


def check_fixed_point():
    errors = []
    count = 0
    f_sign, f_amp = closed_forms(VALUES)
    direct = {"sign": direct_max_log(VALUES, SIGN_BIT), "amplitude": direct_max_log(VALUES, AMP_BIT)}
    for noise in NOISE:
        for gain in GAINS:
            for prior in PRIORS:
                for name, f in (("sign", f_sign), ("amplitude", f_amp)):
                    sign_llr, amp_llr, _ = fixed_llr(f, noise, gain, prior)
                    llr = sign_llr if name == "sign" else amp_llr
                    offset = 0 if name == "sign" else prior
                    # Natural LLR (D1 - D0) / N at one LSB per unit, times LLR_GAIN / 16
                    ideal = direct[name] * gain / 16.0 / max(noise, 1)
                    bound = ABSOLUTE + RELATIVE * np.minimum(np.abs(ideal), LLR_MAX + 1)
                    want = np.clip(ideal + offset, -LLR_MAX, LLR_MAX)
                    far = np.abs(llr - want) > bound
                    if far.any():
                        k = np.flatnonzero(far)[0]
                        errors.append(f"{name} bit, N {noise}, gain {gain}, prior {prior}, r {VALUES[k]}: "
                                      f"LLR {llr[k]}, max-log {want[k]:.3f}")
                    if np.abs(llr).max() > LLR_MAX:
                        errors.append(f"{name} bit, N {noise}, gain {gain}: an LLR leaves -15..15")
                    # The sign of the sign-bit LLR never contradicts the max-log decision
                    if name == "sign" and np.any(llr * np.sign(ideal) < 0):
                        errors.append(f"sign bit, N {noise}, gain {gain}: an LLR has the wrong sign")
                    # Far beyond the range both saturate exactly
                    beyond = np.abs(ideal) > (LLR_MAX + PRIOR_MAX + 2) * (1 + RELATIVE) + ABSOLUTE
                    if np.any(llr[beyond] != np.sign(ideal[beyond]) * LLR_MAX):
                        errors.append(f"{name} bit, N {noise}, gain {gain}, prior {prior}: no saturation")
                    count += VALUES.size
    if not errors:
        print(f"fixed point: {count} LLRs within {ABSOLUTE} + {100 * RELATIVE:.1f}% of the scaled max-log, "
              f"saturated beyond it", flush=True)
    return errors


def check_magnitude_cap():
    """The clamp at 31 before PRIOR changes no result."""
    errors = []
    for magnitude in range(MAGNITUDE_CAP, 4 * F_SIGN_MAX):
        for prior in range(PRIOR_MAX + 1):
            for sign in (1, -1):
                capped = max(-LLR_MAX, min(LLR_MAX, sign * MAGNITUDE_CAP + prior))
                free = max(-LLR_MAX, min(LLR_MAX, sign * magnitude + prior))
                if capped != free:
                    errors.append(f"magnitude {magnitude}, prior {prior}, sign {sign}: the cap changes the LLR")
    if not errors:
        print("cap: clamping the magnitude at 31 before PRIOR changes no LLR", flush=True)
    return errors[:5]


def main():
    errors = check_closed_forms() + check_reciprocal_accuracy() + check_fixed_point() + check_magnitude_cap()
    for text in errors[:20]:
        print(f"  {text}", flush=True)
    print("PASS demapper LLRs" if not errors else f"FAIL demapper LLRs, {len(errors)} errors", flush=True)
    return 0 if not errors else 1


if __name__ == "__main__":
    sys.exit(main())
