#!/usr/bin/env python3
import argparse
import math
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

FLOAT_DECODER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "turbo_float.py")

ACCURACY_FER = 0.1
ENERGY_FER = 0.01
ACCURACY_LIMIT_DB = 0.2
ENERGY_LIMIT_ITERATIONS = 3.0


class Run:
    def __init__(self, name, label, start, points, frames, chunk, plusargs=None, paired=None):
        self.name = name
        self.paired = paired
        self.label = label
        self.es_n0 = [round(start + 0.1 * i, 2) for i in range(points)]
        self.frames = frames
        self.chunk = chunk
        self.plusargs = plusargs
        self.errors = {x: 0 for x in self.es_n0}
        self.done = {x: 0 for x in self.es_n0}
        self.half_iterations = {x: 0.0 for x in self.es_n0}

    def fer(self, x):
        return self.errors[x] / self.done[x]

    def mean_iterations(self, x):
        return self.half_iterations[x] / (2.0 * self.done[x])


# SWEEPS
# Each sweep puts its crossing near the middle, and every job is short so that
# the pool stays balanced.
RUNS = [
    Run("float", "floating-point log-MAP, 6 iterations", -4.7, 8, 1024, 128),
    Run("log_map", "fixed-point log-MAP, 6 iterations", -4.6, 8, 1500, 250,
        ["+FER_ITER=6", "+FER_MAX_LOG=0", "+FER_CRC_STOP=0", "+FER_SIGN=0"]),
    Run("max_log", "fixed-point max-log, scale 11/16, 6 iterations", -4.5, 8, 500, 250,
        ["+FER_ITER=6", "+FER_MAX_LOG=1", "+FER_SCALE=11", "+FER_CRC_STOP=0", "+FER_SIGN=0"]),
    Run("crc_stop", "fixed-point log-MAP, CRC stop, limit 8", -4.5, 6, 2500, 250,
        ["+FER_ITER=8", "+FER_MAX_LOG=0", "+FER_CRC_STOP=1", "+FER_SIGN=0"]),
    # same frames as log_map, so the two differ by early state decision alone
    Run("log_map_esd", "fixed-point log-MAP with early state decision, 6 iterations", -4.6, 8, 1500, 250,
        ["+FER_ITER=6", "+FER_MAX_LOG=0", "+FER_CRC_STOP=0", "+FER_SIGN=0", "+FER_ESD=1"],
        paired="log_map"),
]


def make_jobs(model, scale, esd_args, selected, window=None, radix=2):
    jobs = []
    seed = 1
    seeds = {}
    for run in RUNS:
        frames = max(run.chunk, int(run.frames * scale) // run.chunk * run.chunk)
        for x in run.es_n0:
            for chunk in range(frames // run.chunk):
                # seeds follow the table order, so a run keeps its frames whichever runs are selected
                if run.paired is None:
                    seeds[(run.name, x, chunk)] = seed
                    seed += 1
                job_seed = seeds[(run.paired or run.name, x, chunk)]
                if run.name not in selected:
                    continue
                if window and not window[0] - 1e-6 <= x <= window[1] + 1e-6:
                    continue
                if run.plusargs is None:
                    command = [sys.executable, FLOAT_DECODER, "--frames", str(run.chunk),
                               "--batch", str(run.chunk), "--seed", str(job_seed), "--", f"{x:.2f}"]
                else:
                    command = [model, f"+verilator+seed+{job_seed}", "+verilator+quiet",
                               "+FER_K=6144", f"+FER_FRAMES={run.chunk}", f"+FER_START={x:.2f}",
                               "+FER_POINTS=1", f"+FER_SEED={job_seed}", f"+FER_RADIX={radix}"] + run.plusargs
                    if run.paired is not None:
                        command += esd_args
                jobs.append((run, x, command))
    return jobs


def run_job(job):
    run, x, command = job
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(command)} exited with {result.returncode}\n{result.stderr}")
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) >= 4 and fields[0].lstrip("-").replace(".", "", 1).isdigit():
            frames, errors = int(fields[1]), int(fields[2])
            iterations = float(fields[3]) if run.plusargs is not None else 6.0
            return run, x, frames, errors, iterations
    raise RuntimeError(f"{' '.join(command)} printed no result\n{result.stdout}")


def crossing(run, target):
    """Es/N0 where log FER crosses the target between two points, and its sigma.

    The sigma is the delta-method spread of the binomial counts at the two
    points and leaves out the error of the straight-line interpolation.
    """
    for lo, hi in zip(run.es_n0, run.es_n0[1:]):
        p_lo, p_hi = run.fer(lo), run.fer(hi)
        if p_lo >= target > p_hi:
            if p_hi == 0.0:
                return None
            l_lo, l_hi, l_t = math.log(p_lo), math.log(p_hi), math.log(target)
            t = (l_t - l_lo) / (l_hi - l_lo)
            x = lo + t * (hi - lo)
            var_lo = (1.0 - p_lo) / (run.done[lo] * p_lo)
            var_hi = (1.0 - p_hi) / (run.done[hi] * p_hi)
            sigma = abs(hi - lo) / abs(l_hi - l_lo) * math.sqrt((1 - t) ** 2 * var_lo + t ** 2 * var_hi)
            return x, sigma, lo, hi, t
    return None


def curved_crossing(run, target, lo, hi):
    """Crossing of a quadratic fitted to log FER at the bracket and its outer neighbours."""
    index = run.es_n0.index(lo)
    near = [x for x in run.es_n0[max(index - 1, 0):index + 3] if 0 < run.errors[x] < run.done[x]]
    if len(near) < 3:
        return None
    coefficients = np.polyfit([x - lo for x in near], [math.log(run.fer(x)) for x in near], 2)
    coefficients[-1] -= math.log(target)
    roots = [r.real + lo for r in np.roots(coefficients) if abs(r.imag) < 1e-12]
    inside = [x for x in roots if lo - 0.05 <= x <= hi + 0.05]
    return inside[0] if len(inside) == 1 else None


def load_points(path, exclude=()):
    names = []
    with open(path) as handle:
        for line in handle.read().splitlines()[1:]:
            name, x, frames, errors, _, iterations = line.split()
            if name in exclude:
                continue
            run = next(run for run in RUNS if run.name == name)
            if name not in names:
                names.append(name)
            x = float(x)
            run.done[x] = int(frames)
            run.errors[x] = int(errors)
            run.half_iterations[x] = 2.0 * float(iterations) * int(frames)
    return names


def simulate(model, jobs, scale, esd_args, selected, window=None, radix=2):
    work = make_jobs(model, scale, esd_args, selected, window, radix)
    started = time.time()
    print(f"accuracy: {len(work)} jobs on {jobs} processes", flush=True)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for count, (run, x, frames, errors, iterations) in enumerate(pool.map(run_job, work), 1):
            run.done[x] += frames
            run.errors[x] += errors
            run.half_iterations[x] += 2.0 * iterations * frames
            if count % 20 == 0:
                print(f"accuracy: {count}/{len(work)} jobs, {time.time() - started:.0f} s", flush=True)
    return len(work), (time.time() - started) / 60.0


def analyse(selected):
    """Report lines and the list of missed targets."""
    report = []
    missed = []
    cross = {}
    curved = {}
    for run in RUNS:
        if run.name not in selected:
            cross[run.name] = None
            report.append(f"{run.label}: not run")
            missed.append(f"{run.name} not run")
            continue
        target = ENERGY_FER if run.name == "crc_stop" else ACCURACY_FER
        cross[run.name] = crossing(run, target)
        if cross[run.name] is None:
            report.append(f"{run.label}: FER {target:g} not bracketed by two points with errors")
            if run.name != "max_log":
                missed.append(run.name)
            continue
        x, sigma, lo, hi, _ = cross[run.name]
        curved[run.name] = curved_crossing(run, target, lo, hi)
        fit = "no quadratic fit" if curved[run.name] is None else f"quadratic fit {curved[run.name]:.3f} dB"
        report.append(f"{run.label}: FER {target:g} at {x:.3f} dB (sigma {sigma:.3f} dB, "
                      f"between {lo:.2f} and {hi:.2f} dB, {fit})")

    # GAPS
    for name in ("log_map", "log_map_esd", "max_log"):
        if cross["float"] is None or cross[name] is None:
            continue
        gap = cross[name][0] - cross["float"][0]
        sigma = math.hypot(cross[name][1], cross["float"][1])
        fit = ""
        if curved.get(name) is not None and curved.get("float") is not None:
            fit = f", quadratic fit {curved[name] - curved['float']:.3f} dB"
        line = f"{name} gap {gap:.3f} dB (sigma {sigma:.3f} dB{fit})"
        if name in ("log_map", "log_map_esd"):
            verdict = "met" if gap <= ACCURACY_LIMIT_DB else "missed"
            line = f"accuracy: {line}, target {ACCURACY_LIMIT_DB} dB, {verdict}"
            if verdict == "missed":
                missed.append(f"accuracy of {name}")
        else:
            line += ", for information"
        report.append(line)

    # ITERATIONS AT 1% FER
    if cross["crc_stop"] is not None:
        run = next(run for run in RUNS if run.name == "crc_stop")
        x, _, lo, hi, t = cross["crc_stop"]
        mean = run.mean_iterations(lo) + t * (run.mean_iterations(hi) - run.mean_iterations(lo))
        verdict = "met" if mean <= ENERGY_LIMIT_ITERATIONS else "missed"
        report.append(f"energy: {mean:.2f} mean full iterations at {x:.3f} dB, "
                      f"target {ENERGY_LIMIT_ITERATIONS:g}, {verdict}")
        if verdict == "missed":
            missed.append("iterations")
    return report, missed


def main():
    parser = argparse.ArgumentParser(
        description="Accuracy bound of the fixed-point model against a floating-point log-MAP decoder.")
    parser.add_argument("--model", help="Verilated stn_fer binary")
    parser.add_argument("--out", required=True, help="folder for the point and result tables")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--scale", type=float, default=1.0, help="fraction of the frame counts")
    parser.add_argument("--points", help="analyse this point table instead of simulating")
    parser.add_argument("--runs", default=",".join(run.name for run in RUNS),
                        help="comma-separated runs to simulate")
    parser.add_argument("--window", type=float, nargs=2, metavar=("LO", "HI"),
                        help="simulate only the points from LO to HI dB")
    parser.add_argument("--reuse", help="take the runs not simulated from this point table of an earlier run")
    parser.add_argument("--esd-thresh", type=int, required=True, help="early-state-decision threshold")
    parser.add_argument("--esd-start", type=int, required=True, help="first iteration with decisions")
    parser.add_argument("--radix", type=int, choices=(2, 4), default=2,
                        help="4 runs the model's radix-4 mode, which the floating-point decoder ignores")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    selected = args.runs.split(",")
    unknown = [name for name in selected if name not in [run.name for run in RUNS]]
    if unknown:
        parser.error(f"unknown runs: {', '.join(unknown)}")
    esd_args = [f"+FER_ESD_THRESH={args.esd_thresh}", f"+FER_ESD_START={args.esd_start}"]

    if args.points:
        selected = load_points(args.points)
        summary = f"points read from {args.points}"
    elif args.model:
        if args.reuse:
            reused = [name for name in load_points(args.reuse, exclude=selected)]
        count, minutes = simulate(args.model, args.jobs, args.scale, esd_args, selected, args.window, args.radix)
        for run in RUNS:
            if run.name in selected:
                run.es_n0 = [x for x in run.es_n0 if run.done[x] > 0]
        frames = sum(sum(run.done.values()) for run in RUNS if run.name in selected)
        if args.reuse:
            selected = selected + reused
        summary = f"{count} jobs, {frames} frames, {minutes:.1f} min on {args.jobs} processes"
        if args.reuse:
            summary += f", {', '.join(reused)} taken from {args.reuse}"
    else:
        parser.error("either --model or --points is needed")

    # POINT TABLE
    lines = ["run es_n0_db frames errors fer mean_iterations"]
    for run in RUNS:
        if run.name not in selected:
            continue
        for x in run.es_n0:
            lines.append(f"{run.name} {x:.2f} {run.done[x]} {run.errors[x]} {run.fer(x):.5f} "
                         f"{run.mean_iterations(x):.3f}")
    if not args.points:
        with open(os.path.join(args.out, "points.txt"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))

    report, missed = analyse(selected)
    report.append(f"early state decision: threshold {args.esd_thresh}, start iteration {args.esd_start}")
    if not args.points:
        report.append(f"fixed-point model in its radix-{args.radix} mode, frame scale {args.scale:g}")
    report.append(summary)
    with open(os.path.join(args.out, "results.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    if missed:
        print(f"accuracy: FAILED ({', '.join(missed)})")
        sys.exit(1)
    print("accuracy: all targets met")


if __name__ == "__main__":
    main()
