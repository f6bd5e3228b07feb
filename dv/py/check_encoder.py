#!/usr/bin/env python3
# Transmitted blocks against galois

import argparse
import re
import sys
from pathlib import Path

import numpy as np

try:
    import galois
except ImportError as err:
    print(f"FAIL galois not importable: {err}", flush=True)
    sys.exit(1)

ROOT = Path(__file__).resolve().parents[2]
N = 128
CYC_N = 127
K = 120
ALIGN_BITS = 64
PAYLOAD_BITS = 14336
WORD_BITS = 160
WORDS = 90
MAX_REPORTS = 10


class DumpError(Exception):
    pass


def align_default():
    text = (ROOT / "rtl/include/imt_regmap.vh").read_text()
    match = re.search(r"IMT_ALIGN_DEFAULT\s*=\s*64'h([0-9a-fA-F_]+)", text)
    if not match:
        raise DumpError("IMT_ALIGN_DEFAULT not found in the register map")
    return int(match.group(1).replace("_", ""), 16)


def to_bits(text, width):
    if not re.fullmatch(rf"[0-9a-fA-F]{{{width // 4}}}", text):
        raise DumpError(f"'{text}' is not {width // 4} hex digits")
    value = int(text, 16)
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def read_dump(path):
    rows = {}
    words = {}
    aligns = {}
    pending_align = None
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        fields = line.split()
        if not fields:
            continue
        try:
            if fields[0] == "blk" and len(fields) == 5 and fields[2] == "row":
                block, row = int(fields[1]), int(fields[3])
                if not 0 <= row < N:
                    raise DumpError(f"row {row} out of range")
                if (block, row) in rows:
                    raise DumpError(f"block {block} row {row} repeated")
                rows[(block, row)] = to_bits(fields[4], N)
                if pending_align is not None:
                    aligns[block] = pending_align
                    pending_align = None
            elif fields[0] == "align" and len(fields) == 2:
                to_bits(fields[1], ALIGN_BITS)
                pending_align = int(fields[1], 16)
            elif fields[0] == "pay" and len(fields) == 4:
                block, word = int(fields[1]), int(fields[2])
                if not 0 <= word < WORDS:
                    raise DumpError(f"word {word} out of range")
                if (block, word) in words:
                    raise DumpError(f"block {block} word {word} repeated")
                words[(block, word)] = to_bits(fields[3], WORD_BITS)
            else:
                raise DumpError("expected 'align <hex>', 'blk <n> row <r> <hex>' or 'pay <n> <w> <hex>'")
        except (DumpError, ValueError) as err:
            raise DumpError(f"line {number}: {err}") from err

    # Assemble complete blocks
    blocks = sorted({b for b, _ in rows} | {b for b, _ in words})
    if not blocks:
        raise DumpError("no blocks")
    assembled = []
    for block in blocks:
        missing_rows = [r for r in range(N) if (block, r) not in rows]
        missing_words = [w for w in range(WORDS) if (block, w) not in words]
        if missing_rows or missing_words:
            raise DumpError(f"block {block} lacks {len(missing_rows)} rows and {len(missing_words)} payload words")
        matrix = np.array([rows[(block, r)] for r in range(N)])
        payload = np.concatenate([words[(block, w)] for w in range(WORDS)])[:PAYLOAD_BITS]
        assembled.append((block, matrix, payload, aligns.get(block)))
    return assembled


def check_lines(code, lines):
    """Return the indices of lines that are not extended codewords."""
    expected = code.encode(galois.GF2(lines[:, :K])).view(np.ndarray).astype(np.uint8)
    parity = expected.sum(axis=1) & 1
    wrong = (expected != lines[:, :CYC_N]).any(axis=1) | (parity != lines[:, CYC_N])
    return np.flatnonzero(wrong)


def main():
    parser = argparse.ArgumentParser(description="Check transmitted blocks with galois")
    parser.add_argument("--tx-dump", required=True)
    parser.add_argument("--align", help="alignment word in hex, default from the register map")
    args = parser.parse_args()

    code = galois.BCH(CYC_N, K)
    try:
        align = int(args.align, 16) if args.align else align_default()
        blocks = read_dump(Path(args.tx_dump))
    except (OSError, DumpError, ValueError) as err:
        print(f"FAIL dump: {err}", flush=True)
        return 1
    print(f"dump: {len(blocks)} blocks, default alignment word {align:016X}", flush=True)

    failures = 0
    for block, matrix, payload, block_align in blocks:
        errors = []
        word = align if block_align is None else block_align
        align_bits = np.array([(word >> k) & 1 for k in range(ALIGN_BITS)], dtype=np.uint8)

        # Check every row and column
        for name, lines in (("row", matrix), ("column", matrix.T)):
            for index in check_lines(code, lines):
                errors.append(f"{name} {index} is not a codeword")

        # Check the alignment word and payload placement
        info = matrix[:K, :K].reshape(-1)
        for k in np.flatnonzero(info[:ALIGN_BITS] != align_bits):
            errors.append(f"alignment bit {k} (row 0 column {k}) wrong")
        for i in np.flatnonzero(info[ALIGN_BITS:] != payload):
            bit = ALIGN_BITS + i
            errors.append(f"payload bit {i} (word {i // WORD_BITS} bit {i % WORD_BITS}, "
                          f"row {bit // K} column {bit % K}) wrong")

        if errors:
            failures += 1
            print(f"FAIL block {block}: {len(errors)} errors", flush=True)
            for text in errors[:MAX_REPORTS]:
                print(f"  {text}", flush=True)
        else:
            print(f"block {block}: 128 rows, 128 columns, alignment word and payload match", flush=True)

    print("PASS encoder" if failures == 0 else f"FAIL encoder, {failures} of {len(blocks)} blocks", flush=True)
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
