#!/usr/bin/env python3
"""Decoder vectors for tables with parallel transitions, from the bit-true model.

Writes the same files per case as ``gen_vectors.py decoder`` and a ``cases.txt``:

* ``qam4_reset_*``: the 16-QAM reset table (four states, two next states of four parallel branches
  each), decoded with QPSK branch metrics on code bits 0 and 1.
* ``parallel8_*``: a random eight-state table with eight branches per state, parallel transitions
  and code symbols over all four bits.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import gen_vectors as gv  # noqa: E402
import pfd_bittrue as bt  # noqa: E402


def qam4_reset_table():
    """State y0[t] + 2 y0[t-1], branch {x3, x2, x1}, next state (y0[t-1] ^ x1) + 2 y0[t]."""
    shape = (bt.STATES_MAX, bt.BRANCHES_MAX)
    valid, next_state, message, code = (np.zeros(shape, dtype=np.int64) for _ in range(4))
    for state in range(4):
        for branch in range(bt.BRANCHES_MAX):
            valid[state, branch] = 1
            next_state[state, branch] = ((state >> 1) ^ (branch & 1)) | ((state & 1) << 1)
            message[state, branch] = branch
            code[state, branch] = (branch << 1) | (state & 1)
    return bt.Trellis(valid, next_state, message, code)


def random_parallel_table(rng, states=8):
    """Every state leads to four next states through two parallel branches each."""
    shape = (bt.STATES_MAX, bt.BRANCHES_MAX)
    valid, next_state, message, code = (np.zeros(shape, dtype=np.int64) for _ in range(4))
    for state in range(states):
        targets = [(state + 1) % states] + list(rng.choice(states, 3, replace=False))
        for branch in range(bt.BRANCHES_MAX):
            valid[state, branch] = 1
            next_state[state, branch] = targets[branch // 2]
            message[state, branch] = rng.integers(0, 8)
            code[state, branch] = rng.integers(0, 16)
    return bt.Trellis(valid, next_state, message, code)


def random_path(rng, table):
    """Code bits of a random walk from state 0, two per step."""
    state = 0
    bits = []
    for _ in range(bt.QPSK_STEPS):
        branches = table.outgoing[state]
        _, _, next_state, _, code = branches[rng.integers(0, len(branches))]
        bits.extend((code >> i) & 1 for i in range(table.code_bits))
        state = next_state
    return np.array(bits, dtype=np.int64)


def write_case(out, name, table, llr):
    bt.monitor.clear()
    result = bt.max_log_map(table, llr)
    if bt.monitor.events:
        raise RuntimeError(f"path metric spread out of range in {name}: {bt.monitor.events[:3]}")
    crc_ok = bt.crc16(result["hard"][:bt.QPSK_MSG_BITS]) == 0
    folder = out / name
    gv.write_lines(folder / "trellis.hex", [format(w, "04x") for w in table.words()])
    gv.write_values(folder / "llr.hex", llr, 8)
    gv.write_values(folder / "ext.hex", result["extrinsic"], 8)
    gv.write_values(folder / "hard.hex", result["hard"], 1)
    gv.write_values(folder / "crc.hex", [int(crc_ok)], 1)
    gv.write_lines(folder / "payload.hex", gv.payload_words(result["hard"]))
    return name


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="build folder for the vectors")
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args(argv)
    out = pathlib.Path(args.out)
    rng = np.random.default_rng(args.seed)

    names = []
    specs = [{"llr": "awgn", "ebn0_db": 4.0}, {"llr": "random"}]
    for table_name, table in (("qam4_reset", qam4_reset_table()), ("parallel8", random_parallel_table(rng))):
        for spec in specs:
            code_bits = random_path(rng, table)
            llr = gv.decoder_llrs(rng, spec, code_bits)
            names.append(write_case(out, f"{table_name}_{spec['llr']}", table, llr))
    gv.write_lines(out / "cases.txt", names)
    for name in names:
        print(name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
