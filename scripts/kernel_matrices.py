#!/usr/bin/env python3
"""Check the Hankel factorization of the five-tap depth kernel.

The printed M = 5 matrices of "VLSI-Friendly Filtering Algorithms for Deep
Neural Networks" (section 4.2, Algorithm 2) are checked against the direct
form, corrected matrices are derived for the printed pre-sums and checked
bit-exact, and the result is written as reStructuredText for doc/kernel.rst.

Usage: kernel_matrices.py [--out FILE] [--check] [--vectors N] [--seed S]
"""

import argparse
import random
import sys
from fractions import Fraction
from pathlib import Path

TAPS = 5
OUTPUTS = 5
LEVELS = TAPS + OUTPUTS - 1
PRESUMS = 14
QTY_BITS = 20
WEIGHT_BITS = 12

DEFAULT_OUT = Path(__file__).resolve().parent.parent / "doc" / "kernel_matrices.rst"

# Printed pre-sums s0..s13 of D(14), as the taps that each one adds
PRESUM_TAPS = [
    (0,),
    (0, 1),
    (0, 2),
    (0, 1, 2, 3),
    (1,),
    (0, 4),
    (1, 3),
    (2, 3),
    (2,),
    (1, 4),
    (3,),
    (2, 4),
    (3, 4),
    (4,),
]

# Printed T(5x14), as the columns that hold a one in each row
PRINTED_T5_ONES = [
    (0, 1, 2, 3, 4),
    (1, 2, 3, 4, 6),
    (2, 3, 6, 7, 10),
    (3, 6, 7, 10, 11),
    (4, 10, 11, 12, 13),
]

# Printed T(14x9), as {column: entry} per row. The print has fifteen rows and
# its last row reaches past column 8, so it is kept here exactly as printed.
PRINTED_T14 = [
    {0: 1, 1: -1, 2: -1, 3: 1, 4: -1},
    {1: 1, 3: -1},
    {2: 1, 3: -1},
    {3: 1},
    {1: -1, 2: 1, 3: 1, 4: -1, 5: -1},
    {4: 1},
    {3: -1, 4: 1},
    {3: -1, 5: 1},
    {1: -1, 2: 1, 3: 1, 4: -1, 5: -1},
    {4: 1},
    {3: 1, 4: -1, 5: -1, 6: 1, 7: -1},
    {6: 1},
    {7: 1},
    {8: 1},
    {8: -1, 9: -1, 10: -1, 11: -1, 12: 1},
]


def presum_matrix():
    """S(14x5): s = S w."""
    return [[1 if i in taps else 0 for i in range(TAPS)] for taps in PRESUM_TAPS]


def hankel_target(j, i):
    """Coefficient vector over x of w_i in y_j for the direct form."""
    return [1 if n == i + j else 0 for n in range(LEVELS)]


def factor_tensor(t5, t14, s_mat):
    """Coefficient of w_i x_n in y_j for Y = T5 diag(S w) T14 X."""
    out = {}
    for j in range(OUTPUTS):
        for i in range(TAPS):
            vec = [0] * LEVELS
            for k in range(PRESUMS):
                scale = t5[j][k] * s_mat[k][i]
                if scale:
                    for n in range(LEVELS):
                        vec[n] += scale * t14[k][n]
            out[(j, i)] = vec
    return out


def tensor_faults(t5, t14, s_mat):
    """(j, i) pairs where the factorized form differs from the direct form."""
    tensor = factor_tensor(t5, t14, s_mat)
    return [key for key, vec in sorted(tensor.items()) if vec != hankel_target(*key)]


def direct(x, w):
    return [sum(w[i] * x[i + j] for i in range(TAPS)) for j in range(OUTPUTS)]


def factorized(x, w, t5, t14, s_mat):
    s = [sum(s_mat[k][i] * w[i] for i in range(TAPS)) for k in range(PRESUMS)]
    a = [sum(t14[k][n] * x[n] for n in range(LEVELS)) for k in range(PRESUMS)]
    m = [s[k] * a[k] for k in range(PRESUMS)]
    return [sum(t5[j][k] * m[k] for k in range(PRESUMS)) for j in range(OUTPUTS)]


def test_vectors(count, seed):
    """Random levels and weights, plus the corners of both ranges."""
    qty_max = (1 << QTY_BITS) - 1
    w_min = -(1 << (WEIGHT_BITS - 1))
    w_max = (1 << (WEIGHT_BITS - 1)) - 1
    vectors = []
    for x_fill in (0, qty_max):
        for w_fill in (w_min, w_max, 0, -1, 1):
            vectors.append(([x_fill] * LEVELS, [w_fill] * TAPS))
    for n in range(LEVELS):
        for i in range(TAPS):
            x = [0] * LEVELS
            x[n] = qty_max
            w = [0] * TAPS
            w[i] = w_min
            vectors.append((x, w))
    rng = random.Random(seed)
    for _ in range(count):
        x = [rng.choice((0, qty_max, rng.randrange(qty_max + 1))) for _ in range(LEVELS)]
        w = [rng.choice((w_min, w_max, rng.randint(w_min, w_max))) for _ in range(TAPS)]
        vectors.append((x, w))
    return vectors


def count_mismatches(vectors, t5, t14, s_mat):
    return sum(1 for x, w in vectors if factorized(x, w, t5, t14, s_mat) != direct(x, w))


def solve_exact(rows, rhs):
    """Unique solution of rows * u = rhs over the rationals, or None."""
    n_rows = len(rows)
    n_cols = len(rows[0])
    aug = [[Fraction(v) for v in rows[r]] + [Fraction(rhs[r])] for r in range(n_rows)]
    pivots = []
    r = 0
    for c in range(n_cols):
        pivot = next((p for p in range(r, n_rows) if aug[p][c] != 0), None)
        if pivot is None:
            return None
        aug[r], aug[pivot] = aug[pivot], aug[r]
        lead = aug[r][c]
        aug[r] = [v / lead for v in aug[r]]
        for p in range(n_rows):
            if p != r and aug[p][c] != 0:
                factor = aug[p][c]
                aug[p] = [vp - factor * vr for vp, vr in zip(aug[p], aug[r])]
        pivots.append(c)
        r += 1
    if any(aug[p][n_cols] != 0 for p in range(r, n_rows)):
        return None
    return [aug[p][n_cols] for p in range(n_cols)]


def derive(s_mat):
    """Corrected T(5x14) and T(14x9) for the given pre-sums.

    T(5x14) has a one where tap j is part of pre-sum k. Then y_j collects
    w_i x_n through every pre-sum that holds both w_i and w_j, which gives one
    linear equation per tap pair in the rows of T(14x9).
    """
    t5 = [[s_mat[k][j] for k in range(PRESUMS)] for j in range(OUTPUTS)]
    pairs = [(j, i) for j in range(OUTPUTS) for i in range(j, TAPS)]
    rows = [[t5[j][k] * s_mat[k][i] for k in range(PRESUMS)] for j, i in pairs]
    t14 = [[0] * LEVELS for _ in range(PRESUMS)]
    for n in range(LEVELS):
        rhs = [1 if n == i + j else 0 for j, i in pairs]
        column = solve_exact(rows, rhs)
        if column is None:
            return None
        for k in range(PRESUMS):
            if column[k].denominator != 1:
                return None
            t14[k][n] = int(column[k])
    return t5, t14


def term_list(coeffs, symbol):
    parts = []
    for idx, c in enumerate(coeffs):
        if c == 0:
            continue
        sign = "-" if c < 0 else "+"
        mag = "" if abs(c) == 1 else f"{abs(c)} "
        parts.append(f"{sign} {mag}{symbol}{idx}")
    text = " ".join(parts)
    return text[2:] if text.startswith("+ ") else "-" + text[2:]


def simple_table(header, rows):
    widths = [max(len(str(r[c])) for r in [header] + rows) for c in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)), rule]
    lines += ["  ".join(str(v).ljust(w) for v, w in zip(r, widths)) for r in rows]
    lines.append(rule)
    return [line.rstrip() for line in lines]


def render(t5, t14, s_mat):
    out = [
        ".. Generated by scripts/kernel_matrices.py. Do not edit by hand.",
        "",
        "Pre-sums",
        "^^^^^^^^",
        "",
    ]
    out += simple_table(
        ["Pre-sum", "Taps"],
        [[f"s{k}", term_list(s_mat[k], "w")] for k in range(PRESUMS)],
    )
    out += ["", "Input transform T(14x9)", "^^^^^^^^^^^^^^^^^^^^^^^", ""]
    out += simple_table(
        ["Row"] + [f"x{n}" for n in range(LEVELS)] + ["Pre-add"],
        [[f"a{k}"] + [str(v) for v in t14[k]] + [term_list(t14[k], "x")] for k in range(PRESUMS)],
    )
    out += ["", "Output transform T(5x14)", "^^^^^^^^^^^^^^^^^^^^^^^^", ""]
    out += simple_table(
        ["Row"] + [f"m{k}" for k in range(PRESUMS)] + ["Sum"],
        [[f"y{j}"] + [str(v) for v in t5[j]] + [term_list(t5[j], "m")] for j in range(OUTPUTS)],
    )
    out.append("")
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=Path, default=DEFAULT_OUT)
    parser.add_argument("--check", action="store_true",
                        help="fail if the output file differs instead of writing it")
    parser.add_argument("--vectors", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    s_mat = presum_matrix()
    vectors = test_vectors(args.vectors, args.seed)

    # Printed matrices
    printed_t5 = [[1 if k in ones else 0 for k in range(PRESUMS)] for ones in PRINTED_T5_ONES]
    print(f"printed T(14x9) has {len(PRINTED_T14)} rows, expected {PRESUMS}")
    wide = [r for r, row in enumerate(PRINTED_T14) if max(row) >= LEVELS]
    for r in wide:
        print(f"printed T(14x9) row {r} has entries past column {LEVELS - 1}")
    printed_t14 = [[row.get(n, 0) for n in range(LEVELS)] for row in PRINTED_T14[:PRESUMS]]
    faults = tensor_faults(printed_t5, printed_t14, s_mat)
    bad = count_mismatches(vectors, printed_t5, printed_t14, s_mat)
    print(f"printed matrices (first {PRESUMS} rows): {len(faults)} of {OUTPUTS * TAPS} "
          f"(y_j, w_i) terms wrong, {bad} of {len(vectors)} vectors wrong")
    printed_ok = not faults and bad == 0 and len(PRINTED_T14) == PRESUMS

    # Corrected matrices
    solved = derive(s_mat)
    if solved is None:
        print("FAIL: no integer T(14x9) exists for the printed pre-sums")
        return 1
    t5, t14 = solved
    entries = {v for row in t5 + t14 for v in row}
    if not entries <= {-1, 0, 1}:
        print(f"FAIL: corrected matrices hold entries {sorted(entries)}")
        return 1
    faults = tensor_faults(t5, t14, s_mat)
    if faults:
        print(f"FAIL: corrected matrices wrong for (y_j, w_i) {faults}")
        return 1
    bad = count_mismatches(vectors, t5, t14, s_mat)
    if bad:
        print(f"FAIL: corrected matrices wrong on {bad} of {len(vectors)} vectors")
        return 1
    changed = [k for k in range(PRESUMS) if t14[k] != printed_t14[k]]
    print(f"corrected T(14x9) differs from the print in rows {changed}")
    changed = [j for j in range(OUTPUTS) if t5[j] != printed_t5[j]]
    print(f"corrected T(5x14) differs from the print in rows {changed}")
    print(f"corrected matrices: all {OUTPUTS * TAPS} terms exact, "
          f"{len(vectors)} of {len(vectors)} vectors bit-exact")
    if printed_ok:
        print("note: the printed matrices passed as well")

    text = render(t5, t14, s_mat)
    if args.check:
        if not args.out.exists() or args.out.read_text() != text:
            print(f"FAIL: {args.out} is not up to date")
            return 1
        print(f"{args.out} is up to date")
    else:
        args.out.write_text(text)
        print(f"wrote {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
