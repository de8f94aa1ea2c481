#!/usr/bin/env python3
"""Solve the mth_ddc filter, print its response and write rtl/mth_ddc_pkg.sv."""
import cmath
import math
import sys

SAMPLE_W = 14
CHIP_W = 16
CHIP_SAMPLES = 8
IF_PERIOD = 6
FS_HZ = 480e6

# mixer weights per LO index, 2cos(pi n/3) and -2sin(pi n/3)/sqrt(3)
LO_I = [round(2 * math.cos(math.pi * n / 3)) for n in range(IF_PERIOD)]
LO_Q = [round(-2 * math.sin(math.pi * n / 3) / math.sqrt(3)) for n in range(IF_PERIOD)]

# the only half-band short enough to leave a chip-matched dump
HALF_BAND = [1, 2, 1]

OUT_SHIFT = 3
SQRT3_FRAC = 9
SQRT3_DIGITS = 4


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


def bounds(kernel):
    full = 1 << (SAMPLE_W - 1)
    result = {}
    for name, lo in (("i", LO_I), ("q", LO_Q)):
        worst = 0
        for origin in range(IF_PERIOD):
            weights = [kernel[t] * lo[(origin + t) % IF_PERIOD] for t in range(CHIP_SAMPLES)]
            positive = sum(w for w in weights if w > 0)
            negative = -sum(w for w in weights if w < 0)
            worst = max(worst, full * negative + (full - 1) * positive,
                        full * positive + (full - 1) * negative)
        result[name] = worst
    hb_worst = {}
    for name, lo in (("i", LO_I), ("q", LO_Q)):
        hb_worst[name] = max(
            full * sum(abs(HALF_BAND[k] * lo[(n - 1 + k) % IF_PERIOD]) for k in range(3))
            for n in range(IF_PERIOD))
    return result, hb_worst


def signed_width(magnitude):
    return int(math.ceil(math.log2(magnitude + 1))) + 1


def round_away(numerator, shift):
    half = 1 << (shift - 1)
    if numerator >= 0:
        return (numerator + half) >> shift
    return -((-numerator + half) >> shift)


def report(kernel, weights, sqrt3):
    value, frac, digits = sqrt3
    gain = sum(kernel)
    print(f"LO I {LO_I}, LO Q {LO_Q}")
    print(f"half-band {HALF_BAND}, dump weights {weights}, chip kernel {kernel}")
    folded = [sum(kernel[t] for t in range(r, CHIP_SAMPLES, IF_PERIOD)) for r in range(IF_PERIOD)]
    assert len(set(folded)) == 1
    print(f"kernel folded modulo 6: {folded[0]} at every residue")
    efficiency = gain**2 / (CHIP_SAMPLES * sum(k * k for k in kernel))
    print(f"noise efficiency against a boxcar: {efficiency:.4f} ({10 * math.log10(efficiency):.2f} dB)")
    sqrt3_value = value / 2**frac
    print(f"sqrt(3) = {value}/2^{frac} = {sqrt3_value:.7f}, CSD {digits}, "
          f"error {sqrt3_value / math.sqrt(3) - 1:+.2e}")
    print(f"gain: o_i = {gain}/2^{OUT_SHIFT} = {gain / 2**OUT_SHIFT:g} times the IF amplitude, "
          f"o_q = {gain * sqrt3_value / math.sqrt(3) / 2**OUT_SHIFT:.5f}")

    print("\nchip-rate response to one rectangular chip at fs/6, window starting p samples"
          " after the chip start (fraction of the on-time main term)")
    print(" p   main   previous   image main   image previous   fs/6 and fs/2 harmonics")
    for shift in range(CHIP_SAMPLES):
        main = sum(kernel[t] for t in range(CHIP_SAMPLES - shift))
        previous = gain - main
        image_main = window_response(kernel, -shift, 2 * math.pi / 3)
        image_prev = window_response(kernel, CHIP_SAMPLES - shift, 2 * math.pi / 3)
        other = max(window_response(kernel, -shift, omega) + window_response(kernel, CHIP_SAMPLES - shift, omega)
                    for omega in (math.pi / 3, math.pi))
        print(f" {shift}  {main / gain:.4f}   {previous / gain:.4f}     {image_main / gain:.4f}       "
              f"{image_prev / gain:.4f}           {other / gain:.4f}")

    print("\nimage of an on-time chip against IF offset")
    for offset_hz in (10e3, 100e3, 1e6):
        delta = 2 * math.pi * offset_hz / FS_HZ
        main = abs(sum(kernel[t] * cmath.exp(1j * delta * t) for t in range(CHIP_SAMPLES)))
        worst = max(abs(sum(kernel[t] * cmath.exp(-1j * ((2 * math.pi / 3 + delta) * (t + origin)))
                            for t in range(CHIP_SAMPLES))) for origin in range(3))
        print(f" {offset_hz / 1e3:7.0f} kHz: {20 * math.log10(worst / main):.1f} dB")

    dump, hb_worst = bounds(kernel)
    print(f"\nlargest half-band output: I {hb_worst['i']}, Q {hb_worst['q']}")
    print(f"largest dump: I {dump['i']}, Q {dump['q']}")
    out_i = round_away(dump["i"], OUT_SHIFT)
    out_q = round_away(dump["q"] * value, OUT_SHIFT + frac)
    print(f"largest output: I {out_i}, Q {out_q}, limit {2**(CHIP_W - 1) - 1}")
    assert out_i < 2**(CHIP_W - 1) and out_q < 2**(CHIP_W - 1)
    amplitude = 2**(SAMPLE_W - 1) - 1
    print(f"full-scale sine ({amplitude}): |o| = {gain * amplitude / 2**OUT_SHIFT:g}")
    return dump, hb_worst


def sv_tap(weight):
    if weight == 0:
        return "'{zero: 1'b1, negative: 1'b0, shift: 2'd0}"
    shift = int(math.log2(abs(weight)))
    assert 2**shift == abs(weight)
    negative = "1'b1" if weight < 0 else "1'b0"
    return f"'{{zero: 1'b0, negative: {negative}, shift: 2'd{shift}}}"


def write_package(path, weights, sqrt3, dump, hb_worst):
    value, frac, digits = sqrt3
    first = weights.index(1)
    last = CHIP_SAMPLES - 1 - weights[::-1].index(1)
    assert all(weights[p] == 1 for p in range(first, last + 1))
    rows_i = []
    rows_q = []
    for newest in range(IF_PERIOD):
        # taps in the order newest, middle, oldest sample
        taps_i = [HALF_BAND[k] * LO_I[(newest - k) % IF_PERIOD] for k in range(3)]
        taps_q = [HALF_BAND[k] * LO_Q[(newest - k) % IF_PERIOD] for k in range(3)]
        for rows, taps in ((rows_i, taps_i), (rows_q, taps_q)):
            inner = ",\n".join("          " + sv_tap(t) for t in taps)
            rows.append("      '{\n" + inner + "\n      }")
    (high_sign, high_pos), (high_low_sign, high_low_pos), (low_sign, low_pos), (low_low_sign, low_low_pos) = digits
    assert high_sign > 0
    text = [
        "// generated by rtl/gen/ddc_design.py, do not edit",
        "package mth_ddc_pkg;",
        "",
        f"  localparam int LO_PHASES = {IF_PERIOD};",
        f"  localparam int HALF_BAND_TAPS = {len(HALF_BAND)};",
        "",
        "  // widths from the worst-case input",
        f"  localparam int HALF_BAND_I_W = {signed_width(hb_worst['i'])};",
        f"  localparam int HALF_BAND_Q_W = {signed_width(hb_worst['q'])};",
        f"  localparam int DUMP_I_W = {signed_width(dump['i'])};",
        f"  localparam int DUMP_Q_W = {signed_width(dump['q'])};",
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
        "  // half-band tap times LO, indexed by the LO phase of the newest sample",
        "  localparam tap_weight_t TAP_I[LO_PHASES][HALF_BAND_TAPS] = '{",
        ",\n".join(rows_i),
        "  };",
        "",
        "  localparam tap_weight_t TAP_Q[LO_PHASES][HALF_BAND_TAPS] = '{",
        ",\n".join(rows_q),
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
    dump, hb_worst = report(kernel, weights, sqrt3)
    write_package(path, weights, sqrt3, dump, hb_worst)


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "rtl/mth_ddc_pkg.sv")
