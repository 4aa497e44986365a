#!/usr/bin/env python3
# =============================================================================
# list_ref.py
# Bit-true list decoder reference with special nodes
# =============================================================================
"""List decoder following the interface specification, sections 11.2 to
11.5 (8-bit LLRs, 16-bit saturating metrics, special nodes, survivor order
and final choice), on the construction of construction_ref.py and the node
map of check_construction.py. Run as a script it compares status, metric,
payload, winning u vector and every slot's metric with the model at
L = 2, 4 and 8."""

import random

import construction_ref as ref
import model_cli as cli
from check_construction import node_map, OTHER, RATE0, RATE1, REP, SPC
from fl_cascl import crc_ok
from py3gpp.helper import polar_precode_interleave

METRIC_MAX = 65535


def sat8(value):
    return max(-127, min(127, value))


def hd(value):
    return 1 if value < 0 else 0


def transform(bits):
    """x = u G for a block whose length is a power of two; also its inverse."""
    if len(bits) == 1:
        return list(bits)
    half = len(bits) // 2
    left, right = transform(bits[:half]), transform(bits[half:])
    return [x ^ y for x, y in zip(left, right)] + right


class Path:
    def __init__(self, alpha=None, u=None, register=None, metric=0):
        self.alpha = alpha if alpha is not None else {}
        self.u = u if u is not None else {}
        self.register = register if register is not None else [0, 0, 0, 0, 0]
        self.metric = metric
        self.stack = {}
        self.node_bits = []
        self.order = []

    def clone(self):
        twin = Path(dict(self.alpha), dict(self.u), list(self.register), self.metric)
        twin.stack = {key: list(value) for key, value in self.stack.items()}
        twin.node_bits = list(self.node_bits)
        twin.order = list(self.order)
        return twin

    def charge(self, amount):
        self.metric = min(METRIC_MAX, self.metric + amount)


class ListReference:
    def __init__(self, code, list_size, pe_per_path):
        self.code = code
        self.list_size = list_size
        pc = [0] * code["n"]
        for q in code["pc"]:
            pc[q] = 1
        self.pc = pc
        self.types = node_map(code["frozen"], pc, list_size, pe_per_path)

    # One list step: offers maps (path, bit) to the added penalty
    def step(self, paths, penalty, apply):
        offers = []
        for slot, path in enumerate(paths):
            for bit in (0, 1):
                offers.append((min(METRIC_MAX, path.metric + penalty(path, bit)), slot, bit))
        offers.sort()
        survivors = []
        for metric, slot, bit in offers[: self.list_size]:
            path = paths[slot].clone()
            apply(path, bit)
            path.metric = metric
            survivors.append(path)
        return survivors

    def settle(self, paths, low, size):
        """Writes a node's u bits and runs the parity register over them."""
        for path in paths:
            u_bits = transform(path.node_bits)
            for offset, bit in enumerate(u_bits):
                index = low + offset
                path.register = path.register[1:] + path.register[:1]
                if not self.code["frozen"][index]:
                    path.register[0] ^= bit
                path.u[index] = bit
        return paths

    def leaf(self, paths, index):
        frozen, is_pc = self.code["frozen"][index], self.pc[index]
        if frozen or is_pc:
            for path in paths:
                value = path.alpha[(index, 1)][0]
                path.register = path.register[1:] + path.register[:1]
                bit = path.register[0] if is_pc else 0
                if bit != hd(value):
                    path.charge(abs(value))
                path.u[index] = bit
                path.node_bits = [bit]
            return paths
        if self.list_size == 1:
            raise ValueError("the list reference runs at L > 1 only")

        def penalty(path, bit):
            value = path.alpha[(index, 1)][0]
            return abs(value) if bit != hd(value) else 0

        def apply(path, bit):
            path.register = path.register[1:] + path.register[:1]
            path.register[0] ^= bit
            path.u[index] = bit
            path.node_bits = [bit]

        return self.step(paths, penalty, apply)

    def special(self, paths, kind, low, size):
        key = (low, size)
        if kind == RATE0:
            for path in paths:
                path.charge(sum(-v for v in path.alpha[key] if v < 0))
                path.node_bits = [0] * size
        elif kind == REP:
            def penalty(path, bit):
                return sum(abs(v) for v in path.alpha[key] if hd(v) != bit)

            def apply(path, bit):
                path.node_bits = [bit] * size
            paths = self.step(paths, penalty, apply)
        elif kind in (RATE1, SPC):
            for path in paths:
                values = path.alpha[key]
                path.node_bits = [hd(v) for v in values]
                path.order = sorted(range(size), key=lambda i: (abs(values[i]), i))
                if kind == SPC and sum(path.node_bits) % 2:
                    path.node_bits[path.order[0]] ^= 1
                    path.charge(abs(values[path.order[0]]))
            if kind == RATE1:
                positions = range(min(self.list_size - 1, size))
            else:
                positions = range(1, min(self.list_size, size))
            for rank in positions:
                def penalty(path, bit, rank=rank):
                    if not bit:
                        return 0
                    values = path.alpha[key]
                    extra = abs(values[path.order[rank]])
                    if kind == SPC:
                        weakest = path.order[0]
                        moved = path.node_bits[weakest] != hd(values[weakest])
                        extra += -abs(values[weakest]) if moved else abs(values[weakest])
                    return extra

                def apply(path, bit, rank=rank):
                    if bit:
                        path.node_bits[path.order[rank]] ^= 1
                        if kind == SPC:
                            path.node_bits[path.order[0]] ^= 1
                paths = self.step(paths, penalty, apply)
        return self.settle(paths, low, size)

    def visit(self, paths, node_id, low, size):
        if size == 1:
            return self.leaf(paths, low)
        kind = self.types[node_id]
        if kind != OTHER:
            return self.special(paths, kind, low, size)
        half = size // 2
        for path in paths:
            a = path.alpha[(low, size)]
            path.alpha[(low, half)] = [
                (-1 if (x < 0) != (y < 0) else 1) * min(abs(x), abs(y)) for x, y in zip(a[:half], a[half:])]
        paths = self.visit(paths, 2 * node_id, low, half)
        for path in paths:
            path.stack[(low, size)] = path.node_bits
            a = path.alpha[(low, size)]
            path.alpha[(low + half, half)] = [
                sat8(y - x if b else y + x) for x, y, b in zip(a[:half], a[half:], path.node_bits)]
        paths = self.visit(paths, 2 * node_id + 1, low + half, half)
        for path in paths:
            left = path.stack.pop((low, size))
            right = path.node_bits
            path.node_bits = [x ^ y for x, y in zip(left, right)] + right
        return paths

    def decode(self, mother, rnti):
        n_len = self.code["n"]
        root = Path()
        root.alpha[(0, n_len)] = list(mother)
        paths = self.visit([root], 1, 0, n_len)

        k = self.code["k"]
        family = ref.FAMILY_OF_OP[self.code["op"]]
        source = list(polar_precode_interleave(k)) if family != "uci" else list(range(k))
        results = []
        for path in paths:
            c = [0] * k
            for position, index in enumerate(self.code["info"]):
                c[source[position]] = path.u[index]
            results.append((crc_ok(self.code, rnti, c), path.metric, c[: self.code["a"]],
                            [path.u[i] for i in range(n_len)]))
        passing = [slot for slot, r in enumerate(results) if r[0]]
        pool = passing if passing else list(range(len(results)))
        winner = min(pool, key=lambda slot: (results[slot][1], slot))
        return {"status": 0 if passing else 1, "metric": results[winner][1], "winner": winner,
                "payload": results[winner][2], "u": results[winner][3],
                "metrics": [r[1] for r in results]}


def main():
    tally = cli.Tally()
    rng = random.Random(3)
    cases = []
    while len(cases) < 150:
        op = rng.choice([9, 10])
        a = rng.choice([rng.randint(12, 19), rng.randint(20, 140)])
        e = rng.choice([rng.randint(20, 300), rng.randint(100, 600)])
        code = ref.construct(op, a, e)
        if code is None or code["n"] > 512:
            continue
        list_log2 = rng.choice([1, 2, 3])
        pe_per_path = rng.choice([4, 16, 32])
        style = rng.random()
        if style < 0.4:
            mother = [rng.randint(-32, 31) for _ in range(code["n"])]
        elif style < 0.7:
            mother = [rng.randint(-3, 3) for _ in range(code["n"])]
        else:
            mother = [0 if rng.random() < 0.3 else rng.randint(-32, 31) for _ in range(code["n"])]
        rnti = rng.randint(0, 0xFFFF) if op == 10 else 0
        cases.append((op, a, e, rnti, list_log2, pe_per_path, mother, code))

    # Noisy codewords with coarse LLRs, so that several survivors pass the
    # CRC, often with tied metrics
    noisy = []
    while len(noisy) < 150:
        op = rng.choice([9, 9, 10])
        a = rng.randint(12, 19) if op == 9 and rng.random() < 0.9 else rng.randint(20, 60)
        e = rng.randint(40, 400)
        code = ref.construct(op, a, e)
        if code is None or code["n"] > 512:
            continue
        noisy.append((op, a, e, [rng.randint(0, 1) for _ in range(a)], code))
    encode_op = {9: 3, 10: 1}
    replies = cli.run([f"encode {encode_op[op]} {a} {e} 0 {cli.bit_text(p)}" for op, a, e, p, _ in noisy])
    for (op, a, e, _, code), reply in zip(noisy, replies):
        codeword = cli.bits(cli.fields(reply)["d"])
        scale = rng.choice([1, 1, 2])
        mother = [max(-32, min(31, round((1 - 2 * b) * scale + rng.gauss(0, 1.6 * scale)))) for b in codeword]
        cases.append((op, a, e, 0, rng.choice([2, 3, 3]), rng.choice([4, 16, 32]), mother, code))

    # Mostly zero LLRs, where survivors tie and several of them pass
    while len(cases) < 500:
        op, a, e = 9, rng.randint(12, 19), rng.randint(30, 200)
        code = ref.construct(op, a, e)
        if code is None:
            continue
        mother = [rng.choice([0] * 12 + [1, -1]) for _ in range(code["n"])]
        cases.append((op, a, e, 0, 3, rng.choice([4, 16, 32]), mother, code))

    commands = [f"mother {op} {a} {e} {rnti} {ll} {p} {cli.int_text(m)}" for op, a, e, rnti, ll, p, m, _ in cases]
    several = tied = 0
    for (op, a, e, rnti, list_log2, pe_per_path, mother, code), reply in zip(cases, cli.run(commands)):
        passing = [m for m, ok in zip(cli.ints(cli.fields(reply)["metrics"]), cli.ints(cli.fields(reply)["passes"])) if ok]
        several += len(passing) > 1
        tied += len(set(passing)) < len(passing)
        label = f"op {op} A {a} E {e} L {2 ** list_log2} P {pe_per_path}"
        got = cli.fields(reply)
        want = ListReference(code, 2 ** list_log2, pe_per_path).decode(mother, rnti)
        tally.check(cli.ints(got["metrics"]) == want["metrics"],
                    f"{label}: slot metrics {got['metrics']} expected {want['metrics']}")
        tally.check(int(got["status"]) == want["status"] and int(got["metric"]) == want["metric"],
                    f"{label}: status {got['status']} metric {got['metric']} expected {want['status']} {want['metric']}")
        tally.check(cli.bits(got["payload"]) == want["payload"] and cli.bits(got["u"]) == want["u"],
                    f"{label}: payload or u differs")
    print(f"{len(cases)} list decodes at L = 2, 4 and 8, {several} with several passing survivors, "
          f"{tied} of them with tied passing metrics")
    tally.finish()


if __name__ == "__main__":
    main()
