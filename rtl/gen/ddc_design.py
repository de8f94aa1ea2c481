#!/usr/bin/env python3
"""Solve the mth_ddc filter, print its response for both mixers and write
rtl/mth_ddc_pkg.sv."""
import cmath
import itertools
import math
import sys
from dataclasses import dataclass

SAMPLE_W = 14
CHIP_W = 16
CHIP_SAMPLES = 8
FS_HZ = 480e6

# the only half-band short enough to leave a chip-matched dump
HALF_BAND = [1, 2, 1]

OUT_SHIFT = 3
SQRT3_FRAC = 9
SQRT3_DIGITS = 4


@dataclass
class Mixer:
    name: str
    period: int
    lo_i: list
    lo_q: list
    sqrt3: bool


def make_mixers():
    # fs/6: 2cos(pi n/3) and -2sin(pi n/3)/sqrt(3), the sqrt(3) restored at the output
    sixth = Mixer("FS6", 6,
                  [round(2 * math.cos(math.pi * n / 3)) for n in range(6)],
                  [round(-2 * math.sin(math.pi * n / 3) / math.sqrt(3)) for n in range(6)],
                  True)
    # fs/4: 2cos(pi n/2) and -2sin(pi n/2), both rails at one gain
    quarter = Mixer("FS4", 4,
                    [round(2 * math.cos(math.pi * n / 2)) for n in range(4)],
                    [round(-2 * math.sin(math.pi * n / 2)) for n in range(4)],
                    False)
    for mixer in (sixth, quarter):
        scale = math.sqrt(3) if mixer.sqrt3 else 1
        for n in range(mixer.period):
            angle = 2 * math.pi * n / mixer.period
            assert abs(mixer.lo_i[n] - 2 * math.cos(angle)) < 1e-9
            assert abs(mixer.lo_q[n] * scale + 2 * math.sin(angle)) < 1e-9
    return [sixth, quarter]


def divide(numerator, denominator):
    """Exact long division of integer polynomials, lowest power first."""
    remainder = list(numerator)
    quotient = []
    for position in range(len(numerator) - len(denominator) + 1):
        digit, left = divmod(remainder[position], denominator[0])
        assert left == 0
        quotient.append(digit)
        for tap, value in enumerate(denominator):
            remainder[position + tap] -= digit * value
    assert not any(remainder)
    return quotient


def solve_kernel():
    """Symmetric kernel of one chip, constant when folded modulo 6, with a
    double zero at z = -1 so that it factors into the half-band."""
    # g = [a, k - a, k, k, k, k, k - a, a]; g'(-1) = 0 gives a = k / 4
    k = 4
    a = k // 4
    kernel = [a, k - a, k, k, k, k, k - a, a]
    inner = divide(kernel, HALF_BAND)
    pad = (CHIP_SAMPLES - len(inner)) // 2
    weights = [0] * pad + inner + [0] * (CHIP_SAMPLES - len(inner) - pad)
    return kernel, weights


def kernel_of(weights):
    """Input-sample kernel of the dump over centred half-band outputs."""
    kernel = [0] * CHIP_SAMPLES
    for position, weight in enumerate(weights):
        for tap, value in enumerate(HALF_BAND):
            index = position + tap - 1
            if weight:
                assert 0 <= index < CHIP_SAMPLES
                kernel[index] += weight * value
    return kernel


def csd(value):
    digits = []
    position = 0
    while value:
        if value & 1:
            digit = 2 - (value & 3)
            value -= digit
            digits.append((digit, position))
        value >>= 1
        position += 1
    return digits[::-1]


def sqrt3_constant():
    value = round(math.sqrt(3) * 2**SQRT3_FRAC)
    digits = csd(value)
    assert len(digits) <= SQRT3_DIGITS
    return value, SQRT3_FRAC, digits


def window_response(kernel, shift, omega):
    """Magnitude of the response of one window, starting shift samples after
    a chip start, to that chip modulated at omega."""
    total = 0j
    for t in range(CHIP_SAMPLES):
        sample = t + shift
        if 0 <= sample < CHIP_SAMPLES:
            total += kernel[t] * cmath.exp(1j * omega * sample)
    return abs(total)


def efficiency(kernel):
    return sum(kernel)**2 / (CHIP_SAMPLES * sum(k * k for k in kernel))


def bounds(kernel, mixer):
    full = 1 << (SAMPLE_W - 1)
    period = mixer.period
    result = {}
    for name, lo in (("i", mixer.lo_i), ("q", mixer.lo_q)):
        worst = 0
        for origin in range(period):
            weights = [kernel[t] * lo[(origin + t) % period] for t in range(CHIP_SAMPLES)]
            positive = sum(w for w in weights if w > 0)
            negative = -sum(w for w in weights if w < 0)
            worst = max(worst, full * negative + (full - 1) * positive,
                        full * positive + (full - 1) * negative)
        result[name] = worst
    hb_worst = {}
    for name, lo in (("i", mixer.lo_i), ("q", mixer.lo_q)):
        hb_worst[name] = max(
            full * sum(abs(HALF_BAND[k] * lo[(n - 1 + k) % period]) for k in range(3))
            for n in range(period))
    return result, hb_worst


def signed_width(magnitude):
    return int(math.ceil(math.log2(magnitude + 1))) + 1


def round_away(numerator, shift):
    half = 1 << (shift - 1)
    if numerator >= 0:
        return (numerator + half) >> shift
    return -((-numerator + half) >> shift)


def q_scale(mixer, sqrt3):
    """Constant and shift of the quadrature output."""
    value, frac, _ = sqrt3
    return (value, OUT_SHIFT + frac) if mixer.sqrt3 else (1, OUT_SHIFT)


def report(kernel, weights, mixer, sqrt3):
    value, frac, digits = sqrt3
    period = mixer.period
    gain = sum(kernel)
    q_gain = value / 2**frac / math.sqrt(3) if mixer.sqrt3 else 1
    print(f"\n== mixer {mixer.name}: LO I {mixer.lo_i}, LO Q {mixer.lo_q}")
    print(f"half-band {HALF_BAND}, dump weights {weights}, chip kernel {kernel}")
    folded = [sum(kernel[t] for t in range(r, CHIP_SAMPLES, period)) for r in range(period)]
    print(f"kernel folded modulo {period}: {folded}")
    print(f"noise efficiency against a boxcar: {efficiency(kernel):.4f} "
          f"({10 * math.log10(efficiency(kernel)):.2f} dB)")
    if mixer.sqrt3:
        assert len(set(folded)) == 1
        sqrt3_value = value / 2**frac
        print(f"sqrt(3) = {value}/2^{frac} = {sqrt3_value:.7f}, CSD {digits}, "
              f"error {sqrt3_value / math.sqrt(3) - 1:+.2e}")
    print(f"gain: o_i = {gain}/2^{OUT_SHIFT} = {gain / 2**OUT_SHIFT:g} times the IF amplitude, "
          f"o_q = {gain * q_gain / 2**OUT_SHIFT:.5f}")

    image = 4 * math.pi / period
    print(f"\nchip-rate response to one rectangular chip at fs/{period}, window starting p samples"
          " after the chip start (fraction of the on-time main term)")
    if mixer.sqrt3:
        print(" p   main   previous   image main   image previous   fs/6 and fs/2 harmonics")
        others = (math.pi / 3, math.pi)
    else:
        print(" p   main   previous   image main   image previous   fs/4 on the rails")
        others = (math.pi / 2,)
    for shift in range(CHIP_SAMPLES):
        main = sum(kernel[t] for t in range(CHIP_SAMPLES - shift))
        previous = gain - main
        image_main = window_response(kernel, -shift, image)
        image_prev = window_response(kernel, CHIP_SAMPLES - shift, image)
        other = max(window_response(kernel, -shift, omega) + window_response(kernel, CHIP_SAMPLES - shift, omega)
                    for omega in others)
        print(f" {shift}  {main / gain:.4f}   {previous / gain:.4f}     {image_main / gain:.4f}       "
              f"{image_prev / gain:.4f}           {other / gain:.4f}")

    print("\nimage of an on-time chip against IF offset")
    for offset_hz in (10e3, 100e3, 1e6):
        delta = 2 * math.pi * offset_hz / FS_HZ
        main = abs(sum(kernel[t] * cmath.exp(1j * delta * t) for t in range(CHIP_SAMPLES)))
        worst = max(abs(sum(kernel[t] * cmath.exp(-1j * ((image + delta) * (t + origin)))
                            for t in range(CHIP_SAMPLES))) for origin in range(period))
        print(f" {offset_hz / 1e3:7.0f} kHz: {20 * math.log10(worst / main):.1f} dB")

    if not mixer.sqrt3:
        aligned_check(kernel, mixer)

    dump, hb_worst = bounds(kernel, mixer)
    print(f"\nlargest half-band output: I {hb_worst['i']}, Q {hb_worst['q']}")
    print(f"largest dump: I {dump['i']}, Q {dump['q']}")
    q_value, q_shift = q_scale(mixer, sqrt3)
    out_i = round_away(dump["i"], OUT_SHIFT)
    out_q = round_away(dump["q"] * q_value, q_shift)
    print(f"largest output: I {out_i}, Q {out_q}, limit {2**(CHIP_W - 1) - 1}")
    assert out_i < 2**(CHIP_W - 1) and out_q < 2**(CHIP_W - 1)
    amplitude = 2**(SAMPLE_W - 1) - 1
    print(f"full-scale sine ({amplitude}): |o| = {gain * amplitude / 2**OUT_SHIFT:g}")
    return dump, hb_worst


def aligned_check(kernel, mixer):
    """Exact rail sums of isolated chips on the chip grid at every LO
    alignment: the wanted term alone in the chip's own window, nothing in
    its neighbours."""
    period = mixer.period
    gain = sum(kernel)
    # the two quadrature components of the IF, cos and -sin of pi n/2
    cosine = [round(math.cos(2 * math.pi * n / period)) for n in range(period)]
    sine = [round(-math.sin(2 * math.pi * n / period)) for n in range(period)]
    print(f"\naligned isolated chips at fs/{period}, exact sums per unit amplitude")
    print(" LO  cos chip (I, Q)  -sin chip (I, Q)  neighbours")
    for align in range(period):
        row = []
        for component in (cosine, sine):
            sums = []
            for window in (-CHIP_SAMPLES, 0, CHIP_SAMPLES):
                total_i = total_q = 0
                for t in range(CHIP_SAMPLES):
                    sample = window + t
                    if 0 <= sample < CHIP_SAMPLES:
                        lo = (align + sample) % period
                        total_i += kernel[t] * mixer.lo_i[lo] * component[lo]
                        total_q += kernel[t] * mixer.lo_q[lo] * component[lo]
                sums.append((total_i, total_q))
            row.append(sums)
        (before_c, own_c, after_c), (before_s, own_s, after_s) = row
        assert own_c == (gain, 0) and own_s == (0, gain), (align, own_c, own_s)
        assert before_c == after_c == before_s == after_s == (0, 0)
        print(f"  {align}   {own_c}        {own_s}           0")
    dc = abs(sum(kernel[t] * (mixer.lo_i[t % period] + 1j * mixer.lo_q[t % period]) for t in range(CHIP_SAMPLES)))
    print(f"no intersymbol and no image term at any alignment; a constant input d gives "
          f"|y| = {dc:.3f} d, {dc / gain:.4f} of the gain of a tone, at every alignment")

    # one-chip kernels after the half-band whose fold modulo 4 is constant,
    # which would remove a constant input exactly
    found = []
    for dump in itertools.product(range(5), repeat=CHIP_SAMPLES - 2):
        if not any(dump):
            continue
        candidate = kernel_of([0, *dump, 0])
        folded = [sum(candidate[t] for t in range(r, CHIP_SAMPLES, period)) for r in range(period)]
        if len(set(folded)) == 1 and math.gcd(*dump) == 1:
            found.append((efficiency(candidate), dump, candidate))
    best = max(found)
    print(f"best kernel with a constant fold modulo {period}: dump {list(best[1])}, kernel {best[2]}, "
          f"efficiency {best[0]:.4f} ({10 * math.log10(best[0]):.2f} dB) against "
          f"{efficiency(kernel):.4f} ({10 * math.log10(efficiency(kernel)):.2f} dB), gain {sum(best[2])}")


def sv_tap(weight):
    if weight == 0:
        return "'{zero: 1'b1, negative: 1'b0, shift: 2'd0}"
    shift = int(math.log2(abs(weight)))
    assert 2**shift == abs(weight)
    negative = "1'b1" if weight < 0 else "1'b0"
    return f"'{{zero: 1'b0, negative: {negative}, shift: 2'd{shift}}}"


def sv_list(values):
    return "'{" + ", ".join(str(v) for v in values) + "}"


def tap_rows(mixer, lo, phases):
    """Half-band taps times LO, newest sample first; phases past the mixer's
    period are zero."""
    rows = []
    for newest in range(phases):
        if newest < mixer.period:
            taps = [HALF_BAND[k] * lo[(newest - k) % mixer.period] for k in range(3)]
        else:
            taps = [0, 0, 0]
        inner = ",\n".join("              " + sv_tap(t) for t in taps)
        rows.append("          '{\n" + inner + "\n          }")
    return "      '{\n" + ",\n".join(rows) + "\n      }"


def write_package(path, weights, sqrt3, mixers, sizes):
    value, frac, digits = sqrt3
    first = weights.index(1)
    last = CHIP_SAMPLES - 1 - weights[::-1].index(1)
    assert all(weights[p] == 1 for p in range(first, last + 1))
    phases = max(m.period for m in mixers)
    (high_sign, high_pos), (high_low_sign, high_low_pos), (low_sign, low_pos), (low_low_sign, low_low_pos) = digits
    assert high_sign > 0
    enum = ",\n".join(f"    MIXER_{m.name} = 1'b{n}" for n, m in enumerate(mixers))
    text = [
        "// generated by rtl/gen/ddc_design.py, do not edit",
        "package mth_ddc_pkg;",
        "",
        "  typedef enum logic {",
        enum,
        "  } mixer_e;",
        "",
        f"  localparam int MIXERS = {len(mixers)};",
        f"  localparam int LO_PHASES_MAX = {phases};",
        f"  localparam int HALF_BAND_TAPS = {len(HALF_BAND)};",
        "",
        "  // per mixer, in the order of mixer_e",
        f"  localparam int MIXER_LO_PHASES[MIXERS] = {sv_list(m.period for m in mixers)};",
        "  localparam bit MIXER_Q_SQRT3[MIXERS] = "
        + sv_list("1'b1" if m.sqrt3 else "1'b0" for m in mixers) + ";",
        "",
        "  // widths from the worst-case input",
        f"  localparam int MIXER_HALF_BAND_I_W[MIXERS] = {sv_list(signed_width(s[1]['i']) for s in sizes)};",
        f"  localparam int MIXER_HALF_BAND_Q_W[MIXERS] = {sv_list(signed_width(s[1]['q']) for s in sizes)};",
        f"  localparam int MIXER_DUMP_I_W[MIXERS] = {sv_list(signed_width(s[0]['i']) for s in sizes)};",
        f"  localparam int MIXER_DUMP_Q_W[MIXERS] = {sv_list(signed_width(s[0]['q']) for s in sizes)};",
        "",
        "  // dump weight 1 from DUMP_FIRST to DUMP_LAST, 0 elsewhere",
        f"  localparam int DUMP_FIRST = {first};",
        f"  localparam int DUMP_LAST = {last};",
        "",
        "  // output scaling",
        f"  localparam int OUT_SHIFT = {OUT_SHIFT};",
        f"  localparam int SQRT3 = {value};",
        f"  localparam int SQRT3_FRAC = {frac};",
        "",
        "  // SQRT3 = ((2**HIGH_SHIFT -+ 1) << HIGH_POS) + ((-+2**LOW_SHIFT -+ 1) << LOW_POS)",
        f"  localparam int SQRT3_HIGH_SHIFT = {high_pos - high_low_pos};",
        f"  localparam bit SQRT3_HIGH_NEGATIVE = 1'b{1 if high_low_sign < 0 else 0};",
        f"  localparam int SQRT3_HIGH_POS = {high_low_pos};",
        f"  localparam int SQRT3_LOW_SHIFT = {low_pos - low_low_pos};",
        f"  localparam bit SQRT3_LOW_NEGATIVE = 1'b{1 if low_sign < 0 else 0};",
        f"  localparam bit SQRT3_LOW_ONE_NEGATIVE = 1'b{1 if low_low_sign < 0 else 0};",
        f"  localparam int SQRT3_LOW_POS = {low_low_pos};",
        "",
        "  typedef struct packed {",
        "    logic       zero;",
        "    logic       negative;",
        "    logic [1:0] shift;",
        "  } tap_weight_t;",
        "",
        "  // half-band tap times LO, indexed by mixer and the LO phase of the newest",
        "  // sample; phases from MIXER_LO_PHASES on are never selected",
        "  localparam tap_weight_t MIXER_TAP_I[MIXERS][LO_PHASES_MAX][HALF_BAND_TAPS] = '{",
        ",\n".join(tap_rows(m, m.lo_i, phases) for m in mixers),
        "  };",
        "",
        "  localparam tap_weight_t MIXER_TAP_Q[MIXERS][LO_PHASES_MAX][HALF_BAND_TAPS] = '{",
        ",\n".join(tap_rows(m, m.lo_q, phases) for m in mixers),
        "  };",
        "",
        "endpackage",
        "",
    ]
    check = (2**(high_pos - high_low_pos) + (-1 if high_low_sign < 0 else 1)) * 2**high_low_pos
    check += ((-1 if low_sign < 0 else 1) * 2**(low_pos - low_low_pos)
              + (-1 if low_low_sign < 0 else 1)) * 2**low_low_pos
    assert check == value, (check, value)
    with open(path, "w") as handle:
        handle.write("\n".join(text))


def main(path):
    kernel, weights = solve_kernel()
    assert kernel_of(weights) == kernel
    sqrt3 = sqrt3_constant()
    mixers = make_mixers()
    sizes = [report(kernel, weights, mixer, sqrt3) for mixer in mixers]
    write_package(path, weights, sqrt3, mixers, sizes)


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "rtl/mth_ddc_pkg.sv")
