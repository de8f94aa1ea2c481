#!/usr/bin/env python3
"""Image leakage and strain tracking of the mth_ddc kernels in a double-precision
chain, for scatterers at continuous delays."""
import argparse
import math
from multiprocessing import Pool

import numpy as np

FS_HZ = 480e6
CHIP_SAMPLES = 8
FINE = 64
KERNELS = {
    "boxcar": ([1] * 8, 0),
    "unit": ([1, 3, 4, 4, 4, 4, 3, 1], 0),
    "least-image": ([3, 5, 8, 8, 8, 8, 5, 3], 0),
}


def golay(log2):
    code_a, code_b = np.array([1]), np.array([1])
    for _ in range(log2):
        code_a, code_b = np.concatenate([code_a, code_b]), np.concatenate([code_a, -code_b])
    return code_a, code_b


def lowpass_72():
    """Kaiser-windowed low-pass at 30 MHz over 9 chips, with no exact constraint."""
    length = CHIP_SAMPLES * 9
    time = np.arange(length) - (length - 1) / 2
    taps = np.sinc(2 * 30e6 / FS_HZ * time) * np.kaiser(length, 8)
    return list(taps / taps.sum() * 8), -(length - CHIP_SAMPLES) // 2


def butterworth(order, corner_hz, envelope):
    """Poles and residues per sample; envelope filters the complex envelope
    (probe drive), otherwise the real converter input."""
    corner = 2 * math.pi * corner_hz / FS_HZ
    index = np.arange(1, order + 1)
    poles = corner * np.exp(1j * math.pi * (2 * index + order - 1) / (2 * order))
    residues = np.array([corner**order / np.prod([poles[i] - poles[j] for j in range(order) if j != i])
                         for i in range(order)])
    return poles, residues, envelope


INPUTS = {
    "unlimited": None,
    "receiver 4th order 150 MHz": butterworth(4, 150e6, False),
    "receiver 2nd order 200 MHz": butterworth(2, 200e6, False),
    "probe 4th order 90 MHz": butterworth(4, 90e6, True),
}


def code_waveform(code, times, omega, band):
    """Envelope of the code through the band limit, at times in samples after
    the code start. The converter input is Re{envelope exp(j omega n)}."""
    steps = np.diff(np.concatenate([[0], code, [0]])).astype(float)
    out = np.zeros(times.shape, complex)
    for index, step in enumerate(steps):
        if step == 0:
            continue
        since = times - CHIP_SAMPLES * index
        if band is None:
            out += step * (since >= 0)
            continue
        poles, residues, envelope = band
        live = since >= 0
        response = np.zeros(np.count_nonzero(live), complex)
        for pole, residue in zip(poles, residues):
            shifted = pole - (0.0 if envelope else 1j * omega)
            response += residue * (np.exp(shifted * since[live]) - 1) / shifted
        out[live] += step * response
    return out


class Chain:
    def __init__(self, band):
        self.band = band
        self.tables = {}

    def table(self, code, omega):
        key = (code.tobytes(), omega)
        if key not in self.tables:
            tail = 300 if self.band is not None else 0
            times = np.arange(-2 * FINE, (CHIP_SAMPLES * len(code) + tail) * FINE) / FINE
            self.tables[key] = code_waveform(code, times, omega, self.band)
        return self.tables[key]

    def shot(self, code, delays, amplitudes, launch, phase, omega, length):
        """Wanted and image halves of 2 x(n) exp(-j pi n/3)."""
        wave = self.table(code, omega)
        envelope = np.zeros(length, complex)
        for delay, amplitude in zip(delays, amplitudes):
            first = max(0, int(math.floor(launch + delay)) - 1)
            last = min(length, first + len(wave) // FINE)
            index = np.rint((np.arange(first, last) - launch - delay) * FINE).astype(int) + 2 * FINE
            inside = (index >= 0) & (index < len(wave))
            segment = np.zeros(last - first, complex)
            segment[inside] = wave[index[inside]]
            envelope[first:last] += amplitude * segment
        samples = np.arange(length)
        analytic = envelope * np.exp(1j * (omega * samples + phase))
        mixer = np.exp(-1j * math.pi * samples / 3)
        return analytic * mixer, np.conj(analytic) * mixer


def dump(rail, kernel, offset, starts):
    index = starts[:, None] + offset + np.arange(len(kernel))[None, :]
    return rail[index] @ np.asarray(kernel, float)


def compress(chips, code, bins):
    return np.array([np.dot(code, chips[b:b + len(code)]) for b in range(bins)])


def scene_run(kernel_name, input_name, aligned, seed, scenes=6, density=2, log2=6, bins=64,
              gauge=8, pairs=12, margin=2):
    """Strain errors of straddling gauge outputs and the image and wanted
    powers after A plus B, over several random scenes."""
    kernel, offset = lowpass_72() if kernel_name == "low-pass" else KERNELS[kernel_name]
    if kernel_name == "low-pass":
        # its response spans several bins, so no output is clear of the step
        margin = gauge
    chain = Chain(INPUTS[input_name])
    generator = np.random.default_rng(seed)
    code_a, code_b = golay(log2)
    chips = len(code_a)
    strain_bin = bins // 2
    errors = []
    image_power = wanted_power = 0.0
    for scene in range(scenes):
        omega = 2 * math.pi * (1 / 6 + (0.0, 20e3)[scene % 2] / FS_HZ)
        lanes = []
        for _ in range(2):
            count = int(density * (bins + chips + 4))
            if aligned:
                delays = CHIP_SAMPLES * generator.integers(-2, bins + chips + 2, count).astype(float)
            else:
                delays = CHIP_SAMPLES * generator.uniform(-2, bins + chips + 2, count)
            amplitudes = (generator.normal(size=count) + 1j * generator.normal(size=count)) / math.sqrt(2)
            lanes.append((delays, amplitudes))
        start = None
        for pair in range(pairs):
            strain = 1.5 * math.sin(2 * math.pi * pair / 7)
            profiles = []
            for delays, amplitudes in lanes:
                strained = amplitudes * np.exp(1j * strain * (delays >= CHIP_SAMPLES * strain_bin))
                total = 0
                for code in (code_a, code_b):
                    launch = 40 + int(generator.integers(0, 6))
                    phase = generator.uniform(0, 2 * math.pi)
                    length = launch + CHIP_SAMPLES * (bins + chips + 8) + 64
                    wanted, image = chain.shot(code, delays, strained, launch, phase, omega, length)
                    starts = launch + CHIP_SAMPLES * np.arange(bins + chips)
                    derotate = np.exp(-1j * (phase + (omega - math.pi / 3) * starts))
                    wanted_bins = compress(dump(wanted, kernel, offset, starts) * derotate, code, bins)
                    image_bins = compress(dump(image, kernel, offset, starts) * derotate, code, bins)
                    total = total + wanted_bins + image_bins
                    image_power += np.sum(abs(image_bins)**2)
                    wanted_power += np.sum(abs(wanted_bins)**2)
                profiles.append(total)
            product = sum(profile[:-gauge] * np.conj(profile[gauge:]) for profile in profiles)
            if start is None:
                start = np.angle(product)
            mean = np.mean(abs(product))
            for b in range(strain_bin - gauge + 1 + margin, strain_bin - margin):
                if abs(product[b]) >= 0.1 * mean:
                    error = -(np.angle(product[b]) - start[b]) - strain
                    errors.append(math.remainder(error, 2 * math.pi))
    return kernel_name, input_name, aligned, errors, image_power, wanted_power


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=4)
    arguments = parser.parse_args()
    jobs = []
    for kernel_name in ("boxcar", "unit", "least-image", "low-pass"):
        for input_name in INPUTS:
            for seed in range(arguments.seeds):
                jobs.append((kernel_name, input_name, False, 100 + seed))
        if kernel_name != "low-pass":
            jobs.append((kernel_name, "unlimited", True, 200))
    with Pool(arguments.jobs) as pool:
        results = pool.starmap(scene_run, jobs)
    merged = {}
    for kernel_name, input_name, aligned, errors, image, wanted in results:
        entry = merged.setdefault((kernel_name, input_name, aligned), [[], 0.0, 0.0])
        entry[0] += errors
        entry[1] += image
        entry[2] += wanted
    print("kernel, input, delays: image against wanted after A + B; strain error rms and median")
    for (kernel_name, input_name, aligned), (errors, image, wanted) in merged.items():
        where = "whole chips" if aligned else "continuous"
        line = f"{kernel_name:9s} {input_name:27s} {where:11s} {10 * math.log10(image / wanted):7.1f} dB"
        if errors:
            errors = np.array(errors)
            line += (f"  {1e3 * math.sqrt(np.mean(errors**2)):6.1f} mrad rms,"
                     f" {1e3 * np.median(abs(errors)):6.1f} mrad median, {len(errors)} outputs")
        print(line)


if __name__ == "__main__":
    main()
