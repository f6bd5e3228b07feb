#!/usr/bin/env python3
# Wrong clean blocks under noise and one erasure burst

import argparse
import itertools
import math
import multiprocessing
import os
import sys
import time

# Keep every process on one thread, so --jobs is the number of cores used
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

import imt_float_model as fm  # noqa: E402
import imt_fixed_model as fx  # noqa: E402

BLOCK = fm.N * fm.N
GROUP = 20
FLOOR = 1
# Held at the earlier reset value, above every burst drawn, so the column rule decides alone
ERASE_LIMIT = 280
COL_COUNT = 4
OLD_DEPTH = 4
NEW_DEPTH = 2
LONGEST_CLEAN_RUN = 131
FIRST_MEAN = fx.MEAN_ENTRIES - 1
CLASSES = ("run", "rows", "none")
COUNT_KEYS = ("blocks", "erased_min", "erased_max", "wrong", "wrong_codeword", "uncorrectable",
              "low_old", "low_new", "right_flagged_new", "wrong_clean_old", "wrong_clean_new")
CASES_KEPT = 5
LENGTH_BANDS = (0, 100, 120, 128, 132, ERASE_LIMIT + 1)
TESTBENCH_RATE = fm.INFO_BITS / BLOCK
TESTBENCH_SCALE = 4


# Erasure cover of weight-16 codewords

def fourth_position(a, b, c):
    """The fourth position of the weight-4 codeword of the component code through a, b and c."""
    x = int(fm.SYN_COLUMNS[a] ^ fm.SYN_COLUMNS[b] ^ fm.SYN_COLUMNS[c])
    return fm.CYC_N if x == 0 else int(fm.SYN_TO_POS[x])


def weight4_supports():
    out = []
    for a, b, c in itertools.combinations(range(fm.N), 3):
        d = fourth_position(a, b, c)
        if d > c:
            out.append((a, b, c, d))
    return np.array(out, dtype=np.int64)


def column_counts(mask):
    return mask.reshape(-1, fm.ROWS, fm.N).sum(axis=1)


def low_confidence(mask, depth):
    counts = column_counts(mask)
    return (mask.reshape(counts.shape[0], -1).sum(axis=1) > ERASE_LIMIT) | ((counts >= depth).sum(axis=1) >= COL_COUNT)


def group_units(phase):
    """Erase units of a block, as block-position intervals, for a block start lane of the given phase mod 20."""
    first = (-phase) % GROUP or GROUP
    bounds = [0] + list(range(first, BLOCK, GROUP)) + [BLOCK]
    return [(bounds[i], bounds[i + 1]) for i in range(len(bounds) - 1)]


def unit_cells(unit):
    return [(p // fm.N, p % fm.N) for p in range(unit[0], unit[1])]


def one_run_checks(supports):
    """Return the runs that disagree with the n > 131 claim, and the largest cover of one run of at most 131."""
    disagree = 0
    for n in range(1, ERASE_LIMIT + 1):
        for start in range(fm.N):
            counts = np.bincount((start + np.arange(n)) % fm.N, minlength=fm.N)
            flag = n > ERASE_LIMIT or int((counts >= NEW_DEPTH).sum()) >= COL_COUNT
            disagree += flag != (n > LONGEST_CLEAN_RUN)

    # Sum the erased positions of each column over the rows a run touches
    member = np.zeros((len(supports), fm.N), np.float32)
    member[np.arange(len(supports))[:, None], supports] = 1
    best, example = 0, None
    for n in range(1, LONGEST_CLEAN_RUN + 1):
        counts = np.stack([np.bincount((s + np.arange(n)) % fm.N, minlength=fm.N) for s in range(fm.N)], axis=1)
        cover = member @ counts.astype(np.float32)
        if cover.max() > best:
            support, start = np.unravel_index(int(cover.argmax()), cover.shape)
            best, example = int(cover.max()), (n, int(start), supports[support].tolist())
    return disagree, best, example


def group_checks():
    """Smallest nonzero column overlap of two whole groups, and a widest cover by several groups."""
    smallest = fm.N
    witness = None
    for phase in range(GROUP):
        units = group_units(phase)
        whole = [u for u in units if u[1] - u[0] == GROUP]
        starts = sorted({u[0] % fm.N for u in whole})
        for a, b in itertools.product(starts, repeat=2):
            shared = len({(a + i) % fm.N for i in range(GROUP)} & {(b + i) % fm.N for i in range(GROUP)})
            if shared:
                smallest = min(smallest, shared)
        if witness is None:
            witness = edge_witness(units, whole)
    return smallest, witness


def edge_witness(units, whole):
    """Find a cut edge group, a whole group sharing 3 of its columns and a third group that reach 7 positions."""
    edges = [u for u in (units[0], units[-1]) if u[1] - u[0] < GROUP]
    for edge, other in itertools.product(edges, whole):
        edge_cells = unit_cells(edge)
        edge_row = edge_cells[0][0]
        edge_cols = {c for _, c in edge_cells}
        shared = [(r, c) for r, c in unit_cells(other) if c in edge_cols]
        if len(shared) != 3 or len({r for r, _ in shared}) != 1 or shared[0][0] == edge_row:
            continue
        other_row = shared[0][0]
        columns = sorted(c for _, c in shared)
        last_column = fourth_position(*columns)
        used = edge_cols | {c for _, c in unit_cells(other)}
        for third in whole:
            cells = unit_cells(third)
            rows = [r for r, c in cells if c == last_column]
            if not rows or used & {c for _, c in cells} or rows[0] in (edge_row, other_row):
                continue
            last_row = fourth_position(edge_row, other_row, rows[0])
            mask = np.zeros(BLOCK, bool)
            for unit in (edge, other, third):
                mask[unit[0]:unit[1]] = True
            rows_all = sorted({edge_row, other_row, rows[0], last_row})
            cols_all = columns + [last_column]
            covered = int(mask.reshape(fm.ROWS, fm.N)[np.ix_(rows_all, cols_all)].sum())
            if len(rows_all) == 4 and not low_confidence(mask[None], NEW_DEPTH)[0]:
                return covered, [edge, other, third], rows_all, sorted(cols_all)
    return None


def cover_check():
    """Check the specification's claims on erasures and weight-16 codewords; return the number of failures."""
    t0 = time.time()
    failures = 0
    supports = weight4_supports()
    expected = fm.N * (fm.N - 1) * (fm.N - 2) // 24
    print(f"cover: {len(supports)} weight-4 supports of the component code (expected {expected})", flush=True)
    failures += len(supports) != expected

    # Check one run against the specification
    disagree, best, example = one_run_checks(supports)
    print(f"cover: one run of 1 to {ERASE_LIMIT} positions at every start column, "
          f"{disagree} disagree with 'flagged exactly when longer than {LONGEST_CLEAN_RUN}'", flush=True)
    print(f"cover: one run of at most {LONGEST_CLEAN_RUN} positions covers at most {best} of 16 "
          f"(first at length {example[0]}, start column {example[1]}, columns {example[2]})", flush=True)
    failures += disagree > 0 or best > 7

    # Bound several runs of whole and cut groups
    smallest, witness = group_checks()
    bound_holds = smallest >= COL_COUNT
    print(f"cover: two whole 20-position groups that share a column share at least {smallest}, so without the "
          f"column rule a column holds at most one whole group and one cut edge group", flush=True)
    if bound_holds:
        print(f"cover: several runs cover at most 4 + {COL_COUNT - 1} = {COL_COUNT + 3} of 16, and an unflagged "
              f"block holds at most {fm.N + COL_COUNT - 1} erased positions", flush=True)
    else:
        print("cover: FAIL the bound for several runs does not follow", flush=True)
        failures += 1
    if witness is None:
        print("cover: no witness found for several runs", flush=True)
        failures += 1
    else:
        covered, units, rows, cols = witness
        print(f"cover: several runs reach {covered} of 16 without a rule, groups at block positions "
              + ", ".join(f"{a}..{b - 1}" for a, b in units) + f", rows {rows}, columns {cols}", flush=True)
        failures += covered > COL_COUNT + 3
    print(f"cover: {'PASS' if failures == 0 else 'FAIL'} in {time.time() - t0:.1f} s", flush=True)
    return failures


# Noisy blocks with one burst

def run_mask(rng, low, high):
    """One run of consecutive erased positions, length uniform in low..high, at any start."""
    length = int(rng.integers(low, high + 1))
    start = int(rng.integers(0, BLOCK - length + 1))
    mask = np.zeros(BLOCK, bool)
    mask[start:start + length] = True
    return mask, start, length


def rows_mask(rng):
    """The erase groups that wipe two whole adjacent rows, with one more group on either side at random."""
    phase = int(rng.integers(0, GROUP))
    row = int(rng.integers(0, fm.ROWS - 1))
    first = (phase + fm.N * row) // GROUP
    last = (phase + fm.N * (row + 2) - 1) // GROUP
    if (last - first + 1) * GROUP < ERASE_LIMIT:
        extra = int(rng.integers(0, 3))
        first -= extra == 1
        last += extra == 2
    lanes = phase + np.arange(BLOCK)
    mask = (lanes // GROUP >= first) & (lanes // GROUP <= last)
    start = int(np.argmax(mask))
    return mask, start, int(mask.sum())


def channel_codes(rng, code, ebn0, channel):
    """Input codes of the accuracy runs, or of the top-level testbench, which sends round(4y)."""
    if channel == "accuracy":
        return fx.quantize(fm.channel_llr(rng, code, ebn0), fm.LLR_SCALE_DEFAULT)
    sigma2 = 1.0 / (2.0 * TESTBENCH_RATE * 10.0 ** (ebn0 / 10.0))
    y = 1.0 - 2.0 * code.astype(np.float64) + rng.normal(0.0, np.sqrt(sigma2), size=code.shape)
    return np.clip(np.rint(TESTBENCH_SCALE * y), fx.LLR_MIN, fx.LLR_MAX).astype(np.int64)


def trial_task(job):
    """Decode one batch of noisy blocks of one class, and count wrong and wrong clean blocks."""
    seed, cls, ebn0, index, count, run_low, run_high, channel = job
    rng = np.random.default_rng([seed, CLASSES.index(cls), int(round(ebn0 * 1000)), index])
    payload, code = fm.make_blocks(rng, count, fm.ALIGN_DEFAULT)
    llr = channel_codes(rng, code, ebn0, channel).reshape(count, BLOCK)

    # Draw the bursts and put random codes under them
    masks = np.zeros((count, BLOCK), bool)
    places = []
    for b in range(count):
        if cls == "run":
            masks[b], start, length = run_mask(rng, run_low, run_high)
        elif cls == "rows":
            masks[b], start, length = rows_mask(rng)
        else:
            start, length = 0, 0
        places.append((start, length))
    llr[masks] = rng.integers(fx.LLR_MIN, fx.LLR_MAX + 1, int(masks.sum()))
    shape = (count, fm.ROWS, fm.N)

    # Condition and decode at the reset registers, blocks in order
    cs, cm, mean = fx.condition(llr.reshape(shape), fx.GAIN_DEFAULT, masks.reshape(shape))
    clip_table, scale_table = fx.default_mean_table()
    clip, scale, _ = fx.block_parameters(mean, FIRST_MEAN, clip_table, scale_table)
    dec, _ = fx.decode_fixed(cs, cm, clip, scale, fm.ALPHA_DEFAULT, fm.BETA_DEFAULT, early_term=True)

    # Form the status under both column depths
    codeword = fx.other_syndromes_zero(dec, True) & fx.other_syndromes_zero(dec, False)
    aligned = (dec[:, 0, :fm.ALIGN_BITS] == fm.align_bits(fm.ALIGN_DEFAULT)[None, :]).all(axis=1)
    low_old = (mean < FLOOR) | low_confidence(masks, OLD_DEPTH)
    low_new = (mean < FLOOR) | low_confidence(masks, NEW_DEPTH)
    wrong = (fm.payload_of(dec) != payload).any(axis=1)
    distance = (dec != code).reshape(count, -1).sum(axis=1)
    wrong_clean_old = wrong & codeword & aligned & ~low_old
    wrong_clean_new = wrong & codeword & aligned & ~low_new
    erased = masks.sum(axis=1)

    counts = {
        "blocks": count,
        "erased_min": int(erased.min()),
        "erased_max": int(erased.max()),
        "wrong": int(wrong.sum()),
        "wrong_codeword": int((wrong & codeword).sum()),
        "uncorrectable": int((~codeword).sum()),
        "low_old": int(low_old.sum()),
        "low_new": int(low_new.sum()),
        "right_flagged_new": int((~wrong & codeword & aligned & low_new & ~low_old).sum()),
        "wrong_clean_old": int(wrong_clean_old.sum()),
        "wrong_clean_new": int(wrong_clean_new.sum()),
    }
    cases = [(index, int(b), places[b][0], places[b][1], int(distance[b]), bool(wrong_clean_new[b]))
             for b in np.flatnonzero(wrong_clean_old)]
    return cls, ebn0, counts, cases


def checked(result, job):
    """Return the counts of a task, or raise when they are not what a task returns."""
    cls, ebn0, counts, cases = result
    if (cls, ebn0) != (job[1], job[2]) or set(counts) != set(COUNT_KEYS):
        raise ValueError(f"task {job[:4]} returned an unexpected result")
    if any(not isinstance(counts[k], int) or counts[k] < 0 for k in COUNT_KEYS):
        raise ValueError(f"task {job[:4]} returned a count that is not a count")
    if counts["blocks"] != job[4] or not (
            counts["wrong_clean_new"] <= counts["wrong_clean_old"] <= counts["wrong_codeword"]
            <= counts["wrong"] <= counts["blocks"]):
        raise ValueError(f"task {job[:4]} returned inconsistent counts {counts}")
    return counts, cases


# Confidence intervals

def binomial_cdf(k, n, p):
    if p <= 0.0:
        return 1.0
    if p >= 1.0:
        return 1.0 if k >= n else 0.0
    total = 0.0
    for i in range(k + 1):
        total += math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1)
                          + i * math.log(p) + (n - i) * math.log1p(-p))
    return min(1.0, total)


def clopper_pearson(k, n, level=0.95):
    """Two-sided exact interval of a binomial proportion, by bisection."""
    tail = (1.0 - level) / 2.0

    def solve(target, kk):
        low, high = 0.0, 1.0
        for _ in range(60):
            mid = (low + high) / 2.0
            if binomial_cdf(kk, n, mid) > target:
                low = mid
            else:
                high = mid
        return (low + high) / 2.0

    lower = 0.0 if k == 0 else solve(1.0 - tail, k - 1)
    upper = 1.0 if k == n else solve(tail, k)
    return lower, upper


def rate_text(k, n):
    lower, upper = clopper_pearson(k, n)
    return f"{k} ({100.0 * k / n:.3f}%, 95% {100.0 * lower:.3f}..{100.0 * upper:.3f}%)"


# Run the trial

def main():
    parser = argparse.ArgumentParser(
        description="Decode noisy blocks with one erasure burst on the bit-exact model and count the wrong blocks "
                    "that would be reported clean with the column rule at depth 4 and at depth 2")
    parser.add_argument("--ebn0", default="5.25,4.5", help="comma list, dB")
    parser.add_argument("--run-blocks", type=int, default=30000, help="blocks with one run per point")
    parser.add_argument("--rows-blocks", type=int, default=20000, help="blocks with two wiped rows per point")
    parser.add_argument("--none-blocks", type=int, default=30000, help="blocks without erasures per point")
    parser.add_argument("--run-length", default="100:131", help="shortest:longest run, positions")
    parser.add_argument("--channel", choices=("accuracy", "testbench"), default="accuracy",
                        help="LLR = 2y/sigma^2 at Q = 1 as in the accuracy runs, or round(4y) as in the testbench")
    parser.add_argument("--batch", type=int, default=50, help="blocks per task, in order from a receive reset")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-cover", action="store_true", help="skip the check of the claims on weight-16 covers")
    args = parser.parse_args()
    run_low, run_high = (int(v) for v in args.run_length.split(":"))
    grid = [float(v) for v in args.ebn0.split(",")]

    failures = 0
    if not args.no_cover:
        failures += cover_check()

    # Split every point and class into batches
    jobs = []
    for ebn0 in grid:
        for cls, total in zip(CLASSES, (args.run_blocks, args.rows_blocks, args.none_blocks)):
            for index in range(math.ceil(total / args.batch)):
                count = min(args.batch, total - index * args.batch)
                jobs.append((args.seed, cls, ebn0, index, count, run_low, run_high, args.channel))
    print(f"trial: seed {args.seed}, {args.channel} channel, {len(grid)} points, {args.run_blocks} blocks with one run "
          f"of {run_low} to {run_high} positions, {args.rows_blocks} with two wiped rows and {args.none_blocks} "
          f"without erasures per point, {len(jobs)} tasks on {args.jobs} processes", flush=True)

    totals = {(e, c): dict.fromkeys(COUNT_KEYS, 0) for e in grid for c in CLASSES}
    for key in totals:
        totals[key]["erased_min"] = BLOCK
    cases = {key: [] for key in totals}
    start = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        for done, (job, result) in enumerate(zip(jobs, pool.imap(trial_task, jobs)), 1):
            counts, found = checked(result, job)
            total = totals[(job[2], job[1])]
            for key in COUNT_KEYS:
                if key == "erased_min":
                    total[key] = min(total[key], counts[key])
                elif key == "erased_max":
                    total[key] = max(total[key], counts[key])
                else:
                    total[key] += counts[key]
            cases[(job[2], job[1])].extend(found)
            if done % 20 == 0 or done == len(jobs):
                print(f"trial: {done}/{len(jobs)} tasks, {time.time() - start:.0f} s; {job[2]} dB {job[1]}: "
                      f"{total['blocks']} blocks, {total['wrong']} wrong, {total['wrong_clean_old']} wrong and "
                      f"clean at depth 4, {total['wrong_clean_new']} at depth 2", flush=True)

    # Report every point and class
    print(f"trial: finished in {time.time() - start:.0f} s", flush=True)
    for (ebn0, cls), total in totals.items():
        n = total["blocks"]
        if n == 0:
            continue
        print(f"result: {ebn0} dB, {cls}, {n} blocks, {total['erased_min']} to {total['erased_max']} erased", flush=True)
        print(f"  wrong payload            {rate_text(total['wrong'], n)}", flush=True)
        print(f"  wrong codeword           {rate_text(total['wrong_codeword'], n)}", flush=True)
        print(f"  uncorrectable            {rate_text(total['uncorrectable'], n)}", flush=True)
        print(f"  low-confidence, depth 4  {total['low_old']}, depth 2 {total['low_new']}", flush=True)
        print(f"  right, clean at depth 4 and flagged at depth 2 {rate_text(total['right_flagged_new'], n)}",
              flush=True)
        print(f"  wrong and clean, depth 4 {rate_text(total['wrong_clean_old'], n)}", flush=True)
        print(f"  wrong and clean, depth 2 {rate_text(total['wrong_clean_new'], n)}", flush=True)
        for index, block, first, length, distance, still_clean in cases[(ebn0, cls)][:CASES_KEPT]:
            print(f"  case: task {index} block {block}, erased from position {first} for {length}, "
                  f"{distance} bits off the sent block, {'still clean' if still_clean else 'flagged'} at depth 2",
                  flush=True)
        lengths = [length for _, _, _, length, _, still_clean in cases[(ebn0, cls)] if still_clean]
        if lengths:
            bands = zip(LENGTH_BANDS[:-1], LENGTH_BANDS[1:])
            print("  wrong and clean at depth 2 by erased positions: " + ", ".join(
                f"{low} to {high - 1}: {sum(low <= v < high for v in lengths)}" for low, high in bands), flush=True)
    if failures:
        print(f"FAIL {failures} claims on weight-16 covers do not hold", flush=True)
        return 1
    print("trial: done", flush=True)
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:
        print(f"FAIL {type(error).__name__}: {error}", flush=True)
        sys.exit(1)
