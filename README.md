# Petropolis-BDM

Petropolis-BDM is an eight-carrier MF-TDMA burst demodulator and decoder for a regenerative
satellite payload, written in SystemVerilog for one 600 MHz clock. It takes an AXI4-Stream of
channelized samples (600 Msample/s in total, 2.34 to 75 Mbaud per carrier), fetches a burst
time plan from memory, demodulates QPSK, 8PSK and 16APSK bursts, decodes them with NR LDPC
base graph 2, and returns payloads on an AXI4-Stream and per-burst reports in a memory ring.

``
                 descriptors (AXI read)                      reports (AXI write)
                        |                                           ^
                        v                                           |
 samples  +--------+  +----------+                          +---------------+  payloads
 -------->| ingest |  | timeplan |--- burst contexts ------>| decsched and  |--------->
 (AXIS)   +--------+  +----------+                          | output (CRC,  |  (AXIS)
              |                                             | order, rings) |
              v                                             +---------------+
          +------+   +--------+   +--------+   +-------+   +-------+   +---------+
          | pool |-->| detect |-->| coarse |-->| symdp |-->| track |-->| demap   |
          +------+   +--------+   +--------+   +-------+   +-------+   +---------+
              ^          128 pages                 |                        |
              +------------------------------------+                        v
                                                   +----------+     +-------------+
                                  2 x pbd_ldpc <---| raterec  |<----| LLR stream  |
                                                   | 16 LLR   |     +-------------+
                                                   | buffers  |
                                                   +----------+
                 APB4 registers, interrupt (pbd_csr)
``

## Repository

| Folder | Content |
| --- | --- |
| `rtl/` | Design, one folder a unit, each with its `.f` file list. `rtl/top/top.f` lists the whole design. |
| `dv/` | Unit testbenches (`dv/unit/`), the top-level testbench (`dv/top/`), the reference model (`dv/model/`), test inputs (`dv/tests/cases/`) and the mutant table (`dv/mutants/`). |
| `doc/` | Interface and register specification, design specification, unit pages, verification plan, design review record and known issues, in reStructuredText. |
| `syn/` | Elaboration script, ASAP7 flow configuration, constraints and macro models. |
| `sw/` | C register header `pbd_regs.h`. |
| `scripts/` | Test runner, mutant runner and synthesis wrapper. |

## Running the checks

The checks need Verilator 5.052, slang, Yosys with `read_slang`, GNU make and Python 3.11
with the packages in `dv/model/requirements.txt` (NumPy, SciPy, py3gpp, pytest).

``
python3 -m venv build/venv
build/venv/bin/pip install -r dv/model/requirements.txt
make check PYTHON=build/venv/bin/python
``

`make check` runs `lint`, `elab`, `mutants` and `test`, and is what continuous integration
runs (`.ci/run`). The test runner prints one line a test and ends with `N passed, N failed`.
`make test` alone runs the simulations, and `scripts/run_tests.sh --only dv/unit/pool` runs
one testbench. `make synth` synthesizes the design with the OpenROAD flow on ASAP7
(`FLOW_HOME` must point to the flow) and reports its timing at the slow corner.

## Features

What is built and runs end to end at the top level (`make test`):

- Sample ingest at one sample a cycle with a frame-numbered time base (frame numbers carried in
  `tuser`), per-carrier rates changed at frame boundaries, and a paged 32K-sample pool with
  overlapping windows, wrap and overrun handling.
- Descriptor fetch over AXI4 with every check of the specification (invalid, late, overlap,
  rate-change conflicts, capacity), NR code parameters without a divider, and a report for
  every descriptor.
- Unique-word detection over all 129 half-symbol lags with a per-carrier noise estimate, and
  data-aided timing, frequency, phase and gain estimation.
- One shared symbol datapath in chunks (NCO, 17-tap matched filter, Farrow interpolator),
  Gardner timing, pilot-aided phase interpolation and a 16APSK decision-directed loop.
- Es/N0 estimation and max-log demapping for QPSK, 8PSK and 16APSK, NR rate recovery into 16
  LLR buffers.
- Two layered normalized min-sum LDPC engines for NR base graph 2 at every lifting size up to
  192, with early termination.
- Earliest-deadline-first decoder scheduling with payload-buffer reservation, CRC24A,
  per-carrier ordering, the report ring writer and the payload stream.
- APB4 register file with the level interrupt and statistics, and a C register header.

Not built yet: debug run control (monitors, event network, stop gates). The full list of open
items is in `doc/known_issues.rst`.

## Measured results

@RESULTS@

Known issues and features not yet built are listed in `doc/known_issues.rst`.
