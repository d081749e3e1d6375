#!/usr/bin/env python3
"""Inverse-transform cases of the unit testbench beyond dv/tests/cases/fft.json.

The case kinds of gen_vectors.py take the output shift from the peak of the input. These cases set
the shift directly, over its whole range, and place saturated outputs on the imaginary part and on
lane 1. Expected values come from the bit-true model, and the folders follow gen_vectors.py, whose
cases.txt they extend.
"""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import gen_vectors as gv  # noqa: E402
import pfd_bittrue as bt  # noqa: E402

TOP = (1 << 23) - 1


def alternating():
    """(-1)^k at position p = bitrev10(k): all energy at time index 512."""
    return np.where(bt.SUBCARRIER_OF_POSITION % 2 == 0, 1, -1).astype(np.int64)


def cases(rng):
    gaussian = lambda scale: np.clip(np.rint(rng.normal(0, scale, bt.N)), -TOP - 1, TOP).astype(np.int64)
    zeros = np.zeros(bt.N, dtype=np.int64)
    yield "inv_shift_0", bt.Cx(gaussian(1 << 6), gaussian(1 << 6)), 0
    yield "inv_shift_3", bt.Cx(gaussian(1 << 10), gaussian(1 << 10)), 3
    yield "inv_shift_17", bt.Cx(gaussian(1 << 20), gaussian(1 << 20)), 17
    yield "inv_shift_31", bt.Cx(gaussian(1 << 22), gaussian(1 << 22)), 31
    yield "inv_imag_flat", bt.Cx(zeros.copy(), np.full(bt.N, TOP, dtype=np.int64)), None
    yield "inv_lane1_real", bt.Cx(TOP * alternating(), zeros.copy()), None
    yield "inv_lane1_imag", bt.Cx(zeros.copy(), -TOP * alternating()), None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="vector folder written by gen_vectors.py fft")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    rng = np.random.default_rng(args.seed)
    names = []
    for name, y, sh in cases(rng):
        if sh is None:
            sh = bt.inverse_output_shift(bt.peak(y))
        z, saturated = bt.inverse_transform(y, sh)
        folder = out / name
        gv.write_lines(folder / "in.hex", gv.position_beats(y, 24))
        gv.write_values(folder / "sh.hex", [sh], 5)
        gv.write_lines(folder / "out.hex", gv.pair_beats(z, 16))
        gv.write_lines(folder / "sat.hex", [gv.word([(saturated[j], 1), (saturated[j + bt.N // 2], 1)])
                                            for j in range(bt.N // 2)])
        names.append(name)
    listing = out / "cases.txt"
    listing.write_text(listing.read_text() + "".join(f"{name}\n" for name in names))


if __name__ == "__main__":
    main()
