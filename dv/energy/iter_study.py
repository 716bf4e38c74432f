#!/usr/bin/env python3
import argparse
import math
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

TARGET_FER = 0.01
FLOAT_DECODER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "float", "turbo_float.py")
FLOAT_POINTS = [-4.40, -4.35, -4.30, -4.26, -4.00, -3.80]

# name, training length, flipped positions
VARIANTS = [
    ("model", 0, 0),
    ("train", 32, 0),
    ("train_flip", 32, 8),
]


def run_job(job):
    variant, x, seed, command = job
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(command)} exited with {result.returncode}\n{result.stderr}")
    for line in result.stdout.splitlines():
        fields = line.split()
        if not fields or not fields[0].lstrip("-").replace(".", "", 1).isdigit():
            continue
        frames = int(fields[1])
        if variant == "float_genie" and len(fields) == 5:
            return variant, x, frames, int(fields[2]), float(fields[4]) * frames, 0
        if len(fields) == 9:
            return variant, x, frames, int(fields[2]), float(fields[3]) * frames, int(fields[4])
    raise RuntimeError(f"{' '.join(command)} printed no result\n{result.stdout}")


def main():
    parser = argparse.ArgumentParser(description="Mean iterations of decoder variants around the 1% FER point.")
    parser.add_argument("--model", required=True, help="Verilated stn_iter_study binary")
    parser.add_argument("--out", required=True)
    parser.add_argument("--es-n0", type=float, nargs="+", default=[-4.30, -4.26])
    parser.add_argument("--frames", type=int, default=1000, help="frames per variant and point")
    parser.add_argument("--chunk", type=int, default=250)
    parser.add_argument("--float-frames", type=int, default=256, help="frames per point of the float decoder")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    work = []
    for name, train, flips in VARIANTS:
        for x in args.es_n0:
            for seed in range(1, args.frames // args.chunk + 1):
                work.append((name, x, seed, [args.model, f"+verilator+seed+{seed}", "+verilator+quiet",
                                             f"+STUDY_FRAMES={args.chunk}", f"+STUDY_SEED={seed}",
                                             f"+STUDY_ES_N0={x:.2f}", f"+STUDY_TRAIN={train}",
                                             f"+STUDY_FLIPS={flips}"]))
    # floating-point log-MAP over the whole block, stopped by a genie at its first correct half-iteration
    seed = 1
    for x in FLOAT_POINTS:
        for _ in range(args.float_frames // 256):
            work.append(("float_genie", x, seed, [sys.executable, FLOAT_DECODER, "--genie", "--iterations", "8",
                                                  "--frames", "256", "--batch", "128", "--seed", str(seed),
                                                  "--", f"{x:.2f}"]))
            seed += 1
    totals = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, x, frames, errors, iterations, undetected in pool.map(run_job, work):
            total = totals.setdefault((name, x), [0, 0, 0.0, 0])
            total[0] += frames
            total[1] += errors
            total[2] += iterations
            total[3] += undetected

    lines = ["variant    Es/N0  frames errors undetected FER     iterations"]
    summary = ["variant    1% FER point (dB)  iterations there"]
    for name, x_list in [(name, args.es_n0) for name, _, _ in VARIANTS] + [("float_genie", FLOAT_POINTS)]:
        points = []
        for x in sorted(x_list):
            frames, errors, iterations, undetected = totals[(name, x)]
            points.append((x, errors / frames, iterations / frames))
            lines.append(f"{name:10} {x:6.2f} {frames:6} {errors:6} {undetected:10} {errors / frames:.4f} "
                         f"{iterations / frames:10.3f}")
        # log-linear interpolation between the two points either side of 1%
        found = None
        for (x0, p0, i0), (x1, p1, i1) in zip(points, points[1:]):
            if p0 >= TARGET_FER >= p1 and p1 > 0.0 and p0 > p1:
                t = (math.log(TARGET_FER) - math.log(p0)) / (math.log(p1) - math.log(p0))
                found = (x0 + t * (x1 - x0), i0 + t * (i1 - i0))
        summary.append(f"{name:10} " + ("not bracketed" if found is None else f"{found[0]:17.3f}  {found[1]:16.2f}"))
        if name == "float_genie":
            for (x0, _, i0), (x1, _, i1) in zip(points, points[1:]):
                if i0 > 3.0 >= i1:
                    summary.append(f"float_genie reaches 3 iterations at {x0 + (i0 - 3.0) / (i0 - i1) * (x1 - x0):.2f} dB")
    with open(os.path.join(args.out, "iter_study.txt"), "w") as handle:
        handle.write("\n".join(lines + summary) + "\n")
    print("\n".join(lines + summary))
    if any("not bracketed" in line for line in summary):
        sys.exit(1)


if __name__ == "__main__":
    main()
