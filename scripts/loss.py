#!/usr/bin/env python3
"""Implementation loss at 1% packet error rate: the top-level testbench against the
floating-point model, for QPSK rate 1/2 and 16APSK rate 3/4."""

import argparse
import concurrent.futures
import hashlib
import json
import math
import multiprocessing
import os
import re
import subprocess
import sys
import time
from pathlib import Path

from scipy import stats

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from pbd_model import code, floatref, spec  # noqa: E402

PAYLOAD_BITS = 976
TARGET_PER = 0.01
LOSS_LIMIT_DB = 0.4
CONFIDENCE = 0.95
CARRIERS = 6
CURVES = {
    "qpsk_r12": dict(modulation="QPSK", code_rate=0.5, rate_index=0,
                     model_points=[2.4, 2.6, 2.8, 3.0], rtl_points=[3.0, 3.2, 3.4, 3.6]),
    "apsk16_r34": dict(modulation="16APSK", code_rate=0.75, rate_index=7,
                       model_points=[11.2, 11.4, 11.6], rtl_points=[12.2, 12.4, 12.6, 12.8]),
}
REPORT = re.compile(r"\] report (\d+) type (\d+) status (\d+) carrier (\d+) tag ([0-9a-f]+) ")
STATISTICS = re.compile(r"^statistics: (\d+) missed, (\d+) false detections, (\d+) reports outside bounds", re.M)


class RunError(Exception):
    """A simulation or model run whose result cannot be counted."""


def case_definition(curve, esn0_db, packets, seed):
    """Slots of one Es/N0 on six carriers, with frequency, timing and phase drawn per burst."""
    options = CURVES[curve]
    bits_per_symbol = spec.BITS_PER_SYMBOL[options["modulation"]]
    data_symbols = code.data_symbols_for_rate(PAYLOAD_BITS, options["code_rate"], bits_per_symbol)
    assert packets % CARRIERS == 0
    return {
        "carriers": {str(c): [[1, 3]] for c in range(CARRIERS)},
        "settings": {"seed": seed, "frame_period": 32768, "statistics": 1, "max_missed": packets,
                     "max_false": 0, "watchdog": 400000000, "desc_log2": 10, "report_log2": 10},
        "slots": {
            "seed": seed + 1, "slots_per_carrier": packets // CARRIERS, "empty_slots": False,
            "esn0_db": [esn0_db], "gap_symbols": 8, "frequency_max": 0.02, "timing_max": 64.0,
            "burst": {"modulation": options["modulation"], "rate_index": options["rate_index"],
                      "uw_index": 2, "payload_bits": PAYLOAD_BITS, "data_symbols": data_symbols,
                      "pilot_pitch": 200, "pilot_length": 4, "expect": "crc_pass|crc_fail|no_detect"},
        },
    }


def shard_seed(base, curve, esn0_db, shard):
    """Seed of one shard, the same for the model and the RTL so that both see the same bursts."""
    return base + 100000 * sorted(CURVES).index(curve) + 200 * int(round(esn0_db * 10)) + 2 * shard


def digest(data):
    return hashlib.sha1(data).hexdigest()[:12]


def run(command, log, cwd=ROOT):
    with open(log, "w") as output:
        return subprocess.run(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT).returncode


def build_simulator(out):
    print("loss: building the top-level testbench", flush=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", "-O1", "--build-jobs", "2",
               "--Mdir", str(out / "obj"), "-f", "dv/top/tb.f", "--top-module", "pbd_top_tb", "-o", "sim"]
    if run(command, out / "build.log") != 0:
        sys.exit(f"loss: build failed, see {out / 'build.log'}")


def count_log(text, packets):
    """Packets and packet errors of one testbench log; a missing or odd line is an error."""
    if "TEST PASSED" not in text:
        raise RunError("no TEST PASSED line")
    if not STATISTICS.search(text):
        raise RunError("no statistics line")
    bursts = [(int(status), int(tag, 16)) for _, kind, status, _, tag in REPORT.findall(text)
              if int(kind) == spec.DESC_BURST]
    if len(bursts) != packets:
        raise RunError(f"{len(bursts)} burst reports, expected {packets}")
    allowed = {spec.STATUS["crc_pass"], spec.STATUS["crc_fail"], spec.STATUS["no_detect"]}
    unexpected = {status for status, _ in bursts} - allowed
    if unexpected:
        raise RunError(f"unexpected burst statuses {sorted(unexpected)}")
    failed = sorted(tag for status, tag in bursts if status != spec.STATUS["crc_pass"])
    return len(bursts), len(failed), failed


def simulate(out, simulator, name, definition, packets):
    """Build one shard's files with the model, play them and count every burst without a CRC pass."""
    work = out / "rtl" / name
    (work / "defs").mkdir(parents=True, exist_ok=True)
    (work / "defs" / f"{name}.json").write_text(json.dumps(definition, indent=1))
    if run([sys.executable, "-m", "pbd_model.build", "--header", str(ROOT / "sw" / "pbd_regs.h"),
            "--cases", str(work / "defs"), "--out", str(work / "cases"), name],
           work / "model.log", cwd=ROOT / "dv" / "model") != 0:
        raise RunError(f"the model failed to write {name}, see {work / 'model.log'}")
    started = time.time()
    log = work / "sim.log"
    rc = run(["nice", "-n", "5", str(simulator), "+verilator+rand+reset+2", "+verilator+seed+7", f"+case={name}",
              f"+cases={work / 'cases'}"], log, cwd=work)
    if rc != 0:
        raise RunError(f"{name} exited with {rc}, see {log}")
    try:
        counted, errors, failed = count_log(log.read_text(), packets)
    except RunError as error:
        raise RunError(f"{name}: {error}, see {log}") from None

    # Keep the log and drop the sample files, which are large
    (work / "cases" / name / "samples.txt").unlink(missing_ok=True)
    return {"packets": counted, "errors": errors, "failed_tags": failed, "sim_s": time.time() - started}


def model_shard(definition, variants):
    started = time.time()
    tags, outcomes = floatref.case_outcomes(definition, variants)
    return {variant: {"packets": len(flags), "errors": int(sum(flags)), "sim_s": time.time() - started,
                      "failed_tags": sorted(tag for tag, flag in zip(tags, flags) if flag)}
            for variant, flags in outcomes.items()}


def clopper_pearson(errors, packets, confidence=CONFIDENCE):
    """Two-sided exact binomial interval of a packet error rate."""
    alpha = 1 - confidence
    low = 0.0 if errors == 0 else stats.beta.ppf(alpha / 2, errors, packets - errors + 1)
    high = 1.0 if errors == packets else stats.beta.ppf(1 - alpha / 2, errors + 1, packets - errors)
    return float(low), float(high)


def crossing(points, target=TARGET_PER):
    """Es/N0 of the target rate, interpolated in log10 of the rate between the first pair of
    neighbouring (Es/N0, rate) points, in rising Es/N0, whose rates lie on either side of it."""
    points = sorted(points)
    for (x0, p0), (x1, p1) in zip(points, points[1:]):
        if p0 >= target > p1:
            return x0 + (x1 - x0) * math.log10(p0 / target) / math.log10(p0 / p1)
    return None


def curve_crossing(rows):
    """1% point of (Es/N0, errors, packets) rows, and the crossings of the curves of the lower
    and the upper interval bounds. A count of zero is taken as half an error."""
    centre = crossing([(x, max(e, 0.5) / n) for x, e, n in rows])
    low = crossing([(x, max(clopper_pearson(e, n)[0], 0.5 / n)) for x, e, n in rows])
    high = crossing([(x, clopper_pearson(e, n)[1]) for x, e, n in rows])
    return centre, low, high


def load_result(path, key):
    """A shard's stored result, if it was counted from the same definition and simulator."""
    result = json.loads(path.read_text()) if path.exists() else {}
    return result if result.get("digest") == key else None


def fmt(value):
    return "none" if value is None else f"{value:.2f}"


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    add = parser.add_argument
    add("--curve", action="append", choices=sorted(CURVES), help="curve to run (repeat); both when omitted")
    for option, curve in (("qpsk", "QPSK"), ("apsk", "16APSK")):
        for kind, name in (("rtl", "RTL"), ("model", "model")):
            add(f"--{option}-{kind}", type=float, nargs="+", help=f"{name} Es/N0 points of the {curve} curve in dB")
    add("--packets", type=int, default=2016, help="most packets a point, in whole shards")
    add("--shard", type=int, default=252, help="packets a simulation, a multiple of six")
    add("--stop-errors", type=int, default=100, help="start no further shard of a point once it has this many errors")
    add("--jobs", type=int, default=4, help="simulations run side by side")
    add("--model-jobs", type=int, default=2, help="model processes run side by side")
    add("--variants", nargs="+", default=["ideal"], choices=floatref.VARIANTS,
        help="model chains; ideal is the reference, the others attribute the loss")
    add("--no-rtl", action="store_true", help="run the model chains only")
    add("--time-limit", type=float, help="start no shard after this many minutes")
    add("--seed", type=int, default=500)
    add("--out", default=str(ROOT / "build" / "loss"))
    add("--simulator", help="top-level testbench already built from these sources")
    arguments = parser.parse_args(argv)
    if arguments.shard % CARRIERS or arguments.packets % arguments.shard:
        parser.error("--shard must be a multiple of six and divide --packets")

    out = Path(arguments.out).resolve()
    (out / "results").mkdir(parents=True, exist_ok=True)
    curves = arguments.curve or sorted(CURVES)
    shards = arguments.packets // arguments.shard
    kinds = ["model"] + ([] if arguments.no_rtl else ["rtl"])
    chains = [f"model_{variant}" for variant in arguments.variants] + kinds[1:]
    given = {("qpsk_r12", "rtl"): arguments.qpsk_rtl, ("qpsk_r12", "model"): arguments.qpsk_model,
             ("apsk16_r34", "rtl"): arguments.apsk_rtl, ("apsk16_r34", "model"): arguments.apsk_model}

    # List every shard, shard 0 of every point first, so that stopping early keeps the points even
    tasks = []
    for shard in range(shards):
        for curve in curves:
            for kind in kinds:
                kind_chains = ["rtl"] if kind == "rtl" else [chain for chain in chains if chain != "rtl"]
                for esn0_db in given[(curve, kind)] or CURVES[curve][f"{kind}_points"]:
                    seed = shard_seed(arguments.seed, curve, esn0_db, shard)
                    names = {chain: f"{chain}_{curve}_{int(round(esn0_db * 100)):04d}_{shard:02d}" for chain in kind_chains}
                    tasks.append(dict(kind=kind, chains=kind_chains, curve=curve, esn0=esn0_db, names=names,
                                      definition=case_definition(curve, esn0_db, arguments.shard, seed)))
    print(f"loss: {len(tasks)} shards of {arguments.shard} packets, at most {shards} a point, chains {', '.join(chains)}",
          flush=True)

    simulator_digest = ""
    if not arguments.no_rtl:
        simulator = Path(arguments.simulator).resolve() if arguments.simulator else out / "obj" / "sim"
        if not arguments.simulator:
            build_simulator(out)
        simulator_digest = digest(simulator.read_bytes())

    counts = {}
    timing = {"rtl": [0.0, 0], "model": [0.0, 0]}

    def record(task, chain, result):
        key = (chain, task["curve"], task["esn0"])
        errors, packets = counts.get(key, (0, 0))
        counts[key] = (errors + result["errors"], packets + result["packets"])
        print(f"loss: {task['names'][chain]}: {result['errors']}/{result['packets']} failed in {result['sim_s']:.0f} s, "
              f"point so far {counts[key][0]}/{counts[key][1]}", flush=True)

    def wanted(task):
        return any(counts.get((chain, task["curve"], task["esn0"]), (0, 0))[0] < arguments.stop_errors
                   for chain in task["chains"])

    started = time.time()
    pending = list(tasks)
    running = {}
    failed = None
    limits = {"rtl": arguments.jobs, "model": arguments.model_jobs}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as sims, \
            concurrent.futures.ProcessPoolExecutor(max_workers=arguments.model_jobs, initializer=os.nice, initargs=(5,),
                                                   mp_context=multiprocessing.get_context("spawn")) as models:
        while pending or running:
            # Start what the pools can take, skipping points that have enough errors
            late = arguments.time_limit and time.time() - started > 60 * arguments.time_limit
            if late and pending:
                print(f"loss: time limit reached, {len(pending)} shards not started", flush=True)
            if failed or late:
                pending.clear()
            busy = {kind: sum(task["kind"] == kind for task in running.values()) for kind in limits}
            for task in list(pending):
                kind = task["kind"]
                if busy[kind] >= limits[kind]:
                    continue
                pending.remove(task)
                if not wanted(task):
                    continue
                definition = json.dumps(task["definition"], sort_keys=True)
                task["key"] = digest((definition + (simulator_digest if kind == "rtl" else "")).encode())
                cached = {chain: load_result(out / "results" / f"{task['names'][chain]}.json", task["key"])
                          for chain in task["chains"]}
                if all(cached.values()):
                    for chain in task["chains"]:
                        record(task, chain, cached[chain])
                elif kind == "rtl":
                    running[sims.submit(simulate, out, simulator, task["names"]["rtl"], task["definition"],
                                        arguments.shard)] = task
                    busy[kind] += 1
                else:
                    running[models.submit(model_shard, task["definition"],
                                          [chain[len("model_"):] for chain in task["chains"]])] = task
                    busy[kind] += 1
            if not running:
                break
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                task = running.pop(future)
                try:
                    result = future.result()
                except Exception as error:  # noqa: BLE001
                    print(f"loss: {task['names']} failed: {error}", flush=True)
                    failed = failed or str(error)
                    continue
                results = {"rtl": result} if task["kind"] == "rtl" else \
                    {f"model_{variant}": value for variant, value in result.items()}
                for chain, value in results.items():
                    value["digest"] = task["key"]
                    (out / "results" / f"{task['names'][chain]}.json").write_text(json.dumps(value))
                    record(task, chain, value)
                first = next(iter(results.values()))
                timing[task["kind"]][0] += first["sim_s"]
                timing[task["kind"]][1] += first["packets"]
    if failed:
        print(f"loss: stopped, a shard could not be counted ({failed})")
        return 2
    elapsed = time.time() - started

    # Summarize every point and each curve's 1% point
    summary = {"arguments": vars(arguments), "elapsed_s": elapsed, "points": [], "curves": {}}
    status = 0
    for curve in curves:
        crossings = {}
        for chain in chains:
            rows = sorted((x, e, n) for (c, k, x), (e, n) in counts.items() if c == chain and k == curve)
            for x, e, n in rows:
                low, high = clopper_pearson(e, n)
                print(f"loss: {curve} {chain:18s} {x:5.2f} dB  {e:4d}/{n:4d}  PER {e / n:.4f}  "
                      f"95% {low:.4f} to {high:.4f}")
                summary["points"].append(dict(curve=curve, chain=chain, esn0_db=x, errors=e, packets=n,
                                              per=e / n, low=low, high=high))
            crossings[chain] = curve_crossing(rows)
            centre, low, high = crossings[chain]
            print(f"loss: {curve} {chain}: 1% at {fmt(centre)} dB (interval {fmt(low)} to {fmt(high)})")
        summary["curves"][curve] = {chain: dict(zip(("centre", "low", "high"), value)) for chain, value in crossings.items()}
        reference = crossings.get("model_ideal")
        for chain in [chain for chain in chains if chain != "model_ideal"]:
            if reference is None or None in crossings[chain] or None in reference:
                print(f"loss: {curve} {chain}: 1% point or its interval not bracketed by the points run")
                status = 1
                continue
            loss = crossings[chain][0] - reference[0]
            low, high = crossings[chain][1] - reference[2], crossings[chain][2] - reference[1]
            summary["curves"][curve][chain]["loss"] = dict(centre=loss, low=low, high=high)
            verdict = "within" if loss <= LOSS_LIMIT_DB else "over"
            print(f"loss: {curve} {chain}: loss {loss:.2f} dB (interval {low:.2f} to {high:.2f}), "
                  f"{verdict} the {LOSS_LIMIT_DB} dB target")
            if chain == "rtl" and loss > LOSS_LIMIT_DB:
                status = 1
    for kind, (seconds, packets) in timing.items():
        if packets:
            print(f"loss: {kind} {seconds / packets:.2f} s a packet in one process ({packets} packets run)")
    print(f"loss: {elapsed / 60:.1f} minutes")
    (out / "summary.json").write_text(json.dumps(summary, indent=1))
    return status


if __name__ == "__main__":
    sys.exit(main())
