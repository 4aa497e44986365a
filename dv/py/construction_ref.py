#!/usr/bin/env python3
# =============================================================================
# construction_ref.py
# Polar code construction written from the standard
# =============================================================================
"""Code construction of 3GPP TS 38.212, clauses 5.3.1, 5.3.1.2 and 5.4.1.1,
written apart from the C++ model. Run as a script it writes the directed
construction vectors into dv/tests/cases/."""

import os
import sys
from fractions import Fraction

from py3gpp.helper import frozen_pos_table

RELIABILITY = [int(v) for v in frozen_pos_table]

# Subblock interleaver pattern P(i), 3GPP TS 38.212 Table 5.4.1.1-1
SUBBLOCK_P = [0, 1, 2, 4, 3, 5, 6, 7, 8, 16, 9, 17, 10, 18, 11, 19,
              12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31]

FAMILY_OF_OP = {1: "dci", 10: "dci", 2: "bch", 3: "uci", 9: "uci"}
MODE_NAMES = {0: "repeat", 1: "puncture", 2: "shorten"}


def ceil_log2(value):
    return (value - 1).bit_length()


def crc_length(family, a):
    if family == "uci":
        return 6 if a <= 19 else 11
    return 24


def within_limits(op, a, e):
    """Operation limits of the interface specification, section 8.2."""
    family = FAMILY_OF_OP.get(op)
    if family is None:
        return False
    if family == "bch":
        return a == 32 and e == 864
    k = a + crc_length(family, a)
    if family == "dci":
        return 12 <= a <= 140 and k <= e <= 8192
    n_pc = 3 if a <= 19 else 0
    if not 12 <= a <= 1012:
        return False
    if e >= 1088 and a >= 360:
        return False
    return k + n_pc <= e <= 8192


def mother_length(k, e, n_max):
    """Clause 5.3.1: returns n with N = 2^n."""
    e_log = ceil_log2(e)
    if Fraction(e) <= Fraction(9, 8) * 2 ** (e_log - 1) and Fraction(k, e) < Fraction(9, 16):
        n1 = e_log - 1
    else:
        n1 = e_log
    n2 = ceil_log2(8 * k)
    return max(min(n1, n2, n_max), 5)


def subblock_pattern(n_len):
    return [SUBBLOCK_P[(32 * j) // n_len] * (n_len // 32) + j % (n_len // 32) for j in range(n_len)]


def rate_mode(k, e, n_len):
    """Clause 5.4.1.1: 0 repetition, 1 puncturing, 2 shortening."""
    if e >= n_len:
        return 0
    if Fraction(k, e) <= Fraction(7, 16):
        return 1
    return 2


def pre_frozen_set(n_len, e, mode):
    pattern = subblock_pattern(n_len)
    frozen = set()
    if mode == 1:
        frozen.update(pattern[: n_len - e])
        if Fraction(e) >= Fraction(3 * n_len, 4):
            bound = Fraction(3 * n_len, 4) - Fraction(e, 2)
        else:
            bound = Fraction(9 * n_len, 16) - Fraction(e, 4)
        limit = -((-bound.numerator) // bound.denominator)
        frozen.update(range(limit))
    elif mode == 2:
        frozen.update(pattern[e:])
    return frozen


def row_weight(index):
    return 2 ** bin(index).count("1")


def construct(op, a, e):
    """Returns a dict with n, k, mode, n_pc, n_pc_wm, frozen (list of 0/1),
    pc (sorted list) and info (sorted list of data positions), or None."""
    if not within_limits(op, a, e):
        return None
    family = FAMILY_OF_OP[op]
    k = a + crc_length(family, a)
    n_max = 10 if family == "uci" else 9
    n_log = mother_length(k, e, n_max)
    n_len = 2 ** n_log
    mode = rate_mode(k, e, n_len)

    n_pc = 3 if family == "uci" and a <= 19 else 0
    n_pc_wm = 1 if n_pc and e - k + 3 > 192 else 0

    blocked = pre_frozen_set(n_len, e, mode)
    usable = [q for q in RELIABILITY if q < n_len and q not in blocked]
    if len(usable) < k + n_pc:
        return None
    chosen = usable[len(usable) - (k + n_pc):]

    pc_set = set(chosen[: n_pc - n_pc_wm])
    if n_pc_wm:
        candidates = chosen[n_pc:]
        lightest = min(row_weight(q) for q in candidates)
        pc_set.add([q for q in candidates if row_weight(q) == lightest][-1])

    frozen = [0 if q in chosen else 1 for q in range(n_len)]
    return {
        "op": op, "a": a, "e": e, "n": n_len, "k": k, "mode": mode,
        "n_pc": n_pc, "n_pc_wm": n_pc_wm, "frozen": frozen,
        "pc": sorted(pc_set), "info": sorted(set(chosen) - pc_set),
    }


# -----------------------------------------------------------------------------
# Directed vectors
# -----------------------------------------------------------------------------
DCI_A = [12, 19, 40, 64, 100, 140]
DCI_E = [108, 140, 216, 300, 432, 500, 864, 1024, 2000, 8192]
UCI_A = [12, 15, 19, 20, 32, 64, 117, 200, 359, 512, 1012]
UCI_E = [108, 216, 432, 600, 1024, 1087, 1088, 2000, 8192]

# Puncturing with 4E >= 3N where the rounding of the prefix 3N/4 - E/2 moves
# an information position
PREFIX_POINTS = [(10, 12, 96), (9, 13, 48)]


def vector_points():
    points = [(2, 32, 864)]
    points += [(10, a, e) for a in DCI_A for e in DCI_E]
    points += [(9, a, e) for a in UCI_A for e in UCI_E]
    points += PREFIX_POINTS
    return [p for p in points if construct(*p) is not None]


def write_vector(folder, code):
    family = FAMILY_OF_OP[code["op"]]
    name = f"construction_{family}_{code['a']}_{code['e']}.txt"
    lines = [
        "# Generated by dv/py/construction_ref.py from 3GPP TS 38.212, clauses 5.3.1 and 5.4.1.1",
        f"op {code['op']}",
        f"a {code['a']}",
        f"e {code['e']}",
        f"n {code['n']}",
        f"k {code['k']}",
        f"mode {MODE_NAMES[code['mode']]}",
        f"n_pc {code['n_pc']}",
        f"n_pc_wm {code['n_pc_wm']}",
        "pc " + (" ".join(str(q) for q in code["pc"]) if code["pc"] else "-"),
        "frozen " + "".join(str(b) for b in code["frozen"]),
    ]
    with open(os.path.join(folder, name), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return name


def read_vector(path):
    fields = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            key, value = line.split(None, 1)
            fields[key] = value.strip()
    modes = {name: value for value, name in MODE_NAMES.items()}
    return {
        "op": int(fields["op"]), "a": int(fields["a"]), "e": int(fields["e"]),
        "n": int(fields["n"]), "k": int(fields["k"]), "mode": modes[fields["mode"]],
        "n_pc": int(fields["n_pc"]), "n_pc_wm": int(fields["n_pc_wm"]),
        "pc": [] if fields["pc"] == "-" else [int(v) for v in fields["pc"].split()],
        "frozen": [int(ch) for ch in fields["frozen"]],
    }


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    folder = sys.argv[1] if len(sys.argv) > 1 else os.path.join(here, "..", "tests", "cases")
    os.makedirs(folder, exist_ok=True)
    names = [write_vector(folder, construct(*point)) for point in vector_points()]
    print(f"{len(names)} construction vectors written to {os.path.normpath(folder)}")


if __name__ == "__main__":
    main()
