#!/usr/bin/env python3
import re
import sys

BOUND = 20.0
FIGURES = re.compile(r"corrected ([0-9.]+) mrad rms over [0-9]+ outputs, "
                     r"uncorrected ([0-9.]+) mrad rms")
SEED = re.compile(r"^test laser_strain seed ([0-9]+)")


def read_run(path):
    seed = None
    figures = None
    errors = []
    finished = False
    with open(path) as log:
        for line in log:
            match = SEED.match(line)
            if match:
                seed = int(match.group(1))
            match = FIGURES.search(line)
            if match:
                figures = (float(match.group(1)), float(match.group(2)))
            if line.startswith("ERROR"):
                errors.append(line.strip())
            if line.startswith("PASS:") or line.startswith("FAIL: laser_strain,"):
                finished = True

    # a run above the bound is a figure, any other error fails the target
    others = [line for line in errors if "with the correction, bound 20 mrad" not in line]
    problem = None
    if not finished:
        problem = "run did not finish"
    elif figures is None:
        problem = "no figures"
    return seed, figures, problem, others


def rms(values):
    return (sum(value * value for value in values) / len(values)) ** 0.5


def main(paths):
    runs = []
    spoiled = 0
    failed = 0
    for path in paths:
        seed, figures, problem, others = read_run(path)
        if problem:
            print(f"{path}: {problem}")
            spoiled += 1
            continue
        if others:
            print(f"seed {seed}: {len(others)} other errors, the first: {others[0]}")
            failed += 1
        runs.append((seed, figures[0], figures[1]))
    if not runs:
        print("no runs measured")
        return 1

    runs.sort()
    print("seed  corrected  uncorrected (mrad rms)")
    for seed, corrected, uncorrected in runs:
        print(f"{seed:4d}  {corrected:9.2f}  {uncorrected:11.2f}")
    corrected = [run[1] for run in runs]
    uncorrected = [run[2] for run in runs]
    print(f"rms over {len(runs)} runs: corrected {rms(corrected):.2f} mrad, "
          f"uncorrected {rms(uncorrected):.2f} mrad")
    for name, column in (("corrected", 1), ("uncorrected", 2)):
        above = [str(run[0]) for run in runs if run[column] >= BOUND]
        print(f"{name} runs at or above {BOUND:.0f} mrad: {len(above)}"
              + (f" (seeds {', '.join(above)})" if above else ""))

    status = 0
    if spoiled:
        print(f"{spoiled} runs without figures")
        status = 1
    if failed:
        print(f"{failed} runs with errors other than the bound")
        status = 1
    if rms(corrected) >= BOUND:
        print(f"corrected rms {rms(corrected):.2f} mrad is not under {BOUND:.0f} mrad")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
