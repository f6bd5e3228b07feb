#!/usr/bin/env python3
# Floating-point max-log Chase-Pyndiah reference

import argparse
import csv
import sys
import time

import numpy as np

N = 128
K = 120
CYC_N = 127
ROWS = 128
ALIGN_BITS = 64
PAYLOAD_BITS = 14336
INFO_BITS = K * K
RATE = PAYLOAD_BITS / (N * N)
GEN_POLY = 0b10001001
ALIGN_DEFAULT = 0xB5D38A1E6C47F902
ALPHA_DEFAULT = (8, 8, 10, 10, 12)
BETA_DEFAULT = (8, 10, 12, 14, 16)
SCALE_DEFAULT = 16
LLR_SCALE_DEFAULT = 1.0
LRP_COUNT = 4
PATTERNS = 1 << LRP_COUNT
NO_POS = -1
BIG = 1 << 30


def poly_mod(value, modulus):
    width = modulus.bit_length()
    while value.bit_length() >= width:
        value ^= modulus << (value.bit_length() - width)
    return value


# Build code constants
SYN_COLUMNS = np.array([poly_mod(1 << (CYC_N - 1 - j), GEN_POLY) for j in range(CYC_N)] + [0],
                       dtype=np.int64)
SYN_BITS = ((SYN_COLUMNS[:CYC_N, None] >> np.arange(7)) & 1).astype(np.float32)
SYN_TO_POS = np.full(128, NO_POS, dtype=np.int64)
SYN_TO_POS[SYN_COLUMNS[:CYC_N]] = np.arange(CYC_N)
PARITY_MATRIX = ((SYN_COLUMNS[:K, None] >> (6 - np.arange(7))) & 1).astype(np.float32)
PATTERN_BITS = ((np.arange(PATTERNS)[:, None] >> np.arange(LRP_COUNT)) & 1).astype(bool)
PATTERN_PARITY = PATTERN_BITS.sum(axis=1) & 1


def encode_lines(message):
    """Extended Hamming encode of the last axis (120 bits to 128)."""
    parity = (message.astype(np.float32) @ PARITY_MATRIX).astype(np.int64) & 1
    word = np.concatenate([message.astype(np.uint8), parity.astype(np.uint8)], axis=-1)
    overall = word.sum(axis=-1, keepdims=True, dtype=np.int64) & 1
    return np.concatenate([word, overall.astype(np.uint8)], axis=-1)


def encode_blocks(info):
    """Product encode of (B, 120, 120) information bits to (B, 128, 128)."""
    rows = encode_lines(info)
    return np.ascontiguousarray(encode_lines(rows.transpose(0, 2, 1)).transpose(0, 2, 1))


def align_bits(word):
    return np.array([(word >> k) & 1 for k in range(ALIGN_BITS)], dtype=np.uint8)


def make_blocks(rng, count, align_word):
    payload = rng.integers(0, 2, size=(count, PAYLOAD_BITS), dtype=np.uint8)
    info = np.concatenate([np.broadcast_to(align_bits(align_word), (count, ALIGN_BITS)), payload], axis=1)
    return payload, encode_blocks(info.reshape(count, K, K))


def channel_llr(rng, code, ebn0_db):
    """BPSK over AWGN, Es = 1, Es/N0 = RATE * Eb/N0, LLR = 2y/sigma^2."""
    sigma2 = 1.0 / (2.0 * RATE * 10.0 ** (ebn0_db / 10.0))
    y = 1.0 - 2.0 * code.astype(np.float64) + rng.normal(0.0, np.sqrt(sigma2), size=code.shape)
    return 2.0 * y / sigma2


def point_rng(seed, ebn0_db):
    return np.random.default_rng([seed, int(round(ebn0_db * 1000.0)) + 100000])


def chase_candidates(rel, key, y):
    """Shared Chase search over lines (L, 128).

    rel holds the reliabilities summed into metrics, key orders positions
    (lowest first, unique for a deterministic tie-break). Returns the
    decision, its metric, the list of at most 20 positions where a
    competitor can exist (128 marks an unused entry), the competitor
    flag and metric per entry.
    """
    lines = rel.shape[0]
    row = np.arange(lines)

    # Find the four least reliable positions
    part = np.argpartition(key, LRP_COUNT - 1, axis=1)[:, :LRP_COUNT]
    order = np.argsort(np.take_along_axis(key, part, axis=1), axis=1)
    lrp = np.take_along_axis(part, order, axis=1)

    # Syndrome and parity of the hard decisions
    s0 = ((y[:, :CYC_N].astype(np.float32) @ SYN_BITS).astype(np.int64) & 1) @ (1 << np.arange(7))
    q0 = y.sum(axis=1, dtype=np.int64) & 1

    # Syndrome and parity of every test pattern
    lrp_syn = SYN_COLUMNS[lrp]
    syn = np.repeat(s0[:, None], PATTERNS, axis=1)
    for k in range(LRP_COUNT):
        syn ^= np.where(PATTERN_BITS[None, :, k], lrp_syn[:, k, None], 0)
    par = q0[:, None] ^ PATTERN_PARITY[None, :]

    # Decode each pattern
    valid = ~((par == 0) & (syn != 0))
    corr = np.where(par == 1, np.where(syn == 0, CYC_N, SYN_TO_POS[syn]), NO_POS)

    # Metric of each candidate
    lrp_rel = np.take_along_axis(rel, lrp, axis=1)
    metric = (PATTERN_BITS[None, :, :] * lrp_rel[:, None, :]).sum(axis=2)
    corr_in_flip = (PATTERN_BITS[None, :, :] & (lrp[:, None, :] == corr[:, :, None])).any(axis=2)
    corr_rel = np.take_along_axis(rel, np.maximum(corr, 0), axis=1)
    metric = metric + np.where(corr >= 0, np.where(corr_in_flip, -corr_rel, corr_rel), 0)

    # Pick the decision, lowest pattern on a tie
    masked = np.where(valid, metric, BIG)
    best = np.argmin(masked, axis=1)
    best_metric = masked[row, best]

    # Mark candidate sets over the positions that can differ
    positions = np.concatenate([lrp, np.where(corr >= 0, corr, N)], axis=1)
    flip_hit = (lrp[:, :, None] == positions[:, None, :]).astype(np.float32)
    in_flip = (PATTERN_BITS.astype(np.float32)[None, :, :] @ flip_hit) > 0
    in_set = in_flip ^ (corr[:, :, None] == positions[:, None, :])
    best_set = in_set[row, best]

    # Find competitors
    differs = (in_set != best_set[:, None, :]) & valid[:, :, None]
    comp_metric = np.where(differs, metric[:, :, None], BIG).min(axis=1)
    has_comp = comp_metric < BIG

    # Apply the decision
    dec = np.concatenate([y.astype(np.uint8), np.zeros((lines, 1), np.uint8)], axis=1)
    for k in range(LRP_COUNT):
        dec[row, lrp[:, k]] ^= PATTERN_BITS[best, k].astype(np.uint8)
    best_corr = corr[row, best]
    dec[row, np.where(best_corr >= 0, best_corr, N)] ^= 1
    return dec[:, :N], best_metric, positions, has_comp, comp_metric


def scatter(default, positions, values):
    ext = np.concatenate([default, np.zeros((default.shape[0], 1), default.dtype)], axis=1)
    ext[np.arange(default.shape[0])[:, None], positions] = values
    return ext[:, :N]


def siso_float(r_in, c_in, alpha, beta, last):
    rel = np.abs(r_in)
    y = r_in < 0
    dec, best_metric, positions, has_comp, comp_metric = chase_candidates(rel, rel, y)
    if last:
        return None, dec
    delta = 1.0 - 2.0 * dec
    r_ext = np.concatenate([r_in, np.zeros((r_in.shape[0], 1))], axis=1)
    delta_ext = np.concatenate([delta, np.ones((r_in.shape[0], 1))], axis=1)
    d_pos = np.take_along_axis(delta_ext, positions, axis=1)
    r_pos = np.take_along_axis(r_ext, positions, axis=1)
    w_pos = np.where(has_comp, d_pos * (comp_metric - best_metric[:, None]) - r_pos, d_pos * beta)
    extrinsic = scatter(delta * beta, positions, w_pos)
    return c_in + alpha * extrinsic, dec


def to_lines(block, column_pass):
    if column_pass:
        block = block.transpose(0, 2, 1)
    return np.ascontiguousarray(block).reshape(-1, N)


def from_lines(lines, count, column_pass):
    block = lines.reshape(count, ROWS, N)
    if column_pass:
        block = block.transpose(0, 2, 1)
    return np.ascontiguousarray(block)


def decode_float(channel, alphas, betas):
    """Six passes over (B, 128, 128) LLRs, returns the pass-6 decisions."""
    count = channel.shape[0]
    r_blk = channel
    for m in range(6):
        column_pass = (m % 2) == 1
        last = m == 5
        alpha = 0.0 if last else alphas[m]
        beta = 0.0 if last else betas[m]
        r_next, dec = siso_float(to_lines(r_blk, column_pass), to_lines(channel, column_pass), alpha, beta, last)
        if not last:
            r_blk = from_lines(r_next, count, column_pass)
    return from_lines(dec, count, True)


def payload_of(decisions):
    count = decisions.shape[0]
    return decisions[:, :K, :K].reshape(count, INFO_BITS)[:, ALIGN_BITS:]


def float_tables(alpha_codes, beta_codes, scale_code, llr_scale):
    alphas = [a / 16.0 for a in alpha_codes]
    betas = [min(31, (b * scale_code + 8) >> 4) / llr_scale for b in beta_codes]
    return alphas, betas


def parse_grid(text):
    if ":" in text:
        start, stop, step = (float(v) for v in text.split(":"))
        count = int(round((stop - start) / step)) + 1
        return [round(start + i * step, 4) for i in range(count)]
    return [float(v) for v in text.split(",")]


def parse_table(text):
    values = [int(v, 0) for v in text.split(",")]
    if len(values) != 5 or any(v < 0 or v > 31 for v in values):
        raise argparse.ArgumentTypeError("need five 5-bit values for passes 1 to 5")
    return tuple(values)


def write_csv(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["ebn0_db", "blocks", "bit_errors", "bits", "ber"])
        for ebn0, blocks, errors, bits in rows:
            writer.writerow([f"{ebn0:.3f}", blocks, errors, bits, f"{errors / bits:.6e}"])


def run_curve(name, grid, blocks, batch, decode_point, csv_path):
    rows = []
    print(f"{name}: {blocks} blocks per point, {len(grid)} points", flush=True)
    print(f"{'Eb/N0 dB':>9} {'errors':>9} {'bits':>10} {'BER':>11} {'time s':>7}", flush=True)
    start = time.time()
    for ebn0 in grid:
        t0 = time.time()
        errors = 0
        done = 0
        rng = point_rng(decode_point.seed, ebn0)
        while done < blocks:
            count = min(batch, blocks - done)
            errors += decode_point(rng, ebn0, count, done == 0)
            done += count
        bits = blocks * PAYLOAD_BITS
        rows.append((ebn0, blocks, errors, bits))
        print(f"{ebn0:9.3f} {errors:9d} {bits:10d} {errors / bits:11.3e} {time.time() - t0:7.1f}", flush=True)
    print(f"{name}: total {time.time() - start:.1f} s", flush=True)
    if csv_path:
        write_csv(csv_path, rows)
        print(f"{name}: wrote {csv_path}", flush=True)
    return rows


def self_test():
    import galois

    failures = 0
    code = galois.BCH(127, 120)
    rng = np.random.default_rng(1)

    # Compare the row encoder with galois
    message = rng.integers(0, 2, size=(200, K), dtype=np.uint8)
    ours = encode_lines(message)
    ref = code.encode(galois.GF2(message)).view(np.ndarray).astype(np.uint8)
    ref = np.concatenate([ref, (ref.sum(axis=1, keepdims=True) & 1).astype(np.uint8)], axis=1)
    bad = int((ours != ref).any(axis=1).sum())
    print(f"self-test: row encoder vs galois, {bad} of 200 words differ", flush=True)
    failures += bad

    # Check every row and column of a product block with galois
    _, blocks = make_blocks(rng, 2, ALIGN_DEFAULT)
    lines = np.concatenate([blocks.reshape(-1, N), blocks.transpose(0, 2, 1).reshape(-1, N)])
    detected = code.detect(galois.GF2(lines[:, :CYC_N]))
    bad = int(np.count_nonzero(detected)) + int(np.count_nonzero(lines.sum(axis=1) & 1))
    print(f"self-test: {lines.shape[0]} product-block lines, {bad} not codewords", flush=True)
    failures += bad

    # Decode a noiseless block
    alphas, betas = float_tables(ALPHA_DEFAULT, BETA_DEFAULT, SCALE_DEFAULT, LLR_SCALE_DEFAULT)
    dec = decode_float(4.0 * (1.0 - 2.0 * blocks), alphas, betas)
    bad = int(np.count_nonzero(dec != blocks))
    print(f"self-test: noiseless decode, {bad} bit errors", flush=True)
    failures += bad
    return failures


def main():
    parser = argparse.ArgumentParser(description="Floating-point max-log Chase-Pyndiah BER curve")
    parser.add_argument("--ebn0", default="3.8:4.5:0.1", help="start:stop:step or a comma list, dB")
    parser.add_argument("--blocks", type=int, default=200)
    parser.add_argument("--batch", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--alpha", type=parse_table, default=ALPHA_DEFAULT, help="passes 1..5, 1/16 units")
    parser.add_argument("--beta", type=parse_table, default=BETA_DEFAULT, help="passes 1..5, register codes")
    parser.add_argument("--scale", type=int, default=SCALE_DEFAULT, help="beta scale, 1/16 units")
    parser.add_argument("--llr-scale", type=float, default=LLR_SCALE_DEFAULT,
                        help="input LSBs per LLR unit of the fixed-point model, sets the float beta")
    parser.add_argument("--align", type=lambda v: int(v, 16), default=ALIGN_DEFAULT)
    parser.add_argument("--csv")
    parser.add_argument("--self-test", action="store_true")
    args = parser.parse_args()

    if args.self_test:
        failures = self_test()
        print("self-test: " + ("PASS" if failures == 0 else "FAIL"), flush=True)
        return 0 if failures == 0 else 1

    alphas, betas = float_tables(args.alpha, args.beta, args.scale, args.llr_scale)
    print("float model: alpha " + " ".join(f"{a:.4f}" for a in alphas)
          + ", beta " + " ".join(f"{b:.4f}" for b in betas), flush=True)

    def decode_point(rng, ebn0, count, first):
        payload, code = make_blocks(rng, count, args.align)
        dec = decode_float(channel_llr(rng, code, ebn0), alphas, betas)
        return int(np.count_nonzero(payload_of(dec) != payload))

    decode_point.seed = args.seed
    run_curve("float model", parse_grid(args.ebn0), args.blocks, args.batch, decode_point, args.csv)
    return 0


if __name__ == "__main__":
    sys.exit(main())
