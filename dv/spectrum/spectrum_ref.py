"""Spectrum reference: test signals and the bin powers of the specification"""

import math
from fractions import Fraction

import numpy as np

WORD_BITS = 24
WORD_SCALE = 1 << WORD_BITS
DECIM_GAIN = 32.0
CODE_MAX = 4095
WINDOW_OFFSET = 512
LSB_DB = 10.0 * math.log10(2.0) / 256.0
TOLERANCE_DB = 0.25
TOLERANCE_LSB = TOLERANCE_DB / LSB_DB


def parse_fraction(text):
    # Accept 0.375, 24/64 or 3073/8192
    return Fraction(text) if "/" in text else Fraction(text).limit_denominator(1 << 20)


def word_of(frequency):
    # Frequency word of a fraction of the output rate, rounded to nearest
    return int(math.floor(float(frequency) * WORD_SCALE + 0.5)) % WORD_SCALE


def grid_word(frequency, block, offset=0):
    # Word of the grid bin floor(f * N) + offset of an N-sample block
    index = math.floor(Fraction(frequency) * block) + offset
    return (index * WORD_SCALE // block) % WORD_SCALE


def word_db(word):
    return word * LSB_DB


def hann_per_cycle(block, ratio):
    # Window value of the decimated sample each input cycle belongs to
    n = np.arange(block * ratio) // ratio
    return np.sin(np.pi * n / block) ** 2


def reference_power(codes, ratio, block, window, words, remove_mean=True):
    """P_ref of every word over one block of N x R calibrated input samples

    The block mean is removed first: the decimator removes the supply level, and
    a constant has no component in the passband. For a word on the block's own
    grid this changes nothing.
    """
    codes = np.asarray(codes, dtype=np.float64)
    if codes.size != block * ratio:
        raise ValueError(f"expected {block * ratio} samples, got {codes.size}")
    signal = codes - codes.mean() if remove_mean else codes
    if window:
        signal = signal * hann_per_cycle(block, ratio)
    spectrum = None
    powers = np.empty(len(words))
    m = np.arange(block * ratio, dtype=np.float64)
    for i, word in enumerate(words):
        if (word * block) % WORD_SCALE == 0:
            # On the grid: bin k of an N-point block is line k of the N x R transform
            if spectrum is None:
                spectrum = np.fft.fft(signal)
            value = spectrum[(word * block) // WORD_SCALE]
        else:
            phase = (2.0 * np.pi * word / (ratio * WORD_SCALE)) * m
            value = np.sum(signal * np.exp(-1j * phase))
        powers[i] = abs(DECIM_GAIN / ratio * value) ** 2
    return powers


def reference_word(power, block, window):
    # Unrounded power word of P_ref
    if power <= 0.0:
        return -32768.0
    return 256.0 * math.log2(power / (block * block)) + (WINDOW_OFFSET if window else 0)


def wide_reference_word(codes, ratio, block, low=0.0, high=0.5):
    """Wideband word expected for a block: the input's power between low and high
    of the output rate, times the decimator gain squared"""
    codes = np.asarray(codes, dtype=np.float64)
    count = codes.size
    spectrum = np.fft.rfft(codes - codes.mean()) / count
    freqs = np.arange(spectrum.size) * ratio / count
    band = (freqs >= low) & (freqs <= high)
    power = 2.0 * np.sum(np.abs(spectrum[band]) ** 2)
    energy = DECIM_GAIN * DECIM_GAIN * power * block
    return 256.0 * math.log2(energy / block) if energy > 0 else -32768.0


class Component:
    """One periodic part of a site's input, in fractions of the output rate"""

    def __init__(self, kind, args):
        self.kind = kind
        self.args = args

    def period(self, ratio):
        # Input cycles after which the component repeats exactly
        if self.kind in ("tone", "square"):
            cycles = Fraction(self.args["frequency"]) / ratio
            return cycles.denominator
        if self.kind in ("noise", "chirp"):
            return 64 * ratio * self.args.get("repeat", 1)
        raise ValueError(self.kind)

    def render(self, ratio, length, rng):
        m = np.arange(length, dtype=np.int64)
        if self.kind == "tone":
            cycles = Fraction(self.args["frequency"]) / ratio
            turns = (cycles.numerator * m) % cycles.denominator
            return self.args["amplitude"] * np.cos(
                2.0 * np.pi * turns / cycles.denominator + self.args["phase"])
        if self.kind == "square":
            cycles = Fraction(self.args["frequency"]) / ratio
            turns = (cycles.numerator * m) % cycles.denominator
            high = 2 * turns < cycles.denominator
            return np.where(high, self.args["amplitude"], -self.args["amplitude"])
        if self.kind == "noise":
            # Lines on the 1/(64 x repeat) grid of the output rate with random phases
            lines = 64 * self.args.get("repeat", 1)
            first = max(1, math.ceil(self.args["low"] * lines))
            last = math.floor(self.args["high"] * lines)
            out = np.zeros(length)
            period = lines * ratio
            for k in range(first, last + 1):
                turns = (k * m) % period
                out += np.cos(2.0 * np.pi * turns / period + rng.uniform(0, 2 * np.pi))
            rms = math.sqrt((last - first + 1) / 2.0)
            return out * self.args["rms"] / rms
        if self.kind == "chirp":
            # Linear sweep from low to high once per table, wrapping back to low
            period = 64 * ratio * self.args.get("repeat", 1)
            low = float(self.args["low"]) / ratio
            high = float(self.args["high"]) / ratio
            t = (m % period).astype(np.float64)
            turns = low * t + (high - low) * t * t / (2.0 * period)
            return self.args["amplitude"] * np.cos(2.0 * np.pi * turns)
        raise ValueError(self.kind)


def render_site(components, ratio, dc, seed, limit=1 << 21):
    """Codes of one site over one period of all its components"""
    length = 64 * ratio
    for part in components:
        length = math.lcm(length, part.period(ratio))
    if length > limit:
        raise ValueError(f"period of {length} cycles at R = {ratio} is too long")
    rng = np.random.default_rng(seed)
    ideal = np.full(length, float(dc))
    for part in components:
        ideal += part.render(ratio, length, rng)
    codes = np.clip(np.floor(ideal + 0.5), 0, CODE_MAX).astype(np.uint16)
    return codes, ideal
