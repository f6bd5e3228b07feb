#!/usr/bin/env python3
# Bit-exact fixed-point decoder model

import argparse
import sys

import numpy as np

import imt_float_model as fm

GAIN_DEFAULT = 8
CLIP_BASE_DEFAULT = 8
CLIP_STEP = 2
MEAN_ENTRIES = 16
CMAG_MAX = 15
RMAG_MAX = 31
LLR_MIN = -16
LLR_MAX = 15


def quantize(llr, llr_scale):
    """Round the channel LLR to the 5-bit two's-complement input code."""
    return np.clip(np.rint(llr * llr_scale), LLR_MIN, LLR_MAX).astype(np.int64)


def condition(code, gain, erased=None):
    """Return sign, magnitude and block mean of the conditioned LLRs, erased positions at magnitude 0."""
    sign = (code < 0).astype(np.uint8)
    mag = np.minimum(CMAG_MAX, (np.abs(np.maximum(code, -CMAG_MAX)) * gain + 4) >> 3)
    if erased is not None:
        mag = np.where(erased, 0, mag)
    count = code.shape[0]
    mean = mag.reshape(count, -1).sum(axis=1) >> 14
    return sign, mag, mean


def mean_table(clip_base, scale):
    clip = np.minimum(RMAG_MAX, clip_base + CLIP_STEP * np.arange(MEAN_ENTRIES))
    return clip, np.full(MEAN_ENTRIES, scale)


def default_mean_table():
    return mean_table(CLIP_BASE_DEFAULT, fm.SCALE_DEFAULT)


def block_parameters(mean, previous_mean, clip_table, scale_table):
    """Clip bound and beta scale of each block, taken from the mean of the block before."""
    index = np.concatenate([[previous_mean], mean[:-1]])
    return clip_table[index], scale_table[index], int(mean[-1])


def siso_fixed(rs, rm, cs, cm, alpha, beta, clip, last):
    """One pass over lines (L, 128); beta and clip are per-line columns (L, 1)."""
    lines = rm.shape[0]
    key = rm * fm.N + np.arange(fm.N)
    dec, best_metric, positions, has_comp, comp_metric = fm.chase_candidates(rm, key, rs.astype(bool))
    if last:
        return None, None, dec

    # Extrinsic values
    delta = 1 - 2 * dec.astype(np.int64)
    r_val = np.where(rs == 1, -rm, rm)
    pad = np.zeros((lines, 1), np.int64)
    d_pos = np.take_along_axis(np.concatenate([delta, pad + 1], axis=1), positions, axis=1)
    r_pos = np.take_along_axis(np.concatenate([r_val, pad], axis=1), positions, axis=1)
    m_pos = np.take_along_axis(np.concatenate([rm, pad], axis=1), positions, axis=1)

    # Give beta only where R holds a reliability
    no_comp = np.where(m_pos == 0, 0, d_pos * beta)
    w_pos = np.where(has_comp, d_pos * (comp_metric - best_metric[:, None]) - r_pos, no_comp)
    extrinsic = fm.scatter(np.where(rm == 0, 0, delta * beta), positions, w_pos)

    # Scale, clip and add the channel value
    scaled = np.sign(extrinsic) * ((np.abs(extrinsic) * alpha + 8) >> 4)
    clipped = np.sign(scaled) * np.minimum(np.abs(scaled), clip)
    total = np.where(cs == 1, -cm, cm) + clipped

    # Form the next R, keeping the channel sign on zero
    next_rm = np.minimum(RMAG_MAX, np.abs(total))
    next_rs = np.where(total < 0, 1, np.where(total > 0, 0, cs)).astype(np.uint8)
    return next_rs, next_rm, dec


def other_syndromes_zero(dec, column_pass):
    """True per block when every line across the pass orientation is a codeword."""
    lines = dec if column_pass else dec.transpose(0, 2, 1)
    syn = (lines[:, :, :fm.CYC_N].astype(np.float32) @ fm.SYN_BITS).astype(np.int64) & 1
    par = lines.sum(axis=2, dtype=np.int64) & 1
    return ~(syn.any(axis=2) | (par != 0)).any(axis=1)


def decode_fixed(cs, cm, clip, scale, alpha_codes, beta_codes, early_term=False):
    """Six passes over (B, 128, 128) conditioned values; returns decisions and passes run."""
    count = cs.shape[0]
    clip_line = np.repeat(clip, fm.ROWS)[:, None]
    scale_line = np.repeat(scale, fm.ROWS)[:, None]
    rs, rm = cs, cm
    final = np.zeros_like(cs)
    passes = np.full(count, 6)
    done = np.zeros(count, bool)
    for m in range(6):
        column_pass = (m % 2) == 1
        last = m == 5
        alpha = 0 if last else alpha_codes[m]
        beta = 0 if last else np.minimum(RMAG_MAX, (beta_codes[m] * scale_line + 8) >> 4)
        next_rs, next_rm, dec = siso_fixed(
            fm.to_lines(rs, column_pass), fm.to_lines(rm, column_pass),
            fm.to_lines(cs, column_pass), fm.to_lines(cm, column_pass),
            alpha, beta, clip_line, last)
        dec = fm.from_lines(dec, count, column_pass)

        # Freeze the decisions of blocks that terminated
        fresh = ~done
        final[fresh] = dec[fresh]
        if early_term and 2 <= m <= 4:
            stop = fresh & other_syndromes_zero(dec, column_pass)
            passes[stop] = m + 1
            done |= stop
        if not last:
            rs = fm.from_lines(next_rs, count, column_pass)
            rm = fm.from_lines(next_rm, count, column_pass)
    return final, passes


def decode_codes(code, clip, scale, alpha=fm.ALPHA_DEFAULT, beta=fm.BETA_DEFAULT, erased=None):
    """Condition (B, 128, 128) input codes at the default gain and decode them with early termination."""
    cs, cm, _ = condition(code, GAIN_DEFAULT, erased)
    dec, _ = decode_fixed(cs, cm, clip, scale, alpha, beta, early_term=True)
    return dec


def main():
    parser = argparse.ArgumentParser(description="Bit-exact fixed-point decoder BER curve")
    parser.add_argument("--ebn0", default="3.8:4.5:0.1", help="start:stop:step or a comma list, dB")
    parser.add_argument("--blocks", type=int, default=200)
    parser.add_argument("--batch", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--alpha", type=fm.parse_table, default=fm.ALPHA_DEFAULT, help="passes 1..5, 1/16 units")
    parser.add_argument("--beta", type=fm.parse_table, default=fm.BETA_DEFAULT, help="passes 1..5, register codes")
    parser.add_argument("--scale", type=int, default=fm.SCALE_DEFAULT, help="beta scale of every mean-table entry")
    parser.add_argument("--clip-base", type=int, default=CLIP_BASE_DEFAULT, help="clip bound of mean-table entry 0")
    parser.add_argument("--gain", type=int, default=GAIN_DEFAULT, help="conditioning gain, 1/8 units")
    parser.add_argument("--llr-scale", type=float, default=fm.LLR_SCALE_DEFAULT, help="input LSBs per LLR unit")
    parser.add_argument("--early-term", action="store_true")
    parser.add_argument("--align", type=lambda v: int(v, 16), default=fm.ALIGN_DEFAULT)
    parser.add_argument("--csv")
    args = parser.parse_args()

    clip_table, scale_table = mean_table(args.clip_base, args.scale)
    print(f"fixed model: LLR scale {args.llr_scale}, gain {args.gain}, alpha {args.alpha}, beta {args.beta}, "
          f"scale {args.scale}, clip {clip_table.min()}..{clip_table.max()}, "
          f"early termination {'on' if args.early_term else 'off'}", flush=True)

    # Blocks run in order, and every point starts as after a receive reset
    state = {"mean": MEAN_ENTRIES - 1}

    def decode_point(rng, ebn0, count, first):
        if first:
            state["mean"] = MEAN_ENTRIES - 1
        payload, code = fm.make_blocks(rng, count, args.align)
        llr_code = quantize(fm.channel_llr(rng, code, ebn0), args.llr_scale)
        cs, cm, mean = condition(llr_code, args.gain)
        clip, scale, state["mean"] = block_parameters(mean, state["mean"], clip_table, scale_table)
        dec, _ = decode_fixed(cs, cm, clip, scale, args.alpha, args.beta, args.early_term)
        return int(np.count_nonzero(fm.payload_of(dec) != payload))

    decode_point.seed = args.seed
    fm.run_curve("fixed model", fm.parse_grid(args.ebn0), args.blocks, args.batch, decode_point, args.csv)
    return 0


if __name__ == "__main__":
    sys.exit(main())
