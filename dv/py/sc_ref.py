#!/usr/bin/env python3
# =============================================================================
# sc_ref.py
# Plain fixed-point successive-cancellation reference
# =============================================================================
"""Recursive successive-cancellation decoder with the arithmetic of the
interface specification, section 11.2, and no special nodes, together with
rate recovery and combining of sections 11.1 and 16. Run as a script it
checks that the model at L = 1 takes the same decision at every u index and
recovers the same mother-code LLRs."""

import random
import sys

import construction_ref as ref
import model_cli as cli
from check_encoder import channel_interleave

sys.setrecursionlimit(10000)


def sat(value, low, high):
    return max(low, min(high, value))


def sc_decode(mother, frozen, pc):
    """Returns the u vector decided by plain successive cancellation."""
    n_len = len(mother)
    u = [0] * n_len
    register = [0, 0, 0, 0, 0]
    pc_set = set(pc)

    def leaf(value, index):
        register.append(register.pop(0))
        if index in pc_set:
            bit = register[0]
        elif frozen[index]:
            bit = 0
        else:
            bit = 1 if value < 0 else 0
            register[0] ^= bit
        u[index] = bit
        return [bit]

    def node(alpha, low):
        if len(alpha) == 1:
            return leaf(alpha[0], low)
        half = len(alpha) // 2
        upper, lower = alpha[:half], alpha[half:]
        left_in = []
        for x, y in zip(upper, lower):
            magnitude = min(abs(x), abs(y))
            left_in.append(-magnitude if (x < 0) != (y < 0) else magnitude)
        left = node(left_in, low)
        right_in = [sat(y - x if b else y + x, -127, 127) for x, y, b in zip(upper, lower, left)]
        right = node(right_in, low + half)
        return [b ^ c for b, c in zip(left, right)] + right

    node(list(mother), 0)
    return u


def recover(code, llr, shift, family):
    """Section 11.1: mother-code LLRs from E received LLRs."""
    n_len, e, mode = code["n"], code["e"], code["mode"]
    values = [sat(x >> shift, -32, 31) for x in llr]
    if family == "uci":
        order = channel_interleave(list(range(e)))
        selected = [0] * e
        for position, source in enumerate(order):
            selected[source] = values[position]
    else:
        selected = values
    if mode == 0:
        total = [0] * n_len
        for k, value in enumerate(selected):
            total[k % n_len] += value
        subblock = [sat(v, -32, 31) for v in total]
    elif mode == 1:
        subblock = [0] * (n_len - e) + selected
    else:
        subblock = selected + [31] * (n_len - e)
    mother = [0] * n_len
    for j, q in enumerate(ref.subblock_pattern(n_len)):
        mother[q] = subblock[j]
    return mother


def random_point(rng):
    op = rng.choice([9, 10])
    while True:
        if op == 10:
            a, e = rng.randint(12, 140), rng.choice([rng.randint(36, 300), rng.randint(36, 2000)])
        else:
            a = rng.choice([rng.randint(12, 19), rng.randint(20, 200), rng.randint(200, 1012)])
            e = rng.choice([rng.randint(20, 600), rng.randint(20, 2000)])
        if ref.construct(op, a, e) is not None:
            return op, a, e


def main():
    tally = cli.Tally()
    rng = random.Random(11)

    # Mother-code inputs with planted zeros and small values
    mother_cases = []
    for index in range(320):
        op, a, e = random_point(rng)
        code = ref.construct(op, a, e)
        style = index % 4
        if style == 3:
            # Runs of large values of one sign saturate the repetition sums
            mother = []
            while len(mother) < code["n"]:
                sign = rng.choice([-1, 1])
                mother += [sign * rng.randint(20, 32) if rng.random() < 0.7 else -sign * rng.randint(0, 32)
                           for _ in range(8)]
            mother = [sat(v, -32, 31) for v in mother[:code["n"]]]
        elif style == 0:
            mother = [rng.randint(-32, 31) for _ in range(code["n"])]
        elif style == 1:
            mother = [0 if rng.random() < 0.3 else rng.randint(-32, 31) for _ in range(code["n"])]
        else:
            mother = [rng.randint(-2, 2) for _ in range(code["n"])]
        pe_per_path = rng.choice([2, 16, 32, 1024])
        mother_cases.append((op, a, e, pe_per_path, mother, code))
    replies = cli.run([f"mother {op} {a} {e} 0 0 {p} {cli.int_text(m)}" for op, a, e, p, m, _ in mother_cases])
    for (op, a, e, p, mother, code), reply in zip(mother_cases, replies):
        got = cli.fields(reply)
        want = sc_decode(mother, code["frozen"], code["pc"])
        tally.check(cli.bits(got["u"]) == want, f"op {op} A {a} E {e} P {p}: L=1 decisions differ from SC")
    print(f"mother-code inputs: {len(mother_cases)} decodes at L = 1")

    # Received inputs through rate recovery, punctured and shifted
    received = []
    for index in range(200):
        op, a, e = random_point(rng)
        if index % 2 == 0:
            while ref.construct(op, a, e)["mode"] != 1:
                op, a, e = random_point(rng)
        code = ref.construct(op, a, e)
        llr = [rng.randint(-128, 127) if rng.random() < 0.5 else rng.randint(-12, 12) for _ in range(e)]
        shift = rng.randint(0, 7)
        comb_mode = rng.choice([0, 1, 2])
        stored = [rng.randint(-32, 31) for _ in range(code["n"])]
        received.append((op, a, e, shift, llr, comb_mode, stored, code))
    commands = []
    for op, a, e, shift, llr, comb_mode, stored, _ in received:
        commands.append(f"rrec {op} {a} {e} {shift} {cli.int_text(llr)}")
        commands.append(f"decode {op} {a} {e} 0 0 32 {shift} {comb_mode} {cli.int_text(llr)} {cli.int_text(stored)}")
    replies = cli.run(commands)
    for index, (op, a, e, shift, llr, comb_mode, stored, code) in enumerate(received):
        label = f"op {op} A {a} E {e} shift {shift} comb {comb_mode}"
        family = ref.FAMILY_OF_OP[op]
        mother = recover(code, llr, shift, family)
        tally.check(cli.ints(replies[2 * index]) == mother, f"{label}: rate recovery differs")
        if comb_mode == 1:
            mother = [sat(v, -32, 31) for v in mother]
        elif comb_mode == 2:
            mother = [sat(s + v, -32, 31) for s, v in zip(stored, mother)]
        got = cli.fields(replies[2 * index + 1])
        if comb_mode:
            tally.check(cli.ints(got["comb"]) == mother, f"{label}: combined LLRs differ")
        want = sc_decode(mother, code["frozen"], code["pc"])
        tally.check(cli.bits(got["u"]) == want, f"{label}: L=1 decisions differ from SC")
    print(f"received inputs: {len(received)} rate recoveries and decodes at L = 1")
    tally.finish()


if __name__ == "__main__":
    main()
