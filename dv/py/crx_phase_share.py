#!/usr/bin/env python3
# Phase search share of the receiver's penalty

import argparse
import sys
import time

import crx_float_model as model

PENALTY_TARGET_DB = 0.5
PLAN_SHARE_DB = 0.16


def main():
    parser = argparse.ArgumentParser(
        description="Float model with and without the phase search on one channel: penalty and phase search share")
    parser.add_argument("--esn0", type=float, default=14.0)
    parser.add_argument("--words", type=int, default=8000)
    parser.add_argument("--cma-words", type=int, default=3000)
    parser.add_argument("--skip-words", type=int, default=1000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--linewidth", type=float, default=200e3, help="combined linewidth in Hz")
    args = parser.parse_args()

    # Run the RTL's loop settings on AWGN with the plan's linewidth
    model.set_steps(model.MU_CMA, 7)
    channel = dict(model.CHANNELS["awgn"])
    channel["linewidth"] = args.linewidth
    results = {}
    for name, ideal in (("phase search", False), ("ideal phase", True)):
        start = time.time()
        result = model.run_point(args.esn0, args.words, args.seed, channel, args.cma_words, args.skip_words,
                                 locked_gain=0.0, ideal_phase=ideal)
        if result is None or result[0] < 200:
            print(f"crx_phase: {name}: too few locked words or errors to measure; check FAILED")
            return 1
        errors, bits = result
        results[name] = errors / bits
        print(f"crx_phase: {name}: BER {errors / bits:.3e} over {bits} bits ({time.time() - start:.1f} s)")
        sys.stdout.flush()

    # Express each BER as the Es/N0 at which theory gives it
    ideal_db = model.theory_esn0(results["ideal phase"])
    search_db = model.theory_esn0(results["phase search"])
    penalty = args.esn0 - search_db
    share = ideal_db - search_db
    print(f"crx_phase: Es/N0 {args.esn0:.2f} dB, {args.linewidth / 1e3:.0f} kHz: penalty {penalty:.3f} dB "
          f"with the phase search, {args.esn0 - ideal_db:.3f} dB with the ideal phase, "
          f"phase search share {share:.3f} dB (plan estimate {PLAN_SHARE_DB} dB)")

    failed = False
    if penalty > PENALTY_TARGET_DB:
        print(f"crx_phase: penalty {penalty:.3f} dB above the target of {PENALTY_TARGET_DB} dB")
        failed = True
    if share <= 0.0:
        print("crx_phase: the ideal phase is no better than the phase search, so the measurement is broken")
        failed = True
    print("crx_phase: check " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
