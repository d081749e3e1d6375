"""Floating-point model of the detector and decoder after the reference thesis ("Frequency-domain
MIMO turbo detector", Sections 2.3 to 2.5 and Appendix A.4), in any consistent scale."""

import math

import numpy as np
import scipy.linalg

import pfd_bittrue as bt


def _mask(users, antennas):
    user_list = [u for u in range(bt.NU) if (users >> u) & 1]
    antenna_list = [a for a in range(bt.NA) if (antennas >> a) & 1]
    return user_list, antenna_list


def mmse_filters(h_k, var, n0, user_list, antenna_list):
    """P[s][a] of Equation A-56 (no variance factor on the right) at one subcarrier.

    The system is Equation A-30: sum_a P[a] Gamma[a][b] = conj(H[s][b]) with
    Gamma[a][b] = sum_u var[u] H[u][a] conj(H[u][b]) + N0 delta(a, b).
    """
    h = h_k[np.ix_(user_list, antenna_list)]
    gamma = (h.T * np.asarray(var)[user_list]) @ h.conj() + n0 * np.eye(len(antenna_list))
    p = scipy.linalg.solve(gamma.T, h.conj().T, assume_a="gen")
    return p.T


def detect(received, h, n0, var, vbar, users, antennas, feedback_users):
    """Detector outputs z (Equation A-57) and gains q0 (Equation A-58) of every active user.

    received: (NA, N) time samples, h: (N, NU, NA), var: (NU,), vbar: (NU, N) time-domain soft
    symbols used both for the expected spectrum (users in feedback_users) and for the bias.
    """
    user_list, antenna_list = _mask(users, antennas)
    spectrum = np.fft.fft(received, axis=1)
    vbar = np.asarray(vbar, dtype=complex)
    vbar_spectrum = np.fft.fft(vbar, axis=1)
    feedback = np.array([(feedback_users >> u) & 1 for u in range(bt.NU)], dtype=float)

    filtered = np.zeros((bt.NU, bt.N), dtype=complex)
    gains = np.zeros(bt.NU)
    for k in range(bt.N):
        p = mmse_filters(h[k], var, n0, user_list, antenna_list)
        h_k = h[k][np.ix_(user_list, antenna_list)]
        expected = (h[k][:, antenna_list].T * feedback) @ vbar_spectrum[:, k]
        residual = spectrum[antenna_list, k] - expected
        filtered[user_list, k] = p @ residual
        gains[user_list] += np.real(np.sum(p * h_k, axis=1))
    q0 = gains / bt.N
    z = np.fft.ifft(filtered, axis=1) + q0[:, None] * vbar
    return z, q0


def linear_mmse(received, h, n0, users, antennas):
    """Plain linear MMSE estimate of every user's symbols, in the users' space.

    v = (H^H H + N0 I)^-1 H^H R per subcarrier, and the gain is the diagonal of (...)^-1 H^H H
    averaged over the subcarriers. Independent of the antenna-space form of the detector.
    """
    user_list, antenna_list = _mask(users, antennas)
    spectrum = np.fft.fft(received, axis=1)
    estimate = np.zeros((bt.NU, bt.N), dtype=complex)
    gains = np.zeros(bt.NU)
    for k in range(bt.N):
        matrix = h[k][np.ix_(user_list, antenna_list)].T
        normal = matrix.conj().T @ matrix + n0 * np.eye(len(user_list))
        weights = scipy.linalg.solve(normal, matrix.conj().T, assume_a="her")
        estimate[user_list, k] = weights @ spectrum[antenna_list, k]
        gains[user_list] += np.real(np.diag(weights @ matrix))
    return np.fft.ifft(estimate, axis=1), gains / bt.N


def qpsk_llrs(z, var, q0):
    """Channel-order LLRs of one user, positive for bit value 0."""
    llr = np.zeros(2 * bt.N)
    if q0 <= 0:
        return llr
    scale = 2 * math.sqrt(2) / (1 - var * q0)
    llr[0::2] = scale * z.real
    llr[1::2] = scale * z.imag
    return llr


def qam_metrics(z, var, q0):
    """Channel-order symbol metrics -|z - q0 SM[d]|^2 / (q0 (1 - var q0)) of one 16-QAM user."""
    points = bt.qam_map(np.arange(16))
    if q0 <= 0:
        return np.zeros((bt.N, 16))
    variance = q0 * (1 - var * q0)
    return -np.abs(z[:, None] - q0 * points[None, :]) ** 2 / variance


def _recursions(table, gamma, exact, steps):
    """Branch metrics m(b) = alpha + gamma + beta of every step, unwindowed."""
    combine = np.logaddexp if exact else np.maximum
    states = table.states
    index = {state: i for i, state in enumerate(states)}
    count = len(states)
    branch_from = np.array([index[b[0]] for b in table.branches])
    branch_to = np.array([index[b[2]] for b in table.branches])
    alpha = np.full((steps + 1, count), -np.inf)
    alpha[0, index[0]] = 0.0
    for t in range(steps):
        candidates = alpha[t, branch_from] + gamma[t]
        for j in range(count):
            alpha[t + 1, j] = combine.reduce(candidates[branch_to == j])
    beta = np.full((steps + 1, count), -np.inf)
    beta[steps, index[0]] = 0.0
    for t in range(steps - 1, -1, -1):
        candidates = gamma[t] + beta[t + 1, branch_to]
        for j in range(count):
            beta[t, j] = combine.reduce(candidates[branch_from == j])
    return alpha[:-1, branch_from] + gamma + beta[1:, branch_to]


def map_decode(table, llr, exact=False, steps=bt.QPSK_STEPS):
    """Unwindowed max-log-MAP (or log-MAP with exact=True) on a trellis table."""
    combine = np.logaddexp if exact else np.maximum
    code_bits = table.code_bits
    branch_message = np.array([b[3] & 1 for b in table.branches])
    branch_code = np.array([[(b[4] >> i) & 1 for i in range(code_bits)] for b in table.branches])
    llr = np.asarray(llr, dtype=float).reshape(steps, code_bits)
    gamma = ((1 - branch_code)[None, :, :] * llr[:, None, :]).sum(axis=2)
    metric = _recursions(table, gamma, exact, steps)
    app = np.zeros((steps, code_bits))
    for i in range(code_bits):
        zero = combine.reduce(np.where(branch_code[:, i] == 0, metric, -np.inf), axis=1)
        one = combine.reduce(np.where(branch_code[:, i] == 1, metric, -np.inf), axis=1)
        app[:, i] = zero - one
    message_app = (combine.reduce(np.where(branch_message == 0, metric, -np.inf), axis=1)
                   - combine.reduce(np.where(branch_message == 1, metric, -np.inf), axis=1))
    app = app.reshape(-1)
    return {"app": app, "extrinsic": app - llr.reshape(-1), "message_app": message_app,
            "hard": (message_app < 0).astype(np.int64)}


def map_decode_qam(table, symbol_metrics, exact=False, steps=bt.QAM_STEPS):
    """Code symbol a posteriori values (log domain, best 0) and message bit decisions on 16-QAM metrics."""
    combine = np.logaddexp if exact else np.maximum
    branch_code = np.array([b[4] for b in table.branches])
    branch_message = np.array([b[3] for b in table.branches])
    gamma = np.asarray(symbol_metrics, dtype=float)[:, branch_code]
    metric = _recursions(table, gamma, exact, steps)
    app = np.full((steps, 16), -np.inf)
    for c in range(16):
        if np.any(branch_code == c):
            app[:, c] = combine.reduce(metric[:, branch_code == c], axis=1)
    app = app - combine.reduce(app, axis=1)[:, None]
    bits = table.message_bits
    message_app = np.zeros((steps, bits))
    for i in range(bits):
        ones = (branch_message >> i) & 1
        message_app[:, i] = (combine.reduce(np.where(ones == 0, metric, -np.inf), axis=1)
                             - combine.reduce(np.where(ones == 1, metric, -np.inf), axis=1))
    hard = (message_app < 0).astype(np.int64)
    return {"app": app, "message_app": message_app, "hard": hard.reshape(-1)}


def qam_soft_feedback(app, table):
    """Time-domain soft symbols from code symbol a posteriori values (Equations 2-46 and 2-20), and the
    averaged variance; each symbol's variance is held within 0 and Es."""
    points = bt.qam_map(np.arange(16))
    probability = np.exp(app - np.max(app, axis=1)[:, None])
    probability /= probability.sum(axis=1)[:, None]
    mean = probability @ points
    variance = np.clip(probability @ np.abs(points) ** 2 - np.abs(mean) ** 2, 0.0, 1.0)
    return mean[np.asarray(table)], float(np.mean(variance))


def soft_feedback(extrinsic, table):
    """Time-domain soft symbols from bit extrinsics (Section 2.5.1) and the averaged variance."""
    soft = np.tanh(np.asarray(extrinsic) / 2) / math.sqrt(2)
    channel = soft[np.asarray(table)]
    vbar = channel[0::2] + 1j * channel[1::2]
    var = float(np.mean(1 - np.abs(vbar) ** 2))
    return vbar, var


def detect_job(received, h, n0, users, antennas, caps, tables, exact=False, gather_released=True, modes=None):
    """Whole iterative receiver of one job with per-user early termination on the CRC.

    Feedback follows the bit-true model: only users still iterating are gathered, unless
    gather_released also feeds back the last decode of a user released in the iteration.
    """
    modes = list(modes) if modes is not None else [bt.QPSK] * bt.NU
    trellis = {bt.QPSK: bt.conv57_table(), bt.QAM16: bt.qam16_table()}
    active = [u for u in range(bt.NU) if (users >> u) & 1]
    var = np.array([1.0 if u in active else 0.0 for u in range(bt.NU)])
    vbar = np.zeros((bt.NU, bt.N), dtype=complex)
    feedback_users = 0
    released = {}
    iterations = []
    for iteration in range(1, max(caps[u] for u in active) + 1):
        running = [u for u in active if u not in released]
        if not running:
            break
        z, q0 = detect(received, h, n0, var, vbar, users, antennas, feedback_users)
        record = {"iteration": iteration, "z": z, "q0": q0, "var": var.copy(), "users": {}}
        decoded = {}
        for u in running:
            if modes[u] == bt.QAM16:
                metrics = qam_metrics(z[u], var[u], q0[u])
                metric_code = np.zeros_like(metrics)
                metric_code[np.asarray(tables[u])] = metrics
                result = map_decode_qam(trellis[bt.QAM16], metric_code, exact)
                crc_ok = q0[u] > 0 and bt.crc16(result["hard"][:bt.QAM_MSG_BITS]) == 0
                decoded[u] = result["app"]
                record["users"][u] = {"metric_code": metric_code, "hard": result["hard"], "crc_ok": crc_ok,
                                      "app": result["app"]}
            else:
                llr_channel = qpsk_llrs(z[u], var[u], q0[u])
                llr_code = bt.deinterleave(llr_channel, tables[u])
                result = map_decode(trellis[bt.QPSK], llr_code, exact)
                crc_ok = q0[u] > 0 and bt.crc16(result["hard"][:bt.QPSK_MSG_BITS]) == 0
                decoded[u] = result["extrinsic"]
                record["users"][u] = {"llr_code": llr_code, "hard": result["hard"], "crc_ok": crc_ok,
                                      "extrinsic": result["extrinsic"]}
            if crc_ok or iteration == caps[u]:
                released[u] = {"iterations": iteration, "crc_ok": crc_ok, "hard": result["hard"]}
        for u, output in decoded.items():
            if u in released and not gather_released:
                continue
            if modes[u] == bt.QAM16:
                vbar[u], var[u] = qam_soft_feedback(output, tables[u])
            else:
                vbar[u], var[u] = soft_feedback(output, tables[u])
            feedback_users |= 1 << u
        iterations.append(record)
    return {"released": released, "iterations": iterations}
