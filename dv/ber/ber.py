#!/usr/bin/env python3
# =============================================================================
# ber.py
# Block error rate, bit-true model against float decoders
# =============================================================================
"""Es/N0 at BLER 1e-2 of the bit-true model and of a floating-point decoder,
both fed from the same QPSK blocks. At L = 8 and 4 the reference is the
floating-point CA-SCL, at L = 1 py3gpp's successive-cancellation decoder."""

import argparse
import ctypes
import math
import multiprocessing
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))

import construction_ref as ref  # noqa: E402
import fl_cascl as flpy  # noqa: E402
import model_cli as cli  # noqa: E402
from check_encoder import channel_interleave  # noqa: E402
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave  # noqa: E402
from py3gpp.nrPolarDecode import Polar_SC_decoder, nrPolarDecode  # noqa: E402
from py3gpp.nrRateRecoverPolar import nrRateRecoverPolar  # noqa: E402

# -----------------------------------------------------------------------------
# Measurement set-up
# -----------------------------------------------------------------------------
POINTS = [(9, 20, 108), (10, 40, 216), (9, 117, 1024)]
OP_NAMES = {9: "DEC_UCI", 10: "DEC_DCI"}
ENCODE_OP = {9: 3, 10: 1}
LIST_CONFIG = {8: (3, 32), 4: (2, 16), 1: (0, 32)}
LLR_SCALE = 4.0
TARGET_BLER = 1.0e-2
GAP_LIMIT = 0.25
STEP_DB = 0.25
PILOT_BLOCKS = 400
PILOT_STEP_DB = 0.5
CHUNK = 250
CHECK_POINTS = POINTS + [(10, 60, 160), (9, 20, 300)]
START_DB = {(9, 117, 1024): -4.0, (10, 40, 216): -1.0, (9, 20, 108): 0.0}
SC_START_DB = {(9, 117, 1024): -3.0, (10, 40, 216): 0.0, (9, 20, 108): 1.0}
PY3GPP_NMAX = (9, 10)
SC_PILOT_BLOCKS = 2000
LOW_NOISE_DB = 5.0

LIBRARY = os.environ.get("MRN_FL_CASCL", os.path.join(ROOT, "build", "ber", "fl_cascl.so"))


# -----------------------------------------------------------------------------
# Float decoder binding
# -----------------------------------------------------------------------------
class FloatDecoder:
    def __init__(self):
        if not os.path.exists(LIBRARY):
            raise RuntimeError(f"float decoder {LIBRARY} not found, build it with make ber")
        self.lib = ctypes.CDLL(LIBRARY)
        self.lib.fl_cascl_decode.restype = ctypes.c_int

    def decode(self, kind, mother, list_size):
        n_len = len(mother)
        mother = np.ascontiguousarray(mother, dtype=np.float64)
        u = np.zeros((list_size, n_len), dtype=np.uint8)
        metric = np.zeros(list_size)
        count = self.lib.fl_cascl_decode(
            ctypes.c_int(n_len), ctypes.c_int(list_size),
            kind.ctypes.data_as(ctypes.c_void_p), mother.ctypes.data_as(ctypes.c_void_p),
            u.ctypes.data_as(ctypes.c_void_p), metric.ctypes.data_as(ctypes.c_void_p))
        return u[:count], metric[:count]


class Setup:
    """Construction and float rate recovery of one (OP, A, E)."""

    def __init__(self, op, a, e):
        self.op, self.a, self.e = op, a, e
        self.code = ref.construct(op, a, e)
        code = self.code
        self.n = code["n"]
        self.family = ref.FAMILY_OF_OP[op]
        self.kind = np.array([0 if f else 1 for f in code["frozen"]], dtype=np.uint8)
        self.kind[list(code["pc"])] = 2
        self.info = np.array(code["info"])
        k = code["k"]
        source = list(polar_precode_interleave(k)) if self.family != "uci" else list(range(k))
        self.source = np.array(source)
        self.order = np.array(channel_interleave(list(range(e)))) if self.family == "uci" else np.arange(e)
        self.pattern = np.array(ref.subblock_pattern(self.n))

        # py3gpp's decoder
        if list(self.info) != sorted(self.info):
            raise RuntimeError(f"{op} {a} {e}: information positions out of order")
        self.frozen_positions = np.flatnonzero(np.array(code["frozen"]))
        _, py3gpp_info = generate_5g_ranking(k, self.n)
        self.py3gpp_frozen_set = sorted(self.info) == sorted(int(i) for i in py3gpp_info) and not code["pc"]
        self.nmax = self.n.bit_length() - 1
        self.crc_length = ref.crc_length(self.family, a)

    def recover(self, llr):
        """Same steps as fl_cascl.recover_float, vectorized."""
        n_len, e, mode = self.n, self.e, self.code["mode"]
        selected = np.empty(e)
        selected[self.order] = llr
        subblock = np.zeros(n_len)
        if mode == 0:
            np.add.at(subblock, np.arange(e) % n_len, selected)
        elif mode == 1:
            subblock[n_len - e:] = selected
        else:
            subblock[:e] = selected
            subblock[e:] = flpy.SHORTENED_LLR
        mother = np.zeros(n_len)
        mother[self.pattern] = subblock
        return mother

    def py3gpp_decode(self, mother):
        """c bits from py3gpp's successive-cancellation decoder. nrPolarDecode
        takes only nmax 9 and 10 and its own frozen set, so other codes call
        its Polar_SC_decoder with the construction's frozen set and undo the
        input interleaver as nrPolarDecode does."""
        k, interleaved = self.code["k"], self.family != "uci"
        if self.nmax in PY3GPP_NMAX and self.py3gpp_frozen_set:
            return nrPolarDecode(mother, k, self.e, 1, nmax=self.nmax, iil=interleaved, CRClen=self.crc_length)
        decisions = Polar_SC_decoder(self.n, self.frozen_positions, mother)[self.info]
        if not interleaved:
            return decisions
        c = np.empty(k, int)
        np.put(c, self.source, decisions)
        return c

    def py3gpp_block_ok(self, mother, payload, rnti):
        c = [int(v) for v in self.py3gpp_decode(mother)]
        return flpy.crc_ok(self.code, rnti, c) and c[:self.a] == [int(v) for v in payload]

    def float_block_ok(self, us, metrics, payload, rnti):
        """Final choice of the interface specification, section 11.5: the
        passing path of least metric, first slot on ties."""
        for slot in sorted(range(len(metrics)), key=lambda s: (metrics[s], s)):
            c = np.zeros(self.code["k"], dtype=int)
            c[self.source] = us[slot][self.info]
            if flpy.crc_ok(self.code, rnti, list(c)):
                return list(c[:self.a]) == list(payload)
        return False


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def channel_llr(bits, esn0_db, rng):
    """Gray QPSK with unit symbol energy, two bits a symbol, exact LLRs."""
    n0 = 10.0 ** (-esn0_db / 10.0)
    amplitude = 1.0 / math.sqrt(2.0)
    received = (1.0 - 2.0 * bits) * amplitude + rng.normal(0.0, math.sqrt(n0 / 2.0), len(bits))
    return 2.0 * amplitude * received / (n0 / 2.0)


def quantize(llr):
    return np.clip(np.round(llr * LLR_SCALE), -128, 127).astype(int)


# -----------------------------------------------------------------------------
# Worker
# -----------------------------------------------------------------------------
_setups = {}
_decoder = None


def setup_of(point):
    if point not in _setups:
        _setups[point] = Setup(*point)
    return _setups[point]


def run_chunk(task):
    """One chunk of blocks through both decoders; returns error counts. At
    L = 1 the pilot stage uses the C++ decoder, whose decisions match py3gpp's
    (ber-check), and every counted block goes through py3gpp."""
    global _decoder
    (op, a, e), list_size, esn0_db, seed, count, stage = task
    if _decoder is None:
        _decoder = FloatDecoder()
    setup = setup_of((op, a, e))
    rng = np.random.default_rng(seed)
    list_log2, pe_per_path = LIST_CONFIG[list_size]

    payloads = rng.integers(0, 2, (count, a))
    rntis = rng.integers(0, 0x10000, count) if setup.family == "dci" else np.zeros(count, int)
    replies = cli.run([f"encode {ENCODE_OP[op]} {a} {e} {r} {cli.bit_text(p)}" for p, r in zip(payloads, rntis)])
    llrs = [channel_llr(np.array(cli.bits(cli.fields(reply)["f"])), esn0_db, rng) for reply in replies]

    commands = [f"decode {op} {a} {e} {r} {list_log2} {pe_per_path} 0 0 {cli.int_text(quantize(llr))} -"
                for llr, r in zip(llrs, rntis)]
    model_errors = 0
    for reply, payload in zip(cli.run(commands), payloads):
        got = cli.fields(reply)
        if got["status"] != "0" or cli.bits(got["payload"]) != list(payload):
            model_errors += 1

    float_errors = 0
    for llr, payload, rnti in zip(llrs, payloads, rntis):
        mother = setup.recover(llr)
        if list_size == 1 and stage == 1:
            ok = setup.py3gpp_block_ok(mother, payload, int(rnti))
        else:
            us, metrics = _decoder.decode(setup.kind, mother, list_size)
            ok = setup.float_block_ok(us, metrics, payload, int(rnti))
        float_errors += 0 if ok else 1
    return model_errors, float_errors, count


def seed_of(point, list_size, esn0_db, index):
    op, a, e = point
    return [op, a, e, list_size, int(round((esn0_db + 20.0) * 100)), index]


def measure(pool, point, list_size, esn0_db, blocks, stage):
    tasks = []
    for index in range(0, blocks, CHUNK):
        tasks.append((point, list_size, esn0_db, seed_of(point, list_size, esn0_db, index) + [stage],
                      min(CHUNK, blocks - index), stage))
    model_errors = float_errors = total = 0
    for m, f, n in pool.imap_unordered(run_chunk, tasks):
        model_errors += m
        float_errors += f
        total += n
    return model_errors, float_errors, total


# -----------------------------------------------------------------------------
# Sweep and interpolation
# -----------------------------------------------------------------------------
def crossing(rows, column):
    """Es/N0 at BLER 1e-2 by log-linear interpolation between the last point
    above and the first point below, or None when not bracketed."""
    rows = sorted(rows)
    for low, high in zip(rows, rows[1:]):
        bler_low = low[column] / low[3]
        bler_high = high[column] / high[3]
        if bler_low >= TARGET_BLER > bler_high:
            if bler_high == 0.0:
                return None
            slope = (math.log10(bler_high) - math.log10(bler_low)) / (high[0] - low[0])
            return low[0] + (math.log10(TARGET_BLER) - math.log10(bler_low)) / slope
    return None


def reference_name(list_size):
    return "py3gpp" if list_size == 1 else "float"


def sweep(pool, point, list_size, blocks, log):
    # Pilot to find the region
    # py3gpp's decoder is slow at N = 1,024, so at L = 1 a longer pilot on a
    # finer step keeps the full count to the two or three points around 1e-2.
    if list_size == 1:
        pilot_blocks, pilot_step, margin = SC_PILOT_BLOCKS, STEP_DB, 1.0
    else:
        pilot_blocks, pilot_step, margin = PILOT_BLOCKS, PILOT_STEP_DB, 2.0
    start_db = (SC_START_DB if list_size == 1 else START_DB).get(point, 0.0)
    esn0 = start_db
    pilot = {}
    while True:
        m, f, n = measure(pool, point, list_size, esn0, pilot_blocks, 0)
        pilot[esn0] = (m / n, f / n)
        if max(m, f) / n < TARGET_BLER / 2:
            break
        esn0 += pilot_step
        if esn0 > start_db + 10.0:
            break
    while min(pilot[min(pilot)]) < TARGET_BLER * 4 and min(pilot) > start_db - 6.0:
        esn0 = min(pilot) - pilot_step
        m, f, n = measure(pool, point, list_size, esn0, pilot_blocks, 0)
        pilot[esn0] = (m / n, f / n)

    above = [x for x, bler in pilot.items() if min(bler) >= TARGET_BLER * margin]
    below = [x for x, bler in pilot.items() if max(bler) < TARGET_BLER / margin]
    low = max(above) if above else min(pilot)
    high = min(below) if below else max(pilot)

    # Full count on the 0.25 dB grid between them
    rows = {}
    grid = [low + STEP_DB * i for i in range(int(round((high - low) / STEP_DB)) + 1)]
    for _ in range(12):
        for x in grid:
            if x not in rows:
                m, f, n = measure(pool, point, list_size, x, blocks, 1)
                rows[x] = (x, m, f, n)
                log(f"  {OP_NAMES[point[0]]} A={point[1]} E={point[2]} L={list_size} "
                    f"Es/N0 {x:6.2f} dB  model {m:5d}/{n}  {reference_name(list_size)} {f:5d}/{n}")
        table = list(rows.values())
        crossings = [crossing(table, 1), crossing(table, 2)]
        if None not in crossings:
            break
        values = sorted(rows)
        worst_low = min(rows[values[0]][1:3]) / rows[values[0]][3]
        grid = [values[0] - STEP_DB] if worst_low < TARGET_BLER else [values[-1] + STEP_DB]
    return sorted(rows.values()), crossings


# -----------------------------------------------------------------------------
# Cross-check of the C++ decoder against fl_cascl.py
# -----------------------------------------------------------------------------
def check_chunk(task):
    global _decoder
    point, list_size, esn0_db, seed, count = task
    if _decoder is None:
        _decoder = FloatDecoder()
    setup = setup_of(point)
    rng = np.random.default_rng(seed)
    failures = []
    for index in range(count):
        bits = rng.integers(0, 2, point[2])
        llr = channel_llr(bits, esn0_db, rng)
        mother = setup.recover(llr)
        reference = flpy.recover_float(setup.code, llr)
        if not np.array_equal(mother, reference):
            failures.append(f"{point} block {index}: rate recovery differs")
            continue
        if index % 5 == 0:
            mother = np.round(mother * 2.0) / 2.0
        us, metrics = _decoder.decode(setup.kind, mother, list_size)
        us_py, metrics_py = flpy.scl_decode(mother, setup.code["frozen"], setup.code["pc"], list_size)
        if not (np.array_equal(us, us_py) and np.array_equal(metrics, metrics_py)):
            failures.append(f"{point} L={list_size} Es/N0 {esn0_db} block {index}: paths differ")
    return failures, count


def check_py3gpp_chunk(task):
    """Encoded blocks through py3gpp's decoder: noiseless and low-noise ones
    must decode, and near 1e-2 its decisions must equal the C++ decoder's at
    L = 1. Where E >= N the float rate recovery must equal py3gpp's."""
    global _decoder
    point, esn0_db, seed, count = task
    if _decoder is None:
        _decoder = FloatDecoder()
    setup = setup_of(point)
    op, a, e = point
    rng = np.random.default_rng(seed)
    payloads = rng.integers(0, 2, (count, a))
    rntis = rng.integers(0, 0x10000, count) if setup.family == "dci" else np.zeros(count, int)
    replies = cli.run([f"encode {ENCODE_OP[op]} {a} {e} {r} {cli.bit_text(p)}" for p, r in zip(payloads, rntis)])
    failures = []
    for index, (reply, payload, rnti) in enumerate(zip(replies, payloads, rntis)):
        bits = np.array(cli.bits(cli.fields(reply)["f"]))
        label = f"{point} Es/N0 {esn0_db} block {index}"
        llr = 8.0 * (1.0 - 2.0 * bits) if esn0_db is None else channel_llr(bits, esn0_db, rng)
        mother = setup.recover(llr)

        if e >= setup.n:
            selected = np.empty(e)
            selected[setup.order] = llr
            theirs = nrRateRecoverPolar(selected, setup.code["k"], setup.n, discardRepetition=False)
            if not np.array_equal(mother, theirs):
                failures.append(f"{label}: rate recovery differs from nrRateRecoverPolar")

        c = setup.py3gpp_decode(mother)
        if esn0_db is None or esn0_db >= LOW_NOISE_DB:
            if not setup.py3gpp_block_ok(mother, payload, int(rnti)):
                failures.append(f"{label}: py3gpp's decoder fails a low-noise block")
        else:
            us, _ = _decoder.decode(setup.kind, mother, 1)
            mine = np.zeros(setup.code["k"], int)
            mine[setup.source] = us[0][setup.info]
            if list(mine) != [int(v) for v in c]:
                failures.append(f"{label}: C++ decisions at L = 1 differ from py3gpp's")
    return failures, count


def check(pool, blocks):
    tasks = []
    per_task = 10
    plan = [(point, list_size) for point in CHECK_POINTS for list_size in (8, 4, 1)]
    for i in range(0, blocks, per_task):
        point, list_size = plan[(i // per_task) % len(plan)]
        esn0 = START_DB.get(point, 0.0) + [0.0, 1.0, 2.0][(i // per_task // len(plan)) % 3]
        tasks.append((point, list_size, esn0, [7, i], min(per_task, blocks - i)))
    failures, total = [], 0
    for f, n in pool.imap_unordered(check_chunk, tasks):
        failures += f
        total += n
    for line in failures[:20]:
        print("FAIL " + line)
    print(f"{total} blocks, C++ against fl_cascl.py, all paths and metrics: {total - len(failures)} passed, "
          f"{len(failures)} failed")

    # py3gpp's decoder on the measured points
    tasks = []
    for point in POINTS:
        for esn0, count in ((None, 10), (LOW_NOISE_DB, 10), (SC_START_DB[point], 10)):
            level = 0 if esn0 is None else int(round((esn0 + 20.0) * 100))
            tasks.append((point, esn0, [11, point[2], level], count))
    sc_failures, sc_total = [], 0
    for f, n in pool.imap_unordered(check_py3gpp_chunk, tasks):
        sc_failures += f
        sc_total += n
    for line in sc_failures[:20]:
        print("FAIL " + line)
    print(f"{sc_total} blocks through py3gpp's decoder, noiseless, at {LOW_NOISE_DB:g} dB and near BLER 1e-2: "
          f"{len(sc_failures)} failures")
    return not failures and not sc_failures


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    global LLR_SCALE
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "ber"))
    parser.add_argument("--lists", default="8,4")
    parser.add_argument("--blocks", type=int, default=None)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--points", default=None, help="OP:A:E,... in place of the standard three")
    parser.add_argument("--scale", type=float, default=LLR_SCALE)
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    # Tools checked here because a worker that exits would stall the pool
    LLR_SCALE = args.scale
    if not os.access(cli.tool_path(), os.X_OK):
        sys.exit(f"model tool {cli.tool_path()} not found, build it with make ber")
    FloatDecoder()

    with multiprocessing.Pool(args.jobs) as pool:
        if args.check:
            sys.exit(0 if check(pool, args.blocks or 300) else 1)

        blocks = args.blocks or 10000
        os.makedirs(args.out, exist_ok=True)
        log_file = open(os.path.join(args.out, "sweep.log"), "w")

        def log(text):
            print(text, flush=True)
            log_file.write(text + "\n")
            log_file.flush()

        start = time.time()
        summary, table, failed = [], [], False
        points = POINTS
        if args.points:
            points = [tuple(int(v) for v in item.split(":")) for item in args.points.split(",")]
        for list_size in [int(v) for v in args.lists.split(",")]:
            for point in points:
                rows, (model_db, float_db) = sweep(pool, point, list_size, blocks, log)
                for x, m, f, n in rows:
                    table.append(f"{OP_NAMES[point[0]]:8s} {point[1]:4d} {point[2]:5d} {list_size:2d} {x:7.2f} "
                                 f"{n:7d} {m:6d} {m / n:9.2e} {f:6d} {f / n:9.2e}")
                name = reference_name(list_size)
                if model_db is None or float_db is None:
                    line = (f"BER A={point[1]} E={point[2]} L={list_size}: BLER 1e-2 not bracketed, "
                            f"model {model_db}, {name} {float_db} (limit {GAP_LIMIT})")
                    failed = True
                else:
                    gap = round(model_db - float_db, 2) + 0.0
                    failed |= gap > GAP_LIMIT
                    line = (f"BER A={point[1]} E={point[2]} L={list_size}: model {model_db:.2f} dB, "
                            f"{name} {float_db:.2f} dB, gap {gap:.2f} dB (limit {GAP_LIMIT})")
                summary.append(line)
                log(line)

        with open(os.path.join(args.out, "results.txt"), "w") as out:
            out.write(f"# QPSK over AWGN, LLR scale {LLR_SCALE:g} to signed 8 bits, LLR shift 0, "
                      f"{blocks} blocks a point\n")
            out.write("# reference: float CA-SCL at L > 1, py3gpp's successive-cancellation decoder at L = 1\n")
            out.write("# op       A     E     L  EsN0dB  blocks  model_err model_bler ref_err   ref_bler\n")
            out.write("\n".join(table) + "\n\n")
            out.write("\n".join(summary) + "\n")
        log(f"run time {time.time() - start:.0f} s, results in {os.path.join(args.out, 'results.txt')}")
        sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
