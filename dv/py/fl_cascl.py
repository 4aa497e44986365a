#!/usr/bin/env python3
# =============================================================================
# fl_cascl.py
# Floating-point CRC-aided list decoder reference
# =============================================================================
"""CA-SCL decoder in double precision with the min-sum rule, one fork per
information leaf and no special nodes, for the error-rate comparison with the
bit-true model. Run as a script it checks its decisions at L = 1 against
py3gpp's nrPolarDecode, and its payloads against the model at L = 8 where
both pass the CRC."""

import random

import numpy as np
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrPolarDecode import nrPolarDecode

import construction_ref as ref
import model_cli as cli
from check_encoder import channel_interleave

SHORTENED_LLR = 1.0e6


def scl_decode(mother, frozen, pc, list_size):
    """Returns the u vectors and metrics of the surviving paths, best first
    in slot order (ascending metric, parent, bit)."""
    n_len = len(mother)
    n_log = n_len.bit_length() - 1
    alpha = [np.zeros((1, n_len >> d)) for d in range(n_log + 1)]
    beta = [np.zeros((1, n_len >> d), dtype=np.uint8) for d in range(n_log + 1)]
    alpha[0][0] = mother
    u = np.zeros((1, n_len), dtype=np.uint8)
    register = np.zeros((1, 5), dtype=np.uint8)
    metric = np.zeros(1)
    state = {"alpha": alpha, "beta": beta, "u": u, "register": register, "metric": metric}
    pc_set = set(pc)

    def keep(parents):
        for d in range(n_log + 1):
            state["alpha"][d] = state["alpha"][d][parents]
            state["beta"][d] = state["beta"][d][parents]
        state["u"] = state["u"][parents]
        state["register"] = state["register"][parents]

    def leaf(index):
        value = state["alpha"][n_log][:, 0]
        state["register"] = np.roll(state["register"], -1, axis=1)
        hard = (value < 0).astype(np.uint8)
        if index in pc_set or frozen[index]:
            bit = state["register"][:, 0].copy() if index in pc_set else np.zeros_like(hard)
            state["metric"] = state["metric"] + np.where(bit != hard, np.abs(value), 0.0)
        else:
            paths = len(value)
            cand_metric = np.concatenate([state["metric"] + np.where(hard != 0, np.abs(value), 0.0),
                                          state["metric"] + np.where(hard != 1, np.abs(value), 0.0)])
            cand_parent = np.concatenate([np.arange(paths), np.arange(paths)])
            cand_bit = np.concatenate([np.zeros(paths, np.uint8), np.ones(paths, np.uint8)])
            order = np.lexsort((cand_bit, cand_parent, cand_metric))[:list_size]
            keep(cand_parent[order])
            state["metric"] = cand_metric[order]
            bit = cand_bit[order]
            state["register"][:, 0] ^= bit
        state["u"][:, index] = bit
        state["beta"][n_log][:, 0] = bit

    def node(depth, low):
        if depth == n_log:
            leaf(low)
            return
        half = (n_len >> depth) // 2
        a = state["alpha"][depth]
        upper, lower = a[:, :half], a[:, half:]
        state["alpha"][depth + 1] = np.sign(upper) * np.sign(lower) * np.minimum(np.abs(upper), np.abs(lower))
        node(depth + 1, low)
        # The left decisions wait in this depth's own rows, which forks in
        # the right subtree permute with the paths.
        state["beta"][depth][:, :half] = state["beta"][depth + 1]
        a = state["alpha"][depth]
        upper, lower = a[:, :half], a[:, half:]
        left = state["beta"][depth][:, :half]
        state["alpha"][depth + 1] = lower + (1.0 - 2.0 * left) * upper
        node(depth + 1, low + half)
        left = state["beta"][depth][:, :half]
        right = state["beta"][depth + 1]
        state["beta"][depth] = np.concatenate([left ^ right, right], axis=1)

    node(0, 0)
    return state["u"], state["metric"]


def crc_ok(code, rnti, c_bits):
    a, family = code["a"], ref.FAMILY_OF_OP[code["op"]]
    payload = np.array(c_bits[:a])
    if family == "dci":
        block = np.concatenate([np.ones(24, int), payload])
        expected = nrCRCEncode(block, "24C", rnti)[24:, 0]
    else:
        poly = "24C" if family == "bch" else ("6" if a <= 19 else "11")
        expected = nrCRCEncode(payload, poly)[:, 0]
    return list(expected) == list(c_bits)


def decode(code, mother, rnti, list_size):
    """Final choice of the interface specification, section 11.5."""
    us, metrics = scl_decode(np.asarray(mother, dtype=float), code["frozen"], code["pc"], list_size)
    family = ref.FAMILY_OF_OP[code["op"]]
    k = code["k"]
    source = list(polar_precode_interleave(k)) if family != "uci" else list(range(k))
    best, best_pass = None, None
    for slot in range(len(metrics)):
        c = [0] * k
        for position, index in enumerate(code["info"]):
            c[source[position]] = int(us[slot][index])
        passed = crc_ok(code, rnti, c)
        if best is None or metrics[slot] < metrics[best[0]]:
            best = (slot, c)
        if passed and (best_pass is None or metrics[slot] < metrics[best_pass[0]]):
            best_pass = (slot, c)
    chosen = best_pass or best
    return best_pass is not None, chosen[1][:code["a"]], us[chosen[0]]


def recover_float(code, llr):
    """Rate recovery in floating point, without scaling or clamping."""
    n_len, e, mode = code["n"], code["e"], code["mode"]
    values = list(llr)
    if ref.FAMILY_OF_OP[code["op"]] == "uci":
        order = channel_interleave(list(range(e)))
        selected = [0.0] * e
        for position, source in enumerate(order):
            selected[source] = values[position]
    else:
        selected = values
    subblock = np.zeros(n_len)
    if mode == 0:
        for k, value in enumerate(selected):
            subblock[k % n_len] += value
    elif mode == 1:
        subblock[n_len - e:] = selected
    else:
        subblock[:e] = selected
        subblock[e:] = SHORTENED_LLR
    mother = np.zeros(n_len)
    mother[ref.subblock_pattern(n_len)] = subblock
    return mother


def main():
    tally = cli.Tally()
    rng = random.Random(5)
    nprng = np.random.default_rng(5)

    # L = 1 against py3gpp's successive-cancellation decoder
    for _ in range(40):
        n_max = rng.choice([9, 10])
        n_len = 2 ** n_max
        k = rng.randint(30, 164)
        frozen_pos, info_pos = generate_5g_ranking(k, n_len)
        frozen = [0] * n_len
        for q in frozen_pos:
            frozen[int(q)] = 1
        rec = nprng.normal(0.5, 1.0, n_len) * rng.choice([1.0, 4.0])
        rec[nprng.random(n_len) < 0.1] = 0.0
        us, _ = scl_decode(rec, frozen, [], 1)
        mine = [int(us[0][q]) for q in info_pos]
        theirs = [int(v) for v in nrPolarDecode(rec, k, n_len, 1, nmax=n_max, iil=False)]
        tally.check(mine == theirs, f"N {n_len} K {k}: L=1 decisions differ from nrPolarDecode")
    print("40 decodes at L = 1 against nrPolarDecode")

    # L = 8 against the model on noisy codewords
    points = [(10, 40, 216), (9, 17, 240), (9, 117, 1024), (10, 64, 108), (9, 200, 432)]
    cases = []
    for op, a, e in points:
        for _ in range(6):
            payload = [rng.randint(0, 1) for _ in range(a)]
            rnti = rng.randint(0, 0xFFFF) if op == 10 else 0
            cases.append((op, a, e, rnti, payload))
    encode_op = {9: 3, 10: 1}
    replies = cli.run([f"encode {encode_op[op]} {a} {e} {rnti} {cli.bit_text(p)}" for op, a, e, rnti, p in cases])
    decodes = []
    for (op, a, e, rnti, payload), reply in zip(cases, replies):
        bits = np.array(cli.bits(cli.fields(reply)["f"]))
        llr = (1.0 - 2.0 * bits) * 2.0 / 0.7 + nprng.normal(0.0, 1.0, e) * 2.0 / 0.7
        decodes.append(((op, a, e, rnti, payload), llr))
    commands = []
    for (op, a, e, rnti, _), llr in decodes:
        quantized = [int(v) for v in np.clip(np.round(llr * 4.0), -128, 127)]
        commands.append(f"decode {op} {a} {e} {rnti} 3 32 0 0 {cli.int_text(quantized)} -")
    for ((op, a, e, rnti, payload), llr), reply in zip(decodes, cli.run(commands)):
        code = ref.construct(op, a, e)
        passed, decoded, _ = decode(code, recover_float(code, llr), rnti, 8)
        got = cli.fields(reply)
        if passed and got["status"] == "0":
            tally.check(cli.bits(got["payload"]) == decoded, f"op {op} A {a} E {e}: payloads differ at L=8")
    print(f"{len(decodes)} noisy decodes at L = 8 compared with the model where both pass the CRC")
    tally.finish()


if __name__ == "__main__":
    main()
