#!/usr/bin/env python3
# Quality-drop margin of the decoded alignment field

import argparse
import sys

import numpy as np

import imt_float_model as fm
import imt_fixed_model as fx

FAIL_DIST_DEFAULT = 16
THRESHOLD_DEFAULT = 8
CLEAN_CODE = 15


def field_distance(decisions, align):
    return (decisions[:, 0, :fm.ALIGN_BITS] != align).sum(axis=1)


def decode(code_llr, clip, scale):
    cs, cm, _ = fx.condition(code_llr, fx.GAIN_DEFAULT)
    dec, _ = fx.decode_fixed(cs, cm, clip, scale, fm.ALPHA_DEFAULT, fm.BETA_DEFAULT, early_term=True)
    return dec


def wrong_phases(align_word, threshold):
    """Clean all-zero-payload blocks framed at every false marker of one block."""
    align = fm.align_bits(align_word)
    payload = np.zeros((3, fm.PAYLOAD_BITS), np.uint8)
    info = np.concatenate([np.broadcast_to(align, (3, fm.ALIGN_BITS)), payload], axis=1)
    stream = fm.encode_blocks(info.reshape(3, fm.K, fm.K)).reshape(-1)
    block = fm.N * fm.N
    found = []
    for start in range(block + 1, 2 * block):
        if np.count_nonzero(stream[start:start + fm.ALIGN_BITS] != align) > threshold:
            continue
        bits = stream[start:start + block].reshape(1, fm.ROWS, fm.N)
        llr = np.where(bits == 1, -CLEAN_CODE, CLEAN_CODE)
        dec = decode(llr, np.array([fx.RMAG_MAX]), np.array([fm.SCALE_DEFAULT]))
        found.append((start - block, int(field_distance(dec, align)[0])))
    return found


def true_phase(ebn0, blocks, seed):
    """Decoded alignment-field distances of noisy blocks at the true phase."""
    rng = fm.point_rng(seed, ebn0)
    payload, code = fm.make_blocks(rng, blocks, fm.ALIGN_DEFAULT)
    llr = fx.quantize(fm.channel_llr(rng, code, ebn0), fm.LLR_SCALE_DEFAULT)
    _, _, mean = fx.condition(llr, fx.GAIN_DEFAULT)
    clip_table, scale_table = fx.mean_table(fx.CLIP_BASE_DEFAULT, fm.SCALE_DEFAULT)
    clip, scale, _ = fx.block_parameters(mean, fx.MEAN_ENTRIES - 1, clip_table, scale_table)
    dec = decode(llr, clip, scale)
    ber = np.count_nonzero(fm.payload_of(dec) != payload) / payload.size
    return field_distance(dec, fm.align_bits(fm.ALIGN_DEFAULT)), ber


def main():
    parser = argparse.ArgumentParser(description="Decoded alignment-field distance at wrong and true phases")
    parser.add_argument("--words", type=int, default=16, help="random alignment words besides the default")
    parser.add_argument("--ebn0", default="3.0,3.4,3.8,4.2", help="true-phase points, dB")
    parser.add_argument("--blocks", type=int, default=200)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--fail-dist", type=int, default=FAIL_DIST_DEFAULT)
    args = parser.parse_args()

    # Draw alignment words of usual weight
    rng = np.random.default_rng(args.seed)
    words = [fm.ALIGN_DEFAULT]
    while len(words) < args.words + 1:
        word = int(rng.integers(0, 1 << 62)) << 2 | int(rng.integers(0, 4))
        if 24 <= bin(word).count("1") <= 40:
            words.append(word)

    # Decode every false marker of an all-zero payload
    worst_wrong = fm.ALIGN_BITS
    for word in words:
        found = wrong_phases(word, THRESHOLD_DEFAULT)
        distances = sorted({distance for _, distance in found})
        print(f"wrong phase: align {word:016x} weight {bin(word).count('1')} "
              f"markers {len(found)} decoded distance {distances}", flush=True)
        if found:
            worst_wrong = min(worst_wrong, min(distance for _, distance in found))

    # Decode noisy blocks at the true phase
    worst_true = 0
    for ebn0 in fm.parse_grid(args.ebn0):
        distances, ber = true_phase(ebn0, args.blocks, args.seed)
        worst_true = max(worst_true, int(distances.max()))
        histogram = np.bincount(distances, minlength=12)[:12].tolist()
        print(f"true phase: ebn0 {ebn0} dB payload BER {ber:.2e} decoded distance max {distances.max()} "
              f"histogram 0..11 {histogram}", flush=True)

    print(f"margin: true phase at most {worst_true}, wrong phase at least {worst_wrong}, "
          f"FAIL_DIST {args.fail_dist}", flush=True)
    if worst_true <= args.fail_dist < worst_wrong:
        print("PASS FAIL_DIST separates the phases", flush=True)
        return 0
    print("FAIL FAIL_DIST does not separate the phases", flush=True)
    return 1


if __name__ == "__main__":
    sys.exit(main())
