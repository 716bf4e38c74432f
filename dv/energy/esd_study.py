#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

K = 6144

# stop rule: CRC stop, sign count
STOPS = {
    "crc": (1, None),
    "sign": (0, "sign"),
    "both": (1, "sign"),
    "none": (0, None),
}


def job_seed(es_n0, chunk):
    # seeded by the point's value, so every setting and stop rule decodes the same frames
    return 1000 * int(round(100 * (es_n0 + 10))) + chunk + 1


def run_job(job):
    key, seed, command = job
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{' '.join(command)} exited with {result.returncode}\n{result.stderr}")
    point = None
    failed = None
    for line in result.stdout.splitlines():
        fields = line.split()
        if fields and fields[0] == "frame_errors":
            failed = [int(x) for x in fields[2:]]
        elif len(fields) == 9 and fields[0].lstrip("-").replace(".", "", 1).isdigit():
            point = fields
    if point is None or failed is None:
        raise RuntimeError(f"{' '.join(command)} printed no result\n{result.stdout}")
    frames = int(point[1])
    if len(failed) != int(point[2]):
        raise RuntimeError(f"{' '.join(command)} listed {len(failed)} failed frames for {point[2]} errors")
    return key, seed, {
        "frames": frames,
        "errors": int(point[2]),
        "half": round(2.0 * float(point[3]) * frames),
        "metric": int(point[4]) + int(point[5]),
        "decided": int(point[6]) + int(point[7]),
        "boundary": int(point[8]),
        "failed": {(seed, frame) for frame in failed},
    }


def setting_name(setting):
    if setting is None:
        return "off"
    name = f"T{setting[0]} S{setting[1]}"
    return name + " no-exchange" if setting[2] else name


def main():
    parser = argparse.ArgumentParser(
        description="Early-state-decision study of the model against the same frames without it.")
    parser.add_argument("--model", required=True, help="Verilated stn_fer binary")
    parser.add_argument("--out", required=True)
    parser.add_argument("--name", default="esd_study", help="name of the result files")
    parser.add_argument("--es-n0", type=float, nargs="+", default=[-4.26], help="points in dB")
    parser.add_argument("--frames", type=int, nargs="+", default=[1000],
                        help="frames per setting, one count for every point or one per point")
    parser.add_argument("--chunk", type=int, default=250, help="frames per job")
    parser.add_argument("--limit", type=int, default=8, help="iteration limit")
    parser.add_argument("--stop", choices=sorted(STOPS), default="crc")
    parser.add_argument("--sign", type=int, default=3, help="sign-stability count of the sign rule")
    parser.add_argument("--thresholds", type=int, nargs="+", default=[50])
    parser.add_argument("--starts", type=int, nargs="+", default=[4])
    parser.add_argument("--no-exchange", action="store_true",
                        help="add each setting again without the decided-bit exchange (diagnostic)")
    parser.add_argument("--first-chunk", type=int, default=0,
                        help="first job of each point, to add frames to an earlier run")
    parser.add_argument("--add", nargs="+", default=[],
                        help="job lists of earlier runs of the same settings to count in")
    parser.add_argument("--no-baseline", action="store_true",
                        help="take the runs without early state decision from the --add lists")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--radix", type=int, choices=(2, 4), default=2, help="radix of the model's engines")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if len(args.frames) not in (1, len(args.es_n0)):
        parser.error("--frames takes one count or one per point")
    frames = dict(zip(args.es_n0, args.frames * len(args.es_n0) if len(args.frames) == 1 else args.frames))

    crc_stop, sign_rule = STOPS[args.stop]
    sign = args.sign if sign_rule else 0
    settings = [None] + [(t, s, False) for s in args.starts for t in args.thresholds]
    if args.no_exchange:
        settings += [(t, s, True) for s in args.starts for t in args.thresholds]
    work = []
    for x in args.es_n0:
        for chunk in range(args.first_chunk, args.first_chunk + frames[x] // args.chunk):
            seed = job_seed(x, chunk)
            for setting in settings:
                if setting is None and args.no_baseline:
                    continue
                esd = ["+FER_ESD=0"] if setting is None else \
                    ["+FER_ESD=1", f"+FER_ESD_THRESH={setting[0]}", f"+FER_ESD_START={setting[1]}",
                     f"+FER_ESD_NO_EXCHANGE={int(setting[2])}"]
                work.append(((setting, x), seed,
                             [args.model, f"+verilator+seed+{seed}", "+verilator+quiet",
                              f"+FER_K={K}", f"+FER_FRAMES={args.chunk}", f"+FER_START={x:.2f}",
                              "+FER_POINTS=1", f"+FER_SEED={seed}", f"+FER_ITER={args.limit}",
                              f"+FER_CRC_STOP={crc_stop}", f"+FER_SIGN={sign}", "+FER_LIST_ERRORS=1",
                              f"+FER_RADIX={args.radix}"] + esd))

    totals = {}
    names = {setting_name(setting).replace(' ', '_'): setting for setting in settings}
    for path in args.add:
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                x, name = float(fields[0]), fields[1]
                if name not in names or x not in args.es_n0:
                    continue
                seed = int(fields[2])
                total = totals.setdefault((names[name], x), {"frames": 0, "errors": 0, "half": 0, "metric": 0,
                                                              "decided": 0, "boundary": 0, "failed": set()})
                for index, key in enumerate(("frames", "errors", "half", "metric", "decided", "boundary")):
                    total[key] += int(fields[3 + index])
                total["failed"] |= {(seed, int(frame)) for frame in fields[9:]}
    raw = open(os.path.join(args.out, f"{args.name}_jobs.txt"), "w")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for count, (key, seed, part) in enumerate(pool.map(run_job, work), 1):
            raw.write(f"{key[1]:.2f} {setting_name(key[0]).replace(' ', '_')} {seed} {part['frames']} "
                      f"{part['errors']} {part['half']} {part['metric']} {part['decided']} {part['boundary']} "
                      f"{' '.join(str(frame) for _, frame in sorted(part['failed']))}\n")
            raw.flush()
            total = totals.setdefault(key, {"frames": 0, "errors": 0, "half": 0, "metric": 0,
                                            "decided": 0, "boundary": 0, "failed": set()})
            for name in ("frames", "errors", "half", "metric", "decided", "boundary"):
                total[name] += part[name]
            total["failed"] |= part["failed"]
            print(f"{args.name}: {count}/{len(work)} jobs", file=sys.stderr, flush=True)

    stop = {"crc": "CRC stop", "sign": f"sign count {sign}", "both": f"CRC stop and sign count {sign}",
            "none": "no stop"}[args.stop]
    lines = [f"{stop}, limit {args.limit}, radix-{args.radix} engines",
             "es_n0 setting frames errors FER lost gained iterations metric/bit saving "
             "metric+boundary/bit saving decided/bit"]
    losses = []
    for x in sorted(args.es_n0):
        base = totals[(None, x)]
        for setting in settings:
            total = totals[(setting, x)]
            bits = total["frames"] * K
            both = total["metric"] + total["boundary"]
            base_both = base["metric"] + base["boundary"]
            lost = sorted(total["failed"] - base["failed"])
            gained = base["failed"] - total["failed"]
            losses += [(x, setting_name(setting), seed, frame) for seed, frame in lost]
            lines.append(f"{x:.2f} {setting_name(setting).replace(' ', '_')} {total['frames']} {total['errors']} "
                         f"{total['errors'] / total['frames']:.5f} {len(lost)} {len(gained)} "
                         f"{total['half'] / (2.0 * total['frames']):.3f} {total['metric'] / bits:.3f} "
                         f"{100.0 * (1.0 - total['metric'] / base['metric']):.2f}% {both / bits:.3f} "
                         f"{100.0 * (1.0 - both / base_both):.2f}% {total['decided'] / bits:.3f}")
    lines.append("lost: frames in error with the setting and correct without it; gained: the reverse")
    with open(os.path.join(args.out, f"{args.name}.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(args.out, f"{args.name}_lost.txt"), "w") as handle:
        handle.write("es_n0 setting seed frame\n")
        handle.writelines(f"{x:.2f} {name.replace(' ', '_')} {seed} {frame}\n" for x, name, seed, frame in losses)
    print("\n".join(lines))
    if any(totals[(None, x)]["metric"] == 0 for x in args.es_n0):
        print("esd-study: the state-metric count is zero without early state decision")
        sys.exit(1)


if __name__ == "__main__":
    main()
