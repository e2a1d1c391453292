# Petropolis-BDM

Petropolis-BDM is an eight-carrier MF-TDMA burst demodulator and decoder for a regenerative
satellite payload, written in SystemVerilog for one 600 MHz clock. It takes an AXI4-Stream of
channelized samples (600 Msample/s in total, 2.34 to 75 Mbaud per carrier), fetches a burst
time plan from memory, demodulates QPSK, 8PSK and 16APSK bursts, decodes them with NR LDPC
base graph 2, and returns payloads on an AXI4-Stream and per-burst reports in a memory ring.

```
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
```

## Features

- Sample ingest at one sample a cycle with frame numbers in `tuser`, rate changes at frame
  boundaries, and a paged 32K-sample pool with overlapping windows and wrap.
- Descriptor fetch over AXI4 with every check of the specification and a report for each.
- Unique-word detection over all 129 half-symbol lags, and data-aided coarse estimation.
- One shared symbol datapath (NCO, matched filter, Farrow) with Gardner timing, a pilot phase
  smoother, per-period decision-directed correction and a 16APSK loop.
- Es/N0 estimation, max-log demapping for QPSK, 8PSK and 16APSK, and NR rate recovery into 16
  LLR buffers.
- Two layered normalized min-sum LDPC engines for NR base graph 2, every lifting size up to 192.
- Earliest-deadline-first scheduling, CRC24A, per-carrier order, report ring and payload stream.
- APB4 registers with a level interrupt and a C header (`sw/pbd_regs.h`), and debug run control
  with stop gates on all 33 streams, monitors, single step and state readout.
- Registered ports, and one synchronous reset used only as a register reset.

Open items are listed on the Known issues page in `doc/`.

## Measured results

Targets are the requirements'. Each figure names the make target (and test) that measured it
and the commit of the design, where "current" marks a `make test` figure that holds now.

| Figure | Target | Measured | Make target (test) | Commit |
| --- | --- | --- | --- | --- |
| Idle verdict latency, 2.34 Mbaud, Zc 192, QPSK rate 0.2 at -2 dB | 4,800 cycles | 3,935, decoded before the limit | `make long` (`idle_latency_slowest`) | 16d8b5a |
| The same at the iteration limit (10 iterations, CRC fail) | 4,800 cycles | 4,610 | `make long` (`idle_latency_limit`) | 16d8b5a |
| The same, longest pilot period (19 periods of 256 + 15) | 4,800 cycles | 5,102, missed | `make long` (`idle_latency_limit_long_period`) | 16d8b5a |
| The same, pilot block every 10 data symbols (16APSK) | 4,800 cycles | 4,320 | `make long` (`idle_latency_limit_pitch10`) | 16d8b5a |
| The same, pilot pitch 1 (16APSK, 255 blocks, Zc 22) | 4,800 cycles | 4,176 | `make long` (`idle_latency_limit_short_pitch`) | 8af997a |
| The same, last needed sample opening its pool word | 4,800 cycles | 4,996, missed | `make long` (`idle_latency_limit_word_edge`) | 16d8b5a |
| Full-load verdict latency, eight ends, Zc 192, QPSK rate 0.2 at -2.5 dB | 15,000 cycles | 11,737 last, 4,618 first, all at 10 iterations, four CRC fail | `make long` (`full_load_latency`) | 16d8b5a |
| Full load, longest last periods (4,864 symbols, rate 7, not codewords) | 15,000 cycles | 12,125 last, 4,980 first, all at 10 iterations | `make long` (`full_load_latency_long_period`, alone) | f675752 |
| Verdict latency in every CI top-level test | 15,000 cycles | at most 10,326 (`eight_ends_two_more_half_rate`) | `make test` (`dv/top`) | current |
| Eight ends at rate 3 (37.5 Mbaud, Zc 192, 10 iterations) | 15,000 cycles | 10,258 | `make test` (`eight_ends_ci`) | current |
| LDPC iteration, Zc 192, 42 rows | about 20 hazard cycles | 214 cycles (197 circulants, 17 hazard) | `make test` (`unit_ldpc:zc192_full_rows`) | current |
| Worst LDPC decode, load to result | 2,400 cycles | 2,344 (10 iterations and final parity check) | `make test` (`unit_ldpc:zc192_full_rows`) | current |
| Acquisition at -3 dB, UW 128, detector alone, first bursts included | ≤ 2 misses in 2,000, ≤ 2 false in 2,000 | 2 misses, 0 false | `make test` (`unit_detect:acquisition`) | current |
| Acquisition at -3 dB, UW 128, top level, first bursts included | ≤ 2 misses in 2,000, ≤ 2 false in 2,000 | 1 miss, 0 false, every report within bounds | `make long` (`acquisition_run`) | 16d8b5a |
| Detector cycles a burst, UW 128 | 256 | 249 | `make test` (`unit_detect:acquisition`) | current |
| Descriptor checks | one burst per 256 cycles | 14.8 cycles a descriptor | `make test` (`unit_timeplan:throughput`) | current |
| Symbol datapath, pitch 256 and 32 | about 1 symbol a cycle less overhead | 0.81 and 0.63 a busy cycle, 58 cycles a chunk, about 50 a look-ahead pass | `make test` (`unit_symdp:throughput`, `throughput_pitch32`) | current |
| Datapath at the full input rate, pitch 24, 16, 4, 1 | 0.5 symbols a busy cycle | 0.649, 0.537, 0.199, 0.103; 4 and 1 missed | `make test` (`unit_symdp:throughput_full_pitch*`) | current |
| Top level at the full input rate, four carriers at 75 Mbaud, pitches 16, 24, 256 | keeps up, 15,000 cycles | all 20 bursts decode, verdicts at most 1,637 | `make test` (`pitch_throughput`) | afd7197 |
| Pool, three read ports at once | 0.5 words a cycle | 0.81 each | `make test` (`unit_pool:bandwidth`) | current |
| Es/N0, converged, demapper alone, 1,000 symbols, rate 1/5, 40 bursts a point | mean and p95 within 0.5 dB, 0 to 15 dB | mean within ±0.07, ±0.04, ±0.12 dB and p95 at most 0.47, 0.41, 0.45 dB for QPSK 0-15 dB, 8PSK 2-15 dB, 16APSK 5-15 dB | `make test` (`unit_demap:esn0_accuracy_*`) | current |
| The same with 3° rms phase and 2% rms gain residual | as above | mean within ±0.07 and ±0.12 dB, p95 at most 0.47 and 0.41 dB for QPSK and 8PSK; 16APSK missed from 11 dB (mean to -0.44, p95 to 0.72 dB) | `make test` (`unit_demap:residual_accuracy_*`) | current |
| Es/N0, not converged, demapper alone, 1,000 + 128 symbols, 96 bursts a point | as above | met from 3 (QPSK), 6 (8PSK), 9 (16APSK) dB; below, p95 up to 0.75, 0.91, 1.21 dB, and 0.61 dB at 8PSK 5 dB (bound 0.48 dB); means within ±0.13 dB | `make test` (`unit_demap:esn0_combined_accuracy_*`) | current |
| Es/N0, top level, six sweeps, 42 bursts a point, CRC pass and fail | as above | mean met (-0.32 to +0.04 dB), p95 missed at some points of every sweep | `make long` (`esn0_sweep_*`) | 16d8b5a |
| Implementation loss at 1% PER, 2,016 packets a point | 0.4 dB | QPSK 1/2 -0.22 dB (-0.35 to -0.01); 16APSK 3/4 0.37 dB (0.23 to 0.58) | `make loss` | c6c08a5 |
| Line coverage of `rtl/` | 90% | 99.0% | `make coverage` | fd47514 |
| Branch coverage of `rtl/` | 90% | 97.7% | `make coverage` | fd47514 |
| Cover points of the test plan | all hit | 36 of 36 properties; 9 plan points without one | `make coverage` | fd47514 |
| Proofs: scheduler, output order, free list, LLR buffers, stop, write and read gates, event network | proved at reduced size | 6 files pass, all unbounded | `make formal` | fd47514 |
| Mutants | survivors proved or waived, at most two waivers | 34 rows: 27 killed, 5 equivalent, 2 waived | `make mutants` | fd47514 |
| Debug event, source to every stop gate | fixed (5 in the specification) | 5 (APB stop, `i_debug_event`, monitor hit) | `make test` (`unit_debug:latency`) | current |
| APB wait states: four in the debug window, none elsewhere | as in the interface specification | checked on every access | `make test` (`unit_csr:back_to_back`, `debug_apb_registers`) | current |
| Whole design before placement, slow corner | no negative slack | 2,811,175 cells, 438 macros, 630,178 um^2; WNS -204.6 ps, TNS -12,938.0 ps, 72 endpoints, missed | `make synth` | f675752 |
| Every unit alone before placement | no negative slack | met from register to register (figures in known issues) | `scripts/synth.sh MODULE` | see known issues |
| Layout of `pbd_decsched` (13,854 cells) | routed, no DRC, no negative slack at WC and BC | 0 DRC, 0 antenna, setup +283.0 ps, hold +14.3 ps, 1,856 um^2 at 43% | `make pnr UNIT=pbd_decsched` | afd7197 |
| Netlist from X leaves reset known, unit tests on the netlist | pass | routed `pbd_decsched` (`reset`, `random`), synthesized `pbd_ingest` (`reset`, `rate_change`, `mismatch`) | `make gates UNIT=pbd_decsched`, `scripts/gates.py --design pbd_ingest --netlist` | afd7197 |
| `.ci/run`, clean clone, empty HOME, eight shared cores | about half an hour | 14 min 41 s, `make check` 860 s, 315 passed, 8 known failures | `.ci/run` (`make check`) | fd47514 |
| `.ci/run`, clean clone, empty HOME, two cores | 75 minutes | 54 min 2 s, `make check` 3,202 s | `.ci/run` (`make check`) | 3104f69 |

The whole design has about 2.8 million cells, far past 40,000, so the layout goes unit by unit
from one flow configuration and one SDC.

## Running the checks

Continuous integration runs `.ci/run`, which installs the Python packages and then runs
`make check`. The tools, the other make targets and how to run one testbench or one test are
given on the Verification page in `doc/`.

```
python3 -m venv build/venv
build/venv/bin/pip install -r dv/model/requirements.txt
make check PYTHON=build/venv/bin/python
```

The documents are in `doc/`: the interface and registers, the design specification with one
page a unit, verification, the design review record and the known issues.
