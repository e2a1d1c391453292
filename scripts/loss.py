#!/usr/bin/env python3
"""Implementation loss at 1% packet error rate: the top-level testbench against the
floating-point model, for QPSK rate 1/2 and 16APSK rate 3/4."""

import argparse
import concurrent.futures
import json
import math
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from pbd_model import code, floatref, spec  # noqa: E402

PAYLOAD_BITS = 976
TARGET_PER = 0.01
LOSS_LIMIT_DB = 0.4
CURVES = {
    "qpsk_r12": dict(modulation="QPSK", code_rate=0.5, rate_index=0),
    "apsk16_r34": dict(modulation="16APSK", code_rate=0.75, rate_index=7),
}
CARRIERS = 6
REPORT = re.compile(r"\] report (\d+) type 1 status (\d+) ")


def case_definition(curve, esn0_db, packets, seed):
    """Slots of one Es/N0 on six carriers, with frequency, timing and phase drawn per burst."""
    options = CURVES[curve]
    bits_per_symbol = spec.BITS_PER_SYMBOL[options["modulation"]]
    data_symbols = code.data_symbols_for_rate(PAYLOAD_BITS, options["code_rate"], bits_per_symbol)
    return {
        "carriers": {str(c): [[1, 3]] for c in range(CARRIERS)},
        "settings": {"seed": seed, "frame_period": 32768, "statistics": 1, "max_missed": packets,
                     "max_false": 0, "watchdog": 400000000, "desc_log2": 10, "report_log2": 10},
        "slots": {
            "seed": seed + 1, "slots_per_carrier": -(-packets // CARRIERS), "empty_slots": False,
            "esn0_db": [esn0_db], "gap_symbols": 8,
            "burst": {"modulation": options["modulation"], "rate_index": options["rate_index"],
                      "uw_index": 2, "payload_bits": PAYLOAD_BITS, "data_symbols": data_symbols,
                      "pilot_pitch": 200, "pilot_length": 4, "expect": "crc_pass|crc_fail|no_detect"},
        },
    }


def run(command, log=None, cwd=ROOT):
    with open(log, "w") if log else open(os.devnull, "w") as output:
        return subprocess.run(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT).returncode


def build_simulator(out):
    print("loss: building the top-level testbench", flush=True)
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--x-assign", "unique", "--x-initial", "unique", "-O1", "--build-jobs", "2",
               "--Mdir", str(out / "obj"), "-f", "dv/top/tb.f", "--top-module", "pbd_top_tb", "-o", "sim"]
    if run(command, out / "build.log") != 0:
        sys.exit(f"loss: build failed, see {out / 'build.log'}")


def simulate(out, simulator, name):
    """Play one case and count its packet errors: every burst without a CRC pass is one."""
    log = out / f"{name}.log"
    rc = run([str(simulator), "+verilator+rand+reset+2", "+verilator+seed+7", f"+case={name}",
              f"+cases={out / 'cases'}"], log, cwd=out)
    text = log.read_text()
    statuses = [int(m.group(2)) for m in REPORT.finditer(text)]
    if rc != 0 or "TEST PASSED" not in text:
        sys.exit(f"loss: {name} did not finish cleanly (exit {rc}), see {log}")
    return len(statuses), sum(1 for s in statuses if s != 0)


def crossing(points):
    """Es/N0 of 1% packet error rate, interpolated in log10 of the rate between bracketing points."""
    points = sorted(points)
    for (x0, e0, n0), (x1, e1, n1) in zip(points, points[1:]):
        p0, p1 = max(e0, 0.5) / n0, max(e1, 0.5) / n1
        if p0 >= TARGET_PER >= p1 and p0 > p1:
            return x0 + (x1 - x0) * math.log10(p0 / TARGET_PER) / math.log10(p0 / p1)
    return None


def interval(errors, packets):
    """Two-sided 95% interval of a packet error rate (Wilson)."""
    z = 1.96
    p = errors / packets
    centre = (p + z * z / (2 * packets)) / (1 + z * z / packets)
    half = z * math.sqrt(p * (1 - p) / packets + z * z / (4 * packets * packets)) / (1 + z * z / packets)
    return max(0.0, centre - half), centre + half


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--curve", action="append", choices=sorted(CURVES),
                        help="curve to run (repeat); both when omitted")
    parser.add_argument("--points", type=float, nargs="+", help="Es/N0 points in dB, the same for every curve")
    parser.add_argument("--qpsk-points", type=float, nargs="+", default=[2.4 + 0.2 * k for k in range(6)])
    parser.add_argument("--apsk-points", type=float, nargs="+", default=[11.0 + 0.2 * k for k in range(6)])
    parser.add_argument("--packets", type=int, default=2000, help="packets a point, for each chain")
    parser.add_argument("--jobs", type=int, default=2, help="simulations run side by side")
    parser.add_argument("--seed", type=int, default=500)
    parser.add_argument("--out", default=str(ROOT / "build" / "loss"))
    parser.add_argument("--simulator", help="top-level testbench already built from these sources")
    arguments = parser.parse_args(argv)

    out = Path(arguments.out)
    (out / "defs").mkdir(parents=True, exist_ok=True)
    curves = arguments.curve or sorted(CURVES)
    plan = []
    for curve in curves:
        points = arguments.points or (arguments.qpsk_points if curve.startswith("qpsk") else arguments.apsk_points)
        for index, esn0_db in enumerate(points):
            name = f"loss_{curve}_{int(round(esn0_db * 100)):04d}"
            seed = arguments.seed + 100 * len(plan)
            (out / "defs" / f"{name}.json").write_text(
                json.dumps(case_definition(curve, esn0_db, arguments.packets, seed), indent=1))
            plan.append((curve, esn0_db, name, seed))

    print(f"loss: writing {len(plan)} cases with the model", flush=True)
    if run([sys.executable, "-m", "pbd_model.build", "--header", str(ROOT / "sw" / "pbd_regs.h"),
            "--cases", str(out / "defs"), "--out", str(out / "cases")] + [p[2] for p in plan],
           out / "model.log", cwd=ROOT / "dv" / "model") != 0:
        sys.exit(f"loss: the model failed, see {out / 'model.log'}")
    simulator = Path(arguments.simulator).resolve() if arguments.simulator else out / "obj" / "sim"
    if not arguments.simulator:
        build_simulator(out)

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(simulate, out, simulator, name): (curve, esn0_db) for curve, esn0_db, name, _ in plan}
        for future in concurrent.futures.as_completed(futures):
            curve, esn0_db = futures[future]
            packets, errors = future.result()
            results[(curve, esn0_db)] = [packets, errors]
            print(f"loss: RTL {curve} {esn0_db:.2f} dB: {errors}/{packets} packets failed", flush=True)

    failed = False
    for curve in curves:
        options = CURVES[curve]
        rtl, model = [], []
        for name_curve, esn0_db, name, seed in plan:
            if name_curve != curve:
                continue
            packets, errors = results[(curve, esn0_db)]
            reference = floatref.packet_errors(options["modulation"], PAYLOAD_BITS, options["code_rate"],
                                               esn0_db, packets, seed, options["rate_index"])
            low, high = interval(errors, packets)
            print(f"loss: {curve} {esn0_db:.2f} dB  RTL {errors}/{packets} (95% {low:.4f} to {high:.4f})"
                  f"  model {reference}/{packets}", flush=True)
            rtl.append((esn0_db, errors, packets))
            model.append((esn0_db, reference, packets))
        rtl_point, model_point = crossing(rtl), crossing(model)
        if rtl_point is None or model_point is None:
            print(f"loss: {curve}: 1% point not bracketed (RTL {rtl_point}, model {model_point})")
            failed = True
            continue
        loss = rtl_point - model_point
        print(f"loss: {curve}: 1% at {rtl_point:.2f} dB (RTL) and {model_point:.2f} dB (model), "
              f"loss {loss:.2f} dB against {LOSS_LIMIT_DB} dB")
        failed |= loss > LOSS_LIMIT_DB
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
