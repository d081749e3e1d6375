"""Bit-true model of Pollock-FDE: the operations of doc/numerics.rst on exact integers."""

import math

import numpy as np

# constants of rtl/include/pfd_defs.vh
N = 1024
LOG2N = 10
NA = 4
NU = 8
TW_FRAC = 14
FWD_ACC_W = 27
FWD_OUT_SHIFT = 6
FWD_SOFT_SHIFT = 8
INV_IN_W = 24
INV_ACC_W = 35
INV_PEAK_BIAS = 9
INV_GAIN_BIAS = 13
R_W = 16
VS_W = 16
Z_W = 16
VAR_ONE = 32768
GAM_W = 18
GAM_NORM = 17
RECIP_W = 19
L_W = 20
L_FRAC = 12
C_W = 19
YS_W = 24
YS_FRAC = 8
X_W = 28
X_FRAC = 24
GAIN_W = 32
GAIN_ACC_W = 44
FLOOR_MIN = 16
E_W = 17
Y_W = 24
Y_LSHIFT = 9
LLR_W = 8
LLR_MAX = 127
K2R2 = 46341
DEN_W = 18
DEN_MIN = 16
STATES_MAX = 16
BRANCHES_MAX = 8
PM_W = 16
PM_INIT = 4096
WIN = 32
QPSK_STEPS = 1024
QPSK_MSG_BITS = 1022
QPSK_PAYLOAD_BITS = 1006
QAM_MSG_BITS = 3066
QAM_PAYLOAD_BITS = 3050
QAM_STEPS = 1024
QAM_M_MAX = 127
QAM_APP_MAX = 1023
QAM_IDX_MAX = 63
QAM_BS_MAX = (1 << 19) - 1
K16R10 = 103621
K10TH = 104858
KR10 = 20724
QPSK = 0
QAM16 = 1
CRC_W = 16
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF


# range monitor

class RangeMonitor:
    """Records values that leave a width that the specification says they never leave."""

    def __init__(self):
        self.events = []

    def check(self, name, value, width, signed=True):
        low, high = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
        parts = (value.re, value.im) if isinstance(value, Cx) else (value,)
        for part in parts:
            array = np.asarray(part)
            if array.size and (array.max() > high or array.min() < low):
                self.events.append((name, int(array.min()), int(array.max()), width))

    def clear(self):
        self.events = []


monitor = RangeMonitor()


# complex integers

class Cx:
    """Complex integer value or array: independent real and imaginary parts."""

    __slots__ = ("re", "im")

    def __init__(self, re, im=0):
        self.re = re
        self.im = im

    @staticmethod
    def zeros(shape, dtype=object):
        return Cx(np.zeros(shape, dtype=dtype), np.zeros(shape, dtype=dtype))

    def __add__(self, other):
        return Cx(self.re + other.re, self.im + other.im)

    def __sub__(self, other):
        return Cx(self.re - other.re, self.im - other.im)

    def __neg__(self):
        return Cx(-self.re, -self.im)

    def __mul__(self, other):
        if isinstance(other, Cx):
            return Cx(self.re * other.re - self.im * other.im, self.re * other.im + self.im * other.re)
        return Cx(self.re * other, self.im * other)

    __rmul__ = __mul__

    def __lshift__(self, count):
        return Cx(self.re << count, self.im << count)

    def __getitem__(self, index):
        return Cx(self.re[index], self.im[index])

    def __setitem__(self, index, value):
        self.re[index] = value.re
        self.im[index] = value.im

    def conj(self):
        return Cx(self.re, -self.im)

    def times_minus_j(self):
        return Cx(self.im, -self.re)

    def times_plus_j(self):
        return Cx(-self.im, self.re)

    def norm2(self):
        return self.re * self.re + self.im * self.im

    def astype(self, dtype):
        return Cx(np.asarray(self.re).astype(dtype), np.asarray(self.im).astype(dtype))

    def to_complex(self):
        return np.asarray(self.re).astype(np.float64) + 1j * np.asarray(self.im).astype(np.float64)

    def __repr__(self):
        return f"Cx({self.re!r}, {self.im!r})"


def as_object(values):
    """Python-int array for exact arithmetic of any width."""
    array = np.asarray(values)
    if array.dtype == object:
        return array
    return array.astype(np.int64).astype(object)


# conventions

def bitlen(x):
    if np.ndim(x) == 0:
        return int(x).bit_length()
    return np.frompyfunc(lambda value: int(value).bit_length(), 1, 1)(x)


def _rshr_scalar(x, n):
    n = int(n)
    if n > 0:
        return (x + (1 << (n - 1))) >> n
    if n == 0:
        return x
    return x << -n


def rshr(x, n):
    """Rounding right shift, round half up; a negative count shifts left."""
    if isinstance(x, Cx):
        return Cx(rshr(x.re, n), rshr(x.im, n))
    if np.ndim(n) == 0:
        return _rshr_scalar(x, n)
    return np.frompyfunc(_rshr_scalar, 2, 1)(x, n)


def sat(x, w):
    if isinstance(x, Cx):
        return Cx(sat(x.re, w), sat(x.im, w))
    high = (1 << (w - 1)) - 1
    low = -(1 << (w - 1))
    if np.ndim(x) == 0:
        return min(max(x, low), high)
    return np.where(x > high, high, np.where(x < low, low, x))


def ssat(x, m):
    if isinstance(x, Cx):
        return Cx(ssat(x.re, m), ssat(x.im, m))
    if np.ndim(x) == 0:
        return min(max(x, -m), m)
    return np.where(x > m, m, np.where(x < -m, -m, x))


def peak(x):
    """Largest of |re| and |im| over a set of complex samples."""
    return int(max(np.max(np.abs(np.asarray(x.re).astype(np.int64)), initial=0),
                   np.max(np.abs(np.asarray(x.im).astype(np.int64)), initial=0)))


def saturated(x, w):
    """Per element, whether sat(x, w) changes the real or imaginary part."""
    high = (1 << (w - 1)) - 1
    low = -(1 << (w - 1))
    re = np.asarray(x.re)
    im = np.asarray(x.im)
    return (re > high) | (re < low) | (im > high) | (im < low)


def bitrev10(p):
    p = np.asarray(p)
    result = np.zeros_like(p)
    for bit in range(LOG2N):
        result |= ((p >> bit) & 1) << (LOG2N - 1 - bit)
    return result


# bit reversal is its own inverse
POSITION_OF_SUBCARRIER = bitrev10(np.arange(N))
SUBCARRIER_OF_POSITION = POSITION_OF_SUBCARRIER


def to_natural(positions):
    """Reorders a position-order frequency array (last axis) into natural order."""
    return positions[..., POSITION_OF_SUBCARRIER]


# twiddle table

def twiddle_table():
    m = np.arange(N)
    wr = np.array([math.floor(math.cos(2 * math.pi * k / N) * (1 << TW_FRAC) + 0.5) for k in m], dtype=np.int64)
    wi = np.array([math.floor(-math.sin(2 * math.pi * k / N) * (1 << TW_FRAC) + 0.5) for k in m], dtype=np.int64)
    return wr, wi


TW_RE, TW_IM = twiddle_table()


def twiddle_multiply(x, exponent, conjugate=False):
    wr = TW_RE[exponent]
    wi = -TW_IM[exponent] if conjugate else TW_IM[exponent]
    return Cx(rshr(x.re * wr - x.im * wi, TW_FRAC), rshr(x.re * wi + x.im * wr, TW_FRAC))


# forward and inverse flow graphs

def _quarters(x, t):
    """Views of x as blocks of M = 1024 / 4^(t-1): entries n, n+Q, n+2Q, n+3Q of every block."""
    q = N >> (2 * t)
    re = x.re.reshape(-1, 4, q)
    im = x.im.reshape(-1, 4, q)
    return [Cx(re[:, k, :], im[:, k, :]) for k in range(4)], q


def _join(quarters):
    re = np.stack([part.re for part in quarters], axis=1).reshape(-1)
    im = np.stack([part.im for part in quarters], axis=1).reshape(-1)
    return Cx(re, im)


def forward_stage(x, t):
    (a, b, c, d), q = _quarters(x, t)
    stride = 4 ** (t - 1)
    n = np.arange(q)

    # first butterfly
    a, c = a + c, a - c
    b, d = b + d, b - d

    # trivial rotation
    d = d.times_minus_j()

    # second butterfly
    a, b = a + b, a - b
    c, d = c + d, c - d

    # twiddles
    if t <= 4:
        b = twiddle_multiply(b, (2 * n * stride) % N)
        c = twiddle_multiply(c, (n * stride) % N)
        d = twiddle_multiply(d, (3 * n * stride) % N)
    return _join([a, b, c, d])


def inverse_stage(x, t):
    (a, b, c, d), q = _quarters(x, t)
    stride = 4 ** (t - 1)
    n = np.arange(q)

    # conjugate twiddles
    if t <= 4:
        b = twiddle_multiply(b, (2 * n * stride) % N, conjugate=True)
        c = twiddle_multiply(c, (n * stride) % N, conjugate=True)
        d = twiddle_multiply(d, (3 * n * stride) % N, conjugate=True)

    # second butterfly
    a, b = a + b, a - b
    c, d = c + d, c - d

    # trivial rotation
    d = d.times_plus_j()

    # first butterfly
    a, c = a + c, a - c
    b, d = b + d, b - d
    return _join([a, b, c, d])


def forward_flow_graph(x, accumulator_width=FWD_ACC_W):
    """DFT of x (natural order) in bit-reversed order, exact except for twiddle rounding."""
    x = x.astype(np.int64)
    for t in range(1, 6):
        x = forward_stage(x, t)
        monitor.check(f"forward stage {t}", x, accumulator_width)
    return x


def inverse_flow_graph(x, accumulator_width=INV_ACC_W):
    """1024 times the inverse DFT of x (position order), in natural order."""
    x = x.astype(np.int64)
    for t in range(5, 0, -1):
        x = inverse_stage(x, t)
        monitor.check(f"inverse stage {t}", x, accumulator_width)
    return x


# transforms as the engines apply them

def input_shift(peak_value):
    """Input shift s (or sv) for a block whose peak is peak_value."""
    if 1 <= peak_value <= 32767:
        return 14 - (bitlen(peak_value) - 1)
    return 0


def forward_transform(samples, shift, output_shift=FWD_OUT_SHIFT):
    """R in position order from 16-bit samples in time order."""
    shifted = samples.astype(np.int64) << shift
    monitor.check("forward input", shifted, R_W)
    spectrum = forward_flow_graph(shifted)
    return sat(rshr(spectrum, output_shift), R_W)


def soft_symbol_transform(vbar, sv):
    """Vbar in position order, DFT(vbar) * 2^(sv + 6) in symbol units."""
    return forward_transform(vbar, sv, FWD_SOFT_SHIFT)


def inverse_output_shift(peak_y, q0=0):
    """sh = max(0, bitlen(PY) - 9, bitlen(q0) - 13)."""
    return max(0, bitlen(peak_y) - INV_PEAK_BIAS, bitlen(q0) - INV_GAIN_BIAS)


def inverse_transform(y_positions, sh):
    """z in time order and the per-sample saturation flags."""
    monitor.check("inverse input", y_positions, INV_IN_W)
    out = inverse_flow_graph(y_positions)
    shifted = rshr(out, sh)
    return sat(shifted, Z_W), saturated(shifted, Z_W)


# stream orders

def forward_input_beats(samples):
    """Beat j carries time indices j (lane 0) and j + 512 (lane 1)."""
    return [(samples[j], samples[j + N // 2]) for j in range(N // 2)]


def forward_output_beats(positions):
    """Beat j carries array positions 2j and 2j + 1."""
    return [(positions[2 * j], positions[2 * j + 1]) for j in range(N // 2)]


inverse_input_beats = forward_output_beats
inverse_output_beats = forward_input_beats


# reciprocal

def _recip_table():
    table = []
    for i in range(128):
        divisor = (1 << 17) + 1024 * i + 512
        table.append(((1 << 36) + divisor) // (2 * divisor))
    return table


RECIP_TABLE = _recip_table()


def _recip_scalar(d):
    d = int(d)
    e = d.bit_length()
    dn = d << (18 - e)
    y0 = RECIP_TABLE[(dn >> 10) & 127]
    t = (dn * y0) >> 17
    y = (y0 * ((1 << 19) - t) + (1 << 17)) >> 18
    return y, e


def recip(d):
    """(y, e) with 1/d ~ y * 2^-(17 + e), for 1 <= d < 2^18."""
    if np.ndim(d) == 0:
        return _recip_scalar(d)
    pairs = [_recip_scalar(value) for value in np.asarray(d).reshape(-1)]
    y = np.empty(len(pairs), dtype=object)
    e = np.empty(len(pairs), dtype=object)
    y[:] = [pair[0] for pair in pairs]
    e[:] = [pair[1] for pair in pairs]
    return y.reshape(np.shape(d)), e.reshape(np.shape(d))


# solver

def mask_estimates(h, users, antennas):
    """H[k][u][a] with inactive users and antennas forced to zero (object arrays)."""
    h = Cx(as_object(h.re).copy(), as_object(h.im).copy())
    for u in range(NU):
        for a in range(NA):
            if not (users >> u) & 1 or not (antennas >> a) & 1:
                h.re[..., u, a] = 0
                h.im[..., u, a] = 0
    return h


def hermitian_matrix(h, var, n0):
    """Lower triangle G[a][b], a >= b, with 15 fractional bits.

    The conjugate sits on the first antenna index: G[a][b] = sum_u var[u] conj(H[u][a]) H[u][b].
    This is the matrix of Equation A-30 written as G x = conj(h), which gives the MMSE filter of
    Equation A-56 with the right-hand side conj(H[s][a]).
    """
    g = [[None] * NA for _ in range(NA)]
    for a in range(NA):
        for b in range(a + 1):
            total = Cx.zeros(h.re.shape[:-2])
            for u in range(NU):
                if var[u]:
                    total = total + int(var[u]) * (h[..., u, a].conj() * h[..., u, b])
            if a == b:
                total = total + Cx(int(n0) << 15, 0)
            g[a][b] = total
    return g


def normalize(g):
    """A = sat(rshr(G, r), 18) with r = max(0, bitlen(max diagonal) - 17)."""
    diagonal_max = g[0][0].re
    for a in range(1, NA):
        diagonal_max = np.maximum(diagonal_max, g[a][a].re)
    r = np.frompyfunc(lambda value: max(0, int(value).bit_length() - GAM_NORM), 1, 1)(diagonal_max)
    a_matrix = [[None] * NA for _ in range(NA)]
    for i in range(NA):
        for j in range(i + 1):
            a_matrix[i][j] = sat(rshr(g[i][j], r), GAM_W)
    return a_matrix, r


def ldl(a_matrix, floor, antennas):
    """A = L D L^H with pivot clamp; returns l, d, y, e and the per-antenna clamp flags."""
    floor = max(int(floor), FLOOR_MIN)
    l = [[None] * NA for _ in range(NA)]
    c = [[None] * NA for _ in range(NA)]
    d = [None] * NA
    y = [None] * NA
    e = [None] * NA
    clamped = [None] * NA
    for j in range(NA):

        # pivot
        correction = 0
        for k in range(j):
            correction = correction + (c[j][k] * l[j][k].conj()).re
        pivot = a_matrix[j][j].re - rshr(correction, L_FRAC)

        # clamp
        low = pivot < floor
        d[j] = np.where(low, floor, pivot)
        clamped[j] = low & bool((antennas >> j) & 1)
        y[j], e[j] = recip(d[j])

        # column below the pivot
        for i in range(j + 1, NA):
            total = Cx.zeros(np.shape(pivot))
            for k in range(j):
                total = total + c[i][k] * l[j][k].conj()
            c[i][j] = sat(a_matrix[i][j] - rshr(total, L_FRAC), C_W)
            l[i][j] = sat(rshr(c[i][j] * y[j], 5 + e[j]), L_W)
    return l, d, y, e, clamped


def forward_substitution(l, b):
    w1 = [None] * NA
    for i in range(NA):
        total = Cx.zeros(np.shape(b[i].re))
        for k in range(i):
            total = total + l[i][k] * w1[k]
        w1[i] = sat((b[i] << YS_FRAC) - rshr(total, L_FRAC), YS_W)
    return w1


def diagonal_scale(w1, y, e):
    return [sat(rshr(w1[i] * y[i], e[i] + 1), X_W) for i in range(NA)]


def back_substitution(l, w2):
    x = [None] * NA
    for i in range(NA - 1, -1, -1):
        total = Cx.zeros(np.shape(w2[i].re))
        for k in range(i + 1, NA):
            total = total + l[k][i].conj() * x[k]
        x[i] = sat(w2[i] - rshr(total, L_FRAC), X_W)
    return x


def gain_term(w1, y, e, r):
    """t = sum_i rshr(|w1[i]|^2 y[i], e[i] + r - 4), 22 fractional bits."""
    total = 0
    for i in range(NA):
        total = total + rshr(w1[i].norm2() * y[i], e[i] + r - 4)
    return total


def gain(accumulated):
    """q0 = min(rshr(acc, 10), 2^32 - 1), unsigned Q10.22."""
    return min(rshr(int(accumulated), LOG2N), (1 << GAIN_W) - 1)


def solver_pass(h, var, n0, floor, users, antennas):
    """Solver over a set of subcarriers.

    h is Cx with shape (K, NU, NA) of 12-bit estimates, var a list of 8 Q1.15 values.
    Returns x[u][a] (Cx arrays of K), r, clamps per subcarrier, the gain terms t[u] and the
    sums of t over the given subcarriers, plus the factorization for unit taps.
    """
    h = mask_estimates(h, users, antennas)
    var = [int(var[u]) if (users >> u) & 1 else 0 for u in range(NU)]
    count = h.re.shape[0]

    g = hermitian_matrix(h, var, n0)
    a_matrix, r = normalize(g)
    l, d, y, e, clamped = ldl(a_matrix, floor, antennas)

    x = [[Cx.zeros(count) for _ in range(NA)] for _ in range(NU)]
    t = [np.zeros(count, dtype=object) for _ in range(NU)]
    for s in range(NU):
        if not (users >> s) & 1:
            t[s][:] = 0
            continue
        b = [h[:, s, a].conj() for a in range(NA)]
        w1 = forward_substitution(l, b)
        w2 = diagonal_scale(w1, y, e)
        x[s] = back_substitution(l, w2)
        t[s] = gain_term(w1, y, e, r)
        monitor.check("gain term", t[s], GAIN_ACC_W, signed=False)

    clamps = sum(np.asarray(flag, dtype=np.int64) for flag in clamped)
    return {
        "x": x,
        "r": np.asarray(r, dtype=np.int64),
        "clamps": clamps,
        "clamped": clamped,
        "t": t,
        "acc": [int(np.sum(t[s])) for s in range(NU)],
        "d": d,
        "y": y,
        "e": e,
        "l": l,
    }


# combiner

def expected_spectrum(h, vbar_spectrum, sv, eh, s, feedback_users, antennas):
    """Rhat[a] in R units; h is (K, NU, NA), vbar_spectrum[u] Cx arrays of K."""
    count = h.re.shape[0]
    rhat = [Cx.zeros(count) for _ in range(NA)]
    for a in range(NA):
        if not (antennas >> a) & 1:
            continue
        for u in range(NU):
            if (feedback_users >> u) & 1:
                product = h[:, u, a] * vbar_spectrum[u]
                rhat[a] = rhat[a] + rshr(product, 12 + sv[u] - eh - s)
    return rhat


def residual(r_spectrum, rhat, antennas):
    count = r_spectrum[0].re.shape[0]
    e = []
    for a in range(NA):
        if (antennas >> a) & 1:
            e.append(sat(r_spectrum[a] - rhat[a], E_W))
        else:
            e.append(Cx.zeros(count))
    return e


def combine(x_user, e, r, s, eh):
    """Y = sat(rshr(sum_a x[a] E[a], r + s + eh - 9), 24) for one user."""
    total = Cx.zeros(np.shape(r))
    for a in range(NA):
        total = total + x_user[a] * e[a]
    return sat(rshr(total, as_object(r) + (s + eh - Y_LSHIFT)), Y_W)



def bias(z, q0, vbar, sh):
    """zt = sat(z + rshr(q0 vbar, 14 + sh), 16)."""
    return sat(z + rshr(vbar * int(q0), 14 + sh), Z_W)


# metrics

def llr_scale(var, q0):
    """(C, e) of the per-user LLR scale."""
    den = ((1 << 37) - int(var) * int(q0)) >> 19
    den = min(max(den, DEN_MIN), (1 << DEN_W) - 1)
    y, e = recip(den)
    return rshr(K2R2 * y, 17), e


def qpsk_llrs(zt, var, q0, sh):
    """Channel-order LLRs: position 2n from Re(zt[n]), 2n + 1 from Im(zt[n])."""
    llr = np.zeros(2 * N, dtype=np.int64)
    if int(q0) == 0:
        return llr
    scale, e = llr_scale(var, q0)
    shift = e + 16 - sh
    llr[0::2] = np.asarray(ssat(rshr(as_object(zt.re) * scale, shift), LLR_MAX), dtype=np.int64)
    llr[1::2] = np.asarray(ssat(rshr(as_object(zt.im) * scale, shift), LLR_MAX), dtype=np.int64)
    return llr


# 16-QAM grid coordinates

QAM_KI = (-1, 1, -3, 3, 3, -3, 1, -1, 3, -3, 1, -1, -1, 1, -3, 3)
QAM_KQ = (-1, -1, -3, -3, -1, -1, -3, -3, 3, 3, 1, 1, 3, 3, 1, 1)


def qam_map(symbols):
    """Unit-energy 16-QAM points of 4-bit symbol values."""
    symbols = np.asarray(symbols)
    return (np.asarray(QAM_KI)[symbols] + 1j * np.asarray(QAM_KQ)[symbols]) / math.sqrt(10)


def qam_metric_scale(q0):
    """(Cu, shift without sh) of a 16-QAM user: Cu = rshr(K16R10 yq, 17), shift eq + ds + 11."""
    q0 = int(q0)
    ds = max(0, bitlen(q0) - 18)
    yq, eq = recip(q0 >> ds)
    return rshr(K16R10 * yq, 17), eq + ds + 11


def qam_metrics(zt, q0, sh):
    """Channel-order metric values (MI, MQ), 8-bit with 4 fractional bits."""
    if int(q0) == 0:
        return np.zeros(N, dtype=np.int64), np.zeros(N, dtype=np.int64)
    scale, shift = qam_metric_scale(q0)
    mi = np.asarray(ssat(rshr(as_object(zt.re) * scale, shift - sh), QAM_M_MAX), dtype=np.int64)
    mq = np.asarray(ssat(rshr(as_object(zt.im) * scale, shift - sh), QAM_M_MAX), dtype=np.int64)
    return mi, mq


def dimension_metric(m, k):
    return m * k - 8 * k * k


def symbol_metrics(mi, mq):
    """gamma[t][d] = mI(kI[d]) + mQ(kQ[d]) for every step, as Python ints."""
    table = []
    for m_i, m_q in zip(np.asarray(mi).tolist(), np.asarray(mq).tolist()):
        table.append([dimension_metric(m_i, QAM_KI[d]) + dimension_metric(m_q, QAM_KQ[d]) for d in range(16)])
    return table


# interleaving

def deinterleave(channel_values, table):
    """Code-order values: code position table[m] takes channel position m."""
    code = np.zeros_like(channel_values)
    code[np.asarray(table)] = channel_values
    return code


def interleave(code_values, table):
    """Channel-order values: channel position m takes code position table[m]."""
    return np.asarray(code_values)[np.asarray(table)]


# soft values

def _soft_component(x):
    return math.floor(math.tanh(x / 8) / math.sqrt(2) * (1 << 14) + 0.5)


SOFT_COMPONENT = {x: (_soft_component(x) if x >= 0 else -_soft_component(-x)) for x in range(-LLR_MAX, LLR_MAX + 1)}
SOFT_VARIANCE = {x: math.floor((1 - math.tanh(x / 8) ** 2) / 2 * (1 << 15) + 0.5)
                 for x in range(-LLR_MAX, LLR_MAX + 1)}


def soft_values(extrinsic):
    """Soft components (Q1.14) and variance terms (Q1.15) of code bits, in code order."""
    components = np.array([SOFT_COMPONENT[int(x)] for x in extrinsic], dtype=np.int64)
    variances = np.array([SOFT_VARIANCE[int(x)] for x in extrinsic], dtype=np.int64)
    return components, variances


def user_variance(variances):
    return min(rshr(int(np.sum(variances)), LOG2N), VAR_ONE)


def soft_peak(components):
    return int(np.max(np.abs(components), initial=0))


def gather_soft_symbols(components, table):
    """vbar[n] = c(X[T[2n]]) + j c(X[T[2n + 1]]), in time order."""
    channel = interleave(components, table)
    return Cx(channel[0::2].astype(np.int64), channel[1::2].astype(np.int64))


# 16-QAM soft symbols

QAM_EXP = [math.floor((1 << 13) * math.exp(-i / 4) + 0.5) for i in range(QAM_IDX_MAX + 1)]


def qam_soft_scale(var, q0):
    """Bs = B = q0 / (10 (1 - var q0)) with 12 fractional bits, at most 2^19 - 1."""
    if int(q0) == 0:
        return 0
    den = ((1 << 37) - int(var) * int(q0)) >> 19
    den = min(max(den, DEN_MIN), (1 << DEN_W) - 1)
    y, e = recip(den)
    return min(QAM_BS_MAX, rshr(int(q0) * rshr(y * K10TH, 20), e + 9))


def qam_soft_symbol(app, scale):
    """Soft symbol (re, im) in Q1.14 and variance term in Q1.15 from 16 a posteriori values."""
    p = [QAM_EXP[min(QAM_IDX_MAX, rshr(int(value) * scale, 13))] for value in app]
    s = sum(p)
    ni = sum(QAM_KI[c] * p[c] for c in range(16))
    nq = sum(QAM_KQ[c] * p[c] for c in range(16))
    ne = sum((QAM_KI[c] ** 2 + QAM_KQ[c] ** 2) * p[c] for c in range(16))
    ys, es = recip(s)
    cm = rshr(ys * KR10, 16)
    cv = rshr(ys * K10TH, 20)
    w = ne * s - ni * ni - nq * nq
    w1 = rshr(w * ys, es + 17)
    variance = min(rshr(w1 * cv, es + 2), VAR_ONE)
    return rshr(ni * cm, es + 3), rshr(nq * cm, es + 3), variance


def qam_soft_values(app, var, q0):
    """Soft symbols (Cx, Q1.14) and variance terms (Q1.15) of the code symbols, in code order."""
    scale = qam_soft_scale(var, q0)
    re = np.zeros(len(app), dtype=np.int64)
    im = np.zeros(len(app), dtype=np.int64)
    variances = np.zeros(len(app), dtype=np.int64)
    for t, values in enumerate(app):
        re[t], im[t], variances[t] = qam_soft_symbol(values, scale)
    return Cx(re, im), variances


def gather_qam_soft_symbols(soft, table):
    """vbar[n] = sv[T[n]], in time order."""
    table = np.asarray(table)
    return Cx(np.asarray(soft.re)[table].astype(np.int64), np.asarray(soft.im)[table].astype(np.int64))


# QPSK mapping

def qpsk_map(channel_bits):
    """Unit-energy Gray QPSK symbols of channel bits (d0 real, d1 imaginary)."""
    bits = np.asarray(channel_bits).reshape(-1, 2)
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / math.sqrt(2)


# trellis tables

class Trellis:
    """A decoder table: per state and branch a valid flag, next state, message and code symbol."""

    def __init__(self, valid, next_state, message, code, code_bits=2, message_bits=1):
        self.valid = np.asarray(valid, dtype=np.int64).reshape(STATES_MAX, BRANCHES_MAX)
        self.next_state = np.asarray(next_state, dtype=np.int64).reshape(STATES_MAX, BRANCHES_MAX)
        self.message = np.asarray(message, dtype=np.int64).reshape(STATES_MAX, BRANCHES_MAX)
        self.code = np.asarray(code, dtype=np.int64).reshape(STATES_MAX, BRANCHES_MAX)
        self.code_bits = code_bits
        self.message_bits = message_bits
        self.branches = [(s, b, int(self.next_state[s, b]), int(self.message[s, b]), int(self.code[s, b]))
                         for s in range(STATES_MAX) for b in range(BRANCHES_MAX) if self.valid[s, b]]
        self.states = sorted({branch[0] for branch in self.branches})
        entering = {branch[2] for branch in self.branches}
        if not self.branches or 0 not in self.states:
            raise ValueError("trellis table has no branch from state 0")
        if set(self.states) != entering:
            raise ValueError("every used state needs an entering and a leaving valid branch")
        self.incoming = {state: [branch for branch in self.branches if branch[2] == state] for state in self.states}
        self.outgoing = {state: [branch for branch in self.branches if branch[0] == state] for state in self.states}

    def words(self):
        """TRELLIS_DATA words in address order (state * 8 + branch)."""
        words = []
        for s in range(STATES_MAX):
            for b in range(BRANCHES_MAX):
                words.append(int(self.valid[s, b]) | int(self.next_state[s, b]) << 4
                             | int(self.message[s, b]) << 8 | int(self.code[s, b]) << 12)
        return words

    @staticmethod
    def from_words(words, code_bits=2, message_bits=1):
        words = np.asarray(words, dtype=np.int64)
        return Trellis(words & 1, (words >> 4) & 15, (words >> 8) & 7, (words >> 12) & 15, code_bits, message_bits)


def feedforward_table(memory, generators):
    """Rate-1/n feedforward code; generators in octal, taps from u[t] down to u[t - memory].

    The state holds u[t-1] in its top bit and u[t-memory] in bit 0, so the (5,7) code gives the
    state 2 u[t-1] + u[t-2] and the next state 2u + u[t-1].
    """
    valid = np.zeros((STATES_MAX, BRANCHES_MAX), dtype=np.int64)
    next_state = np.zeros_like(valid)
    message = np.zeros_like(valid)
    code = np.zeros_like(valid)
    for state in range(1 << memory):
        history = [(state >> (memory - k)) & 1 for k in range(1, memory + 1)]
        for u in (0, 1):
            register = [u] + history
            symbol = 0
            for i, generator in enumerate(generators):
                taps = [(generator >> (memory - k)) & 1 for k in range(memory + 1)]
                symbol |= (sum(tap & bit for tap, bit in zip(taps, register)) & 1) << i
            valid[state, u] = 1
            next_state[state, u] = (u << (memory - 1)) | (state >> 1)
            message[state, u] = u
            code[state, u] = symbol
    return Trellis(valid, next_state, message, code, code_bits=len(generators))


def conv57_table():
    return feedforward_table(2, [0o5, 0o7])


def conv_23_35_table():
    return feedforward_table(4, [0o23, 0o35])


def qam16_table():
    """Four-state rate-3/4 code for 16-QAM: h0 = 5, h1 = 2, two uncoded bits."""
    valid = np.zeros((STATES_MAX, BRANCHES_MAX), dtype=np.int64)
    next_state = np.zeros_like(valid)
    message = np.zeros_like(valid)
    code = np.zeros_like(valid)
    for state in range(4):
        for branch in range(8):
            x1 = branch & 1
            valid[state, branch] = 1
            next_state[state, branch] = ((state >> 1) ^ x1) | (state & 1) << 1
            message[state, branch] = branch
            code[state, branch] = (state & 1) | branch << 1
    return Trellis(valid, next_state, message, code, code_bits=4, message_bits=3)


def encode_symbols(table, message):
    """Code symbols of message symbols, starting in state 0, and the final state."""
    state = 0
    symbols = []
    for symbol in message:
        for s, b, next_state, msg, code in table.outgoing[state]:
            if msg == symbol:
                symbols.append(code)
                state = next_state
                break
        else:
            raise ValueError("message symbol has no branch")
    return np.array(symbols, dtype=np.int64), state


def qam_tail(state):
    """The two tail symbols (x2 = x3 = 0) that return the 16-QAM encoder to state 0."""
    return [state >> 1, state & 1]


def encode(table, message):
    """Code bits (code position 2t + i) of message symbols, starting in state 0."""
    state = 0
    bits = []
    for symbol in message:
        for s, b, next_state, msg, code in table.outgoing[state]:
            if msg == symbol:
                bits.extend((code >> i) & 1 for i in range(table.code_bits))
                state = next_state
                break
        else:
            raise ValueError("message symbol has no branch")
    return np.array(bits, dtype=np.int64), state


# decoder

def branch_metric(code, llr, t, code_bits=2):
    """g = sum over code bits i with ci == 0 of L[2t + i]."""
    return sum(int(llr[code_bits * t + i]) for i in range(code_bits) if not (code >> i) & 1)


def qpsk_branch_metrics(table, llr, steps):
    """g[t][code] for every code symbol that the table uses."""
    codes = sorted({branch[4] for branch in table.branches})
    return [{code: branch_metric(code, llr, t, table.code_bits) for code in codes} for t in range(steps)]


def forward_recursion(table, metrics, steps):
    alpha = [dict.fromkeys(table.states, -PM_INIT)]
    alpha[0][0] = 0
    for t in range(steps):
        current = alpha[t]
        g = metrics[t]
        following = {}
        for state in table.states:
            following[state] = max(current[s] + g[code] for s, b, _, _, code in table.incoming[state])
        alpha.append(following)
        _check_spread("forward path metrics", following)
    return alpha


def backward_window(table, metrics, steps, window):
    """beta[t] for t = 32w + 1 .. 32w + 32 of one window."""
    start = min(WIN * (window + 2), steps)
    if start == steps:
        beta = dict.fromkeys(table.states, -PM_INIT)
        beta[0] = 0
    else:
        beta = dict.fromkeys(table.states, 0)
    used = {}
    if start <= WIN * window + WIN:
        used[start] = beta
    for t in range(start - 1, WIN * window, -1):
        preceding = {}
        g = metrics[t]
        for state in table.states:
            preceding[state] = max(g[code] + beta[next_state] for _, _, next_state, _, code in table.outgoing[state])
        beta = preceding
        _check_spread("backward path metrics", beta)
        if t <= WIN * window + WIN:
            used[t] = beta
    return used


def backward_recursion(table, metrics, steps):
    beta = {}
    for window in range(steps // WIN):
        beta.update(backward_window(table, metrics, steps, window))
    return beta


def _check_spread(name, metrics):
    values = list(metrics.values())
    if max(values) - min(values) >= 1 << (PM_W - 1):
        monitor.events.append((name, min(values), max(values), PM_W))


def max_log_map(table, llr, steps=QPSK_STEPS):
    """Windowed max-log-MAP: code-bit APPs A, extrinsics X, message APPs U and hard decisions."""
    llr = [int(value) for value in llr]
    metrics = qpsk_branch_metrics(table, llr, steps)
    alpha = forward_recursion(table, metrics, steps)
    beta = backward_recursion(table, metrics, steps)
    code_bits = table.code_bits
    app = np.zeros(code_bits * steps, dtype=object)
    extrinsic = np.zeros(code_bits * steps, dtype=np.int64)
    message_app = np.zeros(steps, dtype=object)
    for t in range(steps):
        branch = [(alpha[t][s] + metrics[t][code] + beta[t + 1][next_state], msg, code)
                  for s, b, next_state, msg, code in table.branches]
        for i in range(code_bits):
            zero = max(m for m, msg, code in branch if not (code >> i) & 1)
            one = max(m for m, msg, code in branch if (code >> i) & 1)
            app[code_bits * t + i] = zero - one
            extrinsic[code_bits * t + i] = ssat(zero - one - llr[code_bits * t + i], LLR_MAX)
        zero = max(m for m, msg, code in branch if not msg & 1)
        one = max(m for m, msg, code in branch if msg & 1)
        message_app[t] = zero - one
    hard = np.array([1 if value < 0 else 0 for value in message_app], dtype=np.int64)
    return {"app": app, "extrinsic": extrinsic, "message_app": message_app, "hard": hard}


def max_log_map_qam(table, mi, mq, steps=QAM_STEPS):
    """Windowed max-log-MAP on 16-QAM symbol metrics: code symbol APPs P, message bit APPs Ui,
    hard decisions per message bit (step t, bit i at 3t + i) and the message symbols."""
    metrics = symbol_metrics(mi, mq)
    alpha = forward_recursion(table, metrics, steps)
    beta = backward_recursion(table, metrics, steps)
    bits = table.message_bits
    app = np.zeros((steps, 16), dtype=np.int64)
    message_app = np.zeros((steps, bits), dtype=object)
    for t in range(steps):
        branch = [(alpha[t][s] + metrics[t][code] + beta[t + 1][next_state], msg, code)
                  for s, b, next_state, msg, code in table.branches]
        best = max(m for m, _, _ in branch)
        for c in range(16):
            carried = [m for m, _, code in branch if code == c]
            app[t, c] = min(QAM_APP_MAX, best - max(carried)) if carried else QAM_APP_MAX
        for i in range(bits):
            zero = max(m for m, msg, _ in branch if not (msg >> i) & 1)
            one = max(m for m, msg, _ in branch if (msg >> i) & 1)
            message_app[t, i] = zero - one
    hard_bits = np.array([[1 if value < 0 else 0 for value in row] for row in message_app], dtype=np.int64)
    symbols = sum(hard_bits[:, i] << i for i in range(bits))
    return {"app": app, "message_app": message_app, "hard": hard_bits.reshape(-1), "symbols": symbols}


# CRC-16

def crc16(bits, register=CRC_INIT):
    for bit in bits:
        feedback = ((register >> 15) & 1) ^ int(bit)
        register = (register << 1) & 0xFFFF
        if feedback:
            register ^= CRC_POLY
    return register


def crc_field(payload):
    """The 16 CRC bits that follow payload, register bit 15 first."""
    register = crc16(payload)
    return np.array([(register >> (15 - i)) & 1 for i in range(CRC_W)], dtype=np.int64)


def crc_check(message_bits, q0, length=QPSK_MSG_BITS):
    if int(q0) == 0:
        return False
    return crc16(message_bits[:length]) == 0


# CRC-8 of a block number (tuser check field)

def crc8_block_number(number):
    register = 0
    for position in range(15, -1, -1):
        feedback = ((register >> 7) & 1) ^ ((number >> position) & 1)
        register = (register << 1) & 0xFF
        if feedback:
            register ^= 0x07
    return register


def start_tuser(number):
    return 1 | (number & 0xFFFF) << 1 | crc8_block_number(number & 0xFFFF) << 17


# detector of one job

def detect_job(samples, h, n0, eh, users, antennas, modes, caps, tables, floor, record=True,
               gather_released=True):
    """Runs the whole iterative detector and decoder of one job, QPSK and 16-QAM users.

    samples: Cx (NA, N) of 16-bit samples after prefix removal, h: Cx (N, NU, NA) of estimates in
    natural subcarrier order, modes[u] 0 (QPSK, bit table of 2,048 entries) or 1 (16-QAM, symbol
    table of 1,024 entries). Returns per-user results and per-iteration taps. Every user decoded in
    an iteration is gathered, so the others see the soft symbols and variance of a released user's
    last decode; gather_released=False gathers only the users still iterating, for comparison.
    """
    trellis = {QPSK: conv57_table(), QAM16: qam16_table()}
    active = [u for u in range(NU) if (users >> u) & 1]

    # front transform
    peaks = [peak(samples[a]) for a in range(NA) if (antennas >> a) & 1]
    s = input_shift(max(peaks) if peaks else 0)
    r_spectrum = []
    for a in range(NA):
        if (antennas >> a) & 1:
            r_spectrum.append(forward_transform(samples[a], s).astype(object))
        else:
            r_spectrum.append(Cx.zeros(N))
    h_positions = Cx(as_object(h.re)[SUBCARRIER_OF_POSITION], as_object(h.im)[SUBCARRIER_OF_POSITION])

    var = [VAR_ONE if u in active else 0 for u in range(NU)]
    vbar_time = {u: Cx.zeros(N, dtype=np.int64) for u in range(NU)}
    vbar_spectrum = {u: Cx.zeros(N) for u in range(NU)}
    sv = [0] * NU
    feedback_users = 0
    released = {}
    iterations = []
    pivots = 0

    for iteration in range(1, max(caps[u] for u in active) + 1):
        running = [u for u in active if u not in released]
        if not running:
            break
        taps = {"iteration": iteration, "var": list(var), "sv": list(sv), "feedback_users": feedback_users,
                "users": {}}

        # frequency pass
        solved = solver_pass(h_positions, var, n0, floor, users, antennas)
        pivots = int(np.sum(solved["clamps"]))
        q0 = [gain(solved["acc"][u]) if u in active else 0 for u in range(NU)]
        rhat = expected_spectrum(h_positions, vbar_spectrum, sv, eh, s, feedback_users, antennas)
        e = residual(r_spectrum, rhat, antennas)
        y = {}
        for u in active:
            y[u] = combine(solved["x"][u], e, solved["r"], s, eh)
        taps.update({"q0": q0, "r": solved["r"], "clamps": solved["clamps"], "pivots": pivots,
                     "x": solved["x"] if record else None, "e": e if record else None})

        # time pass and decode
        decoded = {}
        for u in running:
            sh = inverse_output_shift(peak(y[u]), q0[u])
            z, z_saturated = inverse_transform(y[u], sh)
            zt = bias(z, q0[u], vbar_time[u], sh)
            user_taps = {"mode": modes[u], "y": y[u], "sh": sh, "z": z, "z_saturated": z_saturated, "zt": zt}
            if modes[u] == QAM16:
                mi, mq = qam_metrics(zt, q0[u], sh)
                mi_code = deinterleave(mi, tables[u])
                mq_code = deinterleave(mq, tables[u])
                result = max_log_map_qam(trellis[QAM16], mi_code, mq_code)
                crc_ok = crc_check(result["hard"], q0[u], QAM_MSG_BITS)
                soft, variances = qam_soft_values(result["app"], var[u], q0[u])
                decoded[u] = (soft, variances)
                user_taps.update({
                    "metric_channel": (mi, mq), "metric_code": (mi_code, mq_code), "app": result["app"],
                    "message_app": result["message_app"], "hard": result["hard"], "symbols": result["symbols"],
                    "soft": soft, "soft_variance": variances, "soft_peak": peak(soft),
                })
            else:
                llr_channel = qpsk_llrs(zt, var[u], q0[u], sh)
                llr_code = deinterleave(llr_channel, tables[u])
                result = max_log_map(trellis[QPSK], llr_code)
                crc_ok = crc_check(result["hard"], q0[u])
                components, variances = soft_values(result["extrinsic"])
                decoded[u] = (components, variances)
                user_taps.update({
                    "llr_channel": llr_channel, "llr_code": llr_code, "extrinsic": result["extrinsic"],
                    "app": result["app"], "message_app": result["message_app"], "hard": result["hard"],
                    "soft": components, "soft_variance": variances, "soft_peak": soft_peak(components),
                })
            user_taps.update({"crc_ok": crc_ok, "var_next": user_variance(variances)})
            taps["users"][u] = user_taps
            if crc_ok or iteration == caps[u]:
                released[u] = {"iterations": iteration, "crc_ok": crc_ok, "hard": result["hard"],
                               "release_iteration": iteration, "mode": modes[u]}

        # feedback of the users still iterating
        for u, (soft, variances) in decoded.items():
            if u in released and not gather_released:
                continue
            var[u] = user_variance(variances)
            sv[u] = input_shift(taps["users"][u]["soft_peak"])
            if modes[u] == QAM16:
                vbar_time[u] = gather_qam_soft_symbols(soft, tables[u])
            else:
                vbar_time[u] = gather_soft_symbols(soft, tables[u])
            vbar_spectrum[u] = soft_symbol_transform(vbar_time[u], sv[u]).astype(object)
            feedback_users |= 1 << u
            taps["users"][u]["vbar_time"] = vbar_time[u]
            taps["users"][u]["vbar_spectrum"] = vbar_spectrum[u]
            taps["users"][u]["sv_next"] = sv[u]
        iterations.append(taps)

    return {"s": s, "r_spectrum": r_spectrum, "released": released, "iterations": iterations, "pivots": pivots}
