#!/usr/bin/env python3
"""16-QAM decoder vectors from the bit-true model, with one QPSK block for the change of tables.

Each case folder holds ``mode.hex``, ``trellis.hex`` (128 table words), ``in.hex`` (1,024 steps of
``{MQ, MI}`` or ``{L[2t+1], L[2t]}``), ``ext.hex`` (extrinsic pairs, zero for 16-QAM),
``app.hex`` (``P[t](c)`` at bits ``10c``, zero for QPSK), ``crc.hex`` and ``payload.hex`` (the
packet payload words). ``cases.txt`` lists the folders.

* ``qam_clean``: the reset table, a message with a valid CRC field and light noise.
* ``qam_noisy``: the reset table at a noise level that leaves decision errors.
* ``qam_random``: the reset table with random metrics, many of them saturated.
* ``qam_table16``: a random sixteen-state table with eight branches per state, parallel branches,
  three message bits and twelve of the sixteen code symbols, so four are never carried.
* ``qpsk_57``: the (5,7) code with QPSK metrics.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.append(str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import gen_vectors as gv  # noqa: E402
import pfd_bittrue as bt  # noqa: E402

STEPS = 1024
WORD_BITS = 32
APP_BITS = 10


def qam_grid_metric(rng, symbols, sigma):
    """MI, MQ of the sent grid points plus Gaussian noise, 4 fractional bits, saturated."""
    k_i = np.asarray(bt.QAM_KI)[symbols] + rng.normal(0, sigma, len(symbols))
    k_q = np.asarray(bt.QAM_KQ)[symbols] + rng.normal(0, sigma, len(symbols))
    mi = np.clip(np.floor(16 * k_i + 0.5), -bt.QAM_M_MAX, bt.QAM_M_MAX).astype(np.int64)
    mq = np.clip(np.floor(16 * k_q + 0.5), -bt.QAM_M_MAX, bt.QAM_M_MAX).astype(np.int64)
    return mi, mq


def message_symbols(rng, table):
    """1,022 message symbols whose last 16 bits are the CRC field, then the two tail symbols."""
    payload = rng.integers(0, 2, bt.QAM_PAYLOAD_BITS)
    bits = np.concatenate([payload, bt.crc_field(payload)])
    symbols = [int(bits[3 * t] | bits[3 * t + 1] << 1 | bits[3 * t + 2] << 2) for t in range(len(bits) // 3)]
    _, state = bt.encode_symbols(table, symbols)
    return symbols + bt.qam_tail(state)


def random_table16(rng):
    """Sixteen states, eight branches each in parallel groups, no next state with more than eight
    predecessor states, code symbols from a set of twelve."""
    shape = (bt.STATES_MAX, bt.BRANCHES_MAX)
    carried = rng.permutation(16)[:12]
    for _ in range(1000):
        valid, next_state, message, code = (np.zeros(shape, dtype=np.int64) for _ in range(4))
        predecessors = np.zeros(16, dtype=np.int64)
        for state in range(16):
            sizes = [(2, 2, 2, 2), (4, 4), (1, 1, 2, 4), (1, 3, 2, 2)][rng.integers(0, 4)]
            free = [s for s in range(16) if predecessors[s] < 8]
            targets = rng.choice(free, size=len(sizes), replace=False)
            order = rng.permutation(bt.BRANCHES_MAX)
            position = 0
            for target, size in zip(targets, sizes):
                predecessors[target] += 1
                for _ in range(size):
                    branch = order[position]
                    position += 1
                    valid[state, branch] = 1
                    next_state[state, branch] = target
                    message[state, branch] = rng.integers(0, 8)
                    code[state, branch] = carried[rng.integers(0, len(carried))]
        if predecessors.min() >= 1:
            return bt.Trellis(valid, next_state, message, code, code_bits=4, message_bits=3)
    raise RuntimeError("no sixteen-state table found")


def random_walk(rng, table):
    """Code symbols of a random walk from state 0."""
    state = 0
    symbols = []
    for _ in range(STEPS):
        branches = table.outgoing[state]
        _, _, state, _, code = branches[rng.integers(0, len(branches))]
        symbols.append(code)
    return np.array(symbols, dtype=np.int64)


def payload_words(bits, count):
    words = []
    for index in range(0, count, WORD_BITS):
        chunk = bits[index:min(index + WORD_BITS, count)]
        words.append(format(sum(int(b) << i for i, b in enumerate(chunk)), "08x"))
    return words


def write_qam(out, name, table, mi, mq):
    bt.monitor.clear()
    result = bt.max_log_map_qam(table, mi, mq)
    if bt.monitor.events:
        raise RuntimeError(f"path metric spread out of range in {name}: {bt.monitor.events[:3]}")
    hard = result["hard"]
    crc_ok = bt.crc16(hard[:bt.QAM_MSG_BITS]) == 0
    app_words = []
    for t in range(STEPS):
        value = 0
        for c in range(16):
            value |= int(result["app"][t, c]) << (APP_BITS * c)
        app_words.append(format(value, "040x"))
    folder = out / name
    gv.write_lines(folder / "mode.hex", ["1"])
    gv.write_lines(folder / "trellis.hex", [format(w, "04x") for w in table.words()])
    gv.write_lines(folder / "in.hex", [format((int(q) & 0xFF) << 8 | (int(i) & 0xFF), "04x") for i, q in zip(mi, mq)])
    gv.write_lines(folder / "ext.hex", ["0000"] * STEPS)
    gv.write_lines(folder / "app.hex", app_words)
    gv.write_lines(folder / "crc.hex", [str(int(crc_ok))])
    gv.write_lines(folder / "payload.hex", payload_words(hard, bt.QAM_PAYLOAD_BITS))
    return name, crc_ok


def write_qpsk(out, name, table, llr):
    bt.monitor.clear()
    result = bt.max_log_map(table, llr)
    hard = result["hard"]
    crc_ok = bt.crc16(hard[:bt.QPSK_MSG_BITS]) == 0
    ext = result["extrinsic"]
    folder = out / name
    gv.write_lines(folder / "mode.hex", ["0"])
    gv.write_lines(folder / "trellis.hex", [format(w, "04x") for w in table.words()])
    gv.write_lines(folder / "in.hex", [format((int(llr[2 * t + 1]) & 0xFF) << 8 | (int(llr[2 * t]) & 0xFF), "04x")
                                       for t in range(STEPS)])
    gv.write_lines(folder / "ext.hex", [format((int(ext[2 * t + 1]) & 0xFF) << 8 | (int(ext[2 * t]) & 0xFF), "04x")
                                        for t in range(STEPS)])
    gv.write_lines(folder / "app.hex", ["0" * 40] * STEPS)
    gv.write_lines(folder / "crc.hex", [str(int(crc_ok))])
    gv.write_lines(folder / "payload.hex", payload_words(hard, bt.QPSK_PAYLOAD_BITS))
    return name, crc_ok


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="build folder for the vectors")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)
    rng = np.random.default_rng(args.seed)
    table = bt.qam16_table()

    cases = []
    for name, sigma in (("qam_clean", 0.25), ("qam_noisy", 0.8)):
        symbols = message_symbols(rng, table)
        codes, state = bt.encode_symbols(table, symbols)
        if state != 0:
            raise RuntimeError("the tail does not end in state 0")
        mi, mq = qam_grid_metric(rng, codes, sigma)
        cases.append(write_qam(out, name, table, mi, mq))
    mi = rng.integers(-bt.QAM_M_MAX, bt.QAM_M_MAX + 1, STEPS)
    mq = np.where(rng.random(STEPS) < 0.5, bt.QAM_M_MAX * rng.choice([-1, 1], STEPS),
                  rng.integers(-bt.QAM_M_MAX, bt.QAM_M_MAX + 1, STEPS))
    cases.append(write_qam(out, "qam_random", table, mi, mq))
    table16 = random_table16(rng)
    mi, mq = qam_grid_metric(rng, random_walk(rng, table16), 0.6)
    cases.append(write_qam(out, "qam_table16", table16, mi, mq))
    conv = bt.conv57_table()
    payload = rng.integers(0, 2, bt.QPSK_PAYLOAD_BITS)
    message = np.concatenate([payload, bt.crc_field(payload), [0, 0]])
    code_bits, _ = bt.encode(conv, message)
    llr = gv.decoder_llrs(rng, {"llr": "awgn", "ebn0_db": 3.0}, code_bits)
    cases.append(write_qpsk(out, "qpsk_57", conv, llr))

    if not cases[0][1]:
        raise RuntimeError("the clean 16-QAM case fails its CRC")
    gv.write_lines(out / "cases.txt", [name for name, _ in cases])
    for name, crc_ok in cases:
        print(name, "crc", int(crc_ok))
    return 0


if __name__ == "__main__":
    sys.exit(main())
