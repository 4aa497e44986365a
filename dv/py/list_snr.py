#!/usr/bin/env python3
# =============================================================================
# list_snr.py
# Operating points of the random list decoding tests
# =============================================================================
"""Finds the Es/N0 at which the bit-true model reaches a block error rate of
3e-2 at L = 8 for a spread of (A, E) points, with the testbench's QPSK LLR
source, and fits the gap to the QPSK Shannon limit as
c0 + c1 / sqrt(K) + c2 log2(E / N) + c3 log2(N) + c4 R + c5 R^2 + c6 R^3,
with R = K / E and the log2(E / N) term for repetition only. The points are
a fixed list and a seeded draw like the tests', spread over every N.
The random list decoding tests draw their Es/N0 around that fit. Run as a
script it prints every point and the fitted coefficients."""

import math
import random
import sys

import numpy as np

import model_cli as cli

ENCODE_OP = {9: 3, 10: 1}
TARGET_BLER = 3.0e-2
BLOCKS = 150
DRAWN_EACH_N = 5
STEP_DB = 0.5
LLR_SCALE = 2.0

# (op, A, E) over the range of both decode operations
POINTS = [
    (9, 12, 24), (9, 15, 40), (9, 19, 64), (9, 12, 200), (9, 20, 100), (9, 30, 200),
    (9, 60, 150), (9, 100, 150), (9, 117, 1024), (9, 200, 600), (9, 300, 1000),
    (9, 500, 1087), (9, 40, 2000), (9, 12, 8192),
    (10, 12, 108), (10, 40, 216), (10, 60, 432), (10, 100, 300), (10, 140, 864),
    (10, 140, 170), (10, 30, 8192),
]


def drawn_points(rng):
    """Random points as the tests draw them, DRAWN_EACH_N at every N."""
    count = {}
    points = []
    while len(points) < 6 * DRAWN_EACH_N:
        op = 10 if rng.randint(0, 2) == 0 else 9
        if op == 10:
            a = rng.randint(12, 140)
        else:
            a = rng.choice([rng.randint(12, 19), rng.randint(20, 120), rng.randint(20, 1012)])
        k = k_of(op, a) + (3 if op == 9 and a <= 19 else 0)
        e = int(math.exp(rng.uniform(math.log(k), math.log(8192))))
        reply = cli.run([f"construct {op} {a} {e} 0 1"])[0]
        if reply == "invalid":
            continue
        n = 1 << int(cli.fields(reply)["n_log"])
        if count.get(n, 0) >= DRAWN_EACH_N:
            continue
        count[n] = count.get(n, 0) + 1
        points.append((op, a, e))
    return points


def k_of(op, a):
    if op == 9:
        return a + (6 if a <= 19 else 11)
    return a + 24


def shannon_db(k, e):
    """Es/N0 at which QPSK with Gray mapping carries 2 K / E bits a symbol."""
    return 10.0 * math.log10(2.0 ** (2.0 * k / e) - 1.0)


def channel_llrs(bits, es_n0_db, rng):
    """Same rule as the testbench source: 8-bit LLRs, rounded half away from 0."""
    n0 = 10.0 ** (-es_n0_db / 10.0)
    amp = math.sqrt(0.5)
    x = np.where(np.array(bits) == 1, -amp, amp)
    y = x + math.sqrt(n0 / 2.0) * rng.standard_normal(len(bits))
    value = LLR_SCALE * 4.0 * amp * y / n0
    rounded = np.sign(value) * np.floor(np.abs(value) + 0.5)
    return np.clip(rounded, -128, 127).astype(int)


def bler(op, a, e, es_n0_db, rng, blocks):
    payloads = [[rng.integers(0, 2) for _ in range(a)] for _ in range(blocks)]
    replies = cli.run([f"encode {ENCODE_OP[op]} {a} {e} 0 {cli.bit_text(p)}" for p in payloads])
    commands = []
    for reply in replies:
        llr = channel_llrs(cli.bits(cli.fields(reply)["f"]), es_n0_db, rng)
        commands.append(f"decode {op} {a} {e} 0 3 32 0 0 {cli.int_text(llr)} -")
    errors = 0
    for payload, reply in zip(payloads, cli.run(commands)):
        got = cli.fields(reply)
        errors += int(got["status"]) != 0 or cli.bits(got["payload"]) != payload
    return errors / blocks


def crossing(op, a, e, rng):
    """Es/N0 at the target, interpolated on log BLER between grid steps."""
    start = shannon_db(k_of(op, a), e)
    previous = None
    for step in range(24):
        snr = start + STEP_DB * step
        rate = bler(op, a, e, snr, rng, BLOCKS)
        if rate <= TARGET_BLER:
            if previous is None or previous[1] <= 0.0:
                return snr
            low = math.log10(previous[1])
            high = math.log10(max(rate, 0.5 / BLOCKS))
            return previous[0] + STEP_DB * (low - math.log10(TARGET_BLER)) / (low - high)
        previous = (snr, rate)
    return None


def main():
    rng = np.random.default_rng(5)
    rows = []
    for op, a, e in POINTS + drawn_points(random.Random(5)):
        snr = crossing(op, a, e, rng)
        if snr is None:
            print(f"op {op} A {a} E {e}: target not reached")
            sys.exit(1)
        k = k_of(op, a)
        n = 1 << int(cli.fields(cli.run([f"construct {op} {a} {e} 0 1"])[0])["n_log"])
        gap = snr - shannon_db(k, e)
        rate = k / e
        rows.append(([1.0, 1.0 / math.sqrt(k), math.log2(max(e / n, 1.0)), math.log2(n), rate,
                      rate ** 2, rate ** 3], gap))
        print(f"op {op:2d} A {a:4d} E {e:4d} K {k:4d} N {n:4d}  Es/N0 {snr:6.2f} dB  gap {gap:5.2f} dB")
    design = np.array([terms for terms, _ in rows])
    gaps = np.array([gap for _, gap in rows])
    coefficients, *_ = np.linalg.lstsq(design, gaps, rcond=None)
    worst = max(abs(float(np.dot(coefficients, terms)) - gap) for terms, gap in rows)
    names = ["1", "1 / sqrt(K)", "log2(E / N)", "log2(N)", "R", "R^2", "R^3"]
    print("gap fit: " + " + ".join(f"{c:.3f} {name}" for c, name in zip(coefficients, names))
          + f" dB, worst residual {worst:.2f} dB")


if __name__ == "__main__":
    main()
