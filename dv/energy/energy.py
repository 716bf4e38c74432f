#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

SAVING_TARGET = 0.15
ITERATION_TARGET = 3.0
COUNTERS = ("llr_rd", "llr_wr", "extr_rd", "extr_wr", "metric_rd", "metric_wr",
            "decided_rd", "decided_wr", "boundary", "hard", "dropped")
FIELDS = ("seed", "job", "esd", "k", "half", "stop", "status", "crc", "errors") + COUNTERS
STOPS = {"crc": "CRC stop", "sign": "sign count", "both": "CRC stop and sign count", "none": "no stop"}


def status_ok(text):
    try:
        return int(text, 0) == 0
    except ValueError:
        return text.upper() in ("OK", "STATUS_OK", "DECODED")


def crc_failed(text):
    try:
        return int(text, 0) == 2
    except ValueError:
        return text.upper() in ("FAIL", "CRC_FAIL")


def run_seed(args, seed, esd):
    """Run one seed with early state decision on or off; jobs and problems."""
    log = os.path.join(args.out, f"energy_{seed}_esd{esd}.log")
    command = [args.sim, "+TEST=energy", f"+SEED={seed}", f"+JOBS={args.jobs}",
               f"+ES_N0={args.es_n0}", f"+ESD={esd}", f"+ESD_THRESH={args.thresh}",
               f"+ESD_START={args.start}", f"+STOP={args.stop}", f"+SIGN={args.sign}",
               f"+ITER_LIMIT={args.limit}", f"+STN_QPP_TABLE={args.qpp}",
               f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{log[:-4]}.cov.dat"]
    problems = []
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) \
            else (error.stdout or "")
        problems.append(f"seed {seed} esd {esd}: timed out after {args.timeout} s")
        result = None
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n" + output)

    jobs = {}
    for line in output.splitlines():
        if not line.startswith("ENERGY "):
            continue
        values = dict(item.split("=", 1) for item in line.split()[1:] if "=" in item)
        missing = [name for name in FIELDS if name not in values]
        if missing:
            problems.append(f"seed {seed} esd {esd}: line without {', '.join(missing)}: {line}")
            continue
        if int(values["esd"]) != esd or int(values["seed"]) != seed:
            problems.append(f"seed {seed} esd {esd}: line of another run: {line}")
            continue
        job = int(values["job"])
        if job in jobs:
            problems.append(f"seed {seed} esd {esd}: job {job} reported twice")
        jobs[job] = values
    if result is not None and result.returncode != 0:
        problems.append(f"seed {seed} esd {esd}: simulator exited with {result.returncode}")
    if f"TEST energy SEED {seed}: PASS" not in output:
        problems.append(f"seed {seed} esd {esd}: no PASS verdict (see {log})")
    if len(jobs) != args.jobs:
        problems.append(f"seed {seed} esd {esd}: {len(jobs)} ENERGY lines for {args.jobs} jobs")
    for job, values in sorted(jobs.items()):
        if not status_ok(values["status"]):
            problems.append(f"seed {seed} esd {esd}: job {job} ended with status {values['status']}")
    return seed, esd, jobs, problems


def totals(jobs):
    bits = sum(int(job["k"]) for job in jobs)
    total = {name: sum(int(job[name]) for job in jobs) for name in COUNTERS}
    return {
        "jobs": len(jobs),
        "metric": (total["metric_rd"] + total["metric_wr"]) / bits,
        "state": (total["metric_rd"] + total["metric_wr"] + total["boundary"]) / bits,
        "metric_rd": total["metric_rd"] / bits,
        "metric_wr": total["metric_wr"] / bits,
        "decided": (total["decided_rd"] + total["decided_wr"]) / bits,
        "iterations": sum(int(job["half"]) for job in jobs) / (2.0 * len(jobs)),
        "crc_fail": sum(crc_failed(job["crc"]) for job in jobs) / len(jobs),
        "fer": sum(int(job["errors"]) != 0 for job in jobs) / len(jobs),
        "dropped": total["dropped"] / bits,
    }


def main():
    parser = argparse.ArgumentParser(
        description="State-metric access saving of early state decision from the block's counters.")
    parser.add_argument("--sim", required=True, help="top-level testbench simulator")
    parser.add_argument("--out", required=True, help="folder for logs and the summary")
    parser.add_argument("--seeds", type=int, nargs="+", required=True)
    parser.add_argument("--jobs", type=int, default=4, help="K = 6,144 jobs per seed")
    parser.add_argument("--es-n0", type=float, required=True, help="Es/N0 in dB")
    parser.add_argument("--thresh", type=int, required=True)
    parser.add_argument("--start", type=int, required=True)
    parser.add_argument("--stop", choices=sorted(STOPS), default="crc", help="stop rule of the jobs")
    parser.add_argument("--sign", type=int, default=3, help="sign-stability count of the sign and both rules")
    parser.add_argument("--limit", type=int, default=8, help="iteration limit")
    parser.add_argument("--parallel", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per simulator run")
    parser.add_argument("--qpp", required=True, help="LTE QPP table")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    work = [(seed, esd) for seed in args.seeds for esd in (0, 1)]
    begin = time.monotonic()
    problems = []
    runs = {}
    with ThreadPoolExecutor(max_workers=args.parallel) as pool:
        for seed, esd, jobs, seed_problems in pool.map(lambda item: run_seed(args, *item), work):
            runs[(seed, esd)] = jobs
            problems += seed_problems
    minutes = (time.monotonic() - begin) / 60.0

    # PAIRED JOBS
    paired = {0: [], 1: []}
    differ = 0
    lost = []
    gained = []
    for seed in args.seeds:
        off, on = runs[(seed, 0)], runs[(seed, 1)]
        for job in sorted(set(off) & set(on)):
            if off[job]["k"] != on[job]["k"]:
                problems.append(f"seed {seed} job {job}: K {off[job]['k']} without and {on[job]['k']} with ESD")
                continue
            paired[0].append(off[job])
            paired[1].append(on[job])
            differ += off[job]["crc"] != on[job]["crc"]
            failed = (int(off[job]["errors"]) != 0, int(on[job]["errors"]) != 0)
            if failed == (False, True):
                lost.append(f"{seed}/{job}")
            if failed == (True, False):
                gained.append(f"{seed}/{job}")
    if not paired[0]:
        problems.append("no job completed both with and without early state decision")

    stop = STOPS[args.stop] + (f" {args.sign}" if args.stop in ("sign", "both") else "")
    lines = [f"energy: {stop}, limit {args.limit}, Es/N0 {args.es_n0:.2f} dB, threshold {args.thresh}, "
             f"start iteration {args.start}, seeds {' '.join(str(seed) for seed in args.seeds)}, "
             f"{args.jobs} jobs each, {minutes:.1f} minutes on {args.parallel} simulators"]
    saving = None
    if paired[0]:
        off, on = totals(paired[0]), totals(paired[1])
        lines.append("esd jobs metric/bit metric_rd/bit metric_wr/bit metric+boundary/bit decided/bit iterations "
                     "crc_fail    fer dropped/bit")
        for name, row in (("off", off), ("on", on)):
            lines.append(f"{name:3} {row['jobs']:4} {row['metric']:10.3f} {row['metric_rd']:13.3f} "
                         f"{row['metric_wr']:13.3f} {row['state']:19.3f} {row['decided']:11.3f} "
                         f"{row['iterations']:10.2f} {row['crc_fail']:8.4f} {row['fer']:6.4f} "
                         f"{row['dropped']:11.3f}")
        if off["metric"] == 0.0:
            problems.append("the state-metric counters read zero without early state decision")
        else:
            # boundary vectors hold backward metrics, so they count with the forward-metric arrays
            saving = 1.0 - on["state"] / off["state"]
            verdict = "met" if saving >= SAVING_TARGET else "missed"
            lines.append(f"saving of forward-metric accesses per bit: "
                         f"{100.0 * (1.0 - on['metric'] / off['metric']):.2f}%")
            lines.append(f"saving of state-metric accesses per bit (forward-metric and boundary): "
                         f"{100.0 * saving:.2f}% (target at least {100.0 * SAVING_TARGET:.0f}%), {verdict}")
            if verdict == "missed":
                problems.append(f"state-metric saving {100.0 * saving:.1f}% below the target")
        if off["decided"] != 0.0:
            problems.append("decided-state memory accessed by jobs without early state decision")
        lines.append(f"mean full iterations with early state decision: {on['iterations']:.2f} "
                     f"(target at most {ITERATION_TARGET:g}, reported, not checked here)")
        lines.append(f"jobs whose CRC result differs with early state decision: {differ}")
        # a frame fails when any decoded bit differs from the transmitted block
        lines.append(f"frames lost to early state decision (fail with it, pass without): {len(lost)}"
                     + (f" ({' '.join(lost)})" if lost else ""))
        lines.append(f"frames gained (pass with it, fail without): {len(gained)}"
                     + (f" ({' '.join(gained)})" if gained else ""))
        # the decoder note: without decisions every stage of every half-iteration writes and reads once
        uneven = [job for job in paired[0]
                  if not int(job["metric_rd"]) == int(job["metric_wr"]) == int(job["k"]) * int(job["half"])]
        lines.append(f"jobs without early state decision whose state-metric reads or writes differ from "
                     f"K per half-iteration: {len(uneven)} (reported, not checked here)")
    lines += [f"problem: {problem}" for problem in problems]
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if problems:
        print("energy: FAILED")
        sys.exit(1)
    print("energy: passed")


if __name__ == "__main__":
    main()
