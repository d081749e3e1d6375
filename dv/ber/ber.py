#!/usr/bin/env python3
"""BER of the bit-true and floating-point models against Eb/N0 on the same generated blocks."""

import argparse
import math
import multiprocessing
import os
import sys
import time

# one BLAS thread per worker, because the workers already fill the cores and the 4x4 systems
# only slow down when threaded
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS", "BLIS_NUM_THREADS",
                 "VECLIB_MAXIMUM_THREADS", "NUMEXPR_NUM_THREADS"):
    os.environ[variable] = "1"

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import pfd_bittrue as bt  # noqa: E402
import pfd_float as fl  # noqa: E402
import pfd_link as link  # noqa: E402

TARGET_BER = 1e-3
GAP_LIMIT_DB = 0.5
ITERATIONS = 5
PIVOT_FLOOR = 64
SEED = 1
MODELS = ("float", "bittrue")

# Eb counts payload bits: a QPSK block carries 1,006 of them in 1,024 unit-energy symbols, while the
# link generator takes Eb = Es, so its argument sits 0.077 dB below the Eb/N0 reported here
PAYLOAD_BITS = {bt.QPSK: bt.QPSK_PAYLOAD_BITS, bt.QAM16: bt.QAM_PAYLOAD_BITS}

CHANNELS = {
    "equal5": {"profile": "equal5", "users": 0x3F, "antennas": 0xF, "index": 1,
               "title": "equal-power 5-tap channel, 6 users, 4 antennas"},
    "sui5": {"profile": "sui5", "users": 0x03, "antennas": 0x3, "index": 2,
             "title": "SUI-5 profile, 2 users, 2 antennas"},
    "qam5": {"profile": "equal5", "users": 0x0F, "antennas": 0xF, "index": 3, "mode": bt.QAM16,
             "title": "equal-power 5-tap channel, 4 16-QAM users, 4 antennas"},
}

# full run: Eb/N0 points in dB and blocks per point
FULL_PLAN = {
    "equal5": {"ebn0": [-1.5, -1.0, -0.5, 0.0], "blocks": 200},
    "sui5": {"ebn0": [3.0, 4.0, 5.0, 6.0], "blocks": 400},
}

# short run on the first blocks of the same seeds: a point in the waterfall, where the bit-true
# BER must stay within SHORT_BER_FACTOR of the float BER, and a point above it, where both models
# must decode at least SHORT_DECODED_FRACTION of the user blocks
SHORT_PLAN = {
    "equal5": {"ebn0": [-1.0, 1.0], "blocks": 16},
    "sui5": {"ebn0": [4.0, 7.0], "blocks": 48},
}
# 16-QAM run, outside the requirement's target, on the first blocks of its own seeds
QAM_PLAN = {
    "qam5": {"ebn0": [4.0, 5.0, 6.0, 7.0], "blocks": 24},
}
SHORT_BER_FACTOR = 3.0
SHORT_DECODED_FRACTION = 0.9


def mode_of(channel):
    return CHANNELS[channel].get("mode", bt.QPSK)


def link_ebn0_db(ebn0_db, mode=bt.QPSK):
    """The link generator's Eb/N0 argument (its Es/N0) for an Eb/N0 per payload bit."""
    return ebn0_db + 10 * math.log10(PAYLOAD_BITS[mode] / bt.N)


def block_rng(channel, block):
    """Every model and every Eb/N0 point sees block `block` of a channel with the same draws."""
    return np.random.default_rng(np.random.SeedSequence([SEED, CHANNELS[channel]["index"], block]))


def generate(channel, ebn0_db, block):
    config = CHANNELS[channel]
    mode = mode_of(channel)
    return link.make_block(block_rng(channel, block), config["users"], config["antennas"],
                           link_ebn0_db(ebn0_db, mode), profile=config["profile"],
                           modes=[mode] * bt.NU if mode != bt.QPSK else None)


def float_inputs(block):
    """The quantized samples, estimates and N0 of a block in the scale of the floating-point model."""
    received = block["samples"].to_complex()
    h = block["h"].to_complex() * 2.0 ** block["eh"]
    n0 = block["n0"] * 4.0 ** block["eh"]
    return received, h, n0


def run_task(task):
    channel, ebn0_db, block_index, model = task
    config = CHANNELS[channel]
    block = generate(channel, ebn0_db, block_index)
    users, antennas = config["users"], config["antennas"]
    caps = [ITERATIONS] * bt.NU
    mode = mode_of(channel)
    modes = [mode] * bt.NU

    bt.monitor.clear()
    if model == "bittrue":
        released = bt.detect_job(block["samples"], block["h"], block["n0"], block["eh"], users, antennas,
                                 modes, caps, block["tables"], PIVOT_FLOOR, record=False)["released"]
    else:
        received, h, n0 = float_inputs(block)
        released = fl.detect_job(received, h, n0, users, antennas, caps, block["tables"], modes=modes)["released"]
    events = sorted({event[0] for event in bt.monitor.events})
    bt.monitor.clear()

    errors, failed, iterations = 0, 0, 0
    for u, payload in block["payloads"].items():
        errors += int(np.sum(released[u]["hard"][:PAYLOAD_BITS[mode]] != payload))
        failed += 0 if released[u]["crc_ok"] else 1
        iterations += released[u]["iterations"]
    return {"task": task, "errors": errors, "bits": PAYLOAD_BITS[mode] * len(block["payloads"]),
            "users": len(block["payloads"]), "failed": failed, "iterations": iterations,
            "events": events}


def tasks_of(plan):
    """Tasks, costliest first so that the pool ends evenly."""
    tasks = []
    for channel in CHANNELS:
        if channel not in plan:
            continue
        for ebn0_db in plan[channel]["ebn0"]:
            for block in range(plan[channel]["blocks"]):
                for model in MODELS:
                    tasks.append((channel, ebn0_db, block, model))
    cost = {"equal5": 6.0, "sui5": 1.0, "qam5": 6.0}
    tasks.sort(key=lambda task: (-cost[task[0]], task[1], task[2]))
    return tasks


def run(plan, jobs):
    tasks = tasks_of(plan)
    totals = {}
    for channel in plan:
        for ebn0_db in plan[channel]["ebn0"]:
            for model in MODELS:
                totals[(channel, ebn0_db, model)] = {"errors": 0, "bits": 0, "users": 0, "failed": 0,
                                                     "iterations": 0, "blocks": 0, "events": set()}
    started = time.time()
    step = max(1, len(tasks) // 50)
    with multiprocessing.Pool(jobs) as pool:
        for done, result in enumerate(pool.imap_unordered(run_task, tasks, chunksize=1), 1):
            channel, ebn0_db, _, model = result["task"]
            total = totals[(channel, ebn0_db, model)]
            for key in ("errors", "bits", "users", "failed", "iterations"):
                total[key] += result[key]
            total["blocks"] += 1
            total["events"].update(result["events"])
            if done % step == 0 or done == len(tasks):
                elapsed = time.time() - started
                print(f"{done}/{len(tasks)} tasks, {elapsed:.0f} s, about {elapsed / done * (len(tasks) - done):.0f} s "
                      "to go", file=sys.stderr, flush=True)
    return totals, time.time() - started


def crossing(points, target=TARGET_BER):
    """Eb/N0 where log BER crosses target between the last point at or above it and the next.

    Returns (value, None) or (None, reason) when the sweep cannot decide.
    """
    above = [i for i, (_, ber) in enumerate(points) if ber >= target]
    if not above:
        return None, f"BER is below {target:g} at every point, so the crossing lies below the swept range"
    i = above[-1]
    if i == len(points) - 1:
        return None, f"BER is {points[i][1]:.2e} at the last point, so the crossing lies above the swept range"
    (x0, b0), (x1, b1) = points[i], points[i + 1]
    if b1 == 0:
        return None, f"no errors at {x1:.2f} dB, so log BER cannot be interpolated from {x0:.2f} dB"
    return x0 + (math.log10(target) - math.log10(b0)) * (x1 - x0) / (math.log10(b1) - math.log10(b0)), None


def ber_of(total):
    return total["errors"] / total["bits"] if total["bits"] else float("nan")


def table(channel, plan, totals):
    lines = [f"{'Eb/N0 dB':>8} {'blocks':>6}   {'float BER':>9} {'errors':>7} {'failed':>6} {'iter':>4}"
             f"   {'bit-true BER':>12} {'errors':>7} {'failed':>6} {'iter':>4}"]
    for ebn0_db in plan[channel]["ebn0"]:
        f, b = totals[(channel, ebn0_db, "float")], totals[(channel, ebn0_db, "bittrue")]
        lines.append(f"{ebn0_db:8.2f} {f['blocks']:6d}   {ber_of(f):9.2e} {f['errors']:7d} {f['failed']:6d} "
                     f"{f['iterations'] / max(f['users'], 1):4.2f}   {ber_of(b):12.2e} {b['errors']:7d} "
                     f"{b['failed']:6d} {b['iterations'] / max(b['users'], 1):4.2f}")
    return lines


def header(mode, jobs, seconds):
    return [
        f"BER after {ITERATIONS} iterations with early termination on the CRC, over payload bits",
        f"Eb/N0 per payload bit and receive antenna (Eb = Es * {bt.N} / {bt.QPSK_PAYLOAD_BITS} for QPSK, "
        f"Es * {bt.N} / {bt.QAM_PAYLOAD_BITS} for 16-QAM)",
        f"mode {mode}, seed {SEED}, pivot floor {PIVOT_FLOOR}, {jobs} workers, run time {seconds / 60:.1f} min",
        "failed: user blocks whose CRC fails after their last iteration, iter: mean iterations per user",
        "",
    ]


def full_check(plan, totals):
    lines, passed = [], True
    for channel in plan:
        figures = {}
        reasons = []
        for model in MODELS:
            points = [(x, ber_of(totals[(channel, x, model)])) for x in plan[channel]["ebn0"]]
            figures[model], reason = crossing(points)
            if reason:
                reasons.append(f"{model}: {reason}")
        if reasons:
            passed = False
            lines.append(f"{channel}: FAIL, the check cannot decide ({'; '.join(reasons)})")
            continue
        gap = figures["bittrue"] - figures["float"]
        ok = gap <= GAP_LIMIT_DB
        passed = passed and ok
        lines.append(f"{channel}: Eb/N0 at BER {TARGET_BER:g}: float {figures['float']:.2f} dB, bit-true "
                     f"{figures['bittrue']:.2f} dB, gap {gap:+.2f} dB (limit {GAP_LIMIT_DB} dB): "
                     f"{'PASS' if ok else 'FAIL'}")
    return lines, passed


def short_check(plan, totals):
    lines, passed = [], True
    for channel in plan:
        waterfall, above = plan[channel]["ebn0"][0], plan[channel]["ebn0"][-1]
        f, b = totals[(channel, waterfall, "float")], totals[(channel, waterfall, "bittrue")]
        limit = SHORT_BER_FACTOR * ber_of(f)
        ber_ok = f["errors"] > 0 and ber_of(b) <= limit
        passed = passed and ber_ok
        reason = "" if f["errors"] else ", the float model made no errors, so the check cannot decide"
        lines.append(f"{channel} at {waterfall:.2f} dB: bit-true BER {ber_of(b):.2e}, at most {SHORT_BER_FACTOR:g} "
                     f"x float BER {ber_of(f):.2e}{reason}: {'PASS' if ber_ok else 'FAIL'}")

        decoded = {model: 1 - totals[(channel, above, model)]["failed"] / totals[(channel, above, model)]["users"]
                   for model in MODELS}
        decoded_ok = all(value >= SHORT_DECODED_FRACTION for value in decoded.values())
        passed = passed and decoded_ok
        lines.append(f"{channel} at {above:.2f} dB: decoded user blocks float {decoded['float']:.3f}, bit-true "
                     f"{decoded['bittrue']:.3f}, each at least {SHORT_DECODED_FRACTION:g}: "
                     f"{'PASS' if decoded_ok else 'FAIL'}")
    return lines, passed


def parse_plan(base, args):
    plan = {channel: {"ebn0": list(entry["ebn0"]), "blocks": entry["blocks"]} for channel, entry in base.items()}
    if args.channel:
        plan = {channel: plan[channel] for channel in args.channel}
    for channel in plan:
        if args.ebn0:
            plan[channel]["ebn0"] = sorted(args.ebn0)
        if args.blocks:
            plan[channel]["blocks"] = args.blocks
    return plan


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--mode", choices=("full", "short", "qam"), default="full")
    parser.add_argument("--out", default="build/ber", help="folder of the report")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--channel", action="append", choices=sorted(CHANNELS), help="run this channel only")
    parser.add_argument("--ebn0", type=float, nargs="+", help="replace the Eb/N0 points (dB)")
    parser.add_argument("--blocks", type=int, help="replace the blocks per point")
    args = parser.parse_args()

    plan = parse_plan({"full": FULL_PLAN, "short": SHORT_PLAN, "qam": QAM_PLAN}[args.mode], args)
    totals, seconds = run(plan, args.jobs)

    lines = header(args.mode, args.jobs, seconds)
    for channel in plan:
        lines.append(f"{channel}: {CHANNELS[channel]['title']} (users 0x{CHANNELS[channel]['users']:02x}, "
                     f"antennas 0x{CHANNELS[channel]['antennas']:x})")
        lines.extend(table(channel, plan, totals))
        lines.append("")
    check_lines, passed = (short_check if args.mode == "short" else full_check)(plan, totals)
    lines.extend(check_lines)
    events = sorted(set().union(*(total["events"] for key, total in totals.items() if key[2] == "bittrue")))
    lines.append(f"range monitor of the bit-true runs: {', '.join(events) if events else 'no value left its width'}")
    lines.append(f"result: {'PASS' if passed else 'FAIL'}")

    os.makedirs(args.out, exist_ok=True)
    report = os.path.join(args.out, "report.txt")
    with open(report, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"report written to {report}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
