#!/usr/bin/env python3
"""Gate-level check of a routed unit: reset from X in Icarus, unit tests in Verilator."""

import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
RESET_CYCLES = 8
IDLE_CYCLES = 64
SEED = 1

# Data outputs, bench and gate-level tests of each unit of syn/asap7/units.mk. A data output is
# qualified by a valid output (o_read_data of pbd_raterec by the engine's read) and may stay
# unknown after reset, because its register is not reset. The tests run only on a netlist with
# the parameters that the bench is built for ("params", the full size when empty).
NO_BENCH = "no unit bench exercises it alone"
UNITS = {
    "pbd_reset_pipe": dict(data_outputs=[], note=NO_BENCH),
    "pbd_skid": dict(data_outputs=["o_data"], note="dv/unit/skid is built for DATA_W 32 only"),
    "pbd_debug_read_gate": dict(data_outputs=[], note=NO_BENCH),
    "pbd_debug_write_gate": dict(data_outputs=[], note=NO_BENCH),
    "pbd_debug_gate": dict(data_outputs=[], note=NO_BENCH),
    "pbd_decsched": dict(
        bench="dv/unit/decsched",
        tests=["reset", "random"],
        data_outputs=["o_engine_job", "o_debug_queue_ctx"],
    ),
    "pbd_debug": dict(
        bench="dv/unit/debug",
        params="UNGATED 19",
        rtl=["rtl/common/pbd_reset_pipe.sv", "rtl/csr/pbd_csr_stats.sv", "rtl/csr/pbd_csr.sv",
             "rtl/debug/pbd_debug_gate.sv"],
        tests=["gate_element", "step"],
        data_outputs=[],
    ),
    "pbd_ingest": dict(
        bench="dv/unit/ingest",
        tests=["reset", "rate_change", "mismatch"],
        data_outputs=["o_sample"],
    ),
    "pbd_csr": dict(
        bench="dv/unit/csr",
        rtl=["rtl/common/pbd_reset_pipe.sv"],
        tests=["reset_values", "access", "back_to_back"],
        data_outputs=[],
    ),
    "pbd_timeplan": dict(
        data_outputs=["m_axi_araddr", "m_axi_arlen", "o_burst", "o_rate", "o_outcome"],
        reduced=True,
    ),
    "pbd_output": dict(
        data_outputs=["o_paybuf_release", "o_ctx_release", "m_axi_awaddr", "m_axi_wdata", "m_axis_payload_tdata",
                      "m_axis_payload_tkeep", "m_axis_payload_tlast", "m_axis_payload_tid", "m_axis_payload_tuser",
                      "o_report_status", "o_report_latency"],
        reduced=True,
    ),
    "pbd_pool": dict(data_outputs=["o_window", "o_fill", "o_outcome"], reduced=True),
    "pbd_coarse": dict(
        bench="dv/unit/coarse",
        tests=["basic"],
        data_outputs=["o_read", "o_init", "o_metrics"],
    ),
    "pbd_raterec": dict(
        data_outputs=["o_llr_grant", "o_chunk_done", "o_job", "o_start", "o_read_data"],
        reduced=True,
    ),
    "pbd_track": dict(
        data_outputs=["o_timing", "o_symbol", "o_saved"],
        note="no unit bench exercises it alone, and dv/unit/symdp, which runs it with pbd_symdp, "
             "reads signals inside both units",
    ),
    "pbd_symdp": dict(
        data_outputs=["o_read", "o_release", "o_llr_request", "o_llr_abort", "o_symbol", "o_outcome"],
        note="dv/unit/symdp reads signals inside pbd_symdp and pbd_track, which a netlist does not have",
    ),
    "pbd_demap": dict(
        data_outputs=["o_llr", "o_esn0", "o_saved"],
        note="dv/unit/demap reads signals inside pbd_demap, which a netlist does not have",
    ),
    "pbd_ldpc": dict(
        data_outputs=["o_read_buffer", "o_release_buffer", "o_hard", "o_result", "o_column"],
        reduced=True,
    ),
    "pbd_detect": dict(data_outputs=["o_read", "o_result", "o_release", "o_outcome"], reduced=True),
}

PORT_LINE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\w+)\s*;")
MODULE_LINE = re.compile(r"^module\s+\\?(\w+)\s*\(")


class CheckError(Exception):
    pass


def cell_models(verilator=False):
    """The PDK's own cell models, whose flops start at X, and the project's macro models. For
    Verilator the PDK's flop models are replaced by the project's model of the one flop that
    the flow maps to, so a netlist with any other sequential cell fails to build."""
    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(cells.glob("asap7sc7p5t_*_RVT_TT_*.v"))
    if len(models) != 5:
        raise CheckError(f"expected five ASAP7 RVT cell model files in {cells}, found {len(models)}")
    if verilator:
        models = [path for path in models if "_SEQ_" not in path.name]
        models.append(ROOT / "dv" / "gates" / "DFFHQx4_ASAP7_75t_R.sv")
    macros = ROOT / "syn" / "asap7" / "models"
    return models + sorted(macros.glob("*.sv"))


def read_ports(netlist, design):
    """Ports of the netlist's top module as (direction, name, width)."""
    ports = []
    inside = False
    for line in netlist.read_text().splitlines():
        match = MODULE_LINE.match(line)
        if match:
            inside = match.group(1) == design
            continue
        if inside and line.startswith("endmodule"):
            break
        match = PORT_LINE.match(line) if inside else None
        if match:
            direction, high, low, name = match.groups()
            width = 1 if high is None else abs(int(high) - int(low)) + 1
            ports.append((direction, name, width))
    if not ports:
        raise CheckError(f"netlist {netlist}: no module {design}")
    return ports


def run(command, log, cwd, timeout):
    with open(log, "w") as output:
        try:
            return subprocess.run(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            raise CheckError(f"{command[0]} timed out after {timeout} s, see {log}") from None


# Port resets (i_port_rst_n) follow the unit reset
def is_reset(name):
    return name.startswith("i_") and name.endswith("rst_n")


def x_testbench(design, ports, data_outputs):
    """Hold reset with every input low, release it and look for X on each checked output."""
    lines = ["`timescale 1ns / 10ps", "", "module gates_reset_tb;", "  reg clk = 1'b0;",
             "  reg rst_n = 1'b0;", "  integer errors = 0;", "  integer cycle;"]
    for direction, name, width in ports:
        if name == "i_clk" or is_reset(name):
            continue
        if direction == "input":
            lines.append(f"  reg [{width - 1}:0] {name} = '0;")
        else:
            lines += [f"  wire [{width - 1}:0] {name};", f"  reg unknown_{name} = 1'b0;"]
    connections = []
    for direction, name, _ in ports:
        signal = "clk" if name == "i_clk" else "rst_n" if is_reset(name) else name
        connections.append(f"      .{name}({signal})")
    lines += ["", "  always #1 clk = ~clk;", "", f"  {design} dut (", ",\n".join(connections), "  );",
              "", "  initial begin", f"    repeat ({RESET_CYCLES}) @(posedge clk);", "    #0.5 rst_n = 1'b1;",
              f"    for (cycle = 0; cycle < {IDLE_CYCLES}; cycle = cycle + 1) begin",
              "      @(negedge clk);"]
    for direction, name, _ in ports:
        if direction != "output" or name in data_outputs:
            continue
        lines += [f"      if (^{name} === 1'bx && !unknown_{name}) begin",
                  f"        $display(\"ERROR: {name} is %b in cycle %0d after reset\", {name}, cycle);",
                  f"        unknown_{name} = 1'b1;", "        errors = errors + 1;", "      end"]
    lines += ["    end", f"    $display(\"gates: %0d outputs unknown within {IDLE_CYCLES} cycles after reset\", errors);",
              "    if (errors == 0) $display(\"TEST PASSED\");", "    $finish;", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def passed(log):
    text = log.read_text()
    return "TEST PASSED" in text and not re.search(r"^ERROR", text, re.M)


def check_reset(work, design, netlist, ports, data_outputs):
    checked = [name for direction, name, _ in ports if direction == "output" and name not in data_outputs]
    print(f"gates: reset from X in Icarus, {len(checked)} outputs checked, "
          f"{len(data_outputs)} data outputs left out ({', '.join(data_outputs) or 'none'})", flush=True)
    bench = work / "gates_reset_tb.v"
    bench.write_text(x_testbench(design, ports, data_outputs))
    command = ["iverilog", "-g2012", "-o", "reset.vvp", "-s", "gates_reset_tb", str(bench), str(netlist)]
    command += [str(path) for path in cell_models()]
    if run(command, work / "reset_build.log", work, 1800) != 0:
        raise CheckError(f"Icarus build failed, see {work / 'reset_build.log'}")
    rc = run(["vvp", "-n", "reset.vvp"], work / "reset.log", work, 1800)
    for line in (work / "reset.log").read_text().splitlines():
        if line.startswith(("ERROR", "gates:")):
            print(f"  {line}")
    ok = rc == 0 and passed(work / "reset.log")
    print(f"gates: reset from X {'passed' if ok else 'FAILED'}, see {work / 'reset.log'}", flush=True)
    return ok


def bench_sources(bench):
    """Packages and testbench files of a unit bench, without the unit's RTL, testbench last."""
    sources = []

    def expand(filelist):
        for line in (ROOT / filelist).read_text().splitlines():
            line = line.strip()
            if not line or line.startswith(("#", "+")):
                continue
            if line.startswith("-f "):
                expand(line[3:].strip())
            elif line.startswith("dv/") or line.endswith("_pkg.sv"):
                sources.append(str(ROOT / line))

    expand(f"{bench}/tb.f")
    return sources


def check_tests(work, design, netlist, unit):
    bench = unit["bench"]
    tests = {}
    for line in (ROOT / bench / "tests").read_text().splitlines():
        fields = line.split()
        if fields and fields[0] != "xfail":
            tests[fields[0]] = fields[1:]
    missing = [name for name in unit["tests"] if name not in tests]
    if missing:
        raise CheckError(f"{bench}/tests has no test {', '.join(missing)}")

    # Rename the netlist where a wrapper restores the unit's unpacked array ports
    wrapper = ROOT / "dv" / "gates" / f"{design}_netlist.sv"
    sources = [str(netlist)]
    if wrapper.is_file():
        text, count = re.subn(rf"^module {design}\s*\(", f"module {design}_netlist (", netlist.read_text(), flags=re.M)
        if count != 1:
            raise CheckError(f"netlist {netlist}: cannot rename module {design}")
        (work / "netlist_renamed.v").write_text(text)
        sources = [str(work / "netlist_renamed.v"), str(wrapper)]

    print(f"gates: building {bench} on the netlist in Verilator", flush=True)
    *packages, testbench = bench_sources(bench)
    packages += [str(ROOT / path) for path in unit.get("rtl", [])]
    # Compile the model without C++ optimization. One instance a cell makes the generated code so
    # large that optimizing it takes far longer than the tests save.
    command = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Werror-USERERROR", "-Wno-lint",
               "-Wno-style", "--x-assign", "unique", "--x-initial", "unique", "-O1", "--build-jobs", "2",
               "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
               "--Mdir", "obj", "-o", "sim", "--top-module", Path(testbench).stem]
    command += packages + [str(path) for path in cell_models(verilator=True)] + sources + [testbench]
    if run(command, work / "tests_build.log", work, 3600) != 0:
        raise CheckError(f"Verilator build failed, see {work / 'tests_build.log'}")

    # Write the bench's inputs as the test runner does
    cases = []
    prepare = ROOT / bench / "prepare"
    if prepare.is_file():
        print(f"gates: preparing the inputs of {bench}", flush=True)
        environment = dict(os.environ, PYTHON=os.environ.get("PYTHON", sys.executable))
        with open(work / "prepare.log", "w") as output:
            try:
                rc = subprocess.run([str(prepare), str(work / "cases")], cwd=ROOT, env=environment, stdout=output,
                                    stderr=subprocess.STDOUT, timeout=3600).returncode
            except subprocess.TimeoutExpired:
                raise CheckError(f"{prepare} timed out, see {work / 'prepare.log'}") from None
        if rc != 0:
            raise CheckError(f"{prepare} failed, see {work / 'prepare.log'}")
        cases = [f"+cases={work / 'cases'}"]

    ok = True
    for name in unit["tests"]:
        log = work / f"test_{name}.log"
        rc = run([str(work / "obj" / "sim"), "+verilator+rand+reset+2", f"+verilator+seed+{SEED}"] + tests[name]
                 + cases, log, work, 3600)
        result = rc == 0 and passed(log)
        ok = ok and result
        print(f"gates: {bench}:{name} (seed {SEED}) on the netlist {'passed' if result else 'FAILED'}, see {log}",
              flush=True)
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    source = parser.add_mutually_exclusive_group()
    source.add_argument("--synth", action="store_true", help="check the netlist of scripts/synth.sh")
    source.add_argument("--netlist", type=Path, help="check this netlist, with the parameters of --params")
    parser.add_argument("--params", default="", help="parameters of --netlist as NAME VALUE ...")
    arguments = parser.parse_args()

    # Take the routed netlist by default, and the parameters that its run recorded
    design = arguments.design
    if arguments.netlist:
        netlist, params = arguments.netlist, arguments.params
        work = ROOT / "build" / "gates" / design
    else:
        build = ROOT / "build" / ("synth" if arguments.synth else "pnr") / design
        netlist = build / "results" / "asap7" / design / "base" / ("1_2_yosys.v" if arguments.synth else "6_final.v")
        params = None
        work = build / "gates"
    work.mkdir(parents=True, exist_ok=True)
    try:
        if design not in UNITS:
            raise CheckError(f"no gate-level settings for {design}")
        if "FLOW_HOME" not in os.environ:
            raise CheckError("FLOW_HOME does not point to the OpenROAD flow")
        if not netlist.is_file():
            raise CheckError(f"missing netlist {netlist}")
        if params is None:
            record = build / "unit_params.txt"
            if not record.is_file():
                raise CheckError(f"no record of the parameters of the run in {record}")
            params = record.read_text()
        params = " ".join(params.split())
        netlist = netlist.resolve()
        print(f"gates: {design} from {netlist}, {f'parameters {params}' if params else 'full size'}", flush=True)
        unit = UNITS[design]
        ports = read_ports(netlist, design)
        unknown = [name for name in unit["data_outputs"] if name not in {p[1] for p in ports if p[0] == "output"}]
        if unknown:
            raise CheckError(f"data outputs not in the netlist: {', '.join(unknown)}")
        ok = check_reset(work, design, netlist, ports, unit["data_outputs"])

        # Run the unit tests only on a netlist of the size that the bench is built for
        bench_params = " ".join(unit.get("params", "").split())
        if "bench" not in unit or params != bench_params:
            done = "reset from X only"
            if "bench" in unit:
                size = f"parameters {bench_params}" if bench_params else "the full size"
                reason = f"{unit['bench']} is built for {size}"
            elif unit.get("reduced") and params:
                reason = "the unit is laid out at a reduced size and its unit benches are full size"
            elif unit.get("reduced"):
                reason = "no unit bench is set up for its netlist"
            else:
                reason = unit["note"]
            print(f"gates: no unit tests on the netlist, because {reason}", flush=True)
        else:
            done = f"reset from X and {unit['bench']}:{','.join(unit['tests'])}"
            ok = check_tests(work, design, netlist, unit) and ok
    except CheckError as error:
        print(f"gates: {error}", file=sys.stderr)
        print(f"gates: {design} FAILED")
        return 1
    print(f"gates: {design} {'passed' if ok else 'FAILED'}: {done}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
