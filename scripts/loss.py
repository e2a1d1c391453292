#!/usr/bin/env python3
"""Implementation loss at 1% packet error rate"""

import argparse
import concurrent.futures
import json
import math
import multiprocessing
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

from scipy import stats

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from pbd_model import code, floatref, spec  # noqa: E402

PAYLOAD_BITS = 976
LOSS_LIMIT_DB = 0.4
CARRIERS = 6
CURVES = {
    "qpsk_r12": dict(modulation="QPSK", code_rate=0.5, rate_index=0,
                     model_points=[2.4, 2.6, 2.8, 3.0], rtl_points=[3.0, 3.2, 3.4, 3.6]),
    "apsk16_r34": dict(modulation="16APSK", code_rate=0.75, rate_index=7,
                       model_points=[11.2, 11.4, 11.6], rtl_points=[12.2, 12.4, 12.6, 12.8]),
}
REPORT = re.compile(r"\] report (\d+) type (\d+) status (\d+) carrier (\d+) tag ([0-9a-f]+) ")
STATISTICS = re.compile(r"^statistics: \d+ missed, \d+ false detections, \d+ reports outside bounds", re.M)
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Werror-USERERROR", "-Wno-lint",
             "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-O1", "--build-jobs", "2",
             "-f", "dv/top/tb.f", "--top-module", "pbd_top_tb", "-o", "sim"]


class RunError(Exception):
    pass


def case_definition(curve, esn0_db, packets, seed):
    options = CURVES[curve]
    bits_per_symbol = spec.BITS_PER_SYMBOL[options["modulation"]]
    burst = {"modulation": options["modulation"], "rate_index": options["rate_index"], "uw_index": 2,
             "payload_bits": PAYLOAD_BITS, "pilot_pitch": 200, "pilot_length": 4,
             "data_symbols": code.data_symbols_for_rate(PAYLOAD_BITS, options["code_rate"], bits_per_symbol),
             "expect": "crc_pass|crc_fail|no_detect"}
    return {
        "carriers": {str(carrier): [[1, 3]] for carrier in range(CARRIERS)},
        "settings": {"seed": seed, "frame_period": 32768, "statistics": 1, "max_missed": packets,
                     "max_false": 0, "watchdog": 400000000, "desc_log2": 10, "report_log2": 10},
        "slots": {"seed": seed + 1, "slots_per_carrier": packets // CARRIERS, "empty_slots": False,
                  "esn0_db": [esn0_db], "gap_symbols": 8, "frequency_max": 0.02, "timing_max": 64.0,
                  "burst": burst},
    }


# Give the model and the RTL the same seed for the same shard, so that both see the same bursts
def shard_seed(base, curve, esn0_db, shard):
    return base + 100000 * sorted(CURVES).index(curve) + 200 * int(round(esn0_db * 10)) + 2 * shard


def count_log(text, packets):
    if "TEST PASSED" not in text or not STATISTICS.search(text):
        raise RunError("no TEST PASSED or statistics line")
    bursts = [(int(status), int(tag, 16)) for _, kind, status, _, tag in REPORT.findall(text)
              if int(kind) == spec.DESC_BURST]
    if len(bursts) != packets:
        raise RunError(f"{len(bursts)} burst reports, expected {packets}")
    outcomes = {spec.STATUS[name] for name in ("crc_pass", "crc_fail", "no_detect")}
    if {status for status, _ in bursts} - outcomes:
        raise RunError(f"unexpected burst statuses {sorted({status for status, _ in bursts} - outcomes)}")
    failed = sorted(tag for status, tag in bursts if status != spec.STATUS["crc_pass"])
    return len(bursts), len(failed), failed


def clopper_pearson(errors, packets, confidence=0.95):
    alpha = 1 - confidence
    low = 0.0 if errors == 0 else stats.beta.ppf(alpha / 2, errors, packets - errors + 1)
    high = 1.0 if errors == packets else stats.beta.ppf(1 - alpha / 2, errors + 1, packets - errors)
    return float(low), float(high)


# Interpolate in log10 of the rate between the first neighbouring points that bracket the target
def crossing(points, target=0.01):
    points = sorted(points)
    for (x0, p0), (x1, p1) in zip(points, points[1:]):
        if p0 >= target > p1:
            return x0 + (x1 - x0) * math.log10(p0 / target) / math.log10(p0 / p1)
    return None


# Take a count of zero as half an error, so that the curve has a finite log
def curve_crossing(rows):
    centre = crossing([(x, max(e, 0.5) / n) for x, e, n in rows])
    low = crossing([(x, max(clopper_pearson(e, n)[0], 0.5 / n)) for x, e, n in rows])
    high = crossing([(x, clopper_pearson(e, n)[1]) for x, e, n in rows])
    return centre, low, high


def run(command, log, cwd=ROOT):
    with open(log, "w") as output:
        return subprocess.run(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT).returncode


def simulate(out, simulator, name, definition, packets):
    work = out / "rtl" / name
    (work / "defs").mkdir(parents=True, exist_ok=True)
    (work / "defs" / f"{name}.json").write_text(json.dumps(definition, indent=1))
    if run([sys.executable, "-m", "pbd_model.build", "--header", str(ROOT / "sw" / "pbd_regs.h"),
            "--cases", str(work / "defs"), "--out", str(work / "cases"), name],
           work / "model.log", cwd=ROOT / "dv" / "model") != 0:
        raise RunError(f"the model failed to write {name}, see {work / 'model.log'}")
    started = time.time()
    log = work / "sim.log"
    status = run(["nice", "-n", "5", str(simulator), "+verilator+rand+reset+2", "+verilator+seed+7",
                  f"+case={name}", f"+cases={work / 'cases'}"], log, cwd=work)
    if status != 0:
        raise RunError(f"{name} exited with {status}, see {log}")
    try:
        counted, errors, _ = count_log(log.read_text(), packets)
    except RunError as error:
        raise RunError(f"{name}: {error}, see {log}") from None

    # Drop the sample file, which is large
    (work / "cases" / name / "samples.txt").unlink(missing_ok=True)
    return {"rtl": {"packets": counted, "errors": errors, "sim_s": time.time() - started}}


def model_shard(definition, variants):
    started = time.time()
    _, outcomes = floatref.case_outcomes(definition, variants)
    return {f"model_{variant}": {"packets": len(flags), "errors": int(sum(flags)), "sim_s": time.time() - started}
            for variant, flags in outcomes.items()}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    add = parser.add_argument
    add("--curve", action="append", choices=sorted(CURVES), help="curve to run (repeat), both when omitted")
    for option, curve in (("qpsk", "qpsk_r12"), ("apsk", "apsk16_r34")):
        for kind in ("rtl", "model"):
            add(f"--{option}-{kind}", dest=f"{curve}_{kind}", type=float, nargs="+", help="Es/N0 points in dB")
    add("--packets", type=int, default=2016, help="most packets a point, in whole shards")
    add("--shard", type=int, default=252, help="packets a simulation, a multiple of six")
    add("--stop-errors", type=int, default=100, help="start no further shard of a point with this many errors")
    add("--jobs", type=int, default=4, help="simulations run side by side")
    add("--model-jobs", type=int, default=2, help="model processes run side by side")
    add("--variants", nargs="+", default=["ideal"], choices=floatref.VARIANTS, help="model chains")
    add("--no-rtl", action="store_true", help="run the model chains only")
    add("--time-limit", type=float, help="start no shard after this many minutes")
    add("--seed", type=int, default=500)
    add("--out", default=str(ROOT / "build" / "loss"))
    add("--simulator", help="top-level testbench already built from these sources")
    arguments = parser.parse_args(argv)
    if arguments.shard % CARRIERS or arguments.packets % arguments.shard:
        parser.error("--shard must be a multiple of six and divide --packets")
    out = Path(arguments.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    curves = arguments.curve or sorted(CURVES)
    shards = arguments.packets // arguments.shard
    kinds = ["model"] + ([] if arguments.no_rtl else ["rtl"])
    chains = [f"model_{variant}" for variant in arguments.variants] + kinds[1:]

    # List shard 0 of every point first, so that stopping early keeps the points even
    tasks = []
    for shard in range(shards):
        for curve in curves:
            for kind in kinds:
                task_chains = ["rtl"] if kind == "rtl" else chains[:len(arguments.variants)]
                for esn0_db in getattr(arguments, f"{curve}_{kind}") or CURVES[curve][f"{kind}_points"]:
                    seed = shard_seed(arguments.seed, curve, esn0_db, shard)
                    tasks.append(dict(kind=kind, curve=curve, esn0=esn0_db, chains=task_chains,
                                      names={chain: f"{chain}_{curve}_{round(esn0_db * 100):04d}_{shard:02d}"
                                             for chain in task_chains},
                                      definition=case_definition(curve, esn0_db, arguments.shard, seed)))
    print(f"loss: {len(tasks)} shards of {arguments.shard} packets, at most {shards} a point, "
          f"chains {', '.join(chains)}", flush=True)

    # Build the testbench unless one is given
    simulator = Path(arguments.simulator).resolve() if arguments.simulator else out / "obj" / "sim"
    if not arguments.no_rtl and not arguments.simulator:
        print("loss: building the top-level testbench", flush=True)
        if run(VERILATOR + ["--Mdir", str(out / "obj")], out / "build.log") != 0:
            sys.exit(f"loss: build failed, see {out / 'build.log'}")

    counts, timing, late, failed = {}, {"rtl": [0.0, 0], "model": [0.0, 0]}, [], []
    lock = threading.Lock()
    started = time.time()

    # Run one shard unless its point already has enough errors
    def play(task, models):
        with lock:
            if failed or all(counts.get((chain, task["curve"], task["esn0"]), (0, 0))[0] >= arguments.stop_errors
                             for chain in task["chains"]):
                return
            if arguments.time_limit and time.time() - started > 60 * arguments.time_limit:
                late.append(task)
                return
        if task["kind"] == "rtl":
            results = simulate(out, simulator, task["names"]["rtl"], task["definition"], arguments.shard)
        else:
            results = models.submit(model_shard, task["definition"], arguments.variants).result()
        with lock:
            for chain, result in results.items():
                point = (chain, task["curve"], task["esn0"])
                errors, packets = counts.get(point, (0, 0))
                counts[point] = (errors + result["errors"], packets + result["packets"])
                print(f"loss: {task['names'][chain]}: {result['errors']}/{result['packets']} failed in "
                      f"{result['sim_s']:.0f} s, point so far {counts[point][0]}/{counts[point][1]}", flush=True)
            timing[task["kind"]][0] += result["sim_s"]
            timing[task["kind"]][1] += result["packets"]

    # Feed the model processes from threads of their own, so that each kind keeps its own limit
    spawn = multiprocessing.get_context("spawn")
    with concurrent.futures.ProcessPoolExecutor(arguments.model_jobs, spawn, os.nice, (5,)) as models, \
            concurrent.futures.ThreadPoolExecutor(arguments.jobs) as sims, \
            concurrent.futures.ThreadPoolExecutor(arguments.model_jobs) as feeds:
        futures = {(sims if task["kind"] == "rtl" else feeds).submit(play, task, models): task for task in tasks}
        for future in concurrent.futures.as_completed(futures):
            if future.exception():
                print(f"loss: {futures[future]['names']} failed: {future.exception()}", flush=True)
                with lock:
                    failed.append(str(future.exception()))
    if late:
        print(f"loss: time limit reached, {len(late)} shards not started", flush=True)
    if failed:
        print(f"loss: stopped, a shard could not be counted ({failed[0]})")
        return 2

    # Report every point and each curve's 1% point and loss
    status = 0
    for curve in curves:
        crossings = {}
        for chain in chains:
            rows = sorted((x, e, n) for (name, line, x), (e, n) in counts.items() if name == chain and line == curve)
            for x, e, n in rows:
                low, high = clopper_pearson(e, n)
                print(f"loss: {curve} {chain:18s} {x:5.2f} dB  {e:4d}/{n:4d}  PER {e / n:.4f}  "
                      f"95% {low:.4f} to {high:.4f}")
            crossings[chain] = curve_crossing(rows)
            centre, low, high = (fmt(value) for value in crossings[chain])
            print(f"loss: {curve} {chain}: 1% at {centre} dB (interval {low} to {high})")
        reference = crossings.get("model_ideal")
        for chain in [chain for chain in chains if chain != "model_ideal"]:
            if reference is None or None in crossings[chain] or None in reference:
                print(f"loss: {curve} {chain}: 1% point or its interval not bracketed by the points run")
                status = 1
                continue
            loss = crossings[chain][0] - reference[0]
            low, high = crossings[chain][1] - reference[2], crossings[chain][2] - reference[1]
            print(f"loss: {curve} {chain}: loss {loss:.2f} dB (interval {low:.2f} to {high:.2f}), "
                  f"{'within' if loss <= LOSS_LIMIT_DB else 'over'} the {LOSS_LIMIT_DB} dB target")
            if chain == "rtl" and loss > LOSS_LIMIT_DB:
                status = 1
    for kind, (seconds, packets) in timing.items():
        if packets:
            print(f"loss: {kind} {seconds / packets:.2f} s a packet in one process ({packets} packets run)")
    print(f"loss: {(time.time() - started) / 60:.1f} minutes")
    return status


def fmt(value):
    return "none" if value is None else f"{value:.2f}"


if __name__ == "__main__":
    sys.exit(main())
