#!/usr/bin/env python3
import argparse
import pathlib
import subprocess
import sys

import numpy as np

FULL_SCALE = 32767.0
GAUSSIAN_RMS = FULL_SCALE * 10 ** (-12 / 20) / np.sqrt(2)
GAUSSIAN_LIMIT = 76.0
TONE_LIMIT = 70.0
PARSEVAL_LIMIT = 3.2e-4
SIZES = range(7, 13)


def quantize(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def make_jobs(gaussian_jobs):
    jobs = []
    for p2 in SIZES:
        size = 1 << p2
        n = np.arange(size)
        for inverse in (0, 1):
            rng = np.random.default_rng(7000 + 2 * p2 + inverse)
            for index in range(gaussian_jobs):
                x = quantize(rng.normal(0.0, GAUSSIAN_RMS, size)) + 1j * quantize(
                    rng.normal(0.0, GAUSSIAN_RMS, size))
                jobs.append(("gaussian", GAUSSIAN_LIMIT, p2, inverse, x))
            bin_index = int(rng.integers(size))
            for kind, offset, limit in (("tone", 0.0, TONE_LIMIT), ("half-bin tone", 0.5, None)):
                phase = np.exp(2j * np.pi * (bin_index + offset) * n / size)
                x = quantize(FULL_SCALE * phase.real) + 1j * quantize(FULL_SCALE * phase.imag)
                jobs.append((f"{kind} {bin_index}", limit, p2, inverse, x))
    return jobs


def write_jobs(path, jobs):
    with open(path, "w") as handle:
        for _, _, p2, inverse, x in jobs:
            handle.write(f"job {p2} {inverse}\n")
            for value in x:
                handle.write(f"{int(value.real)} {int(value.imag)}\n")


def read_results(path, jobs):
    lines = pathlib.Path(path).read_text().split("\n")
    position = 0
    results = []
    for _, _, p2, _, _ in jobs:
        fields = lines[position].split()
        position += 1
        if len(fields) != 5 or fields[0] != "job":
            raise ValueError(f"line {position}: expected a job line, got {fields}")
        error, exponent, peak, sat_count = (int(field) for field in fields[1:])
        samples = None
        if error == 0:
            block = np.array([line.split() for line in lines[position:position + (1 << p2)]], dtype=np.int64)
            if block.shape != (1 << p2, 2):
                raise ValueError(f"line {position + 1}: expected {1 << p2} sample lines")
            samples = block[:, 0] + 1j * block[:, 1]
            position += 1 << p2
        results.append((error, exponent, peak, sat_count, samples))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True, help="simulation binary taking +IN= and +OUT=")
    parser.add_argument("--plusarg", action="append", default=[], help="extra plusarg for the binary")
    parser.add_argument("--work", required=True, help="folder for the job and result files")
    parser.add_argument("--gaussian-jobs", type=int, default=2)
    args = parser.parse_args()

    if not pathlib.Path(args.sim).is_file():
        print(f"accuracy: simulation binary {args.sim} is missing")
        return 1
    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    jobs = make_jobs(args.gaussian_jobs)
    input_path = work / "jobs.txt"
    output_path = work / "results.txt"
    output_path.unlink(missing_ok=True)
    write_jobs(input_path, jobs)

    command = [args.sim, *args.plusarg, f"+IN={input_path}", f"+OUT={output_path}"]
    run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (work / "sim.log").write_text(run.stdout)
    if run.returncode != 0:
        print(f"accuracy: {' '.join(command)} exited with {run.returncode}, see {work / 'sim.log'}")
        return 1
    try:
        results = read_results(output_path, jobs)
    except (OSError, ValueError, IndexError) as problem:
        print(f"accuracy: cannot parse {output_path}: {problem}")
        return 1

    failures = 0
    print(f"gaussian input: {GAUSSIAN_RMS:.1f} rms per component, a complex rms 12 dB below a "
          f"full-scale magnitude of {FULL_SCALE:.0f}, rounded and clipped to 16 bits")
    print(f"tones: magnitude {FULL_SCALE:.0f}, rounded per component\n")
    print(f"{'input':<20} {'N':>5} {'direction':<9} {'e':>4} {'PEAK':>6} {'SAT':>4} "
          f"{'SQNR dB':>8} {'limit':>6} {'parseval-1':>11}  result")
    for (kind, limit, p2, inverse, x), (error, exponent, peak, sat_count, y) in zip(jobs, results):
        direction = "inverse" if inverse else "forward"
        if error != 0:
            failures += 1
            print(f"{kind:<20} {1 << p2:>5} {direction:<9} error {error}  FAIL")
            continue
        size = 1 << p2
        spectrum = size * np.fft.ifft(x) if inverse else np.fft.fft(x)
        scaled = y * 2.0 ** exponent
        noise = np.sum(np.abs(scaled - spectrum) ** 2)
        sqnr = 10 * np.log10(np.sum(np.abs(spectrum) ** 2) / noise) if noise > 0 else np.inf
        parseval = np.sum(np.abs(y) ** 2) * 4.0 ** exponent / (size * np.sum(np.abs(x) ** 2)) - 1
        passed = sat_count == 0 and (limit is None or sqnr >= limit)
        if kind == "gaussian":
            passed = passed and abs(parseval) <= PARSEVAL_LIMIT
        verdict = "info" if limit is None and passed else ("pass" if passed else "FAIL")
        failures += not passed
        limit_text = f"{limit:.0f}" if limit is not None else "-"
        print(f"{kind:<20} {size:>5} {direction:<9} {exponent:>4} {peak:>6} {sat_count:>4} "
              f"{sqnr:>8.2f} {limit_text:>6} {parseval:>11.2e}  {verdict}")

    print(f"{len(jobs) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
