# Petropolis-BDM

Petropolis-BDM is an eight-carrier MF-TDMA burst demodulator and decoder for a regenerative
satellite payload, in SystemVerilog for one 600 MHz clock. It takes channelized samples (600
Msample/s in all, 2.34 to 75 Mbaud a carrier) and a burst time plan from memory, demodulates
QPSK, 8PSK and 16APSK bursts, decodes them with NR LDPC base graph 2, and returns payloads on an
AXI4-Stream and per-burst reports in a memory ring.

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

- Sample ingest at one sample a cycle into a paged 32K-sample pool with overlapping windows,
  with a frame numbering that is kept across an enable clear.
- Descriptor fetch over AXI4 with every check of the specification and a report for each.
- Unique-word detection over all 129 half-symbol lags and data-aided coarse estimation.
- One shared symbol datapath with Gardner timing, pilot phase smoothing and a 16APSK loop.
- Es/N0 estimation, max-log demapping and NR rate recovery into 16 LLR buffers.
- An Es/N0 fit of converged bursts against their decoded symbols, so that tracking errors do
  not count as noise.
- Two layered normalized min-sum LDPC engines, every lifting size up to 192.
- Earliest-deadline-first scheduling, CRC24A, per-carrier order, report ring and payload stream.
- APB4 registers with a level interrupt and a C header (`sw/pbd_regs.h`).
- Debug run control with stop gates on all 33 streams, monitors, single step and state readout.
- Registered ports and one synchronous reset used only as a register reset.

## Measured results

Targets are the requirements'. "current" marks a `make test` figure that holds now. Open items
are on the Known issues page in `doc/`.

| Figure | Target | Measured | Make target (test) | Commit |
| --- | --- | --- | --- | --- |
| Idle verdict latency, 2.34 Mbaud, Zc 192, QPSK 0.2, -2 dB | 4,800 cycles | 3,935 | `make long` (`idle_latency_slowest`) | 16d8b5a |
| The same at the iteration limit (CRC fail) | 4,800 cycles | 4,610 | `make long` (`idle_latency_limit`) | 16d8b5a |
| The same, longest pilot period (19 x 256 + 15) | 4,800 cycles | 4,531 | `make long` (`idle_latency_limit_long_period`) | 18d3a7c |
| The same, 16APSK, pilot every 10 symbols | 4,800 cycles | 4,320 | `make long` (`idle_latency_limit_pitch10`) | 16d8b5a |
| The same, 16APSK, pilot pitch 1, Zc 22 | 4,800 cycles | 4,176 | `make long` (`idle_latency_limit_short_pitch`) | 8af997a |
| The same, last sample opening its pool word | 4,800 cycles | 4,414 | `make long` (`idle_latency_limit_word_edge`) | 18d3a7c |
| The same, longest period, codeword in the tenth iteration, walked over 1,024 symbols | 4,800 cycles | 4,659 | `make long` (`idle_latency_worst`) | d73a8da |
| The same, QPSK Zc 8, one period, walked | 4,800 cycles | 4,648 | `make test` (`idle_latency_one_period`) | 3045adb |
| The same, one period, Zc 8 to 22, slow AXI ready | 4,800 cycles | 4,524 to 4,640 | `make test` (`idle_latency_one_period_*`) | 3045adb |
| The same, two periods, walked | 4,800 cycles | 4,566 | `make test` (`idle_latency_two_periods`) | 3045adb |
| The same, 1,024 data symbols, Zc 44, walked | 4,800 cycles | 4,585 | `make test` (`idle_latency_converged_rate7`) | 3045adb |
| Idle, 4.69 Mbaud, walked over 1,024 symbols, codeword in the tenth iteration | 4,800 cycles | 4,075 | `make long` (`idle_latency_rate6_worst`) | d73a8da |
| The same at 20 dB, settled, early stop disabled | 4,800 cycles | 4,014 | `make long` (`idle_latency_rate6`) | d73a8da |
| The same, QPSK Zc 8, two periods | 4,800 cycles | 3,994 | `make test` (`idle_latency_rate6_two_periods`) | 3045adb |
| Full load, eight ends, Zc 192, QPSK 0.2, -2.5 dB | 15,000 cycles | 11,737 last, 4,618 first, 10 iterations, four CRC fail | `make long` (`full_load_latency`) | 97ecf63 |
| Full load, longest last periods | 15,000 cycles | 11,864 last, 4,720 first, 10 iterations | `make long` (`full_load_latency_long_period`) | 97ecf63 |
| Full load at 4.69 Mbaud, longest last periods, eight walked bursts | 15,000 cycles | 11,289 last, 4,001 first, 10 iterations | `make long` (`full_load_latency_rate6`) | 38960fd |
| Verdict latency, every CI top-level test | 15,000 cycles | at most 11,308 | `make test` (`dv/top`) | current |
| Eight ends at rate 3, 10 iterations | 15,000 cycles | 10,778 | `make test` (`eight_ends_ci`) | d73a8da |
| LDPC iteration, Zc 192, 42 rows | about 20 hazard cycles | 214 cycles, 17 hazard | `make test` (`unit_ldpc:zc192_full_rows`) | current |
| Worst LDPC decode, load to result | 2,400 cycles | 2,344 | `make test` (`unit_ldpc:zc192_full_rows`) | current |
| Acquisition, -3 dB, UW 128, detector | ≤ 2 misses, ≤ 2 false in 2,000 | 2 misses, 0 false | `make test` (`unit_detect:acquisition`) | current |
| Acquisition, -3 dB, UW 128, top level | ≤ 2 misses, ≤ 2 false in 2,000 | 1 miss, 0 false | `make long` (`acquisition_run`) | 16d8b5a |
| Detector cycles a burst, UW 128 | 256 | 249 | `make test` (`unit_detect:acquisition`) | current |
| Descriptor checks | one burst per 256 cycles | 14.8 cycles each | `make test` (`unit_timeplan:throughput`) | current |
| Symbol datapath, pitch 256 and 32 | about 1 symbol a cycle | 0.89 and 0.69, 46.5 cycles a chunk | `make test` (`unit_symdp:throughput*`) | current |
| Datapath at full input rate, pitch 256, 32, 16, 4, 1 | 0.5 symbols a busy cycle | 0.856, 0.588, 0.741, 0.664, 0.601 | `make test` (`unit_symdp:throughput_full_pitch*`) | current |
| The same, pitch 1 with one-symbol pilot blocks | 0.5 symbols a busy cycle | 0.503 | `make test` (`unit_symdp:throughput_full_pitch1_pilot1`) | current |
| Catch-up rate, pitch 16 and 256 | catches up (above the input's 0.5) | 0.891 and 0.908 | `make test` (`unit_symdp:catchup_pitch*`) | current |
| Top level at full input rate, pitches 16, 24, 256 | keeps up, 15,000 cycles | 20 of 20 decode, at most 2,540 cycles | `make test` (`pitch_throughput`) | current |
| The same, pitches 2 and 8 | keeps up, 15,000 cycles | 20 of 20 decode, at most 2,003 cycles | `make test` (`pitch_throughput_fine`) | current |
| The same, pitch 1 | 15,000 cycles | at most 1,794 cycles | `make test` (`pitch_throughput_short_255`) | current |
| Pool, three read ports at once | 0.5 words a cycle | 0.81 each | `make test` (`unit_pool:bandwidth`) | current |
| Es/N0, converged, demapper alone | mean, p95 within 0.5 dB | mean within ±0.07 dB, p95 at most 0.47 dB | `make test` (`unit_demap:esn0_accuracy_*`) | current |
| Es/N0 with phase and gain residuals | mean, p95 within 0.5 dB | mean within ±0.09 dB, p95 at most 0.47 dB | `make test` (`unit_demap:residual_accuracy_*`) | current |
| Es/N0, one-symbol pilot blocks, 1,000 data symbols, top level | mean, p95 within 0.5 dB | 8PSK 8 dB +0.02 and 0.22 dB, 16APSK 12 dB -0.05 and 0.28 dB | `make test` (`esn0_accuracy_one_pilot_*`) | current |
| Es/N0 of converged bursts at 2.34 Mbaud, one-symbol pilot blocks, QPSK 3 dB, eight carriers | every report within the spread bound | met | `make test` (`esn0_bound_qpsk_rate7`) | current |
| Es/N0, not converged, demapper alone | mean, p95 within 0.5 dB | p95 missed at low Es/N0 | `make test` (`unit_demap:esn0_combined_accuracy_*`) | current |
| Es/N0 report of a burst without a codeword, after the engine result | none set | at most 4 cycles | `make test` (`unit_demap:esn0_combined_latency`) | current |
| Es/N0 report of a walked burst, 1,024 data symbols, after the engine result | none set | 82 to 85 cycles | `make test` (`unit_demap:fit_step_1024`, `fit_step_2000`) | e371349 |
| Es/N0, top level, six sweeps | mean, p95 within 0.5 dB | mean met, p95 met where codewords converge except 16APSK 1/5 at 14 dB (0.53 dB), missed without a codeword where the bound exceeds 0.5 dB | `make long` (`esn0_sweep_*`) | 89e04e0 |
| Implementation loss at 1% PER | 0.4 dB | QPSK 1/2 -0.22 dB, 16APSK 3/4 0.37 dB | `make loss` | c6c08a5 |
| Line coverage of `rtl/` | 90% | 98.5% | `make coverage` | 894ded4 |
| Branch coverage of `rtl/` | 90% | 96.9% | `make coverage` | 894ded4 |
| Cover points of the test plan | all hit | 36 of 36, 9 without a property | `make coverage` | 894ded4 |
| Proofs at reduced size | proved | 6 files, all unbounded | `make formal` | 894ded4 |
| Mutants | at most two waivers | 27 killed, 5 equivalent, 2 waived | `make mutants` | 894ded4 |
| Debug event to every stop gate | 5 cycles | 5 | `make test` (`unit_debug:latency`) | current |
| APB wait states, 4 in the debug window | as specified | met on every access | `make test` (`unit_csr:back_to_back`, `debug_apb_registers`) | current |
| Whole design before placement, slow corner | no negative slack | met, worst slack +6.9 ps (demapper refit), 3,335,997 cells, 705 macros | `make synth` | 4ca9fdb |
| Demapper alone with the registered store, before placement | no negative slack | +213.0 ps | `scripts/synth.sh pbd_demap` | 51022f7 |
| LDPC decoder alone, before placement | no negative slack | +58.2 ps from registers, -239.4 ps from input ports | `scripts/synth.sh pbd_ldpc_decoder` | 6189f49 |
| Tracking alone, before placement | no negative slack | +201.9 ps | `scripts/synth.sh pbd_track` | 25b3499 |
| Layout of `pbd_decsched`, slow (WC) and fast (BC) corners | routed, no DRC or negative slack | 0 DRC, 0 antenna, setup +315.3 ps WC and +629.8 ps BC, hold +55.6 ps WC and +19.7 ps BC | `make pnr UNIT=pbd_decsched` | 42aa94e |
| Layout of `pbd_debug` with the 19 ungated streams of `pbd_top` | routed, no DRC or negative slack | 0 DRC, 0 antenna, setup +114.4 ps WC and +552.8 ps BC, hold +46.3 ps WC and +14.2 ps BC | `make pnr UNIT=pbd_debug` | 7d02551 |
| Layout of the stop gates, port slices and reset pipeline at their widest instance | routed, no DRC or negative slack | met, worst setup +14.4 ps WC (`pbd_debug_gate`, input to output port), worst hold +18.2 ps BC | `make pnr UNIT=...` | 7d02551, ea9504d |
| Layout of `pbd_csr`, slow (WC) and fast (BC) corners | routed, no DRC or negative slack | not laid out on the new read path (run killed for memory); unit synthesis +398.5 ps | `make pnr UNIT=pbd_csr` | ab78344 |
| Netlist leaves reset known, unit tests pass | pass | routed `pbd_decsched` (42aa94e) and `pbd_debug` (7d02551) with their unit tests, routed stop gates, port slices and reset pipeline (reset only) | `make pnr` | see figure |
| `.ci/run`, clean clone, empty HOME, 8 cores | about half an hour | 29 min 39 s with 22 mutant rows run again on changed files, 454 passed, 4 known failures | `.ci/run` | 894ded4 |
| `.ci/run`, clean clone, empty HOME, 2 cores | 75 minutes | 51 min 8 s (`make check` 3,049 s), 453 passed, on two cores of this machine (`taskset -c 6,7`) beside a synthesis run on the others | `.ci/run` | a57a7f2 |

## Running the checks

Continuous integration runs `.ci/run`, which installs the Python packages and runs `make
check`. The Verification page in `doc/` gives the tools, the other targets and how to run one
testbench or one test.

```
python3 -m venv build/venv
build/venv/bin/pip install -r dv/model/requirements.txt
make check PYTHON=build/venv/bin/python
```

The documents are in `doc/`: the interface and registers, the specification with one page a
unit, verification, the design review record and the known issues.

## Layout

`make synth` synthesizes and times the whole design at full size, and fails on any negative
slack. The whole design has far more than 40,000 cells, so `make pnr` lays it out unit by unit
with the stock OpenROAD flow on ASAP7, from one configuration and SDC in `syn/asap7`. It takes
every module that `pbd_top` instantiates, smallest first, in the order of `LAYOUT_UNITS` in
`syn/asap7/units.mk`. One `pbd_ldpc` layout stands for both engines. The stop gates and port
slices are laid out at their widest instance in `pbd_top`, and `pbd_debug` with the 19 ungated
streams of `pbd_top`. `UNIT_PARAMS_<module>` in the same file sets the reduced sizes of the
units past 40,000 cells that have one (`pbd_output`, `pbd_pool`, `pbd_timeplan`, `pbd_raterec`,
`pbd_ldpc` and `pbd_detect`), and `UNIT_FLOW_<module>` widens the core of the two smallest
units. A reduced size cuts counts (contexts, carriers, lanes, buffers, queue entries) and keeps
every datapath width and pipeline stage. `pbd_coarse`, `pbd_symdp`, `pbd_track` and `pbd_demap`
have no reduced size and are laid out at full size. The logic of `pbd_top` outside its units is
timed only by `make synth`.

Each unit goes through routing and then the gate-level check of its netlist. A unit at a
reduced size gets only the reset check, because the unit benches are full size. The target
fails if any unit misses the layout target or its check, and it ends with one line a unit.
`make pnr UNIT=pbd_csr` lays out one unit. The flow uses every core (`NUM_CORES`, by default
`nproc`). Detailed routing of a unit of 20,000 to 30,000 cells needs about 9 to 11 GB, so run one
layout at a time on a machine of 24 GB. On such a machine the units past about 60,000 cells
(`pbd_detect` at its reduced size and the four full-size units above) do not fit, so `make pnr`
fails there. Which units have been laid out, and how each ended, is on the Known issues page.
