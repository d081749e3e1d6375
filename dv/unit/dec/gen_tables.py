#!/usr/bin/env python3
"""Decoder vectors for tables with parallel transitions, from the bit-true model.

Writes the same files per case as ``gen_vectors.py decoder`` and a ``cases.txt``:

* ``qam4_reset_*``: the 16-QAM reset table (four states, two next states of four parallel branches
  each), decoded with QPSK branch metrics on code bits 0 and 1.
* ``parallel8_*``: a random eight-state table with eight branches per state, parallel transitions
  and code symbols over all four bits.
* ``qam16_*``: a sixteen-state code for 16-QAM in the form of the reset table, with four next
  states of two parallel branches each.
* ``parallel16_*``: a random sixteen-state table with eight branches per state in groups of
  parallel branches, where some next states are reached from eight states.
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


def qam16_table():
    """Systematic feedback code with parity-check polynomials 23, 04 and 16 (octal), one uncoded bit.

    With h0, h1 and h2 the three polynomials, state bit k - 1 holds the partial parity sum s_k, so
    y0[t] = s_1, s_k' = s_(k+1) ^ h0_k y0 ^ h1_k x1 ^ h2_k x2, the branch index is {x3, x2, x1} and
    the code symbol is y0 + 2 x1 + 4 x2 + 8 x3, as in the four-state reset table.
    """
    memory = 4
    h0, h1, h2 = 0o23, 0o04, 0o16
    shape = (bt.STATES_MAX, bt.BRANCHES_MAX)
    valid, next_state, message, code = (np.zeros(shape, dtype=np.int64) for _ in range(4))
    for state in range(1 << memory):
        y0 = state & 1
        for branch in range(bt.BRANCHES_MAX):
            x1, x2 = branch & 1, (branch >> 1) & 1
            following = 0
            for k in range(1, memory + 1):
                bit = (state >> k) & 1 if k < memory else 0
                bit ^= ((h0 >> k) & 1) & y0
                bit ^= ((h1 >> k) & 1) & x1
                bit ^= ((h2 >> k) & 1) & x2
                following |= bit << (k - 1)
            valid[state, branch] = 1
            next_state[state, branch] = following
            message[state, branch] = branch
            code[state, branch] = y0 | (branch << 1)
    return bt.Trellis(valid, next_state, message, code)


def checked_qam16(rng, steps=200):
    """The table, once a random walk on it meets every parity check of its polynomials."""
    table = qam16_table()
    polynomials = (0o23, 0o04, 0o16)
    state = 0
    bits = []
    for _ in range(steps):
        branch = int(rng.integers(0, bt.BRANCHES_MAX))
        symbol = int(table.code[state, branch])
        bits.append([symbol & 1, (symbol >> 1) & 1, (symbol >> 2) & 1])
        state = int(table.next_state[state, branch])
    for t in range(4, steps):
        check = 0
        for i, polynomial in enumerate(polynomials):
            for j in range(5):
                check ^= ((polynomial >> j) & 1) & bits[t - j][i]
        if check:
            raise RuntimeError(f"sixteen-state table breaks its parity check at step {t}")
    return table


def random_parallel16_table(rng, states=16, predecessors_max=8):
    """Groups of parallel branches of random sizes; next states 0 and 9 have eight predecessors."""
    shape = (bt.STATES_MAX, bt.BRANCHES_MAX)
    patterns = [(2, 2, 2, 2), (1, 1, 2, 4), (4, 4), (1, 1, 1, 1, 2, 2), (8,), (1, 3, 1, 3),
                (1, 1, 1, 1, 1, 1, 1, 1), (2, 6)]
    for _ in range(1000):
        valid, next_state, message, code = (np.zeros(shape, dtype=np.int64) for _ in range(4))
        predecessors = np.zeros(states, dtype=np.int64)
        for state in range(states):
            groups = list(patterns[rng.integers(0, len(patterns))])
            full = 0 if state < 8 else 9
            targets = [full]
            while len(targets) < len(groups):
                candidates = [s for s in range(states)
                              if s not in targets and s not in (0, 9) and predecessors[s] < predecessors_max]
                targets.append(int(rng.choice(candidates)))
            order = rng.permutation(bt.BRANCHES_MAX)
            position = 0
            for target, size in zip(targets, groups):
                predecessors[target] += 1
                # parallel branches differ in code bits 0 and 1, which the metric reads
                low = rng.permutation(4)
                for member in range(size):
                    branch = order[position]
                    position += 1
                    valid[state, branch] = 1
                    next_state[state, branch] = target
                    message[state, branch] = rng.integers(0, 8)
                    code[state, branch] = (rng.integers(0, 4) << 2) | low[member % 4]
        if predecessors.max() == predecessors_max and predecessors.min() >= 1:
            return bt.Trellis(valid, next_state, message, code)
    raise RuntimeError("no sixteen-state table found")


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
    # the sixteen-state tables draw after the others, which keep their vectors
    for table_name, make_table in (("qam16", lambda: checked_qam16(rng)),
                                   ("parallel16", lambda: random_parallel16_table(rng))):
        table = make_table()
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
