#!/usr/bin/env python3
"""Self-checks of the bit-true and floating-point models; exits non-zero on any failure."""

import math
import os
import sys
import time

# the solver's 4x4 systems run many times slower with threaded BLAS on a busy machine
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

import numpy as np

import pfd_bittrue as bt
import pfd_float as fl
import pfd_link as link

# bounds, with the measured values in the model's README
FFT_FORWARD_REL_RMS = 1e-4
FFT_FORWARD_MAX_LSB = 256
FFT_INVERSE_REL_RMS = 1e-4
RECIP_REL = 2.0 ** -15
MMSE_REL = 1e-9
FIRST_Z_REL = 2e-3
FIRST_Q0_REL = 1e-4
LATER_Z_REL = 2e-3
LATER_Q0_REL = 1e-4
WINDOW_HARD_DIFF = 2
QAM_METRIC_LSB = 1
QAM_SOFT_LSB = 12
QAM_VAR_LSB = 40
QAM_JOB_VAR = 0.01

results = []


def check(name, condition, detail=""):
    results.append((name, bool(condition), detail))
    print(f"{'PASS' if condition else 'FAIL'} {name} {detail}")


def relative_rms(value, reference):
    return float(np.sqrt(np.mean(np.abs(value - reference) ** 2) / np.mean(np.abs(reference) ** 2)))


# transforms

def test_forward_transform():
    rng = np.random.default_rng(101)
    worst_rel, worst_abs = 0.0, 0.0
    for trial in range(6):
        if trial % 2:
            re, im = rng.integers(-32768, 32768, bt.N), rng.integers(-32768, 32768, bt.N)
        else:
            re = np.clip(np.rint(rng.normal(0, 8192, bt.N)), -32768, 32767).astype(np.int64)
            im = np.clip(np.rint(rng.normal(0, 8192, bt.N)), -32768, 32767).astype(np.int64)
        x = bt.Cx(re, im)
        got = bt.to_natural(bt.forward_flow_graph(x).to_complex())
        reference = np.fft.fft(x.to_complex())
        worst_rel = max(worst_rel, relative_rms(got, reference))
        worst_abs = max(worst_abs, float(np.max(np.abs(got - reference))))
    check("forward flow graph matches numpy.fft.fft", worst_rel <= FFT_FORWARD_REL_RMS and worst_abs <= FFT_FORWARD_MAX_LSB,
          f"relative rms {worst_rel:.2e} (bound {FFT_FORWARD_REL_RMS:.0e}), max {worst_abs:.1f} LSB (bound {FFT_FORWARD_MAX_LSB})")

    impulse = bt.Cx(np.zeros(bt.N, dtype=np.int64), np.zeros(bt.N, dtype=np.int64))
    impulse.re[0] = 12345
    flat = bt.forward_flow_graph(impulse)
    check("forward flow graph of an impulse is exact", np.all(flat.re == 12345) and np.all(flat.im == 0))
    check("forward flow graph stays within 27 bits", not bt.monitor.events, str(bt.monitor.events[:2]))


def test_inverse_transform():
    rng = np.random.default_rng(102)
    worst = 0.0
    for _ in range(4):
        y = bt.Cx(rng.integers(-(1 << 23), 1 << 23, bt.N), rng.integers(-(1 << 23), 1 << 23, bt.N))
        got = bt.inverse_flow_graph(y).to_complex()
        reference = np.fft.ifft(bt.to_natural(y.to_complex())) * bt.N
        worst = max(worst, relative_rms(got, reference))
    check("inverse flow graph matches numpy.fft.ifft", worst <= FFT_INVERSE_REL_RMS,
          f"relative rms {worst:.2e} (bound {FFT_INVERSE_REL_RMS:.0e})")

    x = bt.Cx(rng.integers(-2000, 2000, bt.N), rng.integers(-2000, 2000, bt.N))
    round_trip = bt.inverse_flow_graph(bt.forward_flow_graph(x))
    error = np.max(np.abs(round_trip.to_complex() / bt.N - x.to_complex()))
    check("inverse of forward returns the input within one LSB", error < 1.0, f"max error {error:.3f}")

    bins = np.arange(bt.N)
    check("stream orders use bit reversal", bool(np.all(bt.bitrev10(bt.bitrev10(bins)) == bins))
          and bt.bitrev10(np.array([1]))[0] == 512)


def test_shift_rules():
    cases = {0: 0, 1: 14, 2: 13, 16383: 1, 16384: 0, 32767: 0, 32768: 0}
    check("input shift rule", all(bt.input_shift(p) == s for p, s in cases.items()))
    cases = {0: 0, 255: 0, 256: 0, 511: 0, 512: 1, (1 << 23): 15}
    check("inverse output shift rule", all(bt.inverse_output_shift(p) == s for p, s in cases.items()))
    check("rounding shift", bt.rshr(5, 1) == 3 and bt.rshr(-5, 1) == -2 and bt.rshr(-6, 2) == -1
          and bt.rshr(7, 0) == 7 and bt.rshr(3, -2) == 12)
    check("saturation", bt.sat(40000, 16) == 32767 and bt.sat(-40000, 16) == -32768 and bt.ssat(-200, 127) == -127)


def test_recip():
    worst, largest = 0.0, 0
    for d in range(1, 1 << 18):
        y, e = bt.recip(d)
        worst = max(worst, abs(y * d * 2.0 ** -(17 + e) - 1))
        largest = max(largest, y)
    check("recip accuracy over every divisor", worst <= RECIP_REL and largest < 1 << bt.RECIP_W,
          f"worst relative error {worst:.2e}, largest y {largest}")


# detector

def float_inputs(block):
    received = block["samples"].to_complex()
    h = block["h"].to_complex() * 2.0 ** block["eh"]
    n0 = block["n0"] * 4.0 ** block["eh"]
    return received, h, n0


SCENARIOS = [(0x3F, 0xF, 2.0), (0xFF, 0xF, 4.0), (0x03, 0x5, 3.0), (0x01, 0xF, 8.0), (0xA5, 0xF, 0.0),
             (0x0F, 0xF, 10.0)]


def test_first_iteration_is_linear_mmse():
    rng = np.random.default_rng(103)
    worst_z, worst_q = 0.0, 0.0
    for users, antennas, ebn0 in SCENARIOS:
        block = link.make_block(rng, users, antennas, ebn0)
        received, h, n0 = float_inputs(block)
        var = np.array([1.0 if (users >> u) & 1 else 0.0 for u in range(bt.NU)])
        z, q0 = fl.detect(received, h, n0, var, np.zeros((bt.NU, bt.N)), users, antennas, 0)
        estimate, gains = fl.linear_mmse(received, h, n0, users, antennas)
        for u in range(bt.NU):
            if (users >> u) & 1:
                worst_z = max(worst_z, relative_rms(z[u], estimate[u]))
                worst_q = max(worst_q, abs(q0[u] - gains[u]) / gains[u])
    check("iteration 1 equals plain linear MMSE (floating point)", worst_z <= MMSE_REL and worst_q <= MMSE_REL,
          f"z {worst_z:.1e}, q0 {worst_q:.1e} (bound {MMSE_REL:.0e})")


def bittrue_detector(block, var, vbar, feedback_users, floor=64):
    """zt and q0 of every active user from the bit-true steps of one frequency and time pass."""
    users, antennas = block["users"], block["antennas"]
    samples = block["samples"]
    s = bt.input_shift(max(bt.peak(samples[a]) for a in range(bt.NA) if (antennas >> a) & 1))
    r_spectrum = [bt.forward_transform(samples[a], s).astype(object) if (antennas >> a) & 1 else bt.Cx.zeros(bt.N)
                  for a in range(bt.NA)]
    h = bt.Cx(bt.as_object(block["h"].re)[bt.SUBCARRIER_OF_POSITION],
              bt.as_object(block["h"].im)[bt.SUBCARRIER_OF_POSITION])
    solved = bt.solver_pass(h, var, block["n0"], floor, users, antennas)
    sv = [0] * bt.NU
    spectra = {}
    for u in range(bt.NU):
        if (feedback_users >> u) & 1:
            sv[u] = bt.input_shift(bt.peak(vbar[u]))
            spectra[u] = bt.soft_symbol_transform(vbar[u], sv[u]).astype(object)
        else:
            spectra[u] = bt.Cx.zeros(bt.N)
    rhat = bt.expected_spectrum(h, spectra, sv, block["eh"], s, feedback_users, antennas)
    e = bt.residual(r_spectrum, rhat, antennas)
    outputs = {}
    for u in range(bt.NU):
        if (users >> u) & 1:
            q0 = bt.gain(solved["acc"][u])
            y = bt.combine(solved["x"][u], e, solved["r"], s, block["eh"])
            sh = bt.inverse_output_shift(bt.peak(y), q0)
            z, _ = bt.inverse_transform(y, sh)
            zt = bt.bias(z, q0, vbar[u], sh)
            outputs[u] = (zt.to_complex() * 2.0 ** (sh - 22), q0)
    return outputs


def soft_symbols_for(block, rng):
    """Soft symbols and variances as the decoder feedback would give them, from noisy extrinsics."""
    vbar, var = {}, []
    for u in range(bt.NU):
        bits = block["channel_bits"].get(u, np.zeros(2 * bt.N, dtype=np.int64))
        extrinsic = np.clip(np.rint((1 - 2 * bits) * rng.normal(24, 14, 2 * bt.N)), -127, 127).astype(np.int64)
        components, variances = bt.soft_values(extrinsic)
        vbar[u] = bt.Cx(components[0::2], components[1::2])
        var.append(bt.user_variance(variances) if (block["users"] >> u) & 1 else 0)
    return vbar, var


def test_bittrue_against_float():
    rng = np.random.default_rng(104)
    first = {"z": 0.0, "q0": 0.0}
    later = {"z": 0.0, "q0": 0.0}
    clipped = []
    bt.monitor.clear()
    for users, antennas, ebn0 in SCENARIOS:
        block = link.make_block(rng, users, antennas, ebn0)
        received, h, n0 = float_inputs(block)
        for feedback in (False, True):
            if feedback:
                vbar, var = soft_symbols_for(block, rng)
                feedback_users = users
            else:
                vbar = {u: bt.Cx.zeros(bt.N, dtype=np.int64) for u in range(bt.NU)}
                var = [bt.VAR_ONE if (users >> u) & 1 else 0 for u in range(bt.NU)]
                feedback_users = 0
            outputs = bittrue_detector(block, var, vbar, feedback_users)
            vbar_float = np.array([vbar[u].to_complex() / 2 ** 14 for u in range(bt.NU)])
            z, q0 = fl.detect(received, h, n0, np.array(var) / bt.VAR_ONE, vbar_float, users, antennas,
                              feedback_users)
            worst = later if feedback else first
            for u, (z_bittrue, q0_bittrue) in outputs.items():
                if q0[u] >= 1024.0:
                    clipped.append((q0[u], q0_bittrue))
                    continue
                worst["z"] = max(worst["z"], relative_rms(z_bittrue, z[u]))
                worst["q0"] = max(worst["q0"], abs(q0_bittrue / 2 ** 22 - q0[u]) / q0[u])
    check("bit-true detector, iteration 1, against floating point",
          first["z"] <= FIRST_Z_REL and first["q0"] <= FIRST_Q0_REL,
          f"z {first['z']:.2e} (bound {FIRST_Z_REL:.0e}), q0 {first['q0']:.2e} (bound {FIRST_Q0_REL:.0e})")
    check("bit-true detector with soft symbols against floating point",
          later["z"] <= LATER_Z_REL and later["q0"] <= LATER_Q0_REL,
          f"z {later['z']:.2e} (bound {LATER_Z_REL:.0e}), q0 {later['q0']:.2e} (bound {LATER_Q0_REL:.0e})")
    check("gain clips at 2^32 - 1 where floating point exceeds 1024",
          all(value == (1 << bt.GAIN_W) - 1 for _, value in clipped), f"{len(clipped)} clipped gains")
    others = [event for event in bt.monitor.events if event[0] != "normalized matrix"]
    check("detector values stay within their stated widths", not others, str(others[:2]))


def test_solver_corners():
    rng = np.random.default_rng(105)
    count = 16
    h = bt.Cx(rng.integers(-2048, 2048, (count, bt.NU, bt.NA)), rng.integers(-2048, 2048, (count, bt.NU, bt.NA)))
    h.re[:, 2, :] = 0
    h.im[:, 2, :] = 0
    solved = bt.solver_pass(h, [bt.VAR_ONE] * bt.NU, 0, 16, 0x07, 0xF)
    zero_user = all(np.all(solved["x"][2][a].re == 0) and np.all(solved["x"][2][a].im == 0) for a in range(bt.NA))
    check("zero user with N0 at its minimum gives zero filter and gain", zero_user and solved["acc"][2] == 0)
    check("rank-deficient subcarriers clamp their pivots", np.all(solved["clamps"] >= 1),
          f"clamps {solved['clamps'].tolist()}")
    masked = bt.solver_pass(h, [bt.VAR_ONE] * bt.NU, 1000, 16, 0x01, 0x1)
    inactive = all(np.all(masked["x"][0][a].re == 0) for a in range(1, bt.NA))
    check("inactive antennas get zero filter coefficients", inactive and np.all(masked["clamps"] <= 1))


# metrics and feedback

def test_llr_saturation():
    extreme = bt.Cx(np.array([32767, -32768, 1000, -1000, 0], dtype=np.int64),
                    np.array([-32768, 32767, -1000, 1000, 0], dtype=np.int64))
    zt = bt.Cx(np.resize(extreme.re, bt.N), np.resize(extreme.im, bt.N))
    llr = bt.qpsk_llrs(zt, bt.VAR_ONE, 1 << 22, 0)
    check("LLRs saturate symmetrically", llr.max() == 127 and llr.min() == -127,
          f"range {llr.min()} .. {llr.max()}")
    values = np.arange(-32768, 32768, 7, dtype=np.int64)
    values = np.resize(values, (len(values) + bt.N - 1) // bt.N * bt.N).reshape(-1, bt.N)
    asymmetry = 0
    for row in values:
        positive = bt.qpsk_llrs(bt.Cx(row, row), 20000, 3 << 21, 3)
        negative = bt.qpsk_llrs(bt.Cx(-row, -row), 20000, 3 << 21, 3)
        asymmetry = max(asymmetry, int(np.max(np.abs(positive + negative))))
    check("LLRs of opposite inputs differ only by rounding", asymmetry <= 1, f"largest |L(v) + L(-v)| {asymmetry}")
    check("zero gain gives zero LLRs", not bt.qpsk_llrs(zt, bt.VAR_ONE, 0, 0).any())
    q0, var = 3 << 21, 20000
    scale, e = bt.llr_scale(var, q0)
    expected = 2 * math.sqrt(2) / (1 - (var / 2 ** 15) * (q0 / 2 ** 22))
    check("LLR scale", abs(scale * 2.0 ** (4 - e) / expected - 1) < 1e-4, f"{scale * 2.0 ** (4 - e):.5f} vs {expected:.5f}")


def test_soft_values():
    extrinsic = np.arange(-127, 128)
    components, variances = bt.soft_values(extrinsic)
    check("soft components are odd and below 1/sqrt(2)",
          np.all(components == -components[::-1]) and np.abs(components).max() <= 11585)
    check("variance terms lie in 0 .. 1/2", variances.min() >= 0 and variances.max() <= 16384)
    sure = bt.user_variance(bt.soft_values(np.full(2 * bt.N, 127))[1])
    unsure = bt.user_variance(bt.soft_values(np.zeros(2 * bt.N, dtype=np.int64))[1])
    check("symbol variance stays within 0 and Es", sure >= 0 and unsure == bt.VAR_ONE, f"{sure}, {unsure}")


# decoder and CRC

def test_crc():
    rng = np.random.default_rng(106)
    text = b"123456789"
    bits = [(byte >> (7 - i)) & 1 for byte in text for i in range(8)]
    check("CRC-16 check value of 123456789", bt.crc16(bits) == 0x29B1, f"{bt.crc16(bits):04x}")
    good = True
    for _ in range(20):
        payload = rng.integers(0, 2, bt.QPSK_PAYLOAD_BITS)
        message = np.concatenate([payload, bt.crc_field(payload)])
        good &= bt.crc_check(message, 1)
        flipped = message.copy()
        flipped[rng.integers(0, bt.QPSK_MSG_BITS)] ^= 1
        good &= not bt.crc_check(flipped, 1)
        good &= not bt.crc_check(message, 0)
    check("CRC round trip, single-bit errors and zero gain", good)

    def crc8_bytes(data):
        register = 0
        for byte in data:
            register ^= byte
            for _ in range(8):
                register = ((register << 1) ^ 0x07) & 0xFF if register & 0x80 else (register << 1) & 0xFF
        return register

    numbers = [0, 1, 0x1234, 0xFFFF, 700]
    check("CRC-8 of block numbers", all(bt.crc8_block_number(n) == crc8_bytes([n >> 8, n & 0xFF]) for n in numbers))


def test_trellis():
    table = bt.conv57_table()
    code, state = bt.encode(table, [1, 0, 0])
    check("(5,7) impulse response", code.tolist() == [1, 1, 0, 1, 1, 1] and state == 0)
    spec = all(table.next_state[s, u] == 2 * u + (s >> 1) and table.code[s, u] == ((u ^ (s & 1))
                                                                                     | (u ^ (s >> 1) ^ (s & 1)) << 1)
               for s in range(4) for u in range(2))
    check("(5,7) table as specified", spec)
    copy = bt.Trellis.from_words(table.words())
    check("trellis table words round trip", copy.branches == table.branches)
    wide = bt.conv_23_35_table()
    check("16-state table", len(wide.states) == 16 and len(wide.branches) == 32)


def test_noiseless_codeword():
    rng = np.random.default_rng(107)
    for name, table, memory in (("(5,7)", bt.conv57_table(), 2), ("(23,35)", bt.conv_23_35_table(), 4)):
        _, inputs = link.terminated_message(rng, memory)
        code, _ = bt.encode(table, inputs)
        llr = (1 - 2 * code) * 40
        result = bt.max_log_map(table, llr)
        extrinsic_ok = np.all(result["extrinsic"] == (1 - 2 * code) * 127)
        check(f"noiseless {name} codeword decodes exactly",
              np.array_equal(result["hard"], inputs) and extrinsic_ok
              and min(abs(int(v)) for v in result["message_app"]) >= 200
              and bt.crc16(result["hard"][:bt.QPSK_MSG_BITS]) == 0)


def test_decoder_round_trip():
    rng = np.random.default_rng(108)
    table = bt.conv57_table()
    errors, failures, window_diff = 0, 0, 0
    for _ in range(4):
        _, inputs = link.qpsk_message(rng)
        code, _ = bt.encode(table, inputs)
        sigma = math.sqrt(1 / 10 ** 0.6)
        received = (1 - 2 * code) + rng.normal(0, sigma, len(code))
        llr = np.clip(np.rint(8 * received / sigma ** 2), -127, 127).astype(np.int64)
        result = bt.max_log_map(table, llr)
        errors += int(np.sum(result["hard"] != inputs))
        failures += int(not bt.crc_check(result["hard"], 1))
        reference = fl.map_decode(table, llr)
        window_diff = max(window_diff, int(np.sum(reference["hard"] != result["hard"])))
    check("encoder and decoder round trip at 6 dB", errors == 0 and failures == 0, f"{errors} bit errors")
    check("windowed decoder agrees with the unwindowed one", window_diff <= WINDOW_HARD_DIFF,
          f"{window_diff} differing decisions")


def test_whole_job():
    rng = np.random.default_rng(109)
    block = link.make_block(rng, 0x0F, 0xF, 7.0)
    caps = [3] * bt.NU
    result = bt.detect_job(block["samples"], block["h"], block["n0"], block["eh"], 0x0F, 0xF, [0] * bt.NU, caps,
                           block["tables"], 64)
    errors = sum(int(np.sum(r["hard"][:bt.QPSK_PAYLOAD_BITS] != block["payloads"][u]))
                 for u, r in result["released"].items())
    passed = all(r["crc_ok"] for r in result["released"].values())
    check("bit-true job at 7 dB decodes every user", passed and errors == 0 and len(result["released"]) == 4,
          f"{errors} payload errors")
    ungathered = bt.detect_job(block["samples"], block["h"], block["n0"], block["eh"], 0x0F, 0xF, [0] * bt.NU,
                               caps, block["tables"], 64, gather_released=False)
    same = all(np.array_equal(ungathered["released"][u]["hard"], result["released"][u]["hard"])
               for u in result["released"])
    check("decisions at 7 dB agree with and without feedback of released users",
          same and len(ungathered["released"]) == 4)
    received, h, n0 = float_inputs(block)
    floating = fl.detect_job(received, h, n0, 0x0F, 0xF, caps, block["tables"])
    check("floating-point job at 7 dB decodes every user",
          all(r["crc_ok"] for r in floating["released"].values()) and len(floating["released"]) == 4)


# 16-QAM

def test_qam_constellation():
    points = bt.qam_map(np.arange(16))
    check("16-QAM points have unit mean energy", abs(np.mean(np.abs(points) ** 2) - 1) < 1e-12)
    grid = {(bt.QAM_KI[d], bt.QAM_KQ[d]) for d in range(16)}
    check("16-QAM labels cover the grid once", len(grid) == 16 and all(abs(k) in (1, 3) for pair in grid for k in pair))

    def distance(labels):
        return round(float(min(abs(points[a] - points[b]) ** 2 for a in labels for b in labels if a < b) * 10), 9)

    levels = [distance([d for d in range(16) if d & ((1 << level) - 1) == 0]) for level in range(4)]
    check("16-QAM labels are set-partitioned (squared distances 4, 8, 16, 32 in grid units)",
          levels == [4.0, 8.0, 16.0, 32.0] and all(distance([d for d in range(16) if d & 3 == r]) == 16 for r in range(4)),
          str([round(x, 3) for x in levels]))


def test_qam_trellis():
    table = bt.qam16_table()
    spec = all(table.next_state[s, b] == (((s >> 1) ^ (b & 1)) | (s & 1) << 1) and table.code[s, b] == ((s & 1) | b << 1)
               and table.message[s, b] == b for s in range(4) for b in range(8))
    check("16-QAM table as specified", spec and len(table.branches) == 32 and table.states == [0, 1, 2, 3])
    check("16-QAM table words round trip", bt.Trellis.from_words(table.words(), 4, 3).branches == table.branches)

    # parity check (D^2 + 1) y0 + D x1 = 0 on a random sequence
    rng = np.random.default_rng(201)
    message = [int(x) for x in rng.integers(0, 8, 200)]
    symbols, state = bt.encode_symbols(table, message)
    y0 = [int(c) & 1 for c in symbols]
    x1 = [int(c) >> 1 & 1 for c in symbols]
    parity = all(y0[t] ^ y0[t - 2] ^ x1[t - 1] == 0 for t in range(2, len(symbols)))
    _, end = bt.encode_symbols(table, message + bt.qam_tail(state))
    check("16-QAM encoder meets h0 = 5, h1 = 2 and its tail returns to state 0", parity and end == 0)

    # squared free distance in grid units by a search over pairs of paths
    grid = [(bt.QAM_KI[d], bt.QAM_KQ[d]) for d in range(16)]

    def squared(a, b):
        return (grid[a][0] - grid[b][0]) ** 2 + (grid[a][1] - grid[b][1]) ** 2

    parallel = min(squared(a[4], b[4]) for a in table.branches for b in table.branches
                   if a[0] == b[0] and a[2] == b[2] and a[1] != b[1])
    frontier = sorted((squared(a[4], b[4]), a[2], b[2]) for s in table.states
                      for a in table.outgoing[s] for b in table.outgoing[s] if a[2] != b[2])
    seen, merged = {}, None
    while frontier:
        frontier.sort()
        distance, first, second = frontier.pop(0)
        if first == second:
            merged = distance
            break
        if (first, second) in seen:
            continue
        seen[(first, second)] = distance
        frontier.extend((distance + squared(a[4], b[4]), a[2], b[2])
                        for a in table.outgoing[first] for b in table.outgoing[second])
    check("16-QAM code has squared free distance 16 (parallel transitions), 20 otherwise",
          parallel == 16 and merged == 20, f"parallel {parallel}, other paths {merged}")


def test_qam_metrics():
    extreme = bt.Cx(np.array([32767, -32768, 1000, -1000, 0], dtype=np.int64),
                    np.array([-32768, 32767, -1000, 1000, 0], dtype=np.int64))
    zt = bt.Cx(np.resize(extreme.re, bt.N), np.resize(extreme.im, bt.N))
    mi, mq = bt.qam_metrics(zt, 1 << 22, 20)
    check("16-QAM metric values saturate symmetrically", mi.max() == 127 and mi.min() == -127
          and mq.max() == 127 and mq.min() == -127)
    rng = np.random.default_rng(202)
    asymmetry, worst = 0, 0.0
    for q0, sh in ((3 << 21, 3), (1 << 20, 0), (5 << 23, 6), (123456789, 9), ((1 << 32) - 1, 12)):
        values = rng.integers(-32768, 32768, bt.N)
        mi, mq = bt.qam_metrics(bt.Cx(values, -values), q0, sh)
        ni, nq = bt.qam_metrics(bt.Cx(-values, values), q0, sh)
        asymmetry = max(asymmetry, int(np.max(np.abs(mi + ni))), int(np.max(np.abs(mq + nq))))
        exact = 16 * np.sqrt(10) * values * 2.0 ** (sh - 22) / (q0 * 2.0 ** -22)
        inside = np.abs(exact) < 126
        worst = max(worst, float(np.max(np.abs(mi[inside] - exact[inside]), initial=0)))
    check("16-QAM metric values of opposite inputs differ only by rounding", asymmetry <= 1,
          f"largest |M(v) + M(-v)| {asymmetry}")
    check("16-QAM metric values within their error bound of sqrt(10) z / q0", worst <= QAM_METRIC_LSB,
          f"largest error {worst:.3f} LSB (bound {QAM_METRIC_LSB})")
    zero_i, zero_q = bt.qam_metrics(zt, 0, 0)
    check("zero gain gives zero 16-QAM metric values", not zero_i.any() and not zero_q.any())
    symbol = bt.symbol_metrics([127, -127, 0], [-127, 127, 0])
    check("16-QAM symbol metrics stay within -906 and 618",
          min(min(row) for row in symbol) == -906 and max(max(row) for row in symbol) == 618)


def float_soft_symbol(app, scale):
    """Soft symbol and variance (Es units) from the same a posteriori values, in floating point."""
    points = bt.qam_map(np.arange(16))
    weights = np.exp(-np.asarray(app, dtype=float) * scale / 8)
    weights /= weights.sum()
    mean = weights @ points
    return mean, min(max(float(weights @ np.abs(points) ** 2 - abs(mean) ** 2), 0.0), 1.0)


def test_qam_soft_values():
    certain = [0 if c == 5 else 1023 for c in range(16)]
    re, im, variance = bt.qam_soft_symbol(certain, 4096)
    check("a certain code symbol gives its point and zero variance",
          (re, im) == (-15543, -5181) and variance == 0, f"({re}, {im}) variance {variance}")
    re, im, variance = bt.qam_soft_symbol([0] * 16, 0)
    check("zero gain gives a zero soft symbol and variance Es less one LSB", (re, im, variance) == (0, 0, 32767))
    corners = [0 if c in (8, 2) else 1023 for c in range(16)]
    _, _, variance = bt.qam_soft_symbol(corners, 4096)
    check("variance of opposite outer points is held at Es", variance == bt.VAR_ONE)

    rng = np.random.default_rng(203)
    worst_soft, worst_var, low, high = 0.0, 0.0, bt.VAR_ONE, 0
    for trial in range(3000):
        scale = int(rng.choice([0, 1, 200, 4096, 30000, bt.QAM_BS_MAX]) if trial % 3 == 0
                    else rng.integers(1, 60000))
        app = rng.integers(0, 1024, 16) >> int(rng.integers(0, 10))
        app[rng.integers(0, 16)] = 0
        re, im, variance = bt.qam_soft_symbol(app, scale)
        mean, reference = float_soft_symbol(app, scale / 4096)
        low, high = min(low, variance), max(high, variance)
        # the exponent table rounds its argument to a quarter, so compare against that rounding too
        rounded = np.minimum(63, (np.asarray(app) * scale + 4096) >> 13)
        mean_q, reference_q = float_soft_symbol(rounded, 2.0)
        worst_soft = max(worst_soft, abs(complex(re, im) / 2 ** 14 - mean_q) * 2 ** 14)
        worst_var = max(worst_var, abs(variance / 2 ** 15 - reference_q) * 2 ** 15)
    check("16-QAM variance terms stay within 0 and Es", low >= 0 and high <= bt.VAR_ONE, f"{low} .. {high}")
    check("16-QAM soft symbols within their error bound of floating point", worst_soft <= QAM_SOFT_LSB,
          f"largest error {worst_soft:.1f} LSB of Q1.14 (bound {QAM_SOFT_LSB})")
    check("16-QAM variance terms within their error bound of floating point", worst_var <= QAM_VAR_LSB,
          f"largest error {worst_var:.1f} LSB of Q1.15 (bound {QAM_VAR_LSB})")
    q0, var = 3 << 21, 20000
    expected = (q0 / 2 ** 22) / (10 * (1 - (var / 2 ** 15) * (q0 / 2 ** 22)))
    got = bt.qam_soft_scale(var, q0) / 4096
    check("16-QAM soft scale B", abs(got / expected - 1) < 1e-3 and bt.qam_soft_scale(var, 0) == 0,
          f"{got:.5f} vs {expected:.5f}")


def test_qam_decoder():
    rng = np.random.default_rng(204)
    table = bt.qam16_table()
    _, inputs = link.qam_message(rng)
    symbols, _ = bt.encode_symbols(table, inputs)
    mi = np.array([16 * bt.QAM_KI[c] for c in symbols])
    mq = np.array([16 * bt.QAM_KQ[c] for c in symbols])
    result = bt.max_log_map_qam(table, mi, mq)
    best = all(result["app"][t, symbols[t]] == 0 and sorted(result["app"][t])[1] > 0 for t in range(bt.N))
    check("noiseless 16-QAM codeword decodes exactly",
          np.array_equal(result["symbols"], inputs) and best and bt.crc_check(result["hard"], 1, bt.QAM_MSG_BITS)
          and not bt.monitor.events)

    errors, window_diff = 0, 0
    for sigma in (0.5, 0.8):
        _, inputs = link.qam_message(rng)
        symbols, _ = bt.encode_symbols(table, inputs)
        points = np.array([complex(bt.QAM_KI[c], bt.QAM_KQ[c]) for c in symbols])
        received = points + (rng.normal(0, sigma, bt.N) + 1j * rng.normal(0, sigma, bt.N))
        mi = np.clip(np.rint(16 * received.real), -127, 127).astype(np.int64)
        mq = np.clip(np.rint(16 * received.imag), -127, 127).astype(np.int64)
        result = bt.max_log_map_qam(table, mi, mq)
        if sigma == 0.5:
            errors = int(np.sum(result["symbols"][:1022] != inputs[:1022]))
        reference = fl.map_decode_qam(table, np.array(bt.symbol_metrics(mi, mq), dtype=float))
        window_diff = max(window_diff, int(np.sum(reference["hard"] != result["hard"])))
    check("16-QAM encoder and decoder round trip at 0.5 grid units of noise", errors == 0, f"{errors} symbol errors")
    check("windowed 16-QAM decoder agrees with the unwindowed one", window_diff <= WINDOW_HARD_DIFF,
          f"{window_diff} differing decisions")
    check("16-QAM path metrics stay within their spread", not bt.monitor.events, str(bt.monitor.events[:2]))


def test_qam_first_iteration():
    rng = np.random.default_rng(205)
    modes = [1, 0, 1, 1, 0, 1, 0, 0]
    block = link.make_block(rng, 0x2F, 0xF, 9.0, modes=modes)
    received, h, n0 = float_inputs(block)
    var = np.array([1.0 if (0x2F >> u) & 1 else 0.0 for u in range(bt.NU)])
    z, q0 = fl.detect(received, h, n0, var, np.zeros((bt.NU, bt.N)), 0x2F, 0xF, 0)
    estimate, gains = fl.linear_mmse(received, h, n0, 0x2F, 0xF)
    worst_mmse = max(relative_rms(z[u], estimate[u]) for u in range(bt.NU) if (0x2F >> u) & 1)
    check("iteration 1 with 16-QAM users equals plain linear MMSE (floating point)", worst_mmse <= MMSE_REL,
          f"z {worst_mmse:.1e} (bound {MMSE_REL:.0e})")
    vbar = {u: bt.Cx.zeros(bt.N, dtype=np.int64) for u in range(bt.NU)}
    outputs = bittrue_detector(block, [bt.VAR_ONE if (0x2F >> u) & 1 else 0 for u in range(bt.NU)], vbar, 0)
    worst = max(relative_rms(zb, z[u]) for u, (zb, _) in outputs.items())
    check("bit-true detector with 16-QAM users, iteration 1, against floating point", worst <= FIRST_Z_REL,
          f"z {worst:.2e} (bound {FIRST_Z_REL:.0e})")


def test_qam_whole_job():
    rng = np.random.default_rng(206)
    modes = [1, 1, 0, 1, 0, 0, 0, 0]
    block = link.make_block(rng, 0x0F, 0xF, 11.0, modes=modes)
    caps = [3] * bt.NU
    result = bt.detect_job(block["samples"], block["h"], block["n0"], block["eh"], 0x0F, 0xF, modes, caps,
                           block["tables"], 64)
    lengths = {0: bt.QPSK_PAYLOAD_BITS, 1: bt.QAM_PAYLOAD_BITS}
    errors = sum(int(np.sum(r["hard"][:lengths[modes[u]]] != block["payloads"][u]))
                 for u, r in result["released"].items())
    check("bit-true mixed job at 11 dB decodes every user",
          all(r["crc_ok"] for r in result["released"].values()) and errors == 0 and len(result["released"]) == 4,
          f"{errors} payload errors")
    received, h, n0 = float_inputs(block)
    floating = fl.detect_job(received, h, n0, 0x0F, 0xF, caps, block["tables"], modes=modes)
    check("floating-point mixed job at 11 dB decodes every user",
          all(r["crc_ok"] for r in floating["released"].values()) and len(floating["released"]) == 4)
    same = all(result["released"][u]["iterations"] == floating["released"][u]["iterations"] for u in range(4))
    gap = max(abs(result["iterations"][1]["var"][u] / bt.VAR_ONE - floating["iterations"][1]["var"][u])
              for u in range(4) if modes[u]) if len(result["iterations"]) > 1 and len(floating["iterations"]) > 1 else 1.0
    check("bit-true 16-QAM variances within their error bound of floating point", same and gap <= QAM_JOB_VAR,
          f"largest difference {gap:.4f} of Es in iteration 2 (bound {QAM_JOB_VAR})")


def main():
    started = time.time()
    for test in (test_shift_rules, test_forward_transform, test_inverse_transform, test_recip,
                 test_first_iteration_is_linear_mmse, test_bittrue_against_float, test_solver_corners,
                 test_llr_saturation, test_soft_values, test_crc, test_trellis, test_noiseless_codeword,
                 test_decoder_round_trip, test_whole_job, test_qam_constellation, test_qam_trellis, test_qam_metrics,
                 test_qam_soft_values, test_qam_decoder, test_qam_first_iteration, test_qam_whole_job):
        bt.monitor.clear()
        try:
            test()
        except Exception as error:
            check(test.__name__, False, f"raised {type(error).__name__}: {error}")
    failed = sum(1 for _, ok, _ in results if not ok)
    print(f"{len(results) - failed} passed, {failed} failed ({time.time() - started:.0f} s)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
