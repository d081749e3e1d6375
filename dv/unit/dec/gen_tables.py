#!/usr/bin/env python3
"""Decoder vectors for tables with parallel transitions, from the bit-true model.

Writes the same files per case as ``gen_vectors.py decoder`` and a ``cases.txt``:

* ``qam4_reset_*``: the 16-QAM reset table (four states, two next states of four parallel branches
  each), decoded with QPSK branch metrics on code bits 0 and 1.
* ``parallel8_*``: a random eight-state code with eight branches per state in groups of parallel
  branches, code symbols over all four bits and a random message at two noise levels.
* ``qam16_*``: a sixteen-state code for 16-QAM in the form of the reset table, with four next
  states of two parallel branches each.
* ``parallel16_*``: a random sixteen-state code with two to eight branches per state in groups of
  parallel branches, where some state is entered from eight states, with a random message at two
  noise levels.

The random codes carry distinct message symbols on the branches of each state, and every state
reaches state 0 in the two tail steps, so a random message and its CRC field can be sent as message
bit 0 and terminated. The generator checks that each message has about half ones and that a
noiseless decode returns it.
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


TAIL_STEPS = bt.QPSK_STEPS - bt.QPSK_MSG_BITS
ONES_LOW, ONES_HIGH = 0.4, 0.6
NOISELESS = 40


def ends_in_zero(table, steps):
    """States from which some path of exactly the given number of steps ends in state 0."""
    reach = {0}
    for _ in range(steps):
        reach = {s for s, _, following, _, _ in table.branches if following in reach}
    return reach


def random_code(rng, extras, full=True, crowded=False):
    """A random table that the decoder takes and that a QPSK metric can decode.

    State s has the core s % 4 and the extra part s // 4. The core follows the (5,7) or the (7,5)
    code on message bit 0 with its states renamed at random (state 0 stays), so its next core and
    code bits 0 and 1 depend only on the core and the bit. Each branch adds message bits 1 and 2,
    distinct among the branches of a state with the same bit 0, and a random extra part of its next
    state, so branches with one bit 0 fall into groups of parallel branches to several next states.
    Code bits 2 and 3 are random. A QPSK metric reads only code bits 0 and 1, so it cannot tell
    apart the branches that differ only in message bits 1 and 2, but those share bit 0. With full,
    every state has eight branches, else two to eight. Tables are drawn until no state has more
    than eight predecessor states, every state is entered, some state has eight predecessors when
    crowded is set, and every state reaches state 0 in exactly the tail's steps."""
    cores = 4
    states = cores * extras
    shape = (bt.STATES_MAX, bt.BRANCHES_MAX)
    for _ in range(10000):
        generators = [0o5, 0o7] if rng.integers(0, 2) else [0o7, 0o5]
        base = bt.feedforward_table(2, generators)
        renamed = np.concatenate([[0], 1 + rng.permutation(cores - 1)])
        following = np.zeros((cores, 2), dtype=np.int64)
        low = np.zeros((cores, 2), dtype=np.int64)
        for core in range(cores):
            for bit in range(2):
                following[renamed[core], bit] = renamed[base.next_state[core, bit]]
                low[renamed[core], bit] = base.code[core, bit]
        valid, next_state, message, code = (np.zeros(shape, dtype=np.int64) for _ in range(4))
        for state in range(states):
            core = state % cores
            branches = rng.permutation(bt.BRANCHES_MAX)
            position = 0
            for bit in range(2):
                count = 4 if full else int(rng.integers(1, 5))
                for upper in rng.permutation(4)[:count]:
                    branch = branches[position]
                    position += 1
                    valid[state, branch] = 1
                    next_state[state, branch] = following[core, bit] + cores * int(rng.integers(0, extras))
                    message[state, branch] = bit | int(upper) << 1
                    code[state, branch] = low[core, bit] | int(rng.integers(0, 4)) << 2
        try:
            table = bt.Trellis(valid, next_state, message, code)
        except ValueError:
            continue
        predecessors = [len({b[0] for b in table.incoming.get(s, [])}) for s in range(states)]
        if len(table.states) != states or min(predecessors) < 1 or max(predecessors) > 8:
            continue
        if crowded and max(predecessors) < 8:
            continue
        if ends_in_zero(table, TAIL_STEPS) >= set(range(states)):
            return table
    raise RuntimeError(f"no {states}-state table found")


def encode_message(rng, table):
    """Code bits of a random payload and its CRC field, sent as message bit 0 of the branch taken
    at each step, then the tail to state 0. Each step takes a random one of the branches whose
    message symbol carries the bit, so the other symbol bits are random too."""
    payload = rng.integers(0, 2, bt.QPSK_PAYLOAD_BITS).astype(np.int64)
    message = np.concatenate([payload, bt.crc_field(payload)])
    state = 0
    bits = []
    for t in range(bt.QPSK_STEPS):
        if t < bt.QPSK_MSG_BITS:
            branches = [b for b in table.outgoing[state] if b[3] & 1 == message[t]]
        else:
            home = ends_in_zero(table, bt.QPSK_STEPS - t - 1)
            branches = [b for b in table.outgoing[state] if b[2] in home]
        _, _, state, _, symbol = branches[rng.integers(0, len(branches))]
        bits.extend((symbol >> i) & 1 for i in range(table.code_bits))
    assert state == 0
    return message, np.array(bits, dtype=np.int64)


def half_ones(bits):
    return ONES_LOW <= float(np.mean(bits)) <= ONES_HIGH


def coded_case(rng, name, table, ebn0_db):
    """LLRs of a random message through the table, after the checks that the message has about
    half ones and that a noiseless decode returns it."""
    message, code_bits = encode_message(rng, table)
    if not half_ones(message):
        raise RuntimeError(f"{name}: {int(message.sum())} ones in {message.size} message bits")
    clean = bt.max_log_map(table, (1 - 2 * code_bits) * NOISELESS)
    if not np.array_equal(clean["hard"][:bt.QPSK_MSG_BITS], message):
        raise RuntimeError(f"{name}: the noiseless decode does not return the message")
    llr = gv.decoder_llrs(rng, {"llr": "awgn", "ebn0_db": ebn0_db}, code_bits)
    return llr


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


def write_case(out, name, table, llr, check_ones=False):
    bt.monitor.clear()
    result = bt.max_log_map(table, llr)
    if bt.monitor.events:
        raise RuntimeError(f"path metric spread out of range in {name}: {bt.monitor.events[:3]}")
    payload = result["hard"][:bt.QPSK_PAYLOAD_BITS]
    if check_ones and not half_ones(payload):
        raise RuntimeError(f"{name}: {int(payload.sum())} ones in the decoded payload")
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
    for spec in specs:
        table = qam4_reset_table()
        llr = gv.decoder_llrs(rng, spec, random_path(rng, table))
        names.append(write_case(out, f"qam4_reset_{spec['llr']}", table, llr))
    table = checked_qam16(rng)
    for spec in specs:
        llr = gv.decoder_llrs(rng, spec, random_path(rng, table))
        names.append(write_case(out, f"qam16_{spec['llr']}", table, llr))

    # random codes on seeds of their own, each with a message at two noise levels
    for extras, full in ((2, True), (4, False)):
        states = 4 * extras
        code_rng = np.random.default_rng([args.seed, states])
        table = random_code(code_rng, extras, full, crowded=extras == 4)
        for level, ebn0_db in (("awgn", 4.0), ("low", 1.5)):
            name = f"parallel{states}_{level}"
            llr = coded_case(code_rng, name, table, ebn0_db)
            names.append(write_case(out, name, table, llr, check_ones=True))
    gv.write_lines(out / "cases.txt", names)
    for name in names:
        print(name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
