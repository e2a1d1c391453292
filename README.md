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
one testbench. `make long` runs the long top-level measurements kept out of CI (full-load and idle-decoder
latency, acquisition over 2,000 bursts and empty slots, Es/N0 sweep). `make synth` synthesizes the design with the OpenROAD flow on ASAP7
(`FLOW_HOME` must point to the flow) and reports its timing at the slow corner.

## Features

What is built and runs end to end at the top level (`make test`):

- Sample ingest at one sample a cycle with a frame-numbered time base (frame numbers carried in
  `tuser`), per-carrier rates changed at frame boundaries, and a paged 32K-sample pool with
  overlapping windows, wrap and overrun handling.
- Descriptor fetch over AXI4 with every check of the specification (invalid, late, overlap,
  rate-change conflicts, capacity), NR code parameters without a divider, and a report for
  every descriptor.
- Unique-word detection over all 129 half-symbol lags, with the peak chosen on a correlation
  normalized by segment energies and a per-carrier noise estimate for sensitivity, and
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

Figures from the simulation targets on the current design. Targets are the requirements'.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Verdict after the last symbol, idle decoders, slowest rate (2.34 Mbaud, Zc 192, 10 iterations) | 4,800 cycles | 4,134 cycles | `make long` (`idle_latency_slowest`) |
| Verdict after the last symbol, full load (eight bursts ending together, Zc 192, 10 iterations) | 15,000 cycles | 11,013 cycles | `make long` (`full_load_latency`) |
| Verdict after the last symbol in the CI top-level tests | 15,000 cycles | at most 2,045 cycles | `make test` (`dv/top`) |
| LDPC iteration, Zc 192, 42 rows | about 20 hazard cycles | 214 cycles (197 circulants, 17 hazard) | `make test` (`unit_ldpc:zc192_full_rows`) |
| Worst-case LDPC decode, load to result | 2,400 cycles | 2,224 cycles | `make test` (`unit_ldpc:zc192_full_rows`) |
| Acquisition at -3 dB, UW 128, detector alone, every carrier's first burst included | at most 2 misses in 2,000 bursts, 2 false in 2,000 empty slots | 2 misses, 0 false | `make test` (`unit_detect:acquisition`) |
| Acquisition at -3 dB, UW 128, top level, every carrier's first burst included | at most 2 misses in 2,000 bursts, 2 false in 2,000 empty slots | 1 miss, 0 false (run outside the runner's 900 s limit, see known issues) | `make long` (`acquisition_run`) |
| Detector cycles a burst, UW 128 | 256 (one burst per 256 cycles in total) | 248 | `make test` (`unit_detect:acquisition`) |
| Descriptor checks | one burst per 256 cycles | 14.8 cycles a burst descriptor | `make test` (`unit_timeplan:throughput`) |
| Symbol datapath, pitch 256 and pitch 32 | about 1 symbol a cycle less chunk overhead | 0.94 and 0.80 symbols a busy cycle, 54 cycles a chunk | `make test` (`unit_symdp:throughput`, `throughput_pitch32`) |
| Pool, three read ports at once | 0.5 words a cycle for the datapath | 0.81 words a cycle each | `make test` (`unit_pool:bandwidth`) |
| Es/N0, 95th percentile of the error, QPSK, 1,000 symbols | within 0.5 dB from 0 to 15 dB | within 0.5 dB only from about 6 dB (1.09 dB at 0 dB) | `make test` (`unit_demap:esn0_accuracy_qpsk`, failing) |
| Implementation loss at 1% packet error rate | within 0.4 dB | not measured | |
| Timing at 600 MHz on ASAP7 | no negative slack | not run for the whole design | `make synth` |

`make check` on an 8-core machine took 9 to 12 minutes in two runs: lint and elaboration clean,
141 simulation tests passed with 5 known failures, and of the 30 mutants 22 were killed,
3 proved equivalent, 2 waived and 3 left open.

Known issues and features not yet built are listed in `doc/known_issues.rst`.
