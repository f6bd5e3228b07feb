#!/usr/bin/env python3
# Quality-drop margins of the rival rule

import argparse
import math
import sys

import numpy as np

import imt_float_model as fm
import imt_fixed_model as fx

THRESHOLD_DEFAULT = 8
FAIL_LIMIT_DEFAULT = 4
FAIL_DIST_DEFAULT = 4
BLOCK = fm.N * fm.N
WINDOW = BLOCK - 1
ZERO_CODES = range(2, 16)
ZERO_DRAW_CODES = (1, 15)
COPY_DRAW_CODES = (4, 15)
ZERO_ROWS = (120, 124, 127)
BLOCKS_PER_SECOND = 400e6 / 102.4

# Interface specification, section "Frame quality drop"
SPEC_RIVAL_CHANCE = 4.5e-6

# Accuracy run of 200 blocks per point, which must not drop at the true phase
RUN_BLOCKS = 200
DROPS_ALLOWED = 0.01

# Allow counted matches Poisson sigmas and a share away from the computed count
COUNT_SIGMAS = 5.0
COUNT_SHARE = 0.1
COUNT_MIN_EXPECTED = 30.0


class Settings:
    def __init__(self, args):
        self.align = args.align
        self.word = fm.align_bits(args.align)
        self.threshold = args.threshold
        self.fail_dist = args.fail_dist
        self.fail_limit = args.fail_limit
        self.clip_table, self.scale_table = fx.default_mean_table()


def marker_distances(bits, word):
    """Distance of the 64 bits at every start position to the alignment word."""
    count = bits.size - fm.ALIGN_BITS + 1
    distance = np.zeros(count, np.uint8)
    for k in range(fm.ALIGN_BITS):
        distance += bits[k:k + count] != word[k]
    return distance


def stream_of(info):
    return fm.encode_blocks(info).reshape(-1)


def zero_info(count, word):
    info = np.zeros((count, fm.INFO_BITS), np.uint8)
    info[:, :fm.ALIGN_BITS] = word
    return info.reshape(count, fm.K, fm.K)


def rival_distance(distance, marker):
    """Smallest distance among the positions after the previous grid marker and before this one."""
    return int(distance[marker - WINDOW:marker].min())


def block_status(settings, code, previous_mean=None):
    """Decode blocks in stream order and return uncorrectable flags and field distances."""
    _, _, mean = fx.condition(code, fx.GAIN_DEFAULT)
    first = int(mean[0]) if previous_mean is None else previous_mean
    index = np.minimum(fx.MEAN_ENTRIES - 1, np.concatenate([[first], mean[:-1]]))
    clip, scale = settings.clip_table[index], settings.scale_table[index]
    dec = fx.decode_codes(code, clip, scale)
    uncorrectable = ~(fx.other_syndromes_zero(dec, True) & fx.other_syndromes_zero(dec, False))
    field = (dec[:, 0, :fm.ALIGN_BITS] != settings.word).sum(axis=1)
    return uncorrectable, field, dec


def signed_codes(bits, magnitudes):
    return np.where(bits == 1, -magnitudes, magnitudes).astype(np.int64)


def count_drops(counted, fail_limit):
    """Drops of a counter that resets on every block not counted and after each drop."""
    drops = 0
    run = 0
    for flag in counted:
        run = run + 1 if flag else 0
        if fail_limit and run == fail_limit:
            drops += 1
            run = 0
    return drops


def blocks_to_drop(chance, fail_limit):
    """Mean blocks until FAIL_LIMIT counted blocks in a row, when each block counts with the given chance."""
    if not fail_limit or chance <= 0.0:
        return math.inf
    return sum(chance ** -k for k in range(1, fail_limit + 1))


def describe(values):
    return f"{int(values.min())}..{int(values.max())}" if values.size else "none"


def check_wrong_blocks(settings, label, uncorrectable, field, missed, rival):
    """Print one group of wrong-phase blocks and return whether every block counts."""
    counted = ~missed & rival & (uncorrectable | (field > settings.fail_dist))
    print(f"  {label}: {field.size} blocks, {int(uncorrectable.sum())} uncorrectable, field off {describe(field)} "
          f"bits, {int(rival.sum())} with a rival, {int(counted.sum())} counted", flush=True)
    return bool(counted.all())


def zero_wrong_phases(settings, rng, draws):
    """Wrong phases of a clean all-zero payload at one magnitude and at magnitudes drawn per position."""
    ok = True
    bits = stream_of(zero_info(4, settings.word))
    distance = marker_distances(bits, settings.word)
    starts = [s for s in range(1, BLOCK) if distance[BLOCK + s] <= settings.threshold]
    print(f"zero payload, wrong phases at block bits {starts} (rows {[s / fm.N for s in starts]})", flush=True)
    if not starts:
        print("FAIL no wrong phase of the all-zero payload matches, so the case is not exercised", flush=True)
        return False
    expected_rows = [row * fm.N for row in ZERO_ROWS]
    if not set(expected_rows) <= set(starts):
        print(f"FAIL rows {ZERO_ROWS} do not all repeat the marker", flush=True)
        return False

    for start in starts:
        marker = BLOCK + start
        block = bits[marker:marker + BLOCK].reshape(1, fm.ROWS, fm.N)
        rival = rival_distance(distance, marker)
        missed = distance[marker] > settings.threshold
        print(f" phase {start}: marker distance {int(distance[marker])}, nearest rival {rival}", flush=True)

        # Decode one magnitude per run
        codes = np.array(ZERO_CODES)
        one = np.broadcast_to(block, (codes.size, fm.ROWS, fm.N))
        llr = signed_codes(one, codes[:, None, None])
        uncorrectable = np.zeros(codes.size, bool)
        field = np.zeros(codes.size, np.int64)
        for i, code in enumerate(codes):
            uncorrectable[i:i + 1], field[i:i + 1], _ = block_status(settings, llr[i:i + 1], int(code))
        flags = (np.full(codes.size, missed), np.full(codes.size, rival <= settings.threshold))
        ok &= check_wrong_blocks(settings, f"one magnitude {codes[0]}..{codes[-1]}", uncorrectable, field, *flags)
        far = field[~uncorrectable]
        if far.size:
            print(f"  correctable blocks decode {describe(far)} bits off", flush=True)

        # Decode magnitudes drawn per position, in stream order
        low, high = ZERO_DRAW_CODES
        magnitudes = rng.integers(low, high + 1, size=(draws, fm.ROWS, fm.N))
        llr = signed_codes(np.broadcast_to(block, magnitudes.shape), magnitudes)
        uncorrectable, field, _ = block_status(settings, llr)
        flags = (np.full(draws, missed), np.full(draws, rival <= settings.threshold))
        ok &= check_wrong_blocks(settings, f"magnitudes drawn {low}..{high}", uncorrectable, field, *flags)

    if not ok:
        print("FAIL a wrong phase of the all-zero payload is not counted in every block", flush=True)
    return ok


def copy_phases(settings, rng, places, blocks):
    """Wrong phase at a copy of the alignment word in every block, and the true phase beside it."""
    ok = True
    low, high = COPY_DRAW_CODES
    chosen = [(1, 0), (119, 56)] + [(int(rng.integers(1, 120)), int(rng.integers(0, 57)))
                                    for _ in range(max(0, places - 2))]
    print(f"payload copy, {len(chosen)} places (row, column) {chosen}, {blocks} blocks each, "
          f"magnitudes drawn {low}..{high}", flush=True)
    wrong_flags = []
    true_flags = []
    for row, column in chosen:
        # Build a stream with the copy at block bit 128 r + c
        count = blocks + 2
        info = np.concatenate([np.broadcast_to(settings.word, (count, fm.ALIGN_BITS)),
                               rng.integers(0, 2, size=(count, fm.PAYLOAD_BITS), dtype=np.uint8)], axis=1)
        info = info.reshape(count, fm.K, fm.K)
        info[:, row, column:column + fm.ALIGN_BITS] = settings.word
        bits = stream_of(info)
        distance = marker_distances(bits, settings.word)
        offset = row * fm.N + column

        # Decode the copies' phase and the true phase
        for phase, flags in ((offset, wrong_flags), (0, true_flags)):
            markers = [BLOCK * b + phase for b in range(1, blocks + 1)]
            block_bits = np.stack([bits[m:m + BLOCK] for m in markers]).reshape(blocks, fm.ROWS, fm.N)
            magnitudes = rng.integers(low, high + 1, size=block_bits.shape)
            uncorrectable, field, dec = block_status(settings, signed_codes(block_bits, magnitudes))
            missed = np.array([distance[m] > settings.threshold for m in markers])
            rival = np.array([rival_distance(distance, m) <= settings.threshold for m in markers])
            exact = np.array([np.array_equal(dec[i], block_bits[i]) for i in range(blocks)])
            flags.append((uncorrectable, field, missed, rival, exact))

    # Every block at the copies counts
    wrong = [np.concatenate(parts) for parts in zip(*wrong_flags)]
    if not check_wrong_blocks(settings, "copies' phase", *wrong[:4]):
        print("FAIL the copies' phase is not counted in every block", flush=True)
        ok = False

    # The true phase has the copy as a rival but decodes clean, so it never counts
    uncorrectable, field, missed, rival, exact = (np.concatenate(parts) for parts in zip(*true_flags))
    counted = ~missed & rival & (uncorrectable | (field > settings.fail_dist))
    print(f"  true phase: {field.size} blocks, {int(rival.sum())} with a rival, {int(exact.sum())} decoded exact, "
          f"{int(counted.sum())} counted", flush=True)
    if counted.any() or not exact.all() or missed.any():
        print("FAIL the true phase beside the copies is not kept clean", flush=True)
        ok = False
    return ok


def position_chances(settings, threshold):
    """Chance of a match at each non-grid position before a marker, for a random payload without noise."""
    word = settings.word
    tail = [math.comb(fm.ALIGN_BITS, k) for k in range(fm.ALIGN_BITS + 1)]

    def chance(known_mismatches, random_bits):
        room = threshold - known_mismatches
        if room < 0:
            return 0.0
        return sum(math.comb(random_bits, k) for k in range(min(room, random_bits) + 1)) / 2.0 ** random_bits

    free = sum(tail[:threshold + 1]) / 2.0 ** fm.ALIGN_BITS

    # Windows that start inside the previous marker or end inside the next one compare the word with its own shift
    overlaps = []
    for shift in range(1, fm.ALIGN_BITS):
        mismatches = int(np.count_nonzero(word[shift:] != word[:fm.ALIGN_BITS - shift]))
        overlaps += [chance(mismatches, shift)] * 2
    return free, np.array(overlaps)


def rival_chance(settings, threshold):
    free, overlaps = position_chances(settings, threshold)
    plain = -math.expm1(WINDOW * math.log1p(-free))
    exact = -math.expm1((WINDOW - overlaps.size) * math.log1p(-free) + np.log1p(-overlaps).sum())
    expected_matches = (WINDOW - overlaps.size) * free + overlaps.sum()
    return plain, exact, expected_matches


def noisy_stream(settings, rng, count, ebn0, zero_payload):
    """Quantized input codes of consecutive blocks at the true phase, with their payload."""
    if zero_payload:
        payload = np.zeros((count, fm.PAYLOAD_BITS), np.uint8)
        code = fm.encode_blocks(zero_info(count, settings.word))
    else:
        payload, code = fm.make_blocks(rng, count, settings.align)
    llr = fx.quantize(fm.channel_llr(rng, code, ebn0), fm.LLR_SCALE_DEFAULT)
    return payload, llr


def rival_count(settings, rng, blocks, ebn0):
    """Computed rival chance at the true phase, and matches counted on noisy random data."""
    ok = True
    plain, exact, _ = rival_chance(settings, settings.threshold)
    print(f"random payload: rival chance per block at THRESHOLD {settings.threshold}, binomial tail over "
          f"{WINDOW} positions {plain:.3e}, with the windows that overlap a marker {exact:.3e}", flush=True)
    if settings.threshold == THRESHOLD_DEFAULT and settings.align == fm.ALIGN_DEFAULT:
        if float(f"{exact:.1e}") != SPEC_RIVAL_CHANCE:
            print(f"FAIL the computed chance is not the specification's {SPEC_RIVAL_CHANCE:.1e}", flush=True)
            ok = False

    # Count matches on noisy random blocks at raised thresholds
    _, llr = noisy_stream(settings, rng, blocks + 1, ebn0, False)
    bits = (llr < 0).astype(np.uint8).reshape(-1)
    distance = marker_distances(bits, settings.word)
    markers = BLOCK * np.arange(1, blocks + 1)
    nearest = np.array([rival_distance(distance, m) for m in markers])
    inside = np.ones(distance.size, bool)
    inside[:1] = False
    inside[markers[-1]:] = False
    inside[markers[:-1]] = False
    histogram = np.bincount(distance[inside], minlength=fm.ALIGN_BITS + 1)
    print(f"  counted on {blocks} blocks at {ebn0} dB ({int(inside.sum())} positions):", flush=True)
    print(f"  {'distance':>8} {'positions':>10} {'computed':>10} {'blocks':>7} {'computed':>9}", flush=True)
    compared = 0
    for threshold in range(settings.threshold, fm.ALIGN_BITS + 1):
        if compared >= 4:
            break
        _, chance, expected = rival_chance(settings, threshold)
        expected *= blocks
        counted = int(histogram[:threshold + 1].sum())
        with_rival = int(np.count_nonzero(nearest <= threshold))
        print(f"  {threshold:>8} {counted:>10} {expected:>10.1f} {with_rival:>7} {chance * blocks:>9.1f}", flush=True)
        if expected >= COUNT_MIN_EXPECTED:
            compared += 1
            if abs(counted - expected) > COUNT_SIGMAS * math.sqrt(expected) + COUNT_SHARE * expected:
                print(f"FAIL {counted} matches within {threshold} bits against {expected:.1f} computed", flush=True)
                ok = False

    # Matches at THRESHOLD itself are too rare to count often
    direct = int(np.count_nonzero(nearest <= settings.threshold))
    allowed = poisson_bound(exact * blocks)
    print(f"  blocks with a rival at THRESHOLD {settings.threshold}: {direct} of {blocks} "
          f"(computed {exact * blocks:.2e}, at most {allowed} allowed)", flush=True)
    if direct > allowed or compared == 0:
        print("FAIL the counted rivals do not follow the computed chance", flush=True)
        ok = False
    return ok, exact


def poisson_bound(mean, tail=1e-4):
    """Smallest count n with P(X > n) below tail."""
    n = 0
    term = math.exp(-mean)
    total = term
    while 1.0 - total >= tail:
        n += 1
        term *= mean / n
        total += term
    return n


def true_phase(settings, rng, blocks, ebn0, zero_payload):
    """Markers, rivals and decoding of consecutive true-phase blocks in noise."""
    payload, llr = noisy_stream(settings, rng, blocks + 1, ebn0, zero_payload)
    bits = (llr < 0).astype(np.uint8).reshape(-1)
    distance = marker_distances(bits, settings.word)
    markers = BLOCK * np.arange(1, blocks + 1)
    missed = distance[markers] > settings.threshold
    rival = np.array([rival_distance(distance, m) <= settings.threshold for m in markers])
    _, _, first_mean = fx.condition(llr[:1], fx.GAIN_DEFAULT)
    uncorrectable, field, dec = block_status(settings, llr[1:], int(first_mean[0]))
    ber = np.count_nonzero(fm.payload_of(dec) != payload[1:]) / payload[1:].size
    bad = uncorrectable | (field > settings.fail_dist)
    counted = ~missed & rival & bad
    return ber, missed, rival, uncorrectable, bad, counted


def random_true_phase(settings, rng, blocks, points, chance):
    ok = True
    print(f"random payload, true phase, {blocks} blocks per point, FAIL_LIMIT {settings.fail_limit}:", flush=True)
    for ebn0 in points:
        ber, missed, rival, uncorrectable, bad, counted = true_phase(settings, rng, blocks, ebn0, False)
        drops = count_drops(counted, settings.fail_limit)
        share = float(np.mean(bad & ~missed))
        interval = blocks_to_drop(chance * share, settings.fail_limit)
        years = interval / (BLOCKS_PER_SECOND * 3.15e7)
        print(f"  {ebn0} dB: payload BER {ber:.2e}, {int(uncorrectable.sum())} uncorrectable, "
              f"{int(missed.sum())} marker misses, {int(rival.sum())} with a rival, {int(counted.sum())} counted, "
              f"{drops} drops; expected drops in {RUN_BLOCKS} blocks {RUN_BLOCKS / interval:.1e}, "
              f"one drop in {years:.1e} years at line rate", flush=True)
        if drops or RUN_BLOCKS / interval >= DROPS_ALLOWED:
            print(f"FAIL the true phase of a random payload would drop at {ebn0} dB", flush=True)
            ok = False
    return ok


def zero_true_phase(settings, rng, blocks, points):
    ok = True
    print(f"zero payload, true phase, {blocks} blocks per point:", flush=True)
    for ebn0 in points:
        ber, missed, rival, uncorrectable, bad, counted = true_phase(settings, rng, blocks, ebn0, True)
        drops = count_drops(counted, settings.fail_limit)
        interval = blocks_to_drop(float(np.mean(counted)), settings.fail_limit)
        print(f"  {ebn0} dB: payload BER {ber:.2e}, {int(uncorrectable.sum())} uncorrectable, "
              f"{int(missed.sum())} marker misses, {int(rival.sum())} with a rival, {int(counted.sum())} counted, "
              f"{drops} drops; expected drops in {RUN_BLOCKS} blocks {RUN_BLOCKS / interval:.2g}", flush=True)
        if not rival.all():
            print(f"FAIL the all-zero payload lacks a rival in some block at {ebn0} dB", flush=True)
            ok = False
    return ok


def main():
    parser = argparse.ArgumentParser(description="Margins of the frame quality drop on the bit-exact model")
    parser.add_argument("--align", type=lambda text: int(text, 16), default=fm.ALIGN_DEFAULT,
                        help="alignment word in hex")
    parser.add_argument("--threshold", type=int, default=THRESHOLD_DEFAULT)
    parser.add_argument("--fail-dist", type=int, default=FAIL_DIST_DEFAULT)
    parser.add_argument("--fail-limit", type=int, default=FAIL_LIMIT_DEFAULT)
    parser.add_argument("--draws", type=int, default=32, help="drawn magnitudes per all-zero wrong phase")
    parser.add_argument("--places", type=int, default=8, help="places of the payload copy")
    parser.add_argument("--copy-blocks", type=int, default=4, help="blocks per copy place")
    parser.add_argument("--count-blocks", type=int, default=2000, help="random blocks counted for rivals")
    parser.add_argument("--ebn0", default="3.4,3.8,4.0,4.2", help="true-phase points, dB")
    parser.add_argument("--blocks", type=int, default=RUN_BLOCKS, help="true-phase blocks per point")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    settings = Settings(args)
    points = fm.parse_grid(args.ebn0)
    rng = np.random.default_rng(args.seed)
    print(f"drop margin: word {settings.align:016x}, THRESHOLD {settings.threshold}, "
          f"FAIL_DIST {settings.fail_dist}, FAIL_LIMIT {settings.fail_limit}, seed {args.seed}", flush=True)

    # Wrong phases must count in every block
    ok = zero_wrong_phases(settings, rng, args.draws)
    ok &= copy_phases(settings, rng, args.places, args.copy_blocks)

    # Rivals at the true phase must stay rare
    counted_ok, chance = rival_count(settings, rng, args.count_blocks, min(points))
    ok &= counted_ok
    ok &= random_true_phase(settings, rng, args.blocks, points, chance)
    ok &= zero_true_phase(settings, rng, args.blocks, points)

    print("PASS quality-drop margins" if ok else "FAIL quality-drop margins", flush=True)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
