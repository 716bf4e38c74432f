#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

COLUMNS = ("es_n0", "seed", "frame", "errors_off", "errors_on", "errors_no_exchange", "half_on",
           "wrong_states", "lowest_wrong_margin", "wrong_below_60_70_80_100", "h", "dec", "engine", "local", "window", "in_window", "margin", "neighbours",
           "flagged", "flagged_inputs", "wrong_apriori", "largest_wrong_apriori", "wrong_sys",
           "wrong_hard_read", "wrong_on_before", "wrong_off_before", "wrong_off_after",
           "changed_on_last_two", "changed_on_h-1")


def classify(job):
    x, seed, frame, command = job
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(command)} exited with {result.returncode}\n{result.stderr}")
    row = {"es_n0": f"{x:.2f}", "seed": str(seed), "frame": str(frame)}
    for line in result.stdout.splitlines():
        if not line.startswith("DIAG ") or line.startswith("DIAG half"):
            continue
        if line.startswith("DIAG first h="):
            head, _, neighbours = line.partition(" neighbours=")
            row["neighbours"] = neighbours.strip().replace(" ", ",")
            line = head
        for item in line.split()[1:]:
            if "=" in item:
                name, value = item.split("=", 1)
                row[name.replace("flagged_inputs_k-4..k+1", "flagged_inputs")] = value
    if "errors_on" not in row:
        raise RuntimeError(f"{' '.join(command)} printed no result\n{result.stdout}")
    return row


def main():
    parser = argparse.ArgumentParser(description="First wrong early state decision of every lost frame.")
    parser.add_argument("--diag", required=True, help="Verilated stn_esd_diag binary")
    parser.add_argument("--lost", required=True, help="lost-frame list of esd_study.py")
    parser.add_argument("--out", required=True, help="classification table")
    parser.add_argument("--limit", type=int, required=True)
    parser.add_argument("--stop", choices=("crc", "sign", "both", "none"), default="none")
    parser.add_argument("--sign", type=int, default=3, help="sign-stability count of the sign rule")
    parser.add_argument("--thresh", type=int, default=50)
    parser.add_argument("--start", type=int, default=4)
    parser.add_argument("--setting", default="T50_S4", help="setting name in the lost-frame list")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    crc_stop = int(args.stop in ("crc", "both"))
    sign = args.sign if args.stop in ("sign", "both") else 0
    work = []
    with open(args.lost) as handle:
        for line in handle.read().splitlines()[1:]:
            x, setting, seed, frame = line.split()
            if setting != args.setting:
                continue
            x, seed, frame = float(x), int(seed), int(frame)
            work.append((x, seed, frame, [args.diag, f"+verilator+seed+{seed}", "+verilator+quiet",
                                          f"+DIAG_SEED={seed}", f"+DIAG_FRAME={frame}", f"+DIAG_ES_N0={x:.2f}",
                                          f"+DIAG_ITER={args.limit}", f"+DIAG_CRC_STOP={crc_stop}",
                                          f"+DIAG_SIGN={sign}", f"+DIAG_THRESH={args.thresh}",
                                          f"+DIAG_START={args.start}"]))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(classify, work))
    lines = [" ".join(COLUMNS)] + [" ".join(row.get(name, "-") for name in COLUMNS) for row in rows]
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if any(row["errors_off"] != "0" or row["errors_on"] == "0" for row in rows):
        print("esd-loss: a listed frame is not lost in the replay")
        sys.exit(1)


if __name__ == "__main__":
    main()
