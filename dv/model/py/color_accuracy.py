#!/usr/bin/env python3
"""Double-precision evaluation of the colour chain of a color_accuracy dump.

Usage: color_accuracy.py DIR   (reads DIR/color_accuracy.txt)

The chain is the PQ EOTF, RGB to LMS, PQ, ICtCp, tone map with colour
correction, the inverse path and the OETF, with the dumped matrices and
curve tables. Curves are interpolated in double precision and nothing is
rounded before the final 10-bit code, so the figures measure the block's own
rounding. Passes when 99.9 % of the codes are within one code and 99.99 %
within two, over at least 100,000 codes.

A second evaluation replaces the tables by the functions they sample (SMPTE
ST 2084 and the tone roll-off); its figures are printed for information.
"""

import os
import sys

import numpy as np

TARGET_ONE = 99.9
TARGET_TWO = 99.99
MIN_CODES = 100000


def half_to_float(bits):
    return np.array(bits, dtype=np.uint16).view(np.float16).astype(np.float64)


class Curve:
    def __init__(self, size):
        self.size = size
        self.lns = [None, None, None]
        self.entries = [None, None, None]

    def bases(self, channel):
        counts = 2 ** np.array(self.lns[channel], dtype=np.int64)
        return np.concatenate(([0], np.cumsum(counts)))[:16], counts

    def values(self, channel, half):
        raw = self.entries[channel]
        return half_to_float(raw) if half else raw.astype(np.float64)

    def interpolate(self, channel, position, valid, interp, half):
        """Entry value at a real-valued index, the last valid entry holding."""
        intervals = self.size - 1
        last = intervals if valid == 0 or valid - 1 > intervals else valid - 1
        index = np.floor(position).astype(np.int64)
        fraction = position - index if interp else np.zeros_like(position)
        table = self.values(channel, half)
        first = table[np.minimum(index, last)]
        second = table[np.minimum(index + 1, last)]
        return first + (second - first) * fraction

    def code_position(self, channel, magnitude):
        """Real index of a code address; magnitude is a fraction of the full scale."""
        base, counts = self.bases(channel)
        scaled = np.clip(magnitude, 0.0, 1.0) * 16.0
        segment = np.minimum(np.floor(scaled).astype(np.int64), 15)
        position = base[segment] + (scaled - segment) * counts[segment]
        return np.where(magnitude >= 1.0, float(self.size - 1), position)

    def light_position(self, channel, light):
        """Real index of a light address; light is the normalized value m F / 2^32."""
        base, counts = self.bases(channel)
        with np.errstate(divide="ignore"):
            octave = np.floor(np.log2(np.maximum(light, 2.0 ** -40)))
        segment = np.clip(octave + 16, 0, 15).astype(np.int64)
        low = light < 2.0 ** -15
        part = np.where(low, light / 2.0 ** -15, light / 2.0 ** octave - 1.0)
        position = base[segment] + part * counts[segment]
        position = np.where(low, part * counts[0], position)
        return np.where(light >= 1.0, float(self.size - 1), position)


def lookup_code(curve, channel, value, mirror, valid, interp, half):
    negative = value < 0
    magnitude = np.where(negative, -value if mirror else 0.0, value)
    if isinstance(curve, IdealCurve):
        result = curve.function(np.minimum(magnitude, 1.0))
    else:
        result = curve.interpolate(channel, curve.code_position(channel, magnitude), valid, interp, half)
    return np.where(negative & mirror, -result, result)


def lookup_light(curve, channel, value, norm, mirror, interp, half):
    negative = value < 0
    magnitude = np.where(negative, -value if mirror else 0.0, value)
    light = magnitude * (norm / 2.0 ** 32)
    if isinstance(curve, IdealCurve):
        result = curve.function(np.minimum(light, 1.0))
    else:
        result = curve.interpolate(channel, curve.light_position(channel, light), 0, interp, half)
    return np.where(negative & mirror, -result, result)


def apply_matrix(coefficients, inputs, offset_scale):
    """Rows of S5.16 coefficients on three inputs; the offset is C3 / offset_scale."""
    c = np.array(coefficients, dtype=np.float64).reshape(3, 4)
    return [c[i, 0] / 65536 * inputs[0] + c[i, 1] / 65536 * inputs[1] + c[i, 2] / 65536 * inputs[2]
            + c[i, 3] / offset_scale for i in range(3)]


def tone_map(cfg, curves, lp):
    """lp is [Cp, I, Ct] as fractions of 1.0 in the PQ domain."""
    interp, valid, mode = cfg["tone"]
    t = np.clip(lp[1], 0.0, 1.0 - 2.0 ** -24)
    tone = lookup_code(curves["tone"], 1, lp[1], False, valid, interp, False) / 65536.0
    tone = np.maximum(tone, 0.0)
    lower, upper = np.minimum(t, tone), np.maximum(t, tone)
    with np.errstate(divide="ignore", invalid="ignore"):
        if mode == 0:
            ratio = np.where(upper == 0, 1.0, lower / upper)
        elif mode == 1:
            ratio = np.where(upper == 0, 1.0, tone / upper)
        elif mode == 2:
            ratio = np.where(t == 0, np.where(tone == 0, 1.0, 131071 / 65536),
                             np.minimum(tone / np.where(t == 0, 1.0, t), 131071 / 65536))
        else:
            ratio = np.ones_like(t)
    factors = []
    for w0, w1, threshold in cfg["weights"]:
        factors.append(w0 / 256 * ratio + w1 / 256 * np.maximum(ratio - threshold / 256, 0.0))
    lt_end, mt_start, mt_end, ht_start = cfg["regions"]
    x = t * 2.0 ** 14
    with np.errstate(divide="ignore", invalid="ignore"):
        low_blend = factors[0] + (factors[1] - factors[0]) * (x - lt_end) / max(mt_start - lt_end, 1)
        high_blend = factors[1] + (factors[2] - factors[1]) * (x - mt_end) / max(ht_start - mt_end, 1)
    gain = np.select([x <= lt_end, x < mt_start, x <= mt_end, x < ht_start],
                     [factors[0], low_blend, factors[1], high_blend], factors[2])
    return [lp[0] * gain, tone, lp[2] * gain]


def evaluate(cfg, curves, words):
    """Reference 10-bit codes of the input words."""
    channels = [(words >> 20) & 0x3FF, (words >> 10) & 0x3FF, words & 0x3FF]
    codes = [((c << 6) | (c >> 4)).astype(np.float64) for c in channels]

    eotf_interp, eotf_mirror, eotf_valid = cfg["eotf"]
    linear = [lookup_code(curves["eotf"], c, codes[c] / 65536.0, eotf_mirror, eotf_valid,
                          eotf_interp, True) for c in range(3)]
    lms = apply_matrix(cfg["matrix fitp_csc0"], linear, 65536.0)
    fitp_interp, fitp_mirror, fitp_norm = cfg["fitp"]
    lp = [lookup_light(curves["fitp"], c, lms[c], fitp_norm, fitp_mirror, fitp_interp, False)
          / 65536.0 for c in range(3)]
    itp = apply_matrix(cfg["matrix fitp_csc1"], lp, 2.0 ** 24)
    itp = tone_map(cfg, curves, itp)
    lp = apply_matrix(cfg["matrix bitp_csc0"], itp, 2.0 ** 24)
    bitp_interp, bitp_mirror = cfg["bitp"]
    lms = [lookup_code(curves["bitp"], c, lp[c], bitp_mirror, 0, bitp_interp, True) for c in range(3)]
    rgb = apply_matrix(cfg["matrix bitp_csc1"], lms, 65536.0)

    oetf_interp, oetf_mirror, oetf_norm, noise = cfg["oetf"]
    results = []
    for c in range(3):
        value = np.where(np.abs(rgb[c]) < noise * 2.0 ** -13, 0.0, rgb[c])
        code16 = lookup_light(curves["oetf"], c, value, oetf_norm, oetf_mirror, oetf_interp, False)
        code16 = np.clip(code16, 0.0, 65535.0)
        results.append(np.rint(code16 * 1023.0 / 65535.0).astype(np.int64))
    return results


PQ_M1 = 2610 / 16384
PQ_M2 = 2523 / 4096 * 128
PQ_C1 = 3424 / 4096
PQ_C2 = 2413 / 4096 * 32
PQ_C3 = 2392 / 4096 * 32


def pq_eotf(signal):
    power = np.power(np.clip(signal, 0.0, None), 1.0 / PQ_M2)
    return np.power(np.maximum(power - PQ_C1, 0.0) / (PQ_C2 - PQ_C3 * power), 1.0 / PQ_M1)


def pq_inverse(light):
    power = np.power(np.clip(light, 0.0, None), PQ_M1)
    return np.power((PQ_C1 + PQ_C2 * power) / (1.0 + PQ_C3 * power), PQ_M2)


def roll_off(x, source_peak, target_peak):
    knee = max(1.5 * target_peak - 0.5 * source_peak, 0.1)
    span = source_peak - knee
    s = np.clip((x - knee) / span, 0.0, 1.0)
    curve = ((2 * s ** 3 - 3 * s ** 2 + 1) * knee + (s ** 3 - 2 * s ** 2 + s) * span
             + (-2 * s ** 3 + 3 * s ** 2) * target_peak)
    return np.where(x <= knee, x, np.where(x >= source_peak, target_peak, curve))


class IdealCurve:
    """The function a curve samples, in the units of its entries."""

    def __init__(self, function):
        self.function = function


def ideal_curves(cfg):
    source_peak, target_peak = cfg["ideal_tone"]
    unorm = 65535.0
    return {
        "eotf": IdealCurve(lambda t: pq_eotf(t) * 125.0),
        "fitp": IdealCurve(lambda u: np.clip(pq_inverse(u), 0.0, 1.0) * unorm),
        "tone": IdealCurve(lambda t: np.clip(roll_off(t, source_peak, target_peak), 0.0, 1.0) * unorm),
        "bitp": IdealCurve(lambda t: pq_eotf(t) * 125.0),
        "oetf": IdealCurve(lambda u: np.clip(pq_inverse(u), 0.0, 1.0) * unorm),
    }


def read_dump(path):
    cfg = {"weights": []}
    curves = {}
    pixels = []
    with open(path) as f:
        for line in f:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            key = words[0]
            if key == "pixel":
                pixels.append([int(w, 16) for w in words[1:4]])
            elif key == "weights":
                cfg["weights"].append(tuple(int(w) for w in words[2:5]))
            elif key == "ideal_tone":
                cfg[key] = tuple(float(w) for w in words[1:3])
            elif key == "matrix":
                cfg["matrix " + words[1]] = [int(w) for w in words[2:]]
            elif key in ("layout", "entries"):
                name, channel = words[1], int(words[2])
                size = 1025 if name == "tone" else 513
                curve = curves.setdefault(name, Curve(size))
                if key == "layout":
                    curve.lns[channel] = [int(w) for w in words[3:]]
                else:
                    curve.entries[channel] = np.array([int(w, 16) for w in words[3:]], dtype=np.int64)
            else:
                cfg[key] = tuple(int(w) for w in words[1:])
    return cfg, curves, np.array(pixels, dtype=np.int64)


def figures(label, seen, expected):
    difference = np.abs(np.concatenate(seen) - np.concatenate(expected))
    total = difference.size
    one = 100.0 * np.count_nonzero(difference <= 1) / total
    two = 100.0 * np.count_nonzero(difference <= 2) / total
    return total, one, two, int(difference.max())


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    path = os.path.join(sys.argv[1], "color_accuracy.txt")
    if not os.path.isfile(path):
        print("ERROR color_accuracy: no dump at %s" % path)
        return 1
    cfg, curves, pixels = read_dump(path)
    expected = evaluate(cfg, curves, pixels[:, 0])
    block = [(pixels[:, 1] >> shift) & 0x3FF for shift in (20, 10, 0)]
    model = [(pixels[:, 2] >> shift) & 0x3FF for shift in (20, 10, 0)]

    total, one, two, worst = figures("block", block, expected)
    model_total, model_one, model_two, model_worst = figures("model", model, expected)
    print("RESULT color_codes_compared %d" % total)
    print("RESULT color_within_1_code_pct %.4f" % one)
    print("RESULT color_within_2_codes_pct %.4f" % two)
    print("RESULT color_max_code_error %d" % worst)
    print("reference model against NumPy: %.4f %% within one code, %.4f %% within two, worst %d"
          % (model_one, model_two, model_worst))
    if "ideal_tone" in cfg:
        ideal = evaluate(cfg, ideal_curves(cfg), pixels[:, 0])
        _, ideal_one, ideal_two, ideal_worst = figures("ideal", block, ideal)
        print("RESULT color_ideal_within_1_code_pct %.4f" % ideal_one)
        print("RESULT color_ideal_within_2_codes_pct %.4f" % ideal_two)
        print("against the sampled functions instead of the tables (information): worst %d" % ideal_worst)

    # the worst few, for a failure case
    difference = np.abs(np.stack(block) - np.stack(expected)).max(axis=0)
    for index in np.argsort(-difference)[:5]:
        if difference[index] > 1:
            print("input %08x block %08x model %08x numpy %d %d %d" % (
                pixels[index, 0], pixels[index, 1], pixels[index, 2],
                expected[0][index], expected[1][index], expected[2][index]))

    failed = False
    if total < MIN_CODES:
        print("ERROR color_accuracy: %d codes, at least %d needed" % (total, MIN_CODES))
        failed = True
    if one < TARGET_ONE or two < TARGET_TWO:
        print("ERROR color_accuracy: below the target of %.1f %% within one code and %.2f %% within two"
              % (TARGET_ONE, TARGET_TWO))
        failed = True
    print("color_accuracy: %s" % ("FAIL" if failed else "PASS"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
