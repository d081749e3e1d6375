#!/usr/bin/env python3
"""Test vectors from the bit-true model: FFT engines, solver, decoder and whole jobs."""

import argparse
import json
import math
import os
import pathlib
import re
import sys

# the solver's 4x4 systems run many times slower with threaded BLAS on a busy machine
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np

import pfd_bittrue as bt
import pfd_link as link

CASES = pathlib.Path(__file__).resolve().parents[1] / "tests" / "cases"
INTERFACE = pathlib.Path(__file__).resolve().parents[2] / "doc" / "interface.rst"


# hex helpers

def mask(value, width):
    return int(value) & ((1 << width) - 1)


def word(fields):
    """Hex of fields packed from bit 0 upwards; fields are (value, width) pairs."""
    value = 0
    shift = 0
    for field, width in fields:
        value |= mask(field, width) << shift
        shift += width
    return format(value, f"0{(shift + 3) // 4}x")


def cx_fields(value, width):
    return [(value.re, width), (value.im, width)]


def write_lines(path, lines):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(f"{line}\n" for line in lines))


def write_values(path, values, width):
    write_lines(path, [word([(value, width)]) for value in values])


def item(cx, index):
    return bt.Cx(int(cx.re[index]), int(cx.im[index]))


def beat_words(beats, width):
    return [word(cx_fields(low, width) + cx_fields(high, width)) for low, high in beats]


def pair_beats(time_values, width):
    """Beats of a time-order stream: indices j (low half) and j + 512."""
    return beat_words(bt.forward_input_beats(time_values), width)


def position_beats(position_values, width):
    """Beats of a position-order stream: positions 2j (low half) and 2j + 1."""
    return beat_words(bt.forward_output_beats(position_values), width)


# FFT vectors

def fft_forward_input(rng, kind):
    n = np.arange(bt.N)
    if kind == "uniform_full":
        re, im = rng.integers(-32768, 32768, bt.N), rng.integers(-32768, 32768, bt.N)
    elif kind == "gaussian":
        re = np.clip(np.rint(rng.normal(0, 4096, bt.N)), -32768, 32767)
        im = np.clip(np.rint(rng.normal(0, 4096, bt.N)), -32768, 32767)
    elif kind == "small":
        re, im = rng.integers(-100, 101, bt.N), rng.integers(-100, 101, bt.N)
    elif kind == "one_lsb":
        re, im = rng.integers(-1, 2, bt.N), rng.integers(-1, 2, bt.N)
    elif kind == "min_negative":
        re, im = np.full(bt.N, -32768), np.full(bt.N, -32768)
    elif kind == "peak_32768":
        re, im = rng.integers(-16000, 16000, bt.N), rng.integers(-16000, 16000, bt.N)
        re[17] = -32768
    elif kind == "zero":
        re, im = np.zeros(bt.N), np.zeros(bt.N)
    elif kind == "impulse":
        re, im = np.zeros(bt.N), np.zeros(bt.N)
        re[0] = 32767
    elif kind == "dc_full":
        re, im = np.full(bt.N, 32767), np.full(bt.N, -32767)
    elif kind == "tone_37":
        phase = 2 * math.pi * 37 * n / bt.N
        re, im = np.rint(23170 * np.cos(phase)), np.rint(23170 * np.sin(phase))
    elif kind == "soft_symbols":
        re = (1 - 2 * rng.integers(0, 2, bt.N)) * 11585
        im = (1 - 2 * rng.integers(0, 2, bt.N)) * 11585
    else:
        raise ValueError(f"unknown forward input {kind}")
    return bt.Cx(np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64))


def fft_inverse_input(rng, kind):
    top = (1 << 23) - 1
    if kind == "uniform_full":
        re, im = rng.integers(-top - 1, top + 1, bt.N), rng.integers(-top - 1, top + 1, bt.N)
    elif kind == "gaussian":
        re = np.clip(np.rint(rng.normal(0, 1 << 16, bt.N)), -top - 1, top)
        im = np.clip(np.rint(rng.normal(0, 1 << 16, bt.N)), -top - 1, top)
    elif kind == "small":
        re, im = rng.integers(-300, 301, bt.N), rng.integers(-300, 301, bt.N)
    elif kind == "min_negative":
        re, im = np.full(bt.N, -top - 1), np.full(bt.N, -top - 1)
    elif kind == "flat_saturating":
        re, im = np.full(bt.N, top), np.zeros(bt.N)
    elif kind == "single_bin":
        re, im = np.zeros(bt.N), np.zeros(bt.N)
        re[5], im[5] = top, -top
    elif kind == "zero":
        re, im = np.zeros(bt.N), np.zeros(bt.N)
    else:
        raise ValueError(f"unknown inverse input {kind}")
    return bt.Cx(np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64))


def range_report(kind):
    events = ["range event: %s min %d max %d width %d" % event for event in bt.monitor.events]
    bt.monitor.clear()
    return [f"{kind}: {line}" for line in events]


def generate_fft(case, seed, out):
    rng = np.random.default_rng(seed)
    names = []
    bt.monitor.clear()
    for kind in case["forward"]:
        samples = fft_forward_input(rng, kind)
        shift = bt.input_shift(bt.peak(samples))
        spectrum = bt.forward_transform(samples, shift)
        folder = out / f"fwd_{kind}"
        write_lines(folder / "in.hex", pair_beats(samples, 16))
        write_values(folder / "shift.hex", [shift], 4)
        write_values(folder / "peak.hex", [bt.peak(samples)], 16)
        write_lines(folder / "out.hex", position_beats(spectrum, 16))
        write_lines(folder / "out_soft.hex", position_beats(bt.soft_symbol_transform(samples, shift), 16))
        names.append(folder.name)
    for kind in case["inverse"]:
        y = fft_inverse_input(rng, kind)
        sh = bt.inverse_output_shift(bt.peak(y))
        z, saturated = bt.inverse_transform(y, sh)
        folder = out / f"inv_{kind}"
        write_lines(folder / "in.hex", beat_words(bt.inverse_input_beats(y), 24))
        write_values(folder / "sh.hex", [sh], 5)
        write_values(folder / "peak.hex", [bt.peak(y)], 24)
        write_lines(folder / "out.hex", beat_words(bt.inverse_output_beats(z), 16))
        write_lines(folder / "sat.hex", [word([(saturated[j], 1), (saturated[j + bt.N // 2], 1)])
                                         for j in range(bt.N // 2)])
        names.append(folder.name)
    write_lines(out / "cases.txt", names)
    return names + range_report("fft")


# solver vectors

def solver_inputs(rng, spec):
    """Estimates (positions, Cx of object arrays), N0, variances, floor, masks for one case."""
    users = int(str(spec.get("users", "0xff")), 0)
    antennas = int(str(spec.get("antennas", "0xf")), 0)
    floor = max(int(spec.get("floor", 64)), bt.FLOOR_MIN)
    source = spec.get("source", "link")
    if source == "link":
        block = link.make_block(rng, users, antennas, spec.get("ebn0_db", 3.0), profile=spec.get("profile", "equal5"))
        h_natural, n0 = block["h"], block["n0"]
    elif source == "full_scale":
        h_natural = bt.Cx(rng.integers(-2048, 2048, (bt.N, bt.NU, bt.NA)), rng.integers(-2048, 2048, (bt.N, bt.NU, bt.NA)))
        n0 = int(spec.get("n0", 1 << 19))
    elif source == "aligned_max":
        h_natural = bt.Cx(np.full((bt.N, bt.NU, bt.NA), -2048), np.full((bt.N, bt.NU, bt.NA), -2048))
        n0 = int(spec.get("n0", (1 << 20) - 1))
    else:
        raise ValueError(f"unknown solver source {source}")
    if "n0" in spec:
        n0 = int(spec["n0"])
    h_natural = bt.Cx(np.asarray(h_natural.re, dtype=np.int64).copy(), np.asarray(h_natural.im, dtype=np.int64).copy())
    for u in spec.get("zero_users", []):
        for k in spec.get("zero_subcarriers", range(bt.N)):
            h_natural.re[k, u, :] = 0
            h_natural.im[k, u, :] = 0
    variances = spec.get("var", "one")
    if variances == "one":
        var = [bt.VAR_ONE] * bt.NU
    elif variances == "random":
        var = [int(v) for v in rng.integers(0, bt.VAR_ONE + 1, bt.NU)]
    else:
        var = [int(v) for v in variances]
    return h_natural, n0, var, floor, users, antennas


def generate_solver(case, seed, out):
    rng = np.random.default_rng(seed)
    names = []
    report = []
    for spec in case["cases"]:
        bt.monitor.clear()
        h_natural, n0, var, floor, users, antennas = solver_inputs(rng, spec)
        h = bt.Cx(bt.as_object(h_natural.re)[bt.SUBCARRIER_OF_POSITION], bt.as_object(h_natural.im)[bt.SUBCARRIER_OF_POSITION])
        solved = bt.solver_pass(h, var, n0, floor, users, antennas)
        q0 = [bt.gain(solved["acc"][u]) if (users >> u) & 1 else 0 for u in range(bt.NU)]
        folder = out / spec["name"]
        write_values(folder / "params.hex", [users, antennas, n0, floor] + [var[u] for u in range(bt.NU)], 32)
        write_lines(folder / "h.hex", [word(sum((cx_fields(item(h, (p, u, a)), 12) for u in range(bt.NU)
                                                 for a in range(bt.NA)), [])) for p in range(bt.N)])
        write_lines(folder / "x.hex", [word(sum((cx_fields(item(solved["x"][u][a], p), bt.X_W) for u in range(bt.NU)
                                                 for a in range(bt.NA)), [])) for p in range(bt.N)])
        write_values(folder / "r.hex", solved["r"], 6)
        write_values(folder / "clamps.hex", solved["clamps"], 3)
        write_values(folder / "flags.hex", sum(np.asarray(solved["clamped"][a], dtype=np.int64) << a
                                               for a in range(bt.NA)), 4)
        write_lines(folder / "t.hex", [" ".join(format(int(solved["t"][u][p]), "x") for u in range(bt.NU))
                                       for p in range(bt.N)])
        write_lines(folder / "pivots.hex", [" ".join(format(int(solved["d"][a][p]), "x") for a in range(bt.NA))
                                            for p in range(bt.N)])
        write_lines(folder / "q0.hex", [word([(q, bt.GAIN_W) for q in q0])])
        names.append(folder.name)
        report.append(f"{folder.name}: clamps {int(np.sum(solved['clamps']))} q0 {q0}")
        report.extend(range_report(folder.name))
    write_lines(out / "cases.txt", names)
    return report


# decoder vectors

def quantize_llr(values):
    return np.clip(np.rint(values * 4), -bt.LLR_MAX, bt.LLR_MAX).astype(np.int64)


def decoder_llrs(rng, spec, code_bits):
    kind = spec.get("llr", "awgn")
    signs = 1 - 2 * code_bits
    if kind == "noiseless":
        return signs * int(spec.get("magnitude", 40))
    if kind == "awgn":
        snr = 10 ** (spec.get("ebn0_db", 3.0) / 10)
        sigma = math.sqrt(1 / (2 * 0.5 * snr))
        received = signs + rng.normal(0, sigma, len(code_bits))
        return quantize_llr(2 * received / sigma ** 2)
    if kind == "zero":
        return np.zeros(len(code_bits), dtype=np.int64)
    if kind == "random":
        return rng.integers(-bt.LLR_MAX, bt.LLR_MAX + 1, len(code_bits))
    raise ValueError(f"unknown llr kind {kind}")


def decoder_metrics(rng, spec, symbols):
    """16-QAM metric values (MI, MQ) of code symbols, 4 fractional bits."""
    kind = spec.get("metric", "awgn")
    mi = np.array([bt.QAM_KI[c] for c in symbols], dtype=float)
    mq = np.array([bt.QAM_KQ[c] for c in symbols], dtype=float)
    if kind == "awgn":
        sigma = float(spec.get("sigma", 0.5))
        mi = mi + rng.normal(0, sigma, len(symbols))
        mq = mq + rng.normal(0, sigma, len(symbols))
    elif kind == "zero":
        mi, mq = 0 * mi, 0 * mq
    elif kind == "random":
        return rng.integers(-bt.QAM_M_MAX, bt.QAM_M_MAX + 1, (2, len(symbols)))
    elif kind != "noiseless":
        raise ValueError(f"unknown metric kind {kind}")
    quantize = lambda values: np.clip(np.rint(16 * values), -bt.QAM_M_MAX, bt.QAM_M_MAX).astype(np.int64)
    return quantize(mi), quantize(mq)


def generate_qam_decoder(rng, spec, folder):
    table = bt.qam16_table()
    payload, inputs = link.qam_message(rng)
    symbols, final_state = bt.encode_symbols(table, inputs)
    assert final_state == 0
    mi, mq = decoder_metrics(rng, spec, symbols)
    bt.monitor.clear()
    result = bt.max_log_map_qam(table, mi, mq)
    if bt.monitor.events:
        raise RuntimeError(f"path metric spread out of range in {spec['name']}: {bt.monitor.events[:3]}")
    write_lines(folder / "trellis.hex", [format(w, "04x") for w in table.words()])
    write_lines(folder / "metric.hex", [word([(a, 8), (b, 8)]) for a, b in zip(mi, mq)])
    write_lines(folder / "app.hex", [word([(value, 10) for value in row]) for row in result["app"]])
    write_lines(folder / "msg_app.hex", [word([(value, 32) for value in row]) for row in result["message_app"]])
    write_values(folder / "hard.hex", result["symbols"], 3)
    write_values(folder / "crc.hex", [int(bt.crc_check(result["hard"], 1, bt.QAM_MSG_BITS))], 1)
    write_values(folder / "msg.hex", inputs, 3)
    write_lines(folder / "payload.hex", payload_words(result["hard"], bt.QAM_PAYLOAD_BITS))


def generate_decoder(case, seed, out):
    rng = np.random.default_rng(seed)
    names = []
    for spec in case["cases"]:
        if spec.get("table") == "qam16":
            generate_qam_decoder(rng, spec, out / spec["name"])
            names.append(spec["name"])
            continue
        table = bt.conv_23_35_table() if spec.get("table") == "23_35" else bt.conv57_table()
        memory = 4 if spec.get("table") == "23_35" else 2
        payload, inputs = link.terminated_message(rng, memory)
        code_bits, final_state = bt.encode(table, inputs)
        assert final_state == 0
        llr = decoder_llrs(rng, spec, code_bits)
        bt.monitor.clear()
        result = bt.max_log_map(table, llr)
        if bt.monitor.events:
            raise RuntimeError(f"path metric spread out of range in {spec['name']}: {bt.monitor.events[:3]}")
        crc_ok = bt.crc16(result["hard"][:bt.QPSK_MSG_BITS]) == 0
        folder = out / spec["name"]
        write_lines(folder / "trellis.hex", [format(w, "04x") for w in table.words()])
        write_values(folder / "llr.hex", llr, 8)
        write_values(folder / "ext.hex", result["extrinsic"], 8)
        write_values(folder / "app.hex", result["app"], 32)
        write_values(folder / "msg_app.hex", result["message_app"], 32)
        write_values(folder / "hard.hex", result["hard"], 1)
        write_values(folder / "crc.hex", [int(crc_ok)], 1)
        write_values(folder / "msg.hex", inputs, 1)
        write_lines(folder / "payload.hex", payload_words(result["hard"]))
        names.append(folder.name)
    write_lines(out / "cases.txt", names)
    return names


def payload_words(hard, length=bt.QPSK_PAYLOAD_BITS):
    count = (length + 31) // 32
    bits = list(hard[:length]) + [0] * (32 * count - length)
    return [format(sum(int(bits[32 * w + i]) << i for i in range(32)), "08x") for w in range(count)]


PAYLOAD_BITS = {bt.QPSK: bt.QPSK_PAYLOAD_BITS, bt.QAM16: bt.QAM_PAYLOAD_BITS}


# whole jobs

ADDR = {"CTRL": 0x004, "STATUS": 0x008, "IRQ_STATUS": 0x00C, "ABORT": 0x014, "TIMEOUT": 0x018,
        "WATCHDOG": 0x01C, "DESC0": 0x020, "DESC1": 0x024,
        "DESC2": 0x028, "PUSH": 0x038, "PIVOT_FLOOR": 0x040, "PERM_CTRL": 0x050, "PERM_DATA": 0x054,
        "PERM_COMMIT": 0x058, "PERM_VALID": 0x05C, "CNT_JOBS": 0x070, "CNT_CRC_FAIL": 0x074,
        "CNT_PIVOT": 0x078, "CNT_SAT": 0x07C}

RESPONSES = {"OKAY": 0, "SLVERR": 2}
TABLE_LENGTHS = {"bit": 2 * bt.N, "symbol": bt.N}
TABLE_KINDS = {"bit": 0, "symbol": 1}

STATUS_CODES = {"OK": 0, "CRC": 1, "INVALID": 2, "ABORTED": 3, "MALFORMED": 4, "MISSING": 5,
                "TIMEOUT": 6, "WATCHDOG": 7, "PARITY": 8}


def parse_mask(value):
    return int(str(value), 0)


def job_settings(job, defaults):
    settings = dict(defaults)
    settings.update(job)
    users = parse_mask(settings["users"])
    caps = settings.get("caps", 5)
    caps = [int(caps)] * bt.NU if not isinstance(caps, list) else [int(c) for c in caps]
    modes = settings.get("modes", 0)
    modes = [int(modes)] * bt.NU if not isinstance(modes, list) else [int(m) for m in modes]
    modes = modes + [0] * (bt.NU - len(modes))
    banks = list(settings.get("banks", range(bt.NU)))
    banks = banks + [0] * (bt.NU - len(banks))
    settings.update({"users_mask": users, "antennas_mask": parse_mask(settings.get("antennas", "0xf")),
                     "caps_list": caps, "banks_list": [int(b) for b in banks], "modes_list": modes,
                     "prefix": int(settings.get("prefix", 64))})
    return settings


def descriptor_writes(settings):
    users = settings["users_mask"]
    writes = [(ADDR["DESC0"], mask(settings["tag"], 8) | mask(settings["block"], 16) << 8 | users << 24),
              (ADDR["DESC1"], settings["antennas_mask"] | settings["prefix"] << 8)]
    for i in range(4):
        value = 0
        for half in range(2):
            u = 2 * i + half
            field = (mask(settings["caps_list"][u], 4) | mask(settings["banks_list"][u], 4) << 4
                     | mask(settings["modes_list"][u], 1) << 8)
            value |= field << (16 * half)
        writes.append((ADDR["DESC2"] + 4 * i, value))
    writes.append((ADDR["PUSH"], 1))
    return writes


def descriptor_valid(settings):
    active = [u for u in range(bt.NU) if (settings["users_mask"] >> u) & 1]
    if not active:
        return False
    if any(not 1 <= settings["caps_list"][u] <= 8 for u in active):
        return False
    if not 16 <= settings["prefix"] <= 128:
        return False
    banks = [settings["banks_list"][u] for u in active]
    return len(set(banks)) == len(banks)


def build_cycles():
    """Cycles of a table build by kind, as the interface specification states them."""
    text = " ".join(INTERFACE.read_text().split())
    found = re.search(r"takes ([0-9,]+) cycles for a bit table and ([0-9,]+) for a symbol table", text)
    if not found:
        raise SystemExit(f"{INTERFACE}: no build time of a table commit")
    return {"bit": int(found.group(1).replace(",", "")), "symbol": int(found.group(2).replace(",", ""))}


def perm_valid_read(bank_state):
    """PERM_VALID as expected: every valid flag, and the kind of each valid bank."""
    value, bits = 0, 0xFFFF
    for bank, (valid, kind) in bank_state.items():
        if valid:
            value |= 1 << bank | kind << (16 + bank)
            bits |= 1 << (16 + bank)
    return ("R", ADDR["PERM_VALID"], bits, value)


def table_load(writes, bank_state, bank, kind, entries):
    writes.append(("W", ADDR["PERM_CTRL"], bank | TABLE_KINDS[kind] << 4))
    bank_state[bank] = (False, TABLE_KINDS[kind])
    writes.extend(("W", ADDR["PERM_DATA"], int(entry) & 0x7FF) for entry in entries)


def table_commit(writes, bank_state, bank, kind, entries, busy_cycles=None, wait=True):
    """A valid table, committed; with busy_cycles, the build is checked against the stated time.
    Without wait, the lines end at the commit and the testbench follows the build itself."""
    table_load(writes, bank_state, bank, kind, entries)
    writes.append(("W", ADDR["PERM_COMMIT"], 1))
    if busy_cycles is not None:
        writes.append(("R", ADDR["STATUS"], 1 << 16, 1 << 16))
        writes.append(("E", ADDR["PERM_DATA"], 0, RESPONSES["SLVERR"]))
        writes.append(("E", ADDR["PERM_CTRL"], (bank + 1) % 16, RESPONSES["SLVERR"]))
        writes.append(("E", ADDR["PERM_COMMIT"], 1, RESPONSES["SLVERR"]))
        writes.append(("R", ADDR["IRQ_STATUS"], 1 << 2, 1 << 2))
        writes.append(("W", ADDR["IRQ_STATUS"], 1 << 2))
        writes.append(("D", busy_cycles))
        writes.append(("R", ADDR["STATUS"], 1 << 16, 0))
    bank_state[bank] = (True, TABLE_KINDS[kind])
    if wait:
        writes.append(("P", ADDR["STATUS"], 1 << 16, 0))
        writes.append(perm_valid_read(bank_state))


def table_broken(writes, bank_state, bank, kind, entries):
    """A table that is no permutation: the build must leave the bank invalid and flag the failure."""
    table_load(writes, bank_state, bank, kind, entries)
    writes.append(("E", ADDR["PERM_COMMIT"], 1, RESPONSES["OKAY"]))
    writes.append(("P", ADDR["STATUS"], 1 << 16, 0))
    writes.append(perm_valid_read(bank_state))
    writes.append(("R", ADDR["IRQ_STATUS"], 1 << 5, 1 << 5))
    writes.append(("W", ADDR["IRQ_STATUS"], 1 << 5))
    writes.append(("R", ADDR["IRQ_STATUS"], 1 << 5, 0))


def bank_checks(rng, writes, bank_state):
    """Every bank as a bit table, then as a symbol table, then three tables that fail their check."""
    cycles = build_cycles()
    bit_tables = {}
    for kind in ("bit", "symbol"):
        for bank in range(16):
            entries = link.random_permutation(rng, TABLE_LENGTHS[kind])
            if kind == "bit":
                bit_tables[bank] = entries
            table_commit(writes, bank_state, bank, kind, entries, cycles[kind] if bank == 0 else None)
    twice = link.random_permutation(rng, TABLE_LENGTHS["bit"])
    twice[7] = twice[1500]
    table_broken(writes, bank_state, 2, "bit", twice)
    # one entry short, and the old last entry of the bank cannot complete it either
    short = link.random_permutation(rng, TABLE_LENGTHS["bit"])
    if short[-1] == bit_tables[5][-1]:
        short[[0, -1]] = short[[-1, 0]]
    table_broken(writes, bank_state, 5, "bit", short[:-1])
    outside = link.random_permutation(rng, TABLE_LENGTHS["symbol"])
    outside[300] = TABLE_LENGTHS["symbol"] + 5
    table_broken(writes, bank_state, 9, "symbol", outside)


def register_steps(steps, writes, bank_state, rng, loaded_banks):
    """Register steps of a job description, in order."""
    for step in steps:
        if "write" in step:
            response = RESPONSES[step.get("response", "OKAY")]
            writes.append(("E", ADDR[step["write"]], int(str(step.get("data", 0)), 0), response))
        elif "read" in step:
            writes.append(("R", ADDR[step["read"]], int(str(step["mask"]), 0), int(str(step["value"]), 0)))
        elif "abort" in step:
            tags = step["abort"] if isinstance(step["abort"], list) else [step["abort"]]
            writes.extend(("W", ADDR["ABORT"], int(tag) & 0xFF) for tag in tags)
        elif "wait" in step:
            writes.append(("S", step["wait"], int(step.get("arg", 0))))
        elif "delay" in step:
            writes.append(("D", int(step["delay"])))
        elif "perm_valid" in step:
            writes.append(perm_valid_read(bank_state))
        elif "load_bank" in step:
            bank = int(step["load_bank"])
            kind = step.get("table", "bit")
            entries = link.random_permutation(rng, TABLE_LENGTHS[kind])
            table_commit(writes, bank_state, bank, kind, entries, wait=step.get("build_wait", True))
            loaded_banks[bank] = entries
        else:
            raise SystemExit(f"unknown register step {step}")


def register_line(kind, *fields):
    if kind == "S":
        return f"S {fields[0]} {fields[1]:x}"
    if kind == "D":
        return f"D {fields[0]:x}"
    return f"{kind} {fields[0]:03x} {' '.join(format(f, 'x') for f in fields[1:])}"


def antenna_words(samples_with_prefix):
    return [word([(samples_with_prefix.re[j], 16), (samples_with_prefix.im[j], 16)])
            for j in range(samples_with_prefix.re.shape[0])]


def estimate_words(h, eh, n0):
    words = [word([(n0, 20), (eh, 4)])]
    for k in range(bt.N):
        for u in range(bt.NU):
            for a in range(bt.NA):
                words.append(word([(h.re[k, u, a], 12), (h.im[k, u, a], 12)]))
    return words


def block_lines(words, number, owner=-1, counted=None, tlast=True, bad_check=False):
    """Beats 'tdata tuser tlast owner' of one block; the first `counted` beats count for job `owner`."""
    counted = len(words) if counted is None else counted
    lines = []
    for j, data in enumerate(words):
        tuser = (bt.start_tuser(number) ^ (int(bad_check) << 17)) if j == 0 else 0
        last = int(tlast and j == len(words) - 1)
        lines.append(f"{data} {tuser:07x} {last} {owner if owner >= 0 and j < counted else -1}")
    return lines


def random_words(rng, count, width):
    return [format(int(v), "x") for v in rng.integers(0, 1 << width, count)]


# injections of one job: the expected status and what each input port carries
FAILS_BEFORE_PROCESSING = {
    "short_antenna": "MALFORMED", "cut_antenna": "MALFORMED", "long_antenna": "MALFORMED",
    "short_estimates": "MALFORMED", "long_estimates": "MALFORMED",
    "missing_antenna": "MISSING", "missing_estimates": "MISSING", "bad_check": "MISSING",
    "timeout_antenna": "TIMEOUT", "timeout_stop": "TIMEOUT", "timeout_estimates": "TIMEOUT",
    "abort_queued": "ABORTED", "abort_receiving": "ABORTED"}
DECODED = ("none", "stale_block", "abort")
HOLDS_LATER_JOBS = ("timeout_antenna", "timeout_stop", "timeout_estimates")
EST_PORT = bt.NA


def port_list(value):
    return [int(p) for p in value] if isinstance(value, list) else [int(value)]


def job_port_lines(settings, index, valid, block, h, n0, number, extra_rng, rng):
    """Lines of every input port for one job, estimates last; owner -1 where no job binds the beats."""
    inject = settings.get("inject", "none")
    antennas = settings["antennas_mask"]
    length = block["prefix"] + bt.N
    bound = valid and inject != "abort_queued"
    lines = {}
    for a in range(bt.NA + 1):
        if a < bt.NA:
            if (antennas >> a) & 1:
                words = antenna_words(block["streams"][a])
            else:
                noise = rng.integers(-2000, 2000, (2, bt.N + block["prefix"]))
                words = antenna_words(bt.Cx(noise[0], noise[1]))
        else:
            words = estimate_words(h, block["eh"], n0)
        used = a == EST_PORT or (antennas >> a) & 1
        owner = index if bound and used else -1
        counted = len(words)
        tlast = True
        bad_check = inject == "bad_check" and a in port_list(settings.get("bad_port", 0))
        port_lines = []
        if inject == "stale_block" and a in port_list(settings.get("stale_port", 0)):
            stale = (number - int(settings.get("stale_offset", 2))) & 0xFFFF
            width = 24 if a == EST_PORT else 32
            port_lines += block_lines(random_words(extra_rng, len(words), width), stale)
        if inject == "short_antenna" and a == int(settings.get("short_port", 0)):
            words = words[:block["prefix"] + int(settings.get("short_length", 500))]
            counted = len(words)
        if inject == "cut_antenna" and a == int(settings.get("cut_port", 0)):
            words = words[:block["prefix"] + int(settings.get("cut_length", 700))]
            counted, tlast = len(words), False
        if inject == "long_antenna" and a == int(settings.get("long_port", 0)):
            words = words + random_words(extra_rng, int(settings.get("extra_beats", 37)), 32)
        if inject == "short_estimates" and a == EST_PORT:
            words = words[:int(settings.get("short_length", 20000))]
            counted = len(words)
        if inject == "long_estimates" and a == EST_PORT:
            words = words + random_words(extra_rng, int(settings.get("extra_beats", 50)), 24)
        if inject == "timeout_stop" and a == int(settings.get("timeout_port", 0)):
            words = words[:int(settings.get("stop_length", 300))]
            counted, tlast = len(words), False
        skip = (inject == "missing_antenna" and a == int(settings.get("missing_port", 0))
                or inject == "missing_estimates" and a == EST_PORT
                or inject == "timeout_antenna" and a == int(settings.get("timeout_port", 0))
                or inject == "timeout_estimates" and a == EST_PORT)
        if bad_check:
            owner = -1
        if not skip:
            port_lines += block_lines(words, number, owner, counted, tlast, bad_check)
        lines[a] = port_lines
    return lines


def write_taps(folder, result, settings):
    folder.mkdir(parents=True, exist_ok=True)
    for a in range(bt.NA):
        if (settings["antennas_mask"] >> a) & 1:
            write_lines(folder / f"r_ant{a}.hex", position_beats(result["r_spectrum"][a], 16))
    write_values(folder / "shift.hex", [result["s"]], 4)
    for taps in result["iterations"]:
        it_folder = folder / f"iter{taps['iteration']}"
        write_lines(it_folder / "q0.hex", [word([(q, bt.GAIN_W) for q in taps["q0"]])])
        write_lines(it_folder / "var.hex", [word([(v, 16) for v in taps["var"]])])
        write_lines(it_folder / "sv.hex", [word([(v, 4) for v in taps["sv"]])])
        write_values(it_folder / "fb.hex", [taps["feedback_users"]], 8)
        write_values(it_folder / "r.hex", taps["r"], 6)
        write_values(it_folder / "clamps.hex", taps["clamps"], 3)
        write_lines(it_folder / "x.hex", [word(sum((cx_fields(item(taps["x"][u][a], p), bt.X_W) for u in range(bt.NU)
                                                    for a in range(bt.NA)), [])) for p in range(bt.N)])
        sh_fields = []
        for u in range(bt.NU):
            sh_fields.append((taps["users"][u]["sh"] if u in taps["users"] else 0, 5))
        write_lines(it_folder / "sh.hex", [word(sh_fields)])
        for u, user in taps["users"].items():
            user_folder = it_folder / f"user{u}"
            write_lines(user_folder / "y.hex", [word(cx_fields(item(user["y"], p), 24)) for p in range(bt.N)])
            write_lines(user_folder / "z.hex", pair_beats(user["z"], 16))
            write_lines(user_folder / "zsat.hex", [word([(user["z_saturated"][j], 1),
                                                         (user["z_saturated"][j + bt.N // 2], 1)])
                                                   for j in range(bt.N // 2)])
            write_lines(user_folder / "zt.hex", pair_beats(user["zt"], 16))
            if user["mode"] == bt.QAM16:
                write_qam_taps(user_folder, user)
                continue
            llr = user["llr_channel"]
            write_lines(user_folder / "llr.hex", [word([(llr[2 * j], 8), (llr[2 * j + 1], 8),
                                                        (llr[2 * (j + 512)], 8), (llr[2 * (j + 512) + 1], 8)])
                                                  for j in range(bt.N // 2)])
            write_values(user_folder / "llr_code.hex", user["llr_code"], 8)
            write_values(user_folder / "ext.hex", user["extrinsic"], 8)
            write_values(user_folder / "app.hex", user["app"], 32)
            write_values(user_folder / "msg_app.hex", user["message_app"], 32)
            write_values(user_folder / "hard.hex", user["hard"], 1)
            write_values(user_folder / "crc.hex", [int(user["crc_ok"])], 1)
            write_values(user_folder / "soft.hex", user["soft"], 16)
            write_values(user_folder / "var_next.hex", [user["var_next"]], 16)
            write_values(user_folder / "soft_peak.hex", [user["soft_peak"]], 16)
            if "vbar_time" in user:
                write_lines(user_folder / "gather.hex", pair_beats(user["vbar_time"], 16))
                write_lines(user_folder / "vbar_spectrum.hex", position_beats(user["vbar_spectrum"], 16))


def write_qam_taps(user_folder, user):
    mi, mq = user["metric_channel"]
    write_lines(user_folder / "llr.hex", [word([(mi[j], 8), (mq[j], 8), (mi[j + 512], 8), (mq[j + 512], 8)])
                                          for j in range(bt.N // 2)])
    mi_code, mq_code = user["metric_code"]
    write_lines(user_folder / "llr_code.hex", [word([(a, 8), (b, 8)]) for a, b in zip(mi_code, mq_code)])
    write_lines(user_folder / "app.hex", [word([(value, 10) for value in row]) for row in user["app"]])
    write_lines(user_folder / "msg_app.hex", [word([(value, 32) for value in row]) for row in user["message_app"]])
    write_values(user_folder / "hard.hex", user["symbols"], 3)
    write_values(user_folder / "crc.hex", [int(user["crc_ok"])], 1)
    soft = user["soft"]
    write_lines(user_folder / "soft.hex", [word(cx_fields(item(soft, t), 16)) for t in range(bt.N)])
    write_values(user_folder / "var_next.hex", [user["var_next"]], 16)
    write_values(user_folder / "soft_peak.hex", [user["soft_peak"]], 16)
    if "vbar_time" in user:
        write_lines(user_folder / "gather.hex", pair_beats(user["vbar_time"], 16))
        write_lines(user_folder / "vbar_spectrum.hex", position_beats(user["vbar_spectrum"], 16))


RANDOM_KINDS = {"none": 6, "stale_block": 1, "invalid": 3, "short_antenna": 1, "cut_antenna": 1,
                "long_antenna": 1, "short_estimates": 1, "long_estimates": 1, "missing_antenna": 1,
                "missing_estimates": 1, "bad_check": 1, "timeout_antenna": 1, "timeout_stop": 1,
                "timeout_estimates": 1, "abort_queued": 1, "abort_receiving": 1, "abort": 2}

# kinds whose port waits for the next job's start beat or for the watchdog, so a clean job follows
NEEDS_CLEAN_NEXT = ("cut_antenna", "missing_antenna", "missing_estimates", "bad_check") + HOLDS_LATER_JOBS


def random_error_jobs(spec, defaults, first_tag, first_block):
    """Jobs drawn on a fixed seed: clean jobs, INVALID descriptors, framing errors, timeouts and aborts."""
    rng = np.random.default_rng(int(spec["seed"]))
    count = int(spec["jobs"])
    kinds = dict(RANDOM_KINDS)
    if not spec.get("timeouts", True):
        for kind in HOLDS_LATER_JOBS:
            kinds.pop(kind)
    names = sorted(kinds)
    weights = np.array([kinds[n] for n in names], dtype=float)
    jobs = []
    previous = "none"
    bound_before = 0
    for index in range(count):
        job = {"tag": (first_tag + index) & 0xFF, "block": (first_block + 4 * index) & 0xFFFF}
        users = [int(u) for u in rng.choice(4, size=int(rng.integers(1, 4)), replace=False)]
        job["users"] = hex(sum(1 << u for u in users))
        job["antennas"] = ["0xf", "0xf", "0x5", "0xb"][int(rng.integers(0, 4))]
        job["caps"] = int(rng.integers(1, 4))
        job["prefix"] = int(rng.choice([16, 64, 128]))
        used = [a for a in range(bt.NA) if (int(job["antennas"], 16) >> a) & 1]
        if previous in NEEDS_CLEAN_NEXT or index == count - 1:
            kind = "none"
        else:
            kind = names[int(rng.choice(len(names), p=weights / weights.sum()))]
            if kind == "abort_queued" and bound_before < 2:
                kind = "none"
        port = int(rng.choice(used))
        if kind == "invalid":
            flaw = int(rng.integers(0, 4))
            if flaw == 0:
                job["caps"] = [9, 9, 9, 9, 0, 0, 0, 0][int(rng.integers(0, 8))]
            elif flaw == 1:
                job["prefix"] = int(rng.choice([8, 15, 129, 200]))
            elif flaw == 2 and len(users) > 1:
                job["banks"] = [0, 0, 0, 0]
            else:
                job["users"] = "0x00"
        elif kind != "none":
            job["inject"] = kind
        if kind in ("short_antenna", "cut_antenna", "long_antenna", "missing_antenna", "timeout_antenna",
                    "timeout_stop", "stale_block"):
            key = {"short_antenna": "short_port", "cut_antenna": "cut_port", "long_antenna": "long_port",
                   "missing_antenna": "missing_port", "timeout_antenna": "timeout_port",
                   "timeout_stop": "timeout_port", "stale_block": "stale_port"}[kind]
            job[key] = port if kind != "stale_block" else int(rng.integers(0, bt.NA + 1))
        if kind in ("short_antenna", "cut_antenna"):
            job["short_length" if kind == "short_antenna" else "cut_length"] = int(rng.integers(1, bt.N))
        if kind in ("long_antenna", "long_estimates"):
            job["extra_beats"] = int(rng.integers(1, 200))
        if kind == "short_estimates":
            job["short_length"] = int(rng.integers(2, 1 + bt.N * bt.NU * bt.NA))
        if kind == "timeout_stop":
            if rng.integers(0, 2):
                job["timeout_port"] = EST_PORT
                job["stop_length"] = int(rng.integers(1, bt.N * bt.NU * bt.NA))
            else:
                job["stop_length"] = int(rng.integers(1, bt.N))
        if kind == "bad_check":
            job["bad_port"] = [port] if rng.integers(0, 2) else [EST_PORT]
        if kind != "invalid" and kind != "abort_queued":
            bound_before += 1
        jobs.append(job)
        previous = kind
    return jobs


def generate_top(case, seed, out):
    rng = np.random.default_rng(seed)
    extra_rng = np.random.default_rng([seed, 7])
    defaults = case.get("defaults", {})
    floor = max(int(case.get("pivot_floor", 64)), bt.FLOOR_MIN)
    writes = []
    ports = {a: [] for a in range(bt.NA + 1)}
    bits = []
    status = []
    summary = []
    job_lines = []
    holds = []
    aborted_packets = {}
    counters = {"jobs": 0, "crc_fail": 0, "pivot": 0, "sat": 0}
    counters_known = True
    loaded_banks = {}
    bank_state = {}

    writes.append(("W", ADDR["PIVOT_FLOOR"], int(case.get("pivot_floor", 64))))
    writes.append(("W", ADDR["CTRL"], int(case.get("enable", 1))))
    if "timeout" in case:
        writes.append(("W", ADDR["TIMEOUT"], int(case["timeout"])))
        writes.append(("R", ADDR["TIMEOUT"], 0xFFFFFFFF, int(case["timeout"])))
    if case.get("bank_checks", False):
        bank_checks(rng, writes, bank_state)

    jobs = list(case.get("jobs", []))
    if "random_errors" in case:
        jobs += random_error_jobs(case["random_errors"], defaults, int(case["random_errors"].get("first_tag", 0x40)),
                                  int(case["random_errors"].get("first_block", 3000)))
    queued_aborts = [int(job["tag"]) for job in jobs if job.get("inject") == "abort_queued"
                     and (job.get("abort_after_pushes", False) or "random_errors" in case)]
    hold = 0
    for index, job in enumerate(jobs):
        settings = job_settings(job, defaults)
        users = settings["users_mask"]
        antennas = settings["antennas_mask"]
        tag = int(settings["tag"])
        number = int(settings["block"]) & 0xFFFF
        inject = settings.get("inject", "none")
        if inject not in DECODED and inject not in FAILS_BEFORE_PROCESSING:
            raise SystemExit(f"job {tag}: unknown injection {inject}")

        # permutation banks
        tables = {}
        for u in range(bt.NU):
            if (users >> u) & 1:
                bank = settings["banks_list"][u]
                kind = settings["modes_list"][u]
                if bank in loaded_banks and bank_state[bank][1] != kind:
                    raise ValueError(f"job {settings['tag']}: bank {bank} holds a table of the other kind")
                if bank not in loaded_banks:
                    loaded_banks[bank] = link.random_permutation(rng, bt.N if kind == bt.QAM16 else 2 * bt.N)
                    writes.append(("W", ADDR["PERM_CTRL"], bank | kind << 4))
                    writes.extend(("W", ADDR["PERM_DATA"], int(entry)) for entry in loaded_banks[bank])
                    writes.append(("W", ADDR["PERM_COMMIT"], 1))
                    writes.append(("P", ADDR["STATUS"], 1 << 16, 0))
                    bank_state[bank] = (True, kind)
                tables[u] = loaded_banks[bank]

        # the queue holds 16 jobs, so a later push may wait for a record (registers played beside the blocks)
        if index >= 16 and case.get("queue_waits", False):
            writes.append(("S", "records", index - 15))
        job_writes = descriptor_writes(settings)
        writes.extend(("W", address, value) for address, value in job_writes[:-1])
        register_steps(settings.get("before_push", []), writes, bank_state, rng, loaded_banks)
        writes.append(("W",) + job_writes[-1])
        register_steps(settings.get("after_push", []), writes, bank_state, rng, loaded_banks)
        if index == len(jobs) - 1 and queued_aborts:
            register_steps([{"abort": queued_aborts}], writes, bank_state, rng, loaded_banks)
        valid = descriptor_valid(settings)

        # block
        block = link.make_block(rng, users if users else 1, antennas, float(settings.get("ebn0_db", 3.0)),
                                prefix=settings["prefix"] if 16 <= settings["prefix"] <= 128 else 64,
                                profile=settings.get("profile", "equal5"),
                                user_power_db=settings.get("user_power_db"),
                                tables={u: tables.get(u, link.random_permutation(rng)) for u in range(bt.NU)},
                                modes=settings["modes_list"])
        h, n0 = block["h"], block["n0"]
        if "n0" in settings:
            n0 = int(settings["n0"])
        for u, subcarriers in settings.get("zero_estimates", {}).items():
            for k in (range(bt.N) if subcarriers == "all" else subcarriers):
                h.re[k, int(u), :] = 0
                h.im[k, int(u), :] = 0
        send = settings.get("send_blocks", True) and inject != "abort_queued"
        if send:
            job_ports = job_port_lines(settings, index, valid, block, h, n0, number, extra_rng, rng)
            for a, lines in job_ports.items():
                ports[a].extend(lines)
                if hold > 0:
                    holds.extend(f"{a:x} {int(line.split()[1], 16) >> 1 & 0xFFFF:04x} {hold:x}"
                                 for line in lines if int(line.split()[1], 16) & 1)
        if inject in HOLDS_LATER_JOBS and valid:
            hold = index + 1

        job_lines.append(f"{tag:02x} {number:04x} {users:02x} {antennas:x} {settings['prefix']:02x} {inject}")
        word0 = tag | number << 16
        if not valid:
            status.append((word0 | STATUS_CODES["INVALID"] << 8, users, 0, 0, [0xFFFFFFFF] * 4))
            summary.append(f"job {tag}: INVALID")
            counters["jobs"] += 1
            continue
        if inject in FAILS_BEFORE_PROCESSING:
            # a job that fails before it is processed reports zero CRC, pivot and iteration fields
            code = STATUS_CODES[FAILS_BEFORE_PROCESSING[inject]]
            status.append((word0 | code << 8, users, 0, 0, [0xFFFFFFFF] * 3 + [0]))
            summary.append(f"job {tag}: {inject}, {FAILS_BEFORE_PROCESSING[inject]}")
            counters["jobs"] += 1
            continue

        bt.monitor.clear()
        result = bt.detect_job(block["samples"], h, n0, block["eh"], users, antennas, settings["modes_list"],
                               settings["caps_list"], tables, floor,
                               gather_released=bool(case.get("gather_released", True)))
        summary.extend(range_report(f"job {tag}"))
        write_taps(out / "taps" / f"job{tag:02x}", result, settings)

        # packets in release order, then user order
        packets = []
        for u, release in sorted(result["released"].items(), key=lambda entry: (entry[1]["iterations"], entry[0])):
            mode = release["mode"]
            header = tag | u << 8 | int(release["crc_ok"]) << 11 | release["iterations"] << 12 | mode << 16
            words = [format(header, "08x")] + payload_words(release["hard"], PAYLOAD_BITS[mode])
            packets.append([f"{w} {int(i == len(words) - 1)}" for i, w in enumerate(words)])
        crc_users = sum(1 << u for u, release in result["released"].items() if release["crc_ok"])
        iterations_word = sum(release["iterations"] << (4 * u) for u, release in result["released"].items())
        pivots = min(result["pivots"], 0xFFFF)
        ok = crc_users == users
        code = STATUS_CODES["OK"] if ok else STATUS_CODES["CRC"]
        counters["jobs"] += 1
        counters["crc_fail"] += sum(1 for release in result["released"].values() if not release["crc_ok"])
        counters["pivot"] += pivots
        counters["sat"] += sum(int(np.sum(user["z_saturated"])) for taps in result["iterations"]
                               for user in taps["users"].values())
        if inject == "abort":
            status.append((word0 | STATUS_CODES["ABORTED"] << 8, users, 0, 0, [0xFFFFFFFF, 0xFF, 0, 0]))
            aborted_packets[tag] = packets
            counters_known = False
        else:
            status.append((word0 | code << 8, users | crc_users << 8 | pivots << 16, iterations_word, 0,
                           [0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0]))
            for packet in packets:
                bits.extend(packet)

        # errors against the transmitted payload
        for u, release in sorted(result["released"].items()):
            length = PAYLOAD_BITS[release["mode"]]
            errors = int(np.sum(release["hard"][:length] != block["payloads"][u]))
            label = " 16-QAM" if release["mode"] == bt.QAM16 else ""
            summary.append(f"job {tag} user {u}:{label} iterations {release['iterations']} crc_ok {int(release['crc_ok'])}"
                           f" payload errors {errors}")
        summary.append(f"job {tag}: status {code if inject != 'abort' else 'ABORTED'} pivots {result['pivots']}"
                       f" s {result['s']} eh {block['eh']} n0 {n0}{'' if inject == 'none' else ', ' + inject}")

    # files
    write_lines(out / "regs.txt", [register_line(*entry) for entry in writes])
    for a in range(bt.NA):
        write_lines(out / f"ant{a}.hex", ports[a])
    write_lines(out / "est.hex", ports[EST_PORT])
    write_lines(out / "holds.txt", holds)
    write_lines(out / "bits.hex", bits)
    status_lines = []
    for word0, word1, word2, word3, masks in status:
        for i, value in enumerate((word0, word1, word2, word3)):
            status_lines.append(f"{value:08x} {int(i == 3)} {masks[i]:08x}")
    write_lines(out / "status.hex", status_lines)
    write_lines(out / "jobs.txt", job_lines)
    for tag, packets in aborted_packets.items():
        write_lines(out / f"bits_aborted_job{tag:02x}.hex", [line for packet in packets for line in packet])
    finals = [f"{ADDR['CNT_JOBS']:03x} {counters['jobs']:08x}"]
    if counters_known:
        finals.append(f"{ADDR['CNT_CRC_FAIL']:03x} {counters['crc_fail']:08x}")
        finals.append(f"{ADDR['CNT_PIVOT']:03x} {counters['pivot']:08x}")
        finals.append(f"{ADDR['CNT_SAT']:03x} {counters['sat']:08x}")
    write_lines(out / "final_reads.txt", finals)
    write_lines(out / "summary.txt", summary)
    return summary


# command line

GENERATORS = {"fft": generate_fft, "solver": generate_solver, "decoder": generate_decoder, "top": generate_top}


def load_case(kind, path):
    path = pathlib.Path(path) if path else CASES / f"{kind}.json"
    case = json.loads(path.read_text())
    if case.get("kind") != kind:
        raise SystemExit(f"{path}: kind is {case.get('kind')}, expected {kind}")
    return case, path


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("kind", choices=sorted(GENERATORS) + ["all"])
    parser.add_argument("--out", required=True, help="build folder for the vectors")
    parser.add_argument("--case", help="case description (JSON); default dv/tests/cases/<kind>.json")
    parser.add_argument("--seed", type=int, help="overrides the case's seed")
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)

    if args.kind == "all":
        for path in sorted(CASES.glob("*.json")):
            case = json.loads(path.read_text())
            seed = args.seed if args.seed is not None else case["seed"]
            folder = out / "top" / path.stem if case["kind"] == "top" else out / path.stem
            GENERATORS[case["kind"]](case, seed, folder)
            print(f"{path.name}: {folder}")
        return 0

    case, path = load_case(args.kind, args.case)
    seed = args.seed if args.seed is not None else case["seed"]
    report = GENERATORS[args.kind](case, seed, out)
    for line in report:
        print(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
