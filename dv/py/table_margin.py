#!/usr/bin/env python3
# Wrong clean blocks under one erasure burst, per pass table

import argparse
import sys

import numpy as np

import imt_float_model as fm
import imt_fixed_model as fx

CLEAN_CODE = 4
GROUP = 20
MEAN_ENTRY = 4


def trial(rng, alpha, beta, burst_min, burst_max):
    """Decode one clean block with one erasure burst; True when it is wrong but a codeword."""
    payload, code = fm.make_blocks(rng, 1, fm.ALIGN_DEFAULT)
    llr = np.where(code == 1, -CLEAN_CODE, CLEAN_CODE).astype(np.int64).reshape(-1)
    block = fm.N * fm.N

    # Erase whole 20-lane groups over the burst, with random codes under it
    length = int(rng.integers(burst_min, burst_max + 1))
    start = int(rng.integers(0, block - length))
    llr[start:start + length] = rng.integers(fx.LLR_MIN, fx.LLR_MAX + 1, length)
    erased = np.zeros(block, bool)
    erased[start // GROUP * GROUP:min(block, ((start + length - 1) // GROUP + 1) * GROUP)] = True

    # Condition and decode at the table entry of a clean block
    clip_table, _ = fx.default_mean_table()
    dec = fx.decode_codes(llr.reshape(1, fm.ROWS, fm.N), np.array([clip_table[MEAN_ENTRY]]),
                          np.array([fm.SCALE_DEFAULT]), alpha, beta, erased.reshape(1, fm.ROWS, fm.N))
    codeword = fx.other_syndromes_zero(dec, True)[0] and fx.other_syndromes_zero(dec, False)[0]
    return codeword and np.count_nonzero(fm.payload_of(dec) != payload) > 0


def main():
    parser = argparse.ArgumentParser(
        description="Decode clean blocks with one erasure burst at the reset tables and a sweep of flat tables, "
                    "and fail when any of them decodes to a wrong codeword")
    parser.add_argument("--trials", type=int, default=40, help="blocks per flat table")
    parser.add_argument("--default-trials", type=int, default=150, help="blocks at the reset tables")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--burst", default="100:256", help="shortest:longest burst in bits")
    args = parser.parse_args()
    burst_min, burst_max = (int(v) for v in args.burst.split(":"))
    rng = np.random.default_rng(args.seed)

    # Run the reset tables
    wrong = int(sum(trial(rng, fm.ALPHA_DEFAULT, fm.BETA_DEFAULT, burst_min, burst_max)
                    for _ in range(args.default_trials)))
    total = wrong
    print(f"reset tables: {wrong} wrong clean blocks of {args.default_trials}", flush=True)

    # Sweep flat tables
    print(f"flat tables, wrong clean blocks of {args.trials}", flush=True)
    for alpha in (8, 10, 12, 14, 16):
        counts = [int(sum(trial(rng, (alpha,) * 5, (beta,) * 5, burst_min, burst_max) for _ in range(args.trials)))
                  for beta in (8, 12, 16, 20, 24)]
        total += sum(counts)
        print(f"  alpha {alpha:2d}: beta 8, 12, 16, 20, 24 -> {counts}", flush=True)

    if total:
        print(f"FAIL {total} wrong clean blocks under one erasure burst", flush=True)
        return 1
    print("PASS no wrong clean block under one erasure burst", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
