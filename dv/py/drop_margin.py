#!/usr/bin/env python3
# Quality-drop margin of the decoded alignment field

import argparse
import sys

import numpy as np

import imt_float_model as fm
import imt_fixed_model as fx

FAIL_DIST_DEFAULT = 4
FAIL_LIMIT_DEFAULT = 4
THRESHOLD_DEFAULT = 8
CLEAN_CODES = range(2, 16)
ACCURACY_LOW_DB = 3.8
DROPS_ALLOWED = 0.01


def field_distance(decisions, align):
    return (decisions[:, 0, :fm.ALIGN_BITS] != align).sum(axis=1)


def wrong_phases(align_word, threshold):
    """Smallest decoded distance at every false marker of a clean all-zero payload, per LLR magnitude."""
    align = fm.align_bits(align_word)
    payload = np.zeros((3, fm.PAYLOAD_BITS), np.uint8)
    info = np.concatenate([np.broadcast_to(align, (3, fm.ALIGN_BITS)), payload], axis=1)
    stream = fm.encode_blocks(info.reshape(3, fm.K, fm.K)).reshape(-1)
    block = fm.N * fm.N
    starts = [start for start in range(block + 1, 2 * block)
              if np.count_nonzero(stream[start:start + fm.ALIGN_BITS] != align) <= threshold]
    if not starts:
        return [], []
    bits = np.stack([stream[start:start + block].reshape(fm.ROWS, fm.N) for start in starts])
    clip_table, _ = fx.default_mean_table()
    smallest = []
    for code in CLEAN_CODES:
        llr = np.where(bits == 1, -code, code)
        _, _, mean = fx.condition(llr, fx.GAIN_DEFAULT)
        clip = clip_table[np.minimum(fx.MEAN_ENTRIES - 1, mean)]
        dec = fx.decode_codes(llr, clip, np.full(len(starts), fm.SCALE_DEFAULT))
        smallest.append(int(field_distance(dec, align).min()))
    return [start - block for start in starts], smallest


def true_phase(ebn0, blocks, seed, align_word):
    """Decoded alignment-field distances of noisy blocks at the true phase."""
    rng = fm.point_rng(seed, ebn0)
    payload, code = fm.make_blocks(rng, blocks, align_word)
    llr = fx.quantize(fm.channel_llr(rng, code, ebn0), fm.LLR_SCALE_DEFAULT)
    _, _, mean = fx.condition(llr, fx.GAIN_DEFAULT)
    clip_table, scale_table = fx.default_mean_table()
    clip, scale, _ = fx.block_parameters(mean, fx.MEAN_ENTRIES - 1, clip_table, scale_table)
    dec = fx.decode_codes(llr, clip, scale)
    ber = np.count_nonzero(fm.payload_of(dec) != payload) / payload.size
    return field_distance(dec, fm.align_bits(align_word)), ber


def main():
    parser = argparse.ArgumentParser(description="Decoded alignment-field distance at wrong and true phases")
    parser.add_argument("--align", type=lambda text: int(text, 16), default=fm.ALIGN_DEFAULT,
                        help="alignment word in hex")
    parser.add_argument("--words", type=int, default=4, help="random alignment words besides the default")
    parser.add_argument("--ebn0", default="3.4,3.8,4.2", help="true-phase points, dB")
    parser.add_argument("--blocks", type=int, default=200)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--fail-dist", type=int, default=FAIL_DIST_DEFAULT)
    parser.add_argument("--fail-limit", type=int, default=FAIL_LIMIT_DEFAULT)
    args = parser.parse_args()
    ok = True

    # Decode the false markers of the word at every clean LLR magnitude
    starts, smallest = wrong_phases(args.align, THRESHOLD_DEFAULT)
    print(f"wrong phase: word {args.align:016x}, markers at {starts}, smallest decoded distance "
          f"for LLR magnitudes {CLEAN_CODES.start}..{CLEAN_CODES.stop - 1}: {smallest}", flush=True)
    if not smallest or min(smallest) <= args.fail_dist:
        print(f"FAIL a wrong phase of the word decodes within FAIL_DIST {args.fail_dist}", flush=True)
        ok = False

    # Show other words, which the default FAIL_DIST does not promise to separate
    rng = np.random.default_rng(args.seed)
    drawn = 0
    while drawn < args.words:
        word = int(rng.integers(0, 1 << 62)) << 2 | int(rng.integers(0, 4))
        if not 24 <= bin(word).count("1") <= 40:
            continue
        drawn += 1
        _, other = wrong_phases(word, THRESHOLD_DEFAULT)
        print(f"wrong phase: word {word:016x}, smallest decoded distance per magnitude {other}", flush=True)

    # Estimate drops at the true phase from the share of counted blocks
    for ebn0 in fm.parse_grid(args.ebn0):
        distances, ber = true_phase(ebn0, args.blocks, args.seed, args.align)
        share = float(np.mean(distances > args.fail_dist))
        drops = args.blocks * share ** args.fail_limit
        print(f"true phase: ebn0 {ebn0} dB payload BER {ber:.2e} decoded distance max {distances.max()}, "
              f"counted share {share:.3f}, expected drops in {args.blocks} blocks {drops:.2e}", flush=True)
        if ebn0 >= ACCURACY_LOW_DB and drops >= DROPS_ALLOWED:
            print(f"FAIL the true phase would drop at {ebn0} dB", flush=True)
            ok = False

    print("PASS FAIL_DIST separates the phases" if ok else "FAIL quality-drop margin", flush=True)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
