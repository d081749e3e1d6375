"""Transmitter, multipath channel, AGC and estimator models for generated blocks."""

import math

import numpy as np

import pfd_bittrue as bt

PROFILES = {
    # equal-power 5-tap channel
    "equal5": ((0, 1, 2, 3, 4), (0.2, 0.2, 0.2, 0.2, 0.2)),
    # SUI-5 tap variances over 11 symbols
    "sui5": ((0, 4, 10), (0.706, 0.223, 0.0706)),
}

SAMPLE_RMS = 4096
EST_MAX = 2047
N0_MAX = (1 << 20) - 1


def random_permutation(rng, length=2 * bt.N):
    return rng.permutation(length).astype(np.int64)


def qpsk_message(rng):
    """1,006 payload bits, the CRC field and two zero tail bits: 1,024 trellis inputs."""
    payload = rng.integers(0, 2, bt.QPSK_PAYLOAD_BITS).astype(np.int64)
    message = np.concatenate([payload, bt.crc_field(payload)])
    return payload, np.concatenate([message, np.zeros(2, dtype=np.int64)])


def terminated_message(rng, memory):
    """A message whose CRC passes and whose last `memory` inputs are zero (for longer codes).

    The CRC field ends the 1,022 message bits, so its last memory - 2 bits must be zero as well;
    payloads are drawn until that holds.
    """
    while True:
        payload, inputs = qpsk_message(rng)
        if not inputs[bt.QPSK_STEPS - memory:].any():
            return payload, inputs


def qam_message(rng):
    """3,050 payload bits and the CRC field in 1,022 message symbols, then the two tail symbols."""
    payload = rng.integers(0, 2, bt.QAM_PAYLOAD_BITS).astype(np.int64)
    bits = np.concatenate([payload, bt.crc_field(payload)]).reshape(-1, 3)
    symbols = [int(b[0] | b[1] << 1 | b[2] << 2) for b in bits]
    _, state = bt.encode_symbols(bt.qam16_table(), symbols)
    return payload, np.array(symbols + bt.qam_tail(state), dtype=np.int64)


def transmit_qam(inputs, table, trellis=None):
    """Code symbols, channel symbols and unit-energy 16-QAM points of one user."""
    trellis = trellis or bt.qam16_table()
    code_symbols, final_state = bt.encode_symbols(trellis, inputs)
    if final_state != 0:
        raise ValueError("message does not terminate the trellis")
    channel_symbols = bt.interleave(code_symbols, table)
    return code_symbols, channel_symbols, bt.qam_map(channel_symbols)


def transmit_qpsk(inputs, table, trellis=None):
    """Channel-order bits and unit-energy symbols of one QPSK user."""
    trellis = trellis or bt.conv57_table()
    code_bits, final_state = bt.encode(trellis, inputs)
    if final_state != 0:
        raise ValueError("message does not terminate the trellis")
    channel_bits = bt.interleave(code_bits, table)
    return code_bits, channel_bits, bt.qpsk_map(channel_bits)


def channel_taps(rng, profile="equal5"):
    """Taps h[u][a][l] as complex Gaussians with the profile's variances."""
    delays, powers = PROFILES[profile]
    length = max(delays) + 1
    taps = np.zeros((bt.NU, bt.NA, length), dtype=complex)
    for delay, power in zip(delays, powers):
        taps[:, :, delay] = (rng.normal(size=(bt.NU, bt.NA)) + 1j * rng.normal(size=(bt.NU, bt.NA))) * math.sqrt(
            power / 2)
    return taps


def channel_spectrum(taps):
    """H[k][u][a] of the taps, natural subcarrier order."""
    return np.transpose(np.fft.fft(taps, n=bt.N, axis=2), (2, 0, 1))


def receive(symbols, taps, users, antennas, noise_variance, rng, prefix, user_gain=None):
    """Received blocks of every antenna, cyclic prefix first, before the AGC.

    symbols[u] are the user's N symbols. The channel acts as a circular convolution, which the
    prefix makes exact for the kept samples, and the prefix samples are the block's last ones.
    """
    user_gain = user_gain if user_gain is not None else np.ones(bt.NU)
    spectrum = channel_spectrum(taps)
    blocks = np.zeros((bt.NA, bt.N), dtype=complex)
    for a in range(bt.NA):
        if not (antennas >> a) & 1:
            continue
        total = np.zeros(bt.N, dtype=complex)
        for u in range(bt.NU):
            if (users >> u) & 1:
                total += user_gain[u] * np.fft.ifft(spectrum[:, u, a] * np.fft.fft(symbols[u]))
        noise = (rng.normal(size=bt.N) + 1j * rng.normal(size=bt.N)) * math.sqrt(noise_variance / 2)
        blocks[a] = total + noise
    with_prefix = np.concatenate([blocks[:, bt.N - prefix:], blocks], axis=1)
    return with_prefix, spectrum


def agc_gain(received, antennas):
    """Gain that brings the rms of each I and Q component over the active antennas to 4,096."""
    rows = [received[a] for a in range(bt.NA) if (antennas >> a) & 1]
    power = np.mean(np.abs(np.concatenate(rows)) ** 2) / 2
    return SAMPLE_RMS / math.sqrt(power)


def quantize_samples(received, gain):
    scaled = received * gain
    re = np.clip(np.rint(scaled.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.rint(scaled.imag), -32768, 32767).astype(np.int64)
    return bt.Cx(re, im)


def estimator(spectrum, user_gain, gain, noise_variance, users, antennas, rng=None):
    """12-bit estimates with exponent eh and N0, as the upstream estimator sends them.

    Inactive users and antennas carry random values when rng is given, zero otherwise.
    """
    raw = spectrum * user_gain[None, :, None] * gain
    mask = np.zeros((bt.NU, bt.NA), dtype=bool)
    for u in range(bt.NU):
        for a in range(bt.NA):
            mask[u, a] = bool((users >> u) & 1 and (antennas >> a) & 1)
    largest = max(np.max(np.abs(raw.real[:, mask])), np.max(np.abs(raw.imag[:, mask])))
    eh = 0
    while eh < 15 and math.floor(largest / 2 ** eh + 0.5) > EST_MAX:
        eh += 1
    re = np.clip(np.rint(raw.real / 2 ** eh), -2048, EST_MAX).astype(np.int64)
    im = np.clip(np.rint(raw.imag / 2 ** eh), -2048, EST_MAX).astype(np.int64)
    for u in range(bt.NU):
        for a in range(bt.NA):
            if not mask[u, a]:
                if rng is None:
                    re[:, u, a] = 0
                    im[:, u, a] = 0
                else:
                    re[:, u, a] = rng.integers(-2048, 2048, bt.N)
                    im[:, u, a] = rng.integers(-2048, 2048, bt.N)
    n0 = int(min(max(round(gain * gain * noise_variance / 4 ** eh), 0), N0_MAX))
    return bt.Cx(re, im), eh, n0


def noise_variance_for(ebn0_db):
    """Noise variance per complex sample for unit-energy QPSK at rate 1/2 (Eb = Es)."""
    return 10 ** (-ebn0_db / 10)


def make_block(rng, users, antennas, ebn0_db, prefix=64, profile="equal5", user_power_db=None,
               tables=None, estimate_garbage=True, modes=None):
    """One generated block: transmitted data, quantized samples and estimates.

    Returns a dict with the payloads, inputs, code and channel bits (code and channel symbols for
    16-QAM users), symbols, per-antenna sample streams (prefix included), the kept samples, the
    estimates, eh, N0, and the float-domain channel for the floating-point model. modes[u] is 0
    for QPSK and 1 for 16-QAM; all users are QPSK without it.
    """
    user_power_db = user_power_db if user_power_db is not None else [0.0] * bt.NU
    user_gain = np.array([10 ** (p / 20) for p in user_power_db])
    modes = list(modes) if modes is not None else [bt.QPSK] * bt.NU
    if tables is None:
        tables = {u: random_permutation(rng, bt.N if modes[u] == bt.QAM16 else 2 * bt.N) for u in range(bt.NU)}
    payloads, inputs, code_bits, channel_bits = {}, {}, {}, {}
    symbols = np.zeros((bt.NU, bt.N), dtype=complex)
    for u in range(bt.NU):
        if (users >> u) & 1:
            if modes[u] == bt.QAM16:
                payloads[u], inputs[u] = qam_message(rng)
                code_bits[u], channel_bits[u], symbols[u] = transmit_qam(inputs[u], tables[u])
            else:
                payloads[u], inputs[u] = qpsk_message(rng)
                code_bits[u], channel_bits[u], symbols[u] = transmit_qpsk(inputs[u], tables[u])
    taps = channel_taps(rng, profile)
    noise_variance = noise_variance_for(ebn0_db)
    received, spectrum = receive(symbols, taps, users, antennas, noise_variance, rng, prefix, user_gain)
    gain = agc_gain(received, antennas)
    streams = quantize_samples(received, gain)
    kept = streams[:, prefix:]
    h, eh, n0 = estimator(spectrum, user_gain, gain, noise_variance, users, antennas,
                          rng if estimate_garbage else None)
    return {
        "users": users, "antennas": antennas, "prefix": prefix, "modes": modes, "tables": tables,
        "payloads": payloads,
        "inputs": inputs, "code_bits": code_bits, "channel_bits": channel_bits, "symbols": symbols,
        "streams": streams, "samples": kept, "h": h, "eh": eh, "n0": n0, "gain": gain,
        "spectrum": spectrum * user_gain[None, :, None], "noise_variance": noise_variance,
        "received": received[:, prefix:],
    }
