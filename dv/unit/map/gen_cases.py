#!/usr/bin/env python3
"""Vectors of the pfd_map testbench, from the functions of the bit-true model.

A run has four rounds of eight user contexts (mode, q0, var, sh). Per context it writes one time
pass of detector outputs with the LLRs or metric values of the model, and one decoder block in a
random step order with the model's soft values, variance terms, variance and peak. Round 0 is
typical of a first iteration, round 1 of late iterations with large gains, round 2 holds the
extremes (zero gain, q0 of 1 and the largest q0, 1 - var q0 of zero, the range ends of var and sh,
saturated and zero detector outputs, a posteriori values at 0 and 1023, probability on opposite
corners) and round 3 is random. Half the users of each round are 16-QAM.

Files, one line per entry, in the order that the testbench plays them:

* ``ctx.hex``: ``{mode, user, sh, var, q0}`` from bit 0 upwards as q0 (32), var (16), sh (5),
  user (3), mode (1).
* ``tz.hex`` and ``llr.hex``: per context 512 detector beats and the expected ``map_llr_data``.
* ``ext.hex``, ``app.hex``, ``step.hex`` and ``sv.hex``: per context 1,024 decoder beats (the
  extrinsic pair, the 16 a posteriori values, the step) and the expected ``map_sv_data``.
* ``block.hex``: per context the expected ``{peak, var}``.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import gen_vectors as gv  # noqa: E402
import pfd_bittrue as bt  # noqa: E402
import pfd_link as link  # noqa: E402

ROUNDS = 4
USERS = bt.NU
BEATS = bt.N // 2
STEPS = bt.QAM_STEPS
Z_MAX = (1 << (bt.Z_W - 1)) - 1
GAIN_MAX = (1 << bt.GAIN_W) - 1
SHIFT_MAX = 31
# q0 of 1.0 (Q10.22)
ONE = 1 << 22


def bitlen(value):
    return int(value).bit_length()


def shift_for(q0, peak_bits):
    """sh of the inverse transform, for a combiner peak of the given bit length."""
    return max(0, peak_bits - bt.INV_PEAK_BIAS, bitlen(q0) - bt.INV_GAIN_BIAS)


def contexts(rng, round_index):
    """Eight (mode, q0, var, sh) of one round; even positions are QPSK, odd ones 16-QAM."""
    result = []
    for k in range(USERS):
        mode = bt.QAM16 if k % 2 else bt.QPSK
        if round_index == 0:
            q0 = int(rng.integers(ONE // 8, ONE))
            var = bt.VAR_ONE
            sh = shift_for(q0, int(rng.integers(12, 22)))
        elif round_index == 1:
            q0 = int(rng.integers(ONE, 200 * ONE))
            var = int(rng.integers(1, min(bt.VAR_ONE, 2 * (1 << 37) // q0) + 1))
            sh = shift_for(q0, int(rng.integers(12, 24)))
        elif round_index == 2:
            q0, var, sh = [
                (0, bt.VAR_ONE, 0),
                (0, 1234, 7),
                (GAIN_MAX, bt.VAR_ONE, SHIFT_MAX),
                (1, 0, SHIFT_MAX),
                (1, 0, SHIFT_MAX),
                (GAIN_MAX, 0, 0),
                (ONE, bt.VAR_ONE, 13),
                (ONE, bt.VAR_ONE, 13),
            ][k]
        else:
            q0 = int(rng.integers(0, 1 << int(rng.integers(1, bt.GAIN_W + 1))))
            var = int(rng.integers(0, bt.VAR_ONE + 1))
            sh = int(rng.integers(0, SHIFT_MAX + 1))
        result.append((mode, q0, var, sh))
    return result


def detector_outputs(rng, round_index):
    """zt of one time pass: Gaussian of a random scale, with the range ends placed among them."""
    scale = 10 ** rng.uniform(1.5, 4.6)
    values = np.clip(np.rint(rng.normal(0, scale, 2 * bt.N)), -Z_MAX - 1, Z_MAX).astype(np.int64)
    ends = [-Z_MAX - 1, -Z_MAX, Z_MAX, 0, 1, -1, 2, -2]
    count = 64 if round_index == 2 else 8
    places = rng.choice(2 * bt.N, count, replace=False)
    values[places] = rng.choice(ends, count)
    return bt.Cx(values[:bt.N], values[bt.N:])


def realistic_app(rng, sigma):
    """A posteriori values of a decoded 16-QAM block from the model's decoder."""
    table = bt.qam16_table()
    _, inputs = link.qam_message(rng)
    symbols, _ = bt.encode_symbols(table, inputs)
    mi, mq = gv.decoder_metrics(rng, {"metric": "awgn", "sigma": sigma}, symbols)
    return [list(row) for row in bt.max_log_map_qam(table, mi, mq)["app"]]


def step_app(rng, kind):
    """Sixteen a posteriori values of one code symbol; the best symbol has 0."""
    best = int(rng.integers(16))
    if kind == "uniform":
        return [0] * 16
    if kind == "certain":
        values = [bt.QAM_APP_MAX] * 16
    elif kind == "corners":
        pair = [(2, 8), (3, 9)][int(rng.integers(2))]
        values = [bt.QAM_APP_MAX] * 16
        values[pair[1]] = 0
        best = pair[0]
    elif kind == "near":
        values = [int(v) for v in rng.integers(0, 24, 16)]
    elif kind == "sharp":
        values = [int(min(bt.QAM_APP_MAX, v)) for v in rng.exponential(150, 16).astype(np.int64) + 8]
    else:
        values = [int(v) for v in rng.integers(0, bt.QAM_APP_MAX + 1, 16)]
    values[best] = 0
    return values


def qam_block(rng, round_index, index):
    if round_index < 2 and index % 4 == 1:
        return realistic_app(rng, [0.35, 0.8][round_index])
    kinds = ["uniform", "certain", "corners", "near", "sharp", "random"]
    weights = [0.05, 0.1, 0.1, 0.25, 0.25, 0.25] if round_index != 2 else [0.2, 0.2, 0.3, 0.1, 0.1, 0.1]
    return [step_app(rng, kinds[rng.choice(len(kinds), p=weights)]) for _ in range(STEPS)]


def qpsk_block(rng, round_index):
    if round_index == 2:
        choices = np.array([-bt.LLR_MAX, bt.LLR_MAX, 0, 1, -1])
        return rng.choice(choices, 2 * STEPS)
    return np.clip(np.rint(rng.normal(0, 10 ** rng.uniform(0.5, 2.0), 2 * STEPS)), -bt.LLR_MAX,
                   bt.LLR_MAX).astype(np.int64)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=2027)
    args = parser.parse_args(argv)
    rng = np.random.default_rng(args.seed)

    ctx, tz, llr, ext, app, steps, sv, blocks = ([] for _ in range(8))
    saturated = 0
    metric_values = 0
    clamped_terms = 0
    for round_index in range(ROUNDS):
        for k, (mode, q0, var, sh) in enumerate(contexts(rng, round_index)):
            user = (k + 3 * round_index) % USERS
            ctx.append(gv.word([(q0, 32), (var, 16), (sh, 5), (user, 3), (mode, 1)]))

            # detector side
            zt = detector_outputs(rng, round_index)
            if mode == bt.QAM16:
                first, second = bt.qam_metrics(zt, q0, sh)
            else:
                channel = bt.qpsk_llrs(zt, var, q0, sh)
                first, second = channel[0::2], channel[1::2]
            saturated += int(np.sum(np.abs(first) == bt.LLR_MAX) + np.sum(np.abs(second) == bt.LLR_MAX))
            metric_values += 2 * bt.N
            for j in range(BEATS):
                tz.append(gv.word(gv.cx_fields(gv.item(zt, j), bt.Z_W) +
                                  gv.cx_fields(gv.item(zt, j + BEATS), bt.Z_W)))
                llr.append(gv.word([(first[j], 8), (second[j], 8), (first[j + BEATS], 8),
                                    (second[j + BEATS], 8)]))

            # decoder side, in a random step order
            order = rng.permutation(STEPS)
            if mode == bt.QAM16:
                values = qam_block(rng, round_index, k)
                soft, variances = bt.qam_soft_values(values, var, q0)
                words = [gv.word(gv.cx_fields(gv.item(soft, t), 16)) for t in range(STEPS)]
                extrinsic = np.zeros(2 * STEPS, dtype=np.int64)
                block_var = bt.user_variance(variances)
                block_peak = bt.peak(soft)
                clamped_terms += int(np.sum(np.asarray(variances) == bt.VAR_ONE))
            else:
                extrinsic = qpsk_block(rng, round_index)
                components, variances = bt.soft_values(extrinsic)
                words = [gv.word([(components[2 * t], 16), (components[2 * t + 1], 16)]) for t in range(STEPS)]
                values = [[int(v) for v in rng.integers(0, bt.QAM_APP_MAX + 1, 16)] for _ in range(STEPS)]
                block_var = bt.user_variance(variances)
                block_peak = bt.soft_peak(components)
            for t in order:
                ext.append(gv.word([(extrinsic[2 * t], 8), (extrinsic[2 * t + 1], 8)]))
                app.append(gv.word([(v, 10) for v in values[t]]))
                steps.append(gv.word([(t, 10)]))
                sv.append(words[t])
            blocks.append(gv.word([(block_var, 16), (block_peak, 16)]))

    out = args.out
    for name, lines in (("ctx", ctx), ("tz", tz), ("llr", llr), ("ext", ext), ("app", app), ("step", steps),
                        ("sv", sv), ("block", blocks)):
        gv.write_lines(out / f"{name}.hex", lines)
    print(f"{len(ctx)} contexts, {len(tz)} detector beats ({saturated} of {metric_values} values saturated), "
          f"{len(ext)} decoder beats ({clamped_terms} 16-QAM variance terms at Es), seed {args.seed}")


if __name__ == "__main__":
    main()
