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
  Gardner timing, a pilot phase smoother (a weighted line fit over the UW and the pilot
  blocks, with a look-ahead read of the next block), a decision-directed correction of each
  pilot period, and a 16APSK decision-directed loop.
- Es/N0 estimation and max-log demapping for QPSK, 8PSK and 16APSK, NR rate recovery into 16
  LLR buffers. The Es/N0 report is decoder-aided for a converged codeword and otherwise an
  inverse-variance mix of a blind estimate over the data symbols and a data-aided one over the
  UW and pilots, with 16APSK tables for ring ratios from 2.0 to 4.0.
- Two layered normalized min-sum LDPC engines for NR base graph 2 at every lifting size up to
  192, with early termination.
- Earliest-deadline-first decoder scheduling with payload-buffer reservation, CRC24A,
  per-carrier ordering, the report ring writer and the payload stream.
- APB4 register file with the level interrupt and statistics, and a C register header. Debug
  window accesses take four wait states, every other access none.
- Debug run control: a stop gate on each of the 33 streams between units and at the ports,
  at element, burst or transaction granularity, events at every gate five cycles after their
  source, stop, continue and single step over APB or `i_debug_event`, four monitors on burst
  metadata and metrics, and state readout over APB.
- Registered ports: the sample stream, the AXI read data and write response channels enter
  through a register slice, and the AXI request channels and the payload stream leave through
  one.
- One synchronous reset, used only as the reset of registers: each unit's reset tree starts at
  its own reset register, no valid, ready or RAM enable is gated with it, and the ports are
  quiet from the first reset edge (minimum reset two cycles).

Open items and features not yet built are listed in `doc/known_issues.rst`.

## Measured results

Targets are the requirements'. Each figure comes from the make target named beside it, on the
design at the commit given, where "current" marks a `make test` figure that holds for the
current design. Where a figure needs more explanation, `doc/verification.rst` and
`doc/known_issues.rst` give it.

| Figure | Target | Measured | Make target (test) | Commit |
| --- | --- | --- | --- | --- |
| Verdict after the last symbol, idle decoders, slowest rate (2.34 Mbaud, Zc 192, QPSK rate 0.2 at -2 dB) | 4,800 cycles | 3,935 cycles, for a burst that decoded before the iteration limit | `make long` (`idle_latency_slowest`) | 16d8b5a |
| Verdict after the last symbol, idle decoders, slowest rate, decode forced to the iteration limit (2.34 Mbaud, Zc 192, 10 iterations, CRC fail) | 4,800 cycles | 4,610 cycles | `make long` (`idle_latency_limit`) | 16d8b5a |
| The same with the longest pilot period (19 periods of 256 data and 15 pilot symbols, QPSK) | 4,800 cycles | 5,102 cycles, missed (see known issues) | `make long` (`idle_latency_limit_long_period`) | 16d8b5a |
| The same with a pilot block after every 10 data symbols (16APSK, 240 blocks) | 4,800 cycles | 4,320 cycles | `make long` (`idle_latency_limit_pitch10`) | 16d8b5a |
| The same at pilot pitch 1 (16APSK, 255 data symbols and 255 blocks of one symbol, Zc 22) | 4,800 cycles | 4,176 cycles | `make long` (`idle_latency_limit_short_pitch`) | 8af997a |
| The iteration-limit run with the last needed sample opening its pool word | 4,800 cycles | 4,996 cycles, missed (see known issues) | `make long` (`idle_latency_limit_word_edge`) | 16d8b5a |
| Verdict after the last symbol, full load (eight bursts ending together, Zc 192, QPSK rate 0.2 at -2.5 dB) | 15,000 cycles | 11,737 cycles for the last of the eight (the first 4,618), every burst at 10 iterations, four of them CRC fail | `make long` (`full_load_latency`) | 16d8b5a |
| Verdict after the last symbol, full load with the longest last periods (eight bursts of 4,864 symbols ending together, QPSK rate 7, not codewords) | 15,000 cycles | 12,125 cycles for the last of the eight (the first 4,980), every decode at 10 iterations | `make long` (`full_load_latency_long_period`, run on its own) | f675752 |
| Verdict after the last symbol in every CI top-level test | 15,000 cycles | at most 10,326 cycles (`eight_ends_two_more_half_rate`) | `make test` (`dv/top`) | current |
| Verdict after the last symbol, eight bursts ending together at rate 3 (37.5 Mbaud, Zc 192, 10 iterations each) | 15,000 cycles | 10,258 cycles | `make test` (`eight_ends_ci`) | current |
| LDPC iteration, Zc 192, 42 rows | about 20 hazard cycles | 214 cycles (197 circulants, 17 hazard) | `make test` (`unit_ldpc:zc192_full_rows`) | current |
| Worst-case LDPC decode, load to result | 2,400 cycles | 2,344 cycles (10 iterations and the final parity check) | `make test` (`unit_ldpc:zc192_full_rows`) | current |
| Acquisition at -3 dB, UW 128, detector alone, every carrier's first burst included | at most 2 misses in 2,000 bursts, 2 false in 2,000 empty slots | 2 misses, 0 false | `make test` (`unit_detect:acquisition`) | current |
| Acquisition at -3 dB, UW 128, top level, every carrier's first burst included | at most 2 misses in 2,000 bursts, 2 false in 2,000 empty slots | 1 miss, 0 false | `make long` (`acquisition_run`) | 16d8b5a |
| Detector cycles a burst, UW 128 | 256 (one burst per 256 cycles in total) | 249 | `make test` (`unit_detect:acquisition`) | current |
| Descriptor checks | one burst per 256 cycles | 14.8 cycles a burst descriptor | `make test` (`unit_timeplan:throughput`) | current |
| Symbol datapath, pitch 256 and pitch 32 | about 1 symbol a cycle less chunk overhead | 0.81 and 0.63 symbols a busy cycle, 58 cycles a chunk and about 50 for each look-ahead pass | `make test` (`unit_symdp:throughput`, `throughput_pitch32`) | current |
| Symbol datapath with samples at the full input rate, pilot pitch 24, 16, 4 and 1 | 0.5 symbols a busy cycle (the input rate) | 0.649, 0.537, 0.199 and 0.103; pitches 4 and 1 missed (see known issues) | `make test` (`unit_symdp:throughput_full_pitch24` and the others) | current |
| Top level at the full input rate, four carriers at 75 Mbaud with bursts back to back at pilot pitches 16, 24 and 256 | keeps up, no overrun, verdict within 15,000 cycles | all 20 bursts decode, verdict at most 1,637 cycles; pitches 1 and 4 not judged yet (known issues) | `make test` (`pitch_throughput`) | afd7197 |
| Pool, three read ports at once | 0.5 words a cycle for the datapath | 0.81 words a cycle each | `make test` (`unit_pool:bandwidth`) | current |
| Es/N0 of converged bursts, 1,000 data symbols, rate 1/5, demapper alone (mean error, 95th percentile of the absolute error, 40 bursts a point) | both within 0.5 dB from 0 to 15 dB | QPSK 0 to 15 dB: mean within ±0.07 dB, p95 at most 0.47 dB; 8PSK 2 to 15 dB: ±0.04 dB, 0.41 dB; 16APSK 5 to 15 dB: ±0.12 dB, 0.45 dB | `make test` (`unit_demap:esn0_accuracy_*`) | current |
| The same with a slow residual phase (3 degrees rms) and gain (2% rms) error on the symbols | both within 0.5 dB from 0 to 15 dB | QPSK 0 to 15 dB: mean within ±0.07 dB, p95 at most 0.47 dB; 8PSK 2 to 15 dB: ±0.12 dB, 0.41 dB; 16APSK missed from 11 dB (mean down to -0.44 dB, p95 up to 0.72 dB, a known failure) | `make test` (`unit_demap:residual_accuracy_*`) | current |
| Es/N0 of bursts whose codeword does not converge, 1,000 data symbols and 128 UW and pilot symbols, demapper alone (mean error, 95th percentile of the absolute error, 96 bursts a point) | both within 0.5 dB from 0 to 15 dB | met from 3 dB (QPSK), 6 dB (8PSK) and 9 dB (16APSK) to 15 dB; missed below, p95 up to 0.75, 0.91 and 1.21 dB, and at 8PSK 5 dB (0.61 dB against a bound of 0.48 dB, a known failure); every mean within ±0.13 dB | `make test` (`unit_demap:esn0_combined_accuracy_*`) | current |
| Es/N0 at the top level, 1,000 data symbols with frequency, timing and phase drawn per burst, QPSK, 8PSK and 16APSK at rate 1/5 and at a high rate (3/4, 0.64, 0.48), 42 bursts a point, CRC pass and fail alike | mean within ±0.5 dB and p95 at most 0.5 dB from 0 to 15 dB | mean met at every point (-0.32 to +0.04 dB); p95 missed at some points of every sweep. Bursts that fail CRC: QPSK 0 to 3 dB, 8PSK 0 to 3 and 6 dB, 16APSK 0 to 6 dB (0.51 to 1.36 dB), all but QPSK 3 dB and 8PSK 6 dB where the Cramér-Rao bound exceeds the target. Converged bursts: QPSK 0 to 3 dB, 8PSK 1 to 5, 7 and 8 dB, 16APSK at seven points from 3 to 14 dB (0.52 to 1.09 dB) | `make long` (`esn0_sweep_*`) | 16d8b5a |
| Implementation loss at 1% packet error rate, QPSK rate 1/2 and 16APSK rate 3/4, against py3gpp at 10 iterations, 2,016 packets a point | within 0.4 dB | QPSK -0.22 dB (RTL 2.35 dB, model 2.58 dB, 95% interval of the loss -0.35 to -0.01 dB), met; 16APSK 0.37 dB (11.80 dB against 11.43 dB, 0.23 to 0.58 dB), met by the point estimate, the interval not excluding a miss | `make loss` (arguments in `doc/verification.rst`) | c6c08a5 |
| Line coverage of `rtl/` | 90% | 99.0% | `make coverage` | fd47514 |
| Branch coverage of `rtl/` | 90% | 97.7% | `make coverage` | fd47514 |
| Cover points of the test plan | all hit | 36 of 36 cover properties hit over the unit and top-level tests; 9 plan points without a property | `make coverage` | fd47514 |
| Proofs (scheduler, output order, free list, LLR buffers, stop, write and read gates, event network) | proved at reduced size | 6 proof files pass, all unbounded: the scheduler, the gates and the event network with abc pdr, output order, free list and LLR buffer owner by k-induction over 3, 3 and 4 cycles | `make formal` | fd47514 |
| Mutants | every survivor proved equivalent or waived, at most two waivers | 34 rows: 27 killed, 5 proved equivalent, 2 waived | `make mutants` | fd47514 |
| Debug event, source cycle to every stop gate | fixed latency (5 in the specification) | 5 cycles for an APB stop, `i_debug_event` and a monitor hit | `make test` (`unit_debug:latency`) | current |
| Stop, write and read gates: no beat dropped, duplicated, changed or withdrawn; event network: every gate sees an event exactly `EVENT_LATENCY` cycles after the network's source cycle | proved | proved unbounded (abc pdr) | `make formal` | fd47514 |
| APB access timing: four wait states in the debug window, none elsewhere, back to back | as specified in `doc/interface.rst` | checked cycle by cycle on every access | `make test` (`unit_csr:back_to_back`, `debug_apb_registers`) | current |
| Whole design, cells and worst setup slack at the slow corner before placement | no negative slack | 2,811,175 cells, 438 macros, 630,178 um^2, WNS -204.6 ps, TNS -12,938.0 ps over 72 endpoints, all the write enables of the LDPC engines' APP memory tiles (missed, see known issues) | `make synth` | f675752 |
| Rate recovery alone, cells and worst setup slack | no negative slack | 254,558 cells, +40 ps | `scripts/synth.sh pbd_raterec` | not recorded |
| One LDPC engine alone, cells and worst setup slack | no negative slack | 454,027 cells, +85 ps | `scripts/synth.sh pbd_ldpc` (file list in known issues) | not recorded |
| Registers and debug unit alone, cells and worst setup slack | no negative slack | `pbd_csr` 32,414 cells, +285 ps; `pbd_debug` 24,532 cells, +342 ps | `scripts/synth.sh MODULE rtl/top/top.f` | 7a2f515, `pbd_debug` again at f675752 |
| Demapper and tracking alone (modules under 20,000 gate equivalents flattened, one core) | no negative slack | `pbd_demap` 161,242 cells, +119 ps; `pbd_track` 173,996 cells, +55 ps (worst register path +199 ps) | `scripts/synth.sh MODULE rtl/top/top.f` | f675752, c8ae8b2 |
| Every other unit alone (detector, coarse estimator, symbol datapath, time plan, pool, ingest, output, scheduler) | no negative slack | met from register to register; ports that cross units fail in some | `scripts/synth.sh MODULE rtl/top/top.f` | not recorded |
| Layout of one unit (`pbd_decsched`, 13,854 cells routed) | every net routed, no DRC violation, no negative setup slack at WC or hold slack at BC | met: every net routed, 0 DRC and 0 antenna violations, setup +283.0 ps at WC, hold +14.3 ps at BC, 1,856 um^2 at 43% | `make pnr UNIT=pbd_decsched` | afd7197 |
| Netlist from X leaves reset with every control output known, unit tests on the netlist | pass | routed `pbd_decsched`: reset check and the `reset` and `random` tests pass; synthesized `pbd_ingest`: reset check and the `reset`, `rate_change` and `mismatch` tests pass | `make gates UNIT=pbd_decsched`, `scripts/gates.py --design pbd_ingest --netlist` | afd7197 |
| `.ci/run` on a clean clone, empty HOME, eight cores shared with a whole-design synthesis | about half an hour | 14 minutes 41 seconds, `make check` 860 s | `.ci/run` (`make check`) | fd47514 |
| `.ci/run` on a clean clone, empty HOME, two cores (`taskset -c 0,1`) | within the 75 minutes of a 2-core machine | 54 minutes 2 seconds, `make check` 3,202 s | `.ci/run` (`make check`) | 3104f69 |

The layout goes unit by unit, from one flow configuration and one SDC, because the whole
design has about 2.8 million cells, far past 40,000.

## Running the checks

Continuous integration runs `.ci/run`, which installs the Python packages and then runs
`make check`. The tools it needs, the other targets and how to run one testbench are described
under Running the tests in `doc/verification.rst`.

```
python3 -m venv build/venv
build/venv/bin/pip install -r dv/model/requirements.txt
make check PYTHON=build/venv/bin/python
```
