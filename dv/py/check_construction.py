#!/usr/bin/env python3
# =============================================================================
# check_construction.py
# Model construction against the independent reference
# =============================================================================
"""Compares the model's code construction with construction_ref.py: the
directed vectors of dv/tests/cases/, a seeded random sweep, the operation
limits, the node map of section 11.3 and the DCI syndrome columns, the last
against py3gpp's CRC and interleaver."""

import glob
import os
import random

import numpy as np
from py3gpp.helper import polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode

import construction_ref as ref
import model_cli as cli

OTHER, RATE0, RATE1, REP, SPC = 0, 1, 2, 3, 4


def model_construct(points, list_log2=0, pe_per_path=32):
    commands = [f"construct {op} {a} {e} {list_log2} {pe_per_path}" for op, a, e in points]
    return [cli.fields(reply) if reply != "invalid" else None for reply in cli.run(commands)]


def same_code(tally, expected, got, label):
    if not tally.check(got is not None, f"{label}: model refused a valid point"):
        return
    n_log = int(got["n_log"])
    pc = [i for i, bit in enumerate(cli.bits(got["pc"])) if bit]
    tally.check(2 ** n_log == expected["n"], f"{label}: N {2 ** n_log} expected {expected['n']}")
    tally.check(int(got["k"]) == expected["k"], f"{label}: K {got['k']} expected {expected['k']}")
    tally.check(int(got["mode"]) == expected["mode"], f"{label}: mode {got['mode']} expected {expected['mode']}")
    tally.check(int(got["n_pc"]) == expected["n_pc"] and int(got["n_pc_wm"]) == expected["n_pc_wm"],
                f"{label}: nPC {got['n_pc']}/{got['n_pc_wm']} expected {expected['n_pc']}/{expected['n_pc_wm']}")
    tally.check(cli.bits(got["frozen"]) == expected["frozen"], f"{label}: frozen set differs")
    tally.check(pc == expected["pc"], f"{label}: PC set {pc} expected {expected['pc']}")


# -----------------------------------------------------------------------------
# Node map of section 11.3, classified top-down from the leaves of each node
# -----------------------------------------------------------------------------
def node_map(frozen, pc, list_size, pe_per_path):
    n_len = len(frozen)
    types = [OTHER] * (2 * n_len)

    def visit(node_id, low, size):
        if size == 1:
            return
        f = frozen[low:low + size]
        p = pc[low:low + size]
        kind = OTHER
        if any(p):
            kind = OTHER
        elif all(f):
            kind = RATE0
        elif size <= pe_per_path and all(f[:-1]) and not f[-1]:
            kind = REP
        elif size <= pe_per_path and list_size > 1 and not any(f):
            kind = RATE1
        elif size <= pe_per_path and list_size > 1 and f[0] and not any(f[1:]):
            kind = SPC
        types[node_id] = kind
        visit(2 * node_id, low, size // 2)
        visit(2 * node_id + 1, low + size // 2, size // 2)

    visit(1, 0, n_len)
    return types


def main():
    tally = cli.Tally()
    rng = random.Random(20261220)
    folder = os.path.join(cli.ROOT, "dv", "tests", "cases")

    # Directed vectors
    paths = sorted(glob.glob(os.path.join(folder, "construction_*.txt")))
    tally.check(len(paths) > 0, f"no construction vectors in {folder}")
    vectors = [ref.read_vector(path) for path in paths]
    replies = model_construct([(v["op"], v["a"], v["e"]) for v in vectors])
    for path, vector, got in zip(paths, vectors, replies):
        same_code(tally, vector, got, os.path.basename(path))
    print(f"directed vectors: {len(vectors)} files")

    # Random sweep inside and around the limits
    points = []
    while len(points) < 1500:
        op = rng.choice([1, 2, 3, 9, 10])
        a = rng.randint(8, 1030)
        e = rng.randint(16, 8300) if rng.random() < 0.5 else rng.randint(16, 1100)
        if op in (1, 10):
            a = rng.randint(10, 142)
        if op == 2 and rng.random() < 0.8:
            a, e = 32, 864
        points.append((op, a, e))
    checks = cli.run([f"check {op} {a} {e}" for op, a, e in points])
    for point, reply in zip(points, checks):
        tally.check(int(reply) == (ref.construct(*point) is not None), f"{point}: limit check {reply}")
    valid = [p for p in points if ref.construct(*p) is not None]
    for point, got in zip(valid, model_construct(valid)):
        same_code(tally, ref.construct(*point), got, str(point))
    print(f"random sweep: {len(points)} points, {len(valid)} inside the limits")

    # Node maps at several list sizes and element counts
    sample = rng.sample(valid, 200) + [(v["op"], v["a"], v["e"]) for v in vectors[:40]]
    for list_log2, pe_per_path in [(0, 32), (1, 16), (2, 16), (3, 32), (3, 1024)]:
        for point, got in zip(sample, model_construct(sample, list_log2, pe_per_path)):
            expected = ref.construct(*point)
            pc = [0] * expected["n"]
            for q in expected["pc"]:
                pc[q] = 1
            want = node_map(expected["frozen"], pc, 2 ** list_log2, pe_per_path)
            tally.check(cli.ints(got["node"]) == want, f"{point} L={2 ** list_log2} P={pe_per_path}: node map differs")
    print(f"node maps: {len(sample)} points at five list and PE settings")

    # DCI interleaver and syndrome columns against py3gpp
    dci = [p for p in valid if p[0] in (1, 10)][:150]
    for point, got in zip(dci, model_construct(dci)):
        _, a, _ = point
        k = a + 24
        ilv = cli.ints(got["ilv"])
        tally.check(ilv == [int(v) for v in polar_precode_interleave(k)], f"{point}: interleaver differs")
        columns = cli.ints(got["crc"])
        for _ in range(4):
            payload = np.array([rng.randint(0, 1) for _ in range(a)])
            rnti = rng.randint(0, 0xFFFF)
            block = np.concatenate([np.ones(24, int), payload])
            c = nrCRCEncode(block, "24C", rnti)[24:, 0]
            flip = rng.random() < 0.5
            if flip:
                c[rng.randrange(k)] ^= 1
            syndrome = columns[k]
            for index in range(k):
                if c[ilv[index]]:
                    syndrome ^= columns[index]
            tally.check((syndrome == rnti) != flip, f"{point}: syndrome {syndrome:06x} rnti {rnti:04x} flip {flip}")
    print(f"DCI syndrome columns: {len(dci)} points")

    print("py3gpp lacks the derivation of N, pre-freezing and PC bits: checked against construction_ref.py")
    tally.finish()


if __name__ == "__main__":
    main()
