#!/usr/bin/env python3
# Coherent receiver floating-point reference

import argparse
import csv
import math
import sys
import time

import numpy as np

SYMS = 21
SAMPLES = 2 * SYMS
HIST = 8
TAPS = 9
CENTER = 4
LVL = 32.0
ADC_PER_LEVEL = 16.0
ADC_MAX = 127
TAP_ONE = 1024.0
FIR_SHIFT = 512.0
ACC_FRAC = 4096.0
GAIN_SHIFT = 6
CMA_RADIUS = 13517.0
GRAD_LANES = (2, 7, 12, 17)
D_A = 48
U_WORDS = 8
MU_CMA = 8
MU_DD = 11
FREQ_WORDS = 64
FREQ_PAIRS = 8
FREQ_GAIN = 1.0 / 32.0
FREQ_COHERENCE = 0.1
SLOPE_GAIN = 0.16
BPS_PHASES = 32
BPS_CAP = 511.0
SYMBOL_RATE = 8.4e9
ROLL_OFF = 0.1
LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])


def prbs(taps, count, seed):
    # Fibonacci PRBS b[n] = b[n - taps[0]] xor b[n - taps[1]]
    state = [(seed >> i) & 1 for i in range(7)]
    bits = []
    for _ in range(count):
        bit = state[-taps[0]] ^ state[-taps[1]]
        bits.append(bit)
        state = state[1:] + [bit]
    return np.array(bits, dtype=np.int64)


def gray_level(sign, amp):
    return (1 - 2 * sign) * (1 + 2 * amp)


def rrc_response(freqs, roll_off):
    # Root-raised-cosine amplitude at frequency in units of the symbol rate
    f = np.abs(freqs)
    out = np.zeros_like(f)
    low = (1 - roll_off) / 2
    high = (1 + roll_off) / 2
    out[f <= low] = 1.0
    band = (f > low) & (f < high)
    out[band] = np.sqrt(0.5 * (1 + np.cos(np.pi / roll_off * (f[band] - low))))
    return out


class Channel:
    """DP-16QAM with pilots, pulse shaping, polarization, DGD, phase noise, offset, noise and ADC."""

    def __init__(self, words, esn0_db, rng, dgd_ps=0.0, linewidth=0.0, offset_hz=0.0, pol=True, pilot_lane=None,
                 sampling=None, rotation=0.0):
        self.words = words
        self.rng = rng
        count = words * SYMS
        self.pilot_lane = rng.integers(0, SYMS) if pilot_lane is None else pilot_lane
        self.bits = rng.integers(0, 2, size=(2, count, 4))
        pilots_per_pol = words
        seq = [prbs((6, 7), 2 * pilots_per_pol, 0x55), prbs((3, 7), 2 * pilots_per_pol, 0x2B)]
        self.pilot_bits = np.stack([s.reshape(pilots_per_pol, 2) for s in seq])
        symbols = np.zeros((2, count), dtype=complex)
        for p in range(2):
            b = self.bits[p]
            symbols[p] = gray_level(b[:, 0], b[:, 1]) + 1j * gray_level(b[:, 2], b[:, 3])
            pilot_index = np.arange(words) * SYMS + self.pilot_lane
            pb = self.pilot_bits[p]
            symbols[p, pilot_index] = (3 - 6 * pb[:, 0]) + 1j * (3 - 6 * pb[:, 1])
        self.is_pilot = np.zeros(count, dtype=bool)
        self.is_pilot[np.arange(words) * SYMS + self.pilot_lane] = True
        self.symbols = symbols

        # Shape at two samples per symbol and apply the fibre in the frequency domain
        n = 2 * count
        up = np.zeros((2, n), dtype=complex)
        up[:, ::2] = symbols
        freqs = np.fft.fftfreq(n, d=0.5)
        shaped = np.fft.fft(up, axis=1) * rrc_response(freqs, ROLL_OFF)
        dgd = dgd_ps * 1e-12 * SYMBOL_RATE
        if pol:
            first = random_unitary(rng)
            second = random_unitary(rng)
        else:
            first = np.eye(2, dtype=complex)
            second = np.eye(2, dtype=complex)
        delay = np.exp(-1j * np.pi * freqs * dgd)
        mixed = first @ shaped
        mixed[0] *= delay
        mixed[1] *= np.conj(delay)
        mixed = second @ mixed
        signal = np.fft.ifft(mixed, axis=1)

        # Rotate the polarization about a random Stokes axis at the given rate in rad/s
        if rotation > 0:
            axis = rng.standard_normal(3)
            axis /= np.linalg.norm(axis)
            half = 0.5 * rotation * np.arange(n) / (2 * SYMBOL_RATE)
            c, s = np.cos(half), np.sin(half)
            first_row = (c - 1j * s * axis[0], -1j * s * (axis[1] - 1j * axis[2]))
            second_row = (-1j * s * (axis[1] + 1j * axis[2]), c + 1j * s * axis[0])
            signal = np.stack([first_row[0] * signal[0] + first_row[1] * signal[1],
                               second_row[0] * signal[0] + second_row[1] * signal[1]])

        # Data-symbol energy sets the noise, pilots excluded. The shaped pulse peaks
        # at half the symbol and the matched filter passes half the noise power, so
        # a complex noise variance of N0 / 2 at two samples per symbol gives Es/N0.
        es = np.mean(np.abs(symbols[:, ~self.is_pilot]) ** 2)
        n0 = es / (10 ** (esn0_db / 10))
        noise = (rng.standard_normal((2, n)) + 1j * rng.standard_normal((2, n))) * math.sqrt(n0 / 4)
        received = signal + noise

        # Receiver front end: matched filter, sampling phase, carrier and ADC
        spectrum = np.fft.fft(received, axis=1) * rrc_response(freqs, ROLL_OFF)
        phase_delay = rng.uniform(0, 1) if sampling is None else sampling
        spectrum *= np.exp(-1j * 2 * np.pi * freqs * phase_delay * 0.5)
        filtered = np.fft.ifft(spectrum, axis=1)
        t = np.arange(n) / 2.0
        phase = 2 * np.pi * offset_hz / SYMBOL_RATE * t
        if linewidth > 0:
            steps = rng.standard_normal(n) * math.sqrt(2 * np.pi * linewidth / SYMBOL_RATE * 0.5)
            phase = phase + np.cumsum(steps)
        filtered = filtered * np.exp(1j * phase)
        scaled = filtered * 2 * ADC_PER_LEVEL
        self.samples = np.clip(np.round(scaled.real), -ADC_MAX, ADC_MAX) + 1j * np.clip(
            np.round(scaled.imag), -ADC_MAX, ADC_MAX)


def random_unitary(rng):
    z = rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2))
    q, r = np.linalg.qr(z)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def decide(values):
    # Nearest of -3L, -L, L, 3L per dimension
    def one(v):
        return np.where(v >= 2 * LVL, 3 * LVL, np.where(v >= 0, LVL, np.where(v >= -2 * LVL, -LVL, -3 * LVL)))
    return one(values.real) + 1j * one(values.imag)


class Receiver:
    """The receiver's algorithms in floating point, word by word, with the same word delays and steps."""

    def __init__(self, cma_words):
        self.taps = np.zeros((4, TAPS), dtype=complex)
        self.taps[0, CENTER] = TAP_ONE
        self.taps[3, CENTER] = TAP_ONE
        self.acc = self.taps * ACC_FRAC
        self.pending = {}
        self.window = np.zeros((4, TAPS), dtype=complex)
        self.history = np.zeros((2, HIST), dtype=complex)
        self.cma_words = cma_words
        self.locked = False
        self.freq = 0.0
        self.base = 0.0
        self.freq_sum = 0.0
        self.freq_norm = 0.0
        self.slope_sum = 0.0
        self.last_phase = [0, 0]
        self.freq_pending = {}
        self.fixed_freq = False
        self.locked_gain = None
        self.metrics = []
        self.bps_queue = []
        self.unwrapped = [0, 0]
        self.outputs = []
        self.ideal = None
        self.ideal_map = None

    def filter(self, ext):
        # Equalizer output j uses extended samples 2j + 8 - k
        idx = 2 * np.arange(SYMS)[:, None] + 8 - np.arange(TAPS)[None, :]
        win = ext[:, idx]
        y_x = (win[0] @ self.taps[0] + win[1] @ self.taps[1]) / FIR_SHIFT
        y_y = (win[0] @ self.taps[2] + win[1] @ self.taps[3]) / FIR_SHIFT
        return np.stack([y_x, y_y]), win

    def word(self, w, samples):
        ext = np.concatenate([self.history, samples], axis=1)
        self.history = samples[:, -HIST:]

        # Taps and frequency take their updates at their words
        if w in self.pending:
            self.acc = np.clip(self.acc.real + self.pending[w].real, -8388607, 8388607) + 1j * np.clip(
                self.acc.imag + self.pending.pop(w).imag, -8388607, 8388607)
            self.taps = np.clip(self.acc.real / ACC_FRAC, -2047, 2047) + 1j * np.clip(self.acc.imag / ACC_FRAC, -2047,
                                                                                    2047)
        if w in self.freq_pending and not self.fixed_freq:
            self.freq = float(np.clip(self.freq + self.freq_pending.pop(w), -0.125, 0.125))

        y, win = self.filter(ext)

        # Frequency derotation and the fourth-power detector
        phases = self.base + self.freq * np.arange(SYMS)
        self.base = (self.base + self.freq * SYMS) % 1.0
        z = y * np.exp(-2j * np.pi * phases)
        pairs = np.arange(1, 2 * FREQ_PAIRS, 2)[:FREQ_PAIRS]
        prod = z[:, pairs + 1] * np.conj(z[:, pairs])
        self.freq_sum += np.sum(prod ** 4)
        self.freq_norm += np.sum(np.abs(prod) ** 4)
        if w % FREQ_WORDS == FREQ_WORDS - 1:
            # Hold the loop while the detector sum is too weak to trust
            if abs(self.freq_sum) >= FREQ_COHERENCE * self.freq_norm:
                error = np.angle(self.freq_sum) / 4 / (2 * np.pi)
                slope = self.slope_sum / (2 * FREQ_WORDS) / 128 / SYMS
                gain = self.locked_gain if self.locked and self.locked_gain is not None else FREQ_GAIN
                self.freq_pending[w + 1 + FREQ_WORDS] = gain * error + SLOPE_GAIN * slope
            self.freq_sum = 0.0
            self.freq_norm = 0.0
            self.slope_sum = 0.0

        # Phase search over the word and its neighbours
        test = (np.arange(BPS_PHASES) - 16) * np.pi / 64
        rotated = z[:, None, :] * np.exp(-1j * test)[None, :, None]
        dist = np.minimum((rotated.real - decide(rotated).real) ** 2, BPS_CAP) + np.minimum(
            (rotated.imag - decide(rotated).imag) ** 2, BPS_CAP)
        self.bps_queue.append((w, y, z, win, phases))
        self.metrics.append(dist.sum(axis=2))
        if len(self.metrics) > 3:
            self.metrics.pop(0)
        if len(self.bps_queue) < 2:
            return
        w0, y0, z0, win0, ph0 = self.bps_queue.pop(0)
        total = sum(self.metrics[-3:]) if len(self.metrics) >= 3 else sum(self.metrics)
        result = []
        if self.ideal is not None and w0 >= self.cma_words and self.ideal_map is None:
            self.ideal_map = align_outputs(self.ideal, self.outputs[-400:])
        for p in range(2):
            b = int(np.argmin(total[p]))
            index = b - 16
            prev = self.unwrapped[p]
            src, shift = self.ideal_map[p] if self.ideal_map is not None else (0, 0)
            if self.ideal_map is not None and 0 <= w0 * SYMS + shift and (w0 + 2) * SYMS + shift <= len(
                    self.ideal.symbols[src]):
                # Take the phase of words w-1, w and w+1 from their sent symbols instead of the search
                sent = self.ideal.symbols[src]
                here = w0 * SYMS + shift
                self.ideal_corr[p].append(np.sum(z0[p] * np.conj(sent[here:here + SYMS])))
                if len(self.ideal_corr[p]) > 2:
                    self.ideal_corr[p].pop(0)
                ahead = self.bps_queue[0][2][p]
                corr_next = np.sum(ahead * np.conj(sent[here + SYMS:here + 2 * SYMS]))
                angle = np.angle(sum(self.ideal_corr[p]) + corr_next) * 128 / (2 * np.pi)
                best = angle + 128 * round((prev - angle) / 128)
            else:
                candidates = [index + 32 * m for m in range(-8, 9)]
                best = min(candidates, key=lambda c: (abs(c - prev), c))
            self.unwrapped[p] = best
            result.append(best)
        u = np.array(result)
        r = z0 * np.exp(-2j * np.pi * u[:, None] / 128)

        # Phase slope from per-word differences, after the CMA words only
        for p in range(2):
            step = (u[p] - self.last_phase[p] + 64) % 128 - 64
            self.last_phase[p] = u[p]
            if self.locked:
                self.slope_sum += step
        self.release(w0, y0, r, win0, ph0, u)

    def release(self, w, y, r, win, phases, u):
        # Change to decision-directed errors after the CMA words
        self.locked = w >= self.cma_words
        self.outputs.append((w, r.copy(), self.locked))

        # Errors of the gradient lanes
        lanes = np.array(GRAD_LANES)
        if not self.locked:
            yy = y[:, lanes]
            e = yy * (CMA_RADIUS - np.abs(yy) ** 2) / 4096.0
            mu = MU_CMA
        else:
            rr = r[:, lanes]
            theta = phases[lanes][None, :] + u[:, None] / 128
            e = (decide(rr) - rr) * np.exp(2j * np.pi * theta)
            mu = MU_DD
        e = np.clip(e.real, -2047, 2047) + 1j * np.clip(e.imag, -2047, 2047)
        grad = np.zeros((4, TAPS), dtype=complex)
        for f in range(4):
            out_pol, in_pol = f // 2, f % 2
            x = win[in_pol][lanes]
            grad[f] = np.sum(e[out_pol][:, None] * np.conj(x), axis=0)
        self.window += grad * 2.0 ** (GAIN_SHIFT - mu)
        if w % U_WORDS == 0:
            self.pending[w + D_A] = self.window
            self.window = np.zeros((4, TAPS), dtype=complex)


def align_outputs(chan, outputs):
    # Sent polarization and symbol shift of each output, by the rings of the decided points
    start = outputs[0][0] * SYMS
    out = np.concatenate([s for _, s, _ in outputs], axis=1)
    length = out.shape[1]
    sent = chan.symbols * LVL
    found = []
    for p in range(2):
        best = None
        for src in range(2):
            for shift in range(-2 * SYMS, 2 * SYMS + 1):
                lo = start + shift
                if lo < 0 or lo + length > sent.shape[1]:
                    continue
                agree = np.mean(ring(out[p]) == ring(sent[src, lo:lo + length]))
                if best is None or agree > best[0]:
                    best = (agree, src, shift)
        found.append((best[1], best[2]))
    return found


def run_point(esn0_db, words, seed, channel_args, cma_words, skip_words, fixed_freq=False, locked_gain=None,
              ideal_phase=False):
    rng = np.random.default_rng(seed)
    chan = Channel(words, esn0_db, rng, **channel_args)
    rx = Receiver(cma_words)
    rx.locked_gain = locked_gain
    if ideal_phase:
        rx.ideal = chan
        rx.ideal_corr = [[], []]
    if fixed_freq:
        rx.freq = channel_args.get("offset_hz", 0.0) / SYMBOL_RATE
        rx.fixed_freq = True
    samples = chan.samples.reshape(2, words, SAMPLES)
    for w in range(words):
        rx.word(w, samples[:, w, :])
    return count_errors(chan, rx, skip_words)


def ring(values):
    # Ring of the decided point (2, 10 or 18 in units of L squared), unchanged by quarter turns
    return np.round(np.abs(decide(values)) ** 2 / LVL ** 2)


def count_errors(chan, rx, skip_words):
    """Bit errors of the data symbols after the CMA words.

    Each output is aligned with the sent polarization and symbol offset that give
    the most agreeing rings. Like the pilot unit, the pilots on both sides of each
    region of 20 data symbols set its quarter turn, and a region whose pilots
    disagree is erased and not counted.
    """
    locked = [(w, s) for w, s, lock in rx.outputs if lock]
    if len(locked) < skip_words + 50:
        return None
    locked = locked[skip_words:]
    out = np.concatenate([s for _, s in locked], axis=1)
    start = locked[0][0] * SYMS
    sent = chan.symbols * LVL
    length = out.shape[1]
    probe = min(length, 4000)
    errors = 0
    bits = 0
    erased = [0]
    for p in range(2):
        best = None
        for src in range(2):
            for shift in range(-2 * SYMS, 2 * SYMS + 1):
                lo = start + shift
                if lo < 0 or lo + length > sent.shape[1]:
                    continue
                agree = np.mean(ring(out[p, :probe]) == ring(sent[src, lo:lo + probe]))
                if best is None or agree > best[0]:
                    best = (agree, src, lo)
        _, src, lo = best
        first_word = -(-lo // SYMS)
        last_word = (lo + length) // SYMS
        turns = {}
        for k in range(first_word, last_word):
            at = k * SYMS + chan.pilot_lane - lo
            if 0 <= at < length:
                pilot = sent[src, k * SYMS + chan.pilot_lane]
                turns[k] = int(np.argmin([abs(out[p, at] * (1j ** q) - pilot) for q in range(4)]))

        # A region between two pilots counts only when both pilots agree, else it is erased
        for k in range(first_word, last_word):
            if k not in turns or k + 1 not in turns:
                continue
            if turns[k] != turns[k + 1]:
                erased[0] += 1
                continue
            lo_sym = k * SYMS + chan.pilot_lane + 1
            hi_sym = lo_sym + SYMS - 1
            region = out[p, lo_sym - lo:hi_sym - lo] * (1j ** turns[k])
            dec = decide(region) / LVL
            ref = sent[src, lo_sym:hi_sym] / LVL
            for part in (np.real, np.imag):
                a, b = part(dec), part(ref)
                errors += int(np.sum(np.sign(a) != np.sign(b)) + np.sum((np.abs(a) > 2) != (np.abs(b) > 2)))
            bits += 4 * (SYMS - 1)
    return errors, bits


def theory_ber(esn0_db):
    # Gray 16QAM on AWGN, closed form: (3 Q(a) + 2 Q(3a) - Q(5a)) / 4 with a = sqrt(Es/N0 / 5)
    esn0 = 10 ** (esn0_db / 10)
    a = math.sqrt(esn0 / 5)

    def q(x):
        return 0.5 * math.erfc(x / math.sqrt(2))

    return (3 * q(a) + 2 * q(3 * a) - q(5 * a)) / 4


def interpolate(points, target):
    # Es/N0 at which the measured BER crosses the target, on a log scale
    points = sorted(points)
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= target >= y1 and y0 > 0 and y1 > 0:
            t = (math.log10(y0) - math.log10(target)) / (math.log10(y0) - math.log10(y1))
            return x0 + t * (x1 - x0)
    return None


def theory_esn0(target):
    lo, hi = 0.0, 30.0
    for _ in range(60):
        mid = (lo + hi) / 2
        if theory_ber(mid) > target:
            lo = mid
        else:
            hi = mid
    return (lo + hi) / 2


CHANNELS = {
    "awgn": dict(dgd_ps=0.0, linewidth=0.0, offset_hz=0.0, pol=False),
    "reference": dict(dgd_ps=30.0, linewidth=200e3, offset_hz=200e6, pol=True),
}


def set_steps(mu_cma, mu_dd):
    # Step exponents of the CMA and DD words
    global MU_CMA, MU_DD
    MU_CMA = mu_cma
    MU_DD = mu_dd


def main():
    parser = argparse.ArgumentParser(description="Coherent receiver floating-point accuracy")
    parser.add_argument("--channel", choices=sorted(CHANNELS), default="awgn")
    parser.add_argument("--esn0", type=float, nargs="+", default=[12.0, 13.0, 14.0, 15.0])
    parser.add_argument("--words", type=int, default=12000)
    parser.add_argument("--cma-words", type=int, default=4000)
    parser.add_argument("--skip-words", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mu-cma", type=int, default=MU_CMA, help="CMA step exponent m")
    parser.add_argument("--mu-dd", type=int, default=MU_DD, help="DD step exponent m")
    parser.add_argument("--locked-freq-gain", type=float,
                        help="detector gain of the frequency loop after the CMA words (default as before)")
    parser.add_argument("--fixed-freq", action="store_true",
                        help="hold the frequency at the channel's offset instead of running the loop")
    parser.add_argument("--dgd-ps", type=float, help="override the channel's DGD")
    parser.add_argument("--linewidth", type=float, help="override the channel's combined linewidth in Hz")
    parser.add_argument("--offset-hz", type=float, help="override the channel's frequency offset")
    parser.add_argument("--rotation", type=float, help="polarization rotation of the Stokes vector in rad/s")
    parser.add_argument("--ideal-phase", action="store_true",
                        help="after the CMA words, derotate each word by the phase of its sent symbols and its neighbours' "
                        "instead of the phase search's")
    parser.add_argument("--csv")
    parser.add_argument("--check", action="store_true",
                        help="check each point against theory (at most 1 dB worse, 0.3 dB better) and exit 1 on a miss")
    args = parser.parse_args()

    set_steps(args.mu_cma, args.mu_dd)
    channel = dict(CHANNELS[args.channel])
    for name in ("dgd_ps", "linewidth", "offset_hz", "rotation"):
        if getattr(args, name) is not None:
            channel[name] = getattr(args, name)

    rows = []
    for esn0 in args.esn0:
        start = time.time()
        result = run_point(esn0, args.words, args.seed, channel, args.cma_words, args.skip_words, args.fixed_freq,
                           args.locked_freq_gain, args.ideal_phase)
        if result is None:
            print(f"crx_float: {args.channel} Es/N0 {esn0:.2f} dB: never locked")
            rows.append((esn0, None, 0, theory_ber(esn0)))
            continue
        errors, bits = result
        ber = errors / bits
        rows.append((esn0, ber, bits, theory_ber(esn0)))
        print(f"crx_float: {args.channel} Es/N0 {esn0:.2f} dB: BER {ber:.3e} over {bits} bits, "
              f"theory {theory_ber(esn0):.3e} ({time.time() - start:.1f} s)")
        sys.stdout.flush()

    measured = [(e, b) for e, b, _, _ in rows if b]
    crossing = interpolate(measured, 1e-2)
    ideal = theory_esn0(1e-2)
    if crossing is not None:
        print(f"crx_float: Es/N0 at BER 1e-2: {crossing:.2f} dB, theory {ideal:.2f} dB, penalty {crossing - ideal:.2f} dB")
    else:
        print(f"crx_float: BER 1e-2 not bracketed by the points; theory {ideal:.2f} dB")

    if args.csv:
        with open(args.csv, "w", newline="") as handle:
            writer = csv.writer(handle)
            writer.writerow(["channel", "esn0_db", "ber", "bits", "theory_ber"])
            for esn0, ber, bits, theory in rows:
                writer.writerow([args.channel, esn0, "" if ber is None else ber, bits, theory])

    if args.check:
        # The measured BER must lie between theory at Es/N0 + 0.3 dB and theory
        # at Es/N0 - 1 dB: better would mean a noise calibration fault, worse a
        # receiver fault. The count must hold at least 200 errors.
        failed = False
        for esn0, ber, bits, theory in rows:
            if ber is None or ber * bits < 200:
                print(f"crx_float: check failed at {esn0} dB: too few errors to measure")
                failed = True
                continue
            low = theory_ber(esn0 + 0.3)
            high = theory_ber(esn0 - 1.0)
            if not low <= ber <= high:
                print(f"crx_float: check failed at {esn0} dB: BER {ber:.3e} outside {low:.3e}..{high:.3e}")
                failed = True
        print("crx_float: check " + ("FAILED" if failed else "passed"))
        return 1 if failed else 0
    return 0


if __name__ == "__main__":
    sys.exit(main())
