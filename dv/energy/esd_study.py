#!/usr/bin/env python3
import argparse
import math
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

K = 6144


def run_job(job):
    setting, seed, command = job
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(command)} exited with {result.returncode}\n{result.stderr}")
    point = None
    failed = []
    for line in result.stdout.splitlines():
        fields = line.split()
        if fields and fields[0] == "frame_errors":
            failed = [int(x) for x in fields[2:]]
        elif len(fields) == 8 and fields[0].lstrip("-").replace(".", "", 1).isdigit():
            point = fields
    if point is None:
        raise RuntimeError(f"{' '.join(command)} printed no result\n{result.stdout}")
    frames = int(point[1])
    return setting, seed, {
        "frames": frames,
        "errors": int(point[2]),
        "half": round(2.0 * float(point[3]) * frames),
        "metric": int(point[4]) + int(point[5]),
        "decided": int(point[6]) + int(point[7]),
        "failed": {(seed, frame) for frame in failed},
    }


def main():
    parser = argparse.ArgumentParser(
        description="Early-state-decision sweep of the model at one Es/N0, CRC stop on.")
    parser.add_argument("--model", required=True, help="Verilated stn_fer binary")
    parser.add_argument("--out", required=True)
    parser.add_argument("--es-n0", type=float, default=-4.26)
    parser.add_argument("--frames", type=int, default=1000, help="frames per setting")
    parser.add_argument("--chunk", type=int, default=250, help="frames per job")
    parser.add_argument("--limit", type=int, default=8, help="iteration limit")
    parser.add_argument("--thresholds", type=int, nargs="+", default=[20, 30, 40, 60, 80, 120])
    parser.add_argument("--starts", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    settings = [None] + [(t, s) for s in args.starts for t in args.thresholds]
    seeds = list(range(1, args.frames // args.chunk + 1))
    work = []
    for setting in settings:
        esd = ["+FER_ESD=0"] if setting is None else \
            ["+FER_ESD=1", f"+FER_ESD_THRESH={setting[0]}", f"+FER_ESD_START={setting[1]}"]
        for seed in seeds:
            # the same seeds in every setting, so every setting decodes the same frames
            work.append((setting, seed, [args.model, f"+verilator+seed+{seed}", "+verilator+quiet",
                                         f"+FER_K={K}", f"+FER_FRAMES={args.chunk}",
                                         f"+FER_START={args.es_n0:.2f}", "+FER_POINTS=1",
                                         f"+FER_SEED={seed}", f"+FER_ITER={args.limit}",
                                         "+FER_CRC_STOP=1", "+FER_SIGN=0", "+FER_LIST_ERRORS=1"] + esd))

    totals = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for setting, _, part in pool.map(run_job, work):
            total = totals.setdefault(setting, {"frames": 0, "errors": 0, "half": 0, "metric": 0,
                                                "decided": 0, "failed": set()})
            for name in ("frames", "errors", "half", "metric", "decided"):
                total[name] += part[name]
            total["failed"] |= part["failed"]

    base = totals[None]
    lines = [f"Es/N0 {args.es_n0:.2f} dB, {base['frames']} frames per setting, CRC stop, limit {args.limit}",
             "T   S  FER     lost gained iterations metric/bit saving decided/bit"]
    for setting in settings:
        total = totals[setting]
        bits = total["frames"] * K
        metric = total["metric"] / bits
        saving = 1.0 - total["metric"] / base["metric"]
        lost = len(total["failed"] - base["failed"])
        gained = len(base["failed"] - total["failed"])
        name = "off   " if setting is None else f"{setting[0]:<3} {setting[1]:<2}"
        lines.append(f"{name} {total['errors'] / total['frames']:.4f} {lost:4} {gained:6} "
                     f"{total['half'] / (2.0 * total['frames']):10.3f} {metric:10.3f} "
                     f"{100.0 * saving:5.1f}% {total['decided'] / bits:11.3f}")
    lines.append("lost: frames in error with the setting and correct without it; gained: the reverse")
    with open(os.path.join(args.out, "esd_study.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if base["metric"] == 0 or math.isclose(base["metric"], 0.0):
        print("esd-study: the state-metric count is zero without early state decision")
        sys.exit(1)


if __name__ == "__main__":
    main()
