#!/usr/bin/env python3
import argparse
import pathlib
import subprocess
import sys

import numpy as np

FULL_SCALE = 32767.0
GAUSSIAN_RMS = FULL_SCALE * 10 ** (-12 / 20) / np.sqrt(2)
GAUSSIAN_LIMIT = 76.0
PRECODING_GAUSSIAN_LIMIT = 72.0
TONE_LIMIT = 70.0
PARSEVAL_LIMIT = 3.2e-4
HALF_BIN_SIZES = (1024, 3240, 4096)
MAX_PRECODING_SIZE = 3240


def points(shape):
    p2, p3, p5 = shape
    return (1 << p2) * 3 ** p3 * 5 ** p5


def legal_sizes():
    shapes = [(p2, 0, 0) for p2 in range(7, 13)]
    for p2 in range(2, 13):
        for p3 in range(1, 8):
            for p5 in range(0, 4):
                if points((p2, p3, p5)) <= MAX_PRECODING_SIZE:
                    shapes.append((p2, p3, p5))
    return sorted(shapes, key=points)


def quantize(values):
    return np.clip(np.round(values), -32768, 32767).astype(np.int64)


def gaussian_input(rng, size):
    return quantize(rng.normal(0.0, GAUSSIAN_RMS, size)) + 1j * quantize(rng.normal(0.0, GAUSSIAN_RMS, size))


def tone_input(size, frequency):
    phase = np.exp(2j * np.pi * frequency * np.arange(size) / size)
    return quantize(FULL_SCALE * phase.real) + 1j * quantize(FULL_SCALE * phase.imag)


def make_jobs(gaussian_jobs):
    jobs = []
    for shape in legal_sizes():
        size = points(shape)
        limit = GAUSSIAN_LIMIT if shape[1] == 0 else PRECODING_GAUSSIAN_LIMIT
        for inverse in (0, 1):
            rng = np.random.default_rng(7000 + 64 * shape[0] + 8 * shape[1] + 2 * shape[2] + inverse)
            for _ in range(gaussian_jobs):
                jobs.append(("gaussian", limit, shape, inverse, gaussian_input(rng, size)))
            bin_index = int(rng.integers(size))
            jobs.append((f"tone {bin_index}", TONE_LIMIT, shape, inverse, tone_input(size, bin_index)))
            if size in HALF_BIN_SIZES:
                jobs.append((f"half-bin tone {bin_index}", None, shape, inverse, tone_input(size, bin_index + 0.5)))
    return jobs


# a short list for the top-level file test, power-of-two and precoding sizes in both directions
def make_case():
    rng = np.random.default_rng(7777)
    jobs = []
    for shape, inverse, kind in (((7, 0, 0), 0, "gaussian"), ((2, 1, 0), 1, "tone"), ((2, 1, 1), 0, "gaussian"),
                                 ((3, 2, 0), 1, "gaussian"), ((8, 0, 0), 1, "tone"), ((4, 1, 1), 0, "tone")):
        size = points(shape)
        x = gaussian_input(rng, size) if kind == "gaussian" else tone_input(size, int(rng.integers(size)))
        jobs.append((kind, None, shape, inverse, x))
    return jobs


def write_jobs(path, jobs):
    with open(path, "w") as handle:
        for _, _, (p2, p3, p5), inverse, x in jobs:
            handle.write(f"job {p2} {p3} {p5} {inverse}\n")
            for value in x:
                handle.write(f"{int(value.real)} {int(value.imag)}\n")


def read_results(path, jobs):
    lines = pathlib.Path(path).read_text().split("\n")
    position = 0
    results = []
    for _, _, shape, _, _ in jobs:
        size = points(shape)
        fields = lines[position].split()
        position += 1
        if len(fields) != 5 or fields[0] != "job":
            raise ValueError(f"line {position}: expected a job line, got {fields}")
        error, exponent, peak, sat_count = (int(field) for field in fields[1:])
        samples = None
        if error == 0:
            block = np.array([line.split() for line in lines[position:position + size]], dtype=np.int64)
            if block.shape != (size, 2):
                raise ValueError(f"line {position + 1}: expected {size} sample lines")
            samples = block[:, 0] + 1j * block[:, 1]
            position += size
        results.append((error, exponent, peak, sat_count, samples))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", help="simulation binary taking +IN= and +OUT=")
    parser.add_argument("--plusarg", action="append", default=[], help="extra plusarg for the binary")
    parser.add_argument("--work", help="folder for the job and result files")
    parser.add_argument("--gaussian-jobs", type=int, default=2)
    parser.add_argument("--write-case", help="write the file test's job list to this path and stop")
    args = parser.parse_args()

    if args.write_case:
        write_jobs(args.write_case, make_case())
        return 0
    if not args.sim or not args.work:
        parser.error("--sim and --work are needed unless --write-case is given")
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
    worst = {}
    print(f"gaussian input: {GAUSSIAN_RMS:.1f} rms per component, a complex rms 12 dB below a "
          f"full-scale magnitude of {FULL_SCALE:.0f}, rounded and clipped to 16 bits")
    print(f"tones: magnitude {FULL_SCALE:.0f}, rounded per component\n")
    print(f"{'input':<20} {'N':>5} {'direction':<9} {'e':>4} {'PEAK':>6} {'SAT':>4} "
          f"{'SQNR dB':>8} {'limit':>6} {'parseval-1':>11}  result")
    for (kind, limit, shape, inverse, x), (error, exponent, peak, sat_count, y) in zip(jobs, results):
        direction = "inverse" if inverse else "forward"
        size = points(shape)
        if error != 0:
            failures += 1
            print(f"{kind:<20} {size:>5} {direction:<9} error {error}  FAIL")
            continue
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
        group = "tone" if kind.startswith("tone") else kind.split()[0]
        if group != "half-bin":
            group = f"{group}, {'precoding' if shape[1] else 'power of two'}"
        if group not in worst or sqnr < worst[group][0]:
            worst[group] = (sqnr, size, direction)

    print()
    for group, (sqnr, size, direction) in sorted(worst.items()):
        print(f"lowest SQNR, {group}: {sqnr:.2f} dB at {size} points {direction}")
    print(f"{len(jobs) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
