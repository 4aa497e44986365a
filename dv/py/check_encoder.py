#!/usr/bin/env python3
# =============================================================================
# check_encoder.py
# Model encoder against py3gpp, step by step
# =============================================================================
"""Encodes seeded random payloads with the model and compares every
intermediate sequence with py3gpp 0.6.0 where it has the step, and with short
implementations from 3GPP TS 38.212 where it has not."""

import random

import numpy as np
from py3gpp.helper import polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarEncode import nrPolarEncode
from py3gpp.nrRateMatchPolar import nrRateMatchPolar, subblock_interleaving

import construction_ref as ref
import model_cli as cli

LACKING = [
    ("derivation of N from E and K", "construction_ref.py, clause 5.3.1"),
    ("pre-freezing for puncturing and shortening", "construction_ref.py, clause 5.4.1.1"),
    ("PC bit positions and values", "construction_ref.py and the parity register of clause 5.3.1.2 below"),
    ("bit selection for puncturing and shortening", "clause 5.4.1.2 formula below"),
    ("UCI channel interleaver", "clause 5.4.1.3 triangle below"),
    ("24 leading ones of the DCI CRC", "nrCRCEncode over the ones and the payload, ones removed"),
]


def pc_values(u_len, info, pc, data):
    """Clause 5.3.1.2: u with data bits and PC bits from the cyclic register."""
    u = [0] * u_len
    register = [0, 0, 0, 0, 0]
    info_set, pc_set = set(info), set(pc)
    taken = 0
    for index in range(u_len):
        register = register[1:] + register[:1]
        if index in pc_set:
            u[index] = register[0]
        elif index in info_set:
            u[index] = data[taken]
            taken += 1
            register[0] ^= u[index]
    return u


def select_bits(y, e, mode):
    """Clause 5.4.1.2 bit selection."""
    n_len = len(y)
    if mode == 0:
        return [y[k % n_len] for k in range(e)]
    if mode == 1:
        return [y[k + n_len - e] for k in range(e)]
    return [y[k] for k in range(e)]


def channel_interleave(e_bits):
    """Clause 5.4.1.3 with I_BIL = 1."""
    e = len(e_bits)
    side = 0
    while side * (side + 1) // 2 < e:
        side += 1
    table = {}
    k = 0
    for i in range(side):
        for j in range(side - i):
            if k < e:
                table[(i, j)] = e_bits[k]
            k += 1
    out = []
    for j in range(side):
        for i in range(side - j):
            if (i, j) in table:
                out.append(table[(i, j)])
    return out


def points(rng):
    chosen = [(2, 32, 864), (1, 40, 216), (1, 40, 108), (1, 12, 432), (1, 140, 432), (1, 100, 8192),
              (3, 12, 108), (3, 19, 216), (3, 19, 432), (3, 40, 108), (3, 117, 1024), (3, 359, 8192),
              (3, 1012, 1024), (3, 15, 1088), (3, 200, 432)]
    while len(chosen) < 160:
        op = rng.choice([1, 3])
        a = rng.randint(12, 140) if op == 1 else rng.choice([rng.randint(12, 19), rng.randint(20, 1012)])
        e = rng.choice([rng.randint(20, 1100), rng.randint(20, 8192)])
        if ref.construct(op, a, e) is not None:
            chosen.append((op, a, e))
    return chosen


def main():
    tally = cli.Tally()
    rng = random.Random(7)
    cases = []
    for op, a, e in points(rng):
        payload = [rng.randint(0, 1) for _ in range(a)]
        rnti = rng.randint(0, 0xFFFF) if op == 1 else 0
        cases.append((op, a, e, rnti, payload))
    replies = cli.run([f"encode {op} {a} {e} {rnti} {cli.bit_text(p)}" for op, a, e, rnti, p in cases])

    covered_full = 0
    for (op, a, e, rnti, payload), reply in zip(cases, replies):
        label = f"op {op} A {a} E {e}"
        got = cli.fields(reply)
        code = ref.construct(op, a, e)
        n_len, k, mode = code["n"], code["k"], code["mode"]
        n_log = n_len.bit_length() - 1
        interleaved = op in (1, 2)

        # CRC, with the DCI leading ones and RNTI mask
        if op == 1:
            block = np.concatenate([np.ones(24, int), payload])
            c = list(nrCRCEncode(block, "24C", rnti)[24:, 0])
        else:
            poly = "24C" if op == 2 else ("6" if a <= 19 else "11")
            c = list(nrCRCEncode(np.array(payload), poly)[:, 0])
        tally.check(cli.bits(got["c"]) == c, f"{label}: CRC attachment differs")

        # Input interleaver
        c_ilv = [c[i] for i in polar_precode_interleave(k)] if interleaved else c
        tally.check(cli.bits(got["c_ilv"]) == c_ilv, f"{label}: input interleaver differs")

        # Data and PC bits in u
        u = pc_values(n_len, code["info"], code["pc"], c_ilv)
        tally.check(cli.bits(got["u"]) == u, f"{label}: u differs")

        # G_N through py3gpp with every position carrying data
        d = list(nrPolarEncode(np.array(cli.bits(got["u"])), e, nmax=n_log, iil=False))
        tally.check(cli.bits(got["d"]) == d, f"{label}: G_N transform differs")

        # py3gpp's own encoder where its information set is the model's
        if mode == 0 and code["n_pc"] == 0:
            whole = list(nrPolarEncode(np.array(c), e, nmax=n_log, iil=interleaved))
            tally.check(cli.bits(got["d"]) == whole, f"{label}: nrPolarEncode differs")
            covered_full += 1

        # Subblock interleaver and bit selection
        y = [d[j] for j in subblock_interleaving(np.arange(n_len))]
        tally.check(cli.bits(got["y"]) == y, f"{label}: subblock interleaver differs")
        if mode == 0:
            selected = list(nrRateMatchPolar(np.array(d), k, e))
        else:
            selected = select_bits(y, e, mode)
        tally.check(cli.bits(got["e"]) == selected, f"{label}: bit selection differs")

        # Channel interleaver for UCI
        f = channel_interleave(selected) if op == 3 else selected
        tally.check(cli.bits(got["f"]) == f, f"{label}: transmitted codeword differs")

    print(f"{len(cases)} encodes, {covered_full} also through py3gpp's own nrPolarEncode")
    print("py3gpp lacks these steps, checked instead as follows:")
    for step, how in LACKING:
        print(f"  {step}: {how}")
    tally.finish()


if __name__ == "__main__":
    main()
