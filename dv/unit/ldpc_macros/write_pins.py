#!/usr/bin/env python3
"""Trace the gates that drive the pins of the engine's 64x64 memory tiles."""
import collections
import json
import os
import subprocess
import sys

FLOPS = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$adff", "$adffe", "$aldff", "$dffsr"}
PINS = ["wen_in", "waddr_in", "wdata_in", "ren_in", "raddr_in"]
MEMORIES = {
    "APP": "u_app_memory",
    "hard decisions": "u_hard_memory",
    "check": "u_check_memory",
    "Q buffer": "u_q_buffer",
}
CHECKED = ("APP", "hard decisions")
CHECKED_TILES = 36
GROUP_TILES = 3


def elaborate(root):
    folder = os.path.join(root, "build", "write_pins")
    os.makedirs(folder, exist_ok=True)
    script = os.path.join(root, "dv", "unit", "ldpc_macros", "write_pins.ys")
    print(f"write_pins: elaborating pbd_ldpc with yosys, log in {folder}/yosys.log")
    subprocess.run(["yosys", "-q", "-l", os.path.join(folder, "yosys.log"), "-s", script],
                   cwd=root, check=True)
    return os.path.join(folder, "pbd_ldpc.json")


def main(path):
    print(f"write_pins: reading {path}")
    with open(path) as handle:
        design = json.load(handle)
    module = design["modules"]["pbd_ldpc"]
    cells = module["cells"]

    # Find the driver and the number of loads of every net bit
    driver = {}
    loads = collections.Counter()
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if port["direction"] == "input":
                driver[bit] = ("input port", name)
            else:
                loads[bit] += 1
    for name, cell in cells.items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            for bit in bits:
                if isinstance(bit, str):
                    continue
                if directions.get(port) == "output":
                    driver[bit] = (cell["type"], name)
                else:
                    loads[bit] += 1

    def kind(bit):
        if isinstance(bit, str):
            return "constant"
        return driver.get(bit, ("undriven", ""))[0]

    # Sort the tiles by memory
    tiles = collections.defaultdict(list)
    for name, cell in cells.items():
        if cell["type"].startswith("fakeregfile_64x64"):
            for memory, marker in MEMORIES.items():
                if marker in cell["type"]:
                    tiles[memory].append(cell)
    for memory in MEMORIES:
        print(f"write_pins: {memory} memory, {len(tiles[memory])} tiles")

    failures = []
    checked = sum(len(tiles[memory]) for memory in CHECKED)
    if checked != CHECKED_TILES:
        failures.append(f"expected {CHECKED_TILES} APP and hard-decision tiles, found {checked}")

    # Count the tile pins each driving bit reaches, over the APP and hard-decision tiles
    group = [cell for memory in CHECKED for cell in tiles[memory]]
    for pin in PINS:
        reach = collections.defaultdict(int)
        for cell in group:
            for bit in cell["connections"][pin]:
                reach[bit] += 1
        kinds = collections.Counter(kind(bit) for bit in reach)
        widest = max(reach.values())
        print(f"write_pins: {pin}: {len(reach)} driving bits, widest reaches {widest} tiles, "
              f"drivers {dict(kinds)}")
        if pin in ("wen_in", "waddr_in"):
            for bit, count in reach.items():
                if kind(bit) not in FLOPS:
                    failures.append(f"{pin} bit {bit} driven by {kind(bit)}")
                elif count > GROUP_TILES or loads[bit] != count:
                    failures.append(f"{pin} bit {bit} from {driver[bit][1]} reaches {count} "
                                    f"tiles and {loads[bit]} loads")
    # Check that the Q buffer's enables and addresses come straight from flops
    for pin in ("wen_in", "waddr_in", "ren_in", "raddr_in"):
        bits = {bit for cell in tiles["Q buffer"] for bit in cell["connections"][pin]}
        kinds = collections.Counter(kind(bit) for bit in bits)
        widest = max(loads[bit] for bit in bits if not isinstance(bit, str))
        print(f"write_pins: Q buffer {pin}: drivers {dict(kinds)}, at most {widest} loads per bit")
        for bit in bits:
            if kind(bit) not in FLOPS:
                failures.append(f"Q buffer {pin} bit {bit} driven by {kind(bit)}")

    for line in failures[:20]:
        print(f"write_pins: FAIL {line}")
    if failures:
        print(f"write_pins: {len(failures)} failures")
        return 1
    print("write_pins: every APP and hard-decision tile takes its write enable and address "
          f"from flops that drive at most {GROUP_TILES} tiles and nothing else, and the Q "
          "buffer takes its enables and addresses from flops")
    return 0


if __name__ == "__main__":
    if len(sys.argv) > 1:
        netlist = sys.argv[1]
    else:
        netlist = elaborate(os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "..")))
    sys.exit(main(netlist))
