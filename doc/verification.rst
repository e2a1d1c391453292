Verification
============

The instance is verified at its ports against a transaction-level reference model. The model
is written in Python with NumPy and SciPy from :doc:`interface` and :doc:`registers` alone, and
py3gpp provides the NR LDPC encoder, rate matcher, CRC and floating-point decoder as an
independent implementation. For each test case the model writes a sample stream, descriptors,
a register program and the expected reports and payloads. The SystemVerilog testbench plays
these files into ``pbd_top`` and checks everything that comes out. The harder units also have
testbenches of their own, and the proofs, coverage and mutants run beside the tests.

Running the tests
-----------------

You need Verilator 5.052, slang, Yosys with ``read_slang``, SymbiYosys with yices and abc,
eqy, lcov, GNU make and Python 3.11 with the packages in ``dv/model/requirements.txt`` (NumPy,
SciPy, py3gpp, pytest). ``make synth``, ``make pnr`` and ``make gates`` also need the OpenROAD
flow, with ``FLOW_HOME`` pointing to it.

The design is in ``rtl/``, one folder a unit with its ``.f`` file list (``rtl/top/top.f`` lists
the whole design). ``dv/`` holds the unit testbenches (``dv/unit``), the top-level testbench
(``dv/top``), the reference model (``dv/model``), the test inputs (``dv/tests/cases``), the
proofs (``dv/formal``), the cover points and exclusions (``dv/coverage``) and the mutant table
(``dv/mutants``). ``syn/`` holds the elaboration script and the ASAP7 flow configuration,
constraints and macro models, ``sw/pbd_regs.h`` the C register header, and ``scripts/`` the
runners and flow wrappers.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - What it runs
   * - ``check``
     - What continuous integration runs (``.ci/run``): ``lint``, ``elab`` and ``formal`` in the
       background, the tests built once with coverage, the coverage report and the mutants, with
       as many jobs as the machine has cores. It prints when each part finishes.
   * - ``lint``
     - Verilator ``-Wall`` and slang on ``pbd_top``, waivers with their reasons in
       ``rtl/lint/waivers.vlt``.
   * - ``elab``
     - Yosys reads the whole design (``syn/elab.ys``) and rejects latches, loops, undriven and
       multiply driven nets.
   * - ``test``
     - Every testbench under ``dv`` with its ``tests`` file.
   * - ``coverage``
     - ``make test`` with ``COVERAGE=1``, then ``scripts/coverage.sh``. ``make coverage-report``
       reports the files of the last coverage run again.
   * - ``formal``
     - Every ``.sby`` file under ``dv/formal`` with all its tasks, one at a time
       (``FORMAL_JOBS``), each within ``FORMAL_TIMEOUT`` (900 s). A proof that fails, times out
       or ends undecided fails the target. A new proof joins by being placed in a folder there.
   * - ``mutants``
     - The mutant table (Mutants below). ``mutants-draw`` and ``mutants-repoint`` maintain it.
   * - ``long``
     - The runs of ``dv/top/long_tests`` with ``TEST_TIMEOUT=7200``, then
       ``scripts/esn0_stats.py`` on the six Es/N0 sweeps. Outside CI.
   * - ``loss``
     - ``scripts/loss.py $(LOSS_ARGS)``, the implementation loss. Outside CI.
   * - ``synth``, ``pnr``, ``gates``
     - Synthesis of the whole design, the layout of one unit (``UNIT=<module>``) and its
       gate-level check. Outside CI.

Continuous integration runs ``.ci/run``, which installs the Python packages into
``build/venv`` and then runs ``make check PYTHON=build/venv/bin/python``. It is meant to finish
within 75 minutes on a 2-core machine with 24 GB, because a run that takes longer than
120 minutes does not land. On two cores the wall-clock time is about half the CPU time of the
whole check, most of which goes to Verilator's builds (one for each of the 20 testbenches), the
top-level tests and any mutant row whose record no longer matches. As a guide in CPU time, the
``dv/top`` build takes about 954 s with ``ccache``, coverage and one compile job, a unit build 40
to 99 s, one mutant row about 105 s (M01, a build and 13 tests), and all 34 rows taken from
their records 11 s. ``OPT_FAST=-O0 OPT_GLOBAL=-O0`` cuts the compile of ``unit_debug`` from
95 s to 54 s, but its simulation runs about 7 times slower, so the runner keeps Verilator's
default.

``scripts/run_tests.sh`` is the test runner. It prints one line a test with its seed and ends
with ``N passed, N failed``. To run one testbench or one test::

   scripts/run_tests.sh --only dv/unit/pool
   scripts/run_tests.sh --only dv/unit/pool:wrap
   scripts/run_tests.sh --jobs 2 --only dv/top:one_carrier_qpsk

A test line starting with ``xfail`` in a ``tests`` file marks a known failure, which runs and
is reported as such. The runner prepares and builds each testbench once and then runs its tests
from one pool of jobs, one a core (``nproc``, which follows ``taskset``) or as many as
``--jobs`` gives. Preparation and builds are queued first, the top level ahead of the others,
and the tests follow longest first, by their time in the last run in the same build folder. In
a clean build folder the top-level tests count as the longest. Each test writes its own log and,
with coverage, its own coverage file. The results are printed in the order of the ``tests``
files, followed by a ``cpu:`` line for each testbench with the CPU seconds of its preparation,
build and tests. When ``ccache`` is installed, the runner passes it to Verilator's builds
(cache in ``build/ccache``).

A test passes when the simulation prints ``TEST PASSED`` and exits 0. Every failed check prints
a line that starts with ``ERROR:`` and ends the run with ``$fatal``. A test fails when its
testbench does not prepare or build, when it exits with an error or a crash, when it runs past
``TEST_TIMEOUT`` (900 s of wall-clock time) and when it leaves no result.

Every simulation starts from its own random initial state. The runner passes
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, where N is the CRC (``cksum``) of
``<bench>:<test>`` (for example ``top:one_carrier_qpsk``), and prints N in the test's line, so
you can repeat a failing run by hand. The testbench's own ``$urandom`` choices follow the same
seed.

For the top level the runner first calls ``dv/top/prepare`` with an output folder. It runs the
model's self-checks (``pytest`` in ``dv/model/tests``) and builds every case that
``dv/top/tests`` names from its definition in ``dv/tests/cases``. Sample files are generated
there and never committed. You can run one case by hand from the repository root::

   dv/top/prepare build/top/cases
   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     --x-assign unique --x-initial unique -O1 --Mdir build/top/obj \
     -f dv/top/tb.f --top-module pbd_top_tb -o sim
   build/top/obj/sim +verilator+rand+reset+2 +cases=build/top/cases +case=one_carrier_qpsk

Top-level testbench
-------------------

The testbench is plain SystemVerilog: classes in ``pbd_tb_pkg``, interfaces with protocol
assertions in ``pbd_tb_if.sv`` and the top module ``pbd_top_tb``. Every model is advanced once
a cycle from one ``always`` block, and random choices use ``$urandom`` on the simulator seed.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Component
     - Behaviour
   * - Time base
     - Drives ``i_sample_count`` from the case's start value, one count a cycle, and pulses
       ``i_frame_pulse`` in every cycle in which the count is a frame start.
   * - ``SampleDriver``
     - Plays ``samples.txt`` as the channelizer. A sample is offered no earlier than its tick
       plus the channel delay, at most one a cycle, and held until ``tready``. It records the
       input cycle of the samples that the latency checks need.
   * - ``AxiMemory``
     - AXI4 slave holding both rings, with read latency, write-response latency and random
       ready delays from the case. It checks burst type, size, alignment, 4 KB crossings and
       ``wlast``, and records when each word was written and answered. An address range can
       answer with SLVERR, and a case can hold the rest of one read burst or one write response.
   * - ``ApbDriver``
     - APB4 requester. It plays ``apb.txt`` and serves the ring index accesses, with a
       semaphore between processes.
   * - ``PayloadSink``
     - Takes packets with random ``tready`` (the case's back-pressure percentage) and checks
       ``tkeep``, ``tid`` and ``tuser`` within a packet. A case can hold ``tready`` low in the
       middle of one packet, or from enable until the testbench releases it, and the held
       cycles are recorded for the latency check.
   * - ``Scoreboard``
     - Compares reports and payloads with ``expect.txt``.
   * - Watchdog
     - Fails the run when the case's cycle budget is spent before every report and payload
       has arrived.

Descriptors are written into their ring slots when the sample counter reaches their post time
and the ring has room, and ``DESC_PRODUCER`` is then advanced. Reports are collected by polling
``REPORT_PRODUCER`` every 100 cycles. Each report slot is filled with a poison pattern before
use and again after it is read, and ``REPORT_CONSUMER`` is advanced after the check.

``dv/top/selftest`` builds the same testbench around ``pbd_tb_stub``, a behavioural stand-in
with the ports of ``pbd_top`` that acknowledges rate changes and rejects every burst as
invalid. It checks the testbench's own drivers, memory, ring handling and report checks, and
the mechanics of the debug steps against a debug stand-in with three gates (sample input,
descriptor fetch and report writes).

The register file and debug testbenches share their APB requester, ``pbd_apb_if`` in
``dv/common``, and its bus checker ``pbd_apb_checker``. ``ApbDriver`` is not shared with them,
because it drives at the rising edge, checks the wait states itself and serves several
processes.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Rule
   * - Report identity
     - Type, carrier and tag equal the descriptor's, and exactly one report arrives for every
       descriptor index.
   * - Report status
     - Within the set the model allows. Directed cases allow exactly one status.
   * - Report order
     - Burst outcomes arrive in sequence order per carrier, with the sequence number the model
       assigns (0 for the first accepted burst of a carrier after reset). Rejections and
       rate-change acknowledgements arrive in descriptor order.
   * - Report publication
     - Both words of a report are written and their responses given before the producer index
       shows it, and the producer never runs more than a ring ahead.
   * - Measurements
     - For status 0 and 1: iterations 1 to 10, UW metric not zero, and Es/N0, frequency and
       timing within the bounds below. Other statuses except 4 hold zero in bytes 12 to 27.
       Bytes 30 and 31 are zero.
   * - Payload
     - Bit for bit equal to the model's payload, in sequence order per carrier, with tag and
       sequence number in ``tuser``. No payload for a burst that the model does not pass.
   * - Latency
     - From the input cycle of the sample at the burst's last symbol to the write of its report,
       at most the case's limit. The report's latency field may not exceed the time from the
       stamp of the burst's last stored sample to that write, and is zero when the report is
       written before that stamp.
   * - Idle
     - ``STATUS.IDLE`` is set after the last report, and nothing arrives in the 3,000 cycles
       after it.
   * - Iterations
     - With ``EARLY_STOP_DISABLE`` set, every decoded report shows the iteration limit.
   * - Re-enable
     - In a case with a second part, ``ENABLE`` is cleared after the first part's checks.
       ``STATUS.IDLE`` must follow, ``FRAME_REF`` must read zero, and ``DESC_CONSUMER`` and
       ``REPORT_PRODUCER`` keep their counts. The second part is checked like a case of its
       own, with ring indices, sequence numbers and statistics counted on.
   * - Registers
     - ``ID`` reads its value and an undefined address answers with ``pslverr``. Every access
       is checked cycle by cycle: ``pready`` is low for exactly the wait states of its address
       range (``APB_WAIT_STATES`` and ``APB_DEBUG_WAIT_STATES`` in the model), a write completes
       with ``prdata`` zero, ``pready`` is high outside access phases and reset cycles, and
       ``pslverr`` comes only in a completing cycle. After the run ``FRAME_REFERENCE`` equals
       the first frame pulse after enable, the error bits of ``STATUS`` are as expected,
       ``PAGES_IN_USE`` and ``REPORTS_DISCARDED`` are zero, ``REPORT_COUNT`` matches the
       statuses (where every status is exact), ``SAMPLES_DROPPED`` equals the samples that the
       model's rate schedule leaves disabled, and ``MAX_LATENCY`` equals the largest latency
       field.
   * - Interrupt
     - ``IRQ_STATUS`` holds exactly the expected events, ``o_irq`` follows it, and it falls
       after the bits are cleared.
   * - Sample stream
     - ``tready`` is never low outside reset cycles and debug stops once the stream has started.
   * - Protocols
     - On every AXI and AXI4-Stream output, valid holds and the payload is stable until
       accepted.
   * - Reset
     - The reset rule of :doc:`interface`, in every test (table below).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Report field
     - Bound
   * - Es/N0
     - The sanity bound of :doc:`specification` (Es/N0 estimate spread): the true value
       ± (1.0 dB + 3 sigma), with sigma the spread of an estimate over the burst's data
       symbols. The Es/N0 sweeps count reports outside ±0.5 dB instead.
   * - Frequency offset
     - true value ±0.004 cycles a symbol
   * - Timing offset
     - true value ±0.5 sample
   * - Latency, idle decoders
     - 4,800 cycles
   * - Latency, other cases
     - 15,000 cycles (1,000,000 with heavy payload back-pressure), plus the cycles in which the
       payload sink held ``tready`` low on purpose after the burst's last symbol

The bounds are per burst and deliberately loose. They catch a wrong sign, unit or scale, and
the accuracy targets are measured by the long runs.

The reset assertions check the output rules of Reset in :doc:`interface` in every test. They
count cycles from the clock edges at which ``i_rst_n`` is sampled: a reset cycle follows an edge
with ``i_rst_n`` sampled low, so a reset that is low at edges A to B-1 has the reset cycles
after A up to the cycle that ends at edge B, and the cycle that ends at edge A is an ordinary
cycle. ``s_apb_pready`` must also be high in every cycle with ``i_rst_n`` high that is neither a
reset cycle nor an access phase.

The link models take the same reset. At every edge with ``i_rst_n`` sampled low the memory
drops every burst in flight with its pending responses, the channelizer drops the sample it
offers and the payload sink drops an open packet, and each drives its valids and readies low.
A handshake at such an edge does not count. The APB driver abandons a transfer whose setup
edge or any later edge up to its completion has ``i_rst_n`` low, and starts no transfer in a
reset cycle while ``i_rst_n`` is low, which an assertion on ``psel`` checks. The first access
after a reset is the only one whose setup phase is the cycle that ends at edge B.

Register probes
~~~~~~~~~~~~~~~

A case with ``probes`` programs counting monitors (no stop, no metric) after enable and has the
model write ``probe.txt``. The testbench reads the named registers every ``period`` cycles (16
or 32 in the cases) beside the ring accesses and checks them at the end of the run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Probe
     - Check
   * - ``peaks``
     - The largest value read from a register (``PAGES_IN_USE``) is printed and must lie within
       the case's bounds.
   * - ``backlog``
     - Windows delivered minus the hits of a DETECT monitor. A window is delivered in the cycle
       in which the sample that completes its notice word (burst sample ``152 + 2 * UW
       length``, rounded up to the end of its pool word) is accepted. The peak may not exceed
       the case's limit, the hits may never exceed the windows, and at the end the hits must
       equal the accepted bursts.
   * - ``llr_buffers``
     - ``DBG_READ_SELECT`` is set to the BUFFERS object once, and the valid bits of the 16 LLR
       buffer owners are counted at every poll. A readout while running may be inconsistent,
       which a peak tolerates. The peak must lie within the case's bounds.
   * - ``first``
     - When one monitor's hits first reach a count, another monitor's hits, read just before,
       must be at least a given count, and the check must have been made by the end.

Test plan
---------

Unit testbenches
~~~~~~~~~~~~~~~~

Each unit testbench checks its unit against a reference written from the unit's page or a model
of its own, with random stalls and back-pressure on fixed seeds. The tests are named in the
bench's ``tests`` file and described on the unit's page.

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Bench
     - What it covers
     - Tests
   * - ``dv/unit/ingest``
     - Sample ingest, frame numbering, rate changes, holds (:doc:`units/ingest`)
     - 8
   * - ``dv/unit/pool``
     - Page pool, windows, wrap, capacity, release races, bandwidth (:doc:`units/ingest`)
     - 20
   * - ``dv/unit/timeplan``
     - Descriptor fetch and checks, rate schedule, contexts, capacity rule, stale times
       (:doc:`units/timeplan`)
     - 18
   * - ``dv/unit/detect``
     - Unique-word detection against a bit-true model, acquisition (:doc:`units/detect`)
     - 9
   * - ``dv/unit/coarse``
     - Coarse estimation against a floating-point model (:doc:`units/detect`)
     - 9
   * - ``dv/unit/symdp``
     - Symbol datapath and tracking chained, bit for bit whatever the chunk cuts, aborts at
       every offset (``abort_end_*``), throughput and latency, stop gates ahead of the datapath
       (:doc:`units/symdp`)
     - 86
   * - ``dv/unit/demap``
     - LLRs and Es/N0 against a fixed-point model, Es/N0 statistics with and without residual
       errors (:doc:`units/demap`)
     - 34
   * - ``dv/unit/raterec``
     - Rate recovery against py3gpp's rate matcher, buffer ownership, aborts
       (:doc:`units/demap`)
     - 10
   * - ``dv/unit/ldpc``, ``ldpc_slots``, ``ldpc_macros``
     - One engine against its fixed-point model and timing at Zc 192, the engine with two state
       slots, and the engine on the ASAP7 macro models (:doc:`units/ldpc`)
     - 13, 4, 2
   * - ``dv/unit/ram``, ``ram_macros``
     - The RAM wrappers, behavioural and on the ASAP7 macro models
     - 1, 1
   * - ``dv/unit/decsched``
     - Earliest-deadline-first scheduling, payload buffer reservation (:doc:`units/output`)
     - 5
   * - ``dv/unit/output``
     - CRC24A, per-carrier order, report and payload writers, write errors
       (:doc:`units/output`)
     - 7
   * - ``dv/unit/csr``
     - Register file with a debug stand-in, access timing cycle by cycle (:doc:`units/debug`)
     - 9
   * - ``dv/unit/debug``
     - ``pbd_csr`` and ``pbd_debug`` with 33 gates on random streams (:doc:`units/debug`)
     - 14
   * - ``dv/unit/skid``
     - The port slice ``pbd_skid``: numbered beats leave once, in order and unchanged, and
       ready is low only while two beats are held. ``random`` (valid and ready 60%, 20,000
       beats), ``full_rate``, ``random_source`` (valid 50%), ``stalls`` (ready 30%),
       ``reset_mid_traffic`` (20 resets of one to three cycles), ``reset_timing`` (a full slice
       reset for one to four cycles)
     - 6
   * - ``dv/top/selftest``
     - The top-level testbench around ``pbd_tb_stub``, and the debug steps against a stand-in
     - 7

Top-level tests
~~~~~~~~~~~~~~~

Each test of ``dv/top/tests`` plays the case of the same name in ``dv/tests/cases``, which
holds its plan, impairments, link settings and limits. Every test gets the checks above. The
table gives what each test adds.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - What it checks
     - Cover points
   * - ``one_carrier_qpsk``
     - Seven QPSK bursts at code rates 0.2 to 0.9 and payloads of 24 to 1,896 bits, and a change
       from rate 2 to 4 at a frame start while a burst is still decoding.
     - Zc from 8 to 192, repetition in rate matching, UW lengths 32 and 128, rate change with a
       burst in flight, idle-decoder latency
   * - ``eight_carriers``
     - Eight carriers at rate 3 (the full input rate), the first eight bursts overlapping, three
       modulations and two ring ratios.
     - every carrier, every modulation, both engines busy, 16 bursts in flight
   * - ``back_to_back``
     - Three bursts on one carrier one and ten symbols apart.
     - shared samples written to two bursts
   * - ``pool_wrap``
     - 345 pages of bursts, 2.7 times the pool, decoded bit for bit whatever order the pages come
       in.
     - page reuse, page table wrap within a long burst, E larger than N
   * - ``payload_backpressure``
     - Six long bursts with ``tready`` high in 8% of cycles.
     - payload buffers full, decode jobs waiting
   * - ``payload_hold``
     - ``tready`` held low from enable until the state readout shows all eight payload buffers
       owned and a job waiting (within 150,000 cycles), then order and latency.
     - payload buffers full, decode jobs waiting
   * - ``reset_mid_traffic``, ``reset_mid_bursts``
     - Reset mid-burst with the link models reset, an APB read of ``ID`` in the first cycle
       after it, ring indices reading 0, then the whole case again. Two seeds.
     - reset with AXI and stream transfers in flight, access in the first cycle
   * - ``reset_in_flight``
     - A two-cycle reset, the shortest that :doc:`interface` allows, in the wait states of a
       debug window read, while the datapath and both engines are busy, a read burst is half
       delivered, a report write waits for its response and a packet is open (seen by cycle
       100,000). Then a read in the first cycle and a fresh plan. The power-up reset is two
       cycles as well.
     - reset with the datapath and both engines busy and every link mid-transfer, the
       shortest reset
   * - ``random_plan``
     - Random bursts on five carriers at rates 3 to 5 on a fixed seed.
     - mixed rates, random gaps down to two symbols
   * - ``descriptor_rejections``
     - Overlap, pitch beyond twice the UW length, rate change under a burst, burst across a
       pending rate change, invalid rate, late rate change, late burst, unknown modulation.
     - statuses 5, 6, 7 and 8, sequence numbers skipping rejections
   * - ``descriptor_invalid``
     - Ten invalid bursts: field ranges, reserved bits, code rate, off-grid start, far ahead,
       disabled carrier, short burst.
     - every invalid rule but the 255-block limit (``pilot_block_limit``)
   * - ``ring_wrap_rejections``
     - Twenty invalid bursts through an 8-slot descriptor ring and a 4-slot report ring.
     - both rings wrapping, fetch pausing on a full report ring
   * - ``reset_rejections``
     - The same plan reset while descriptors are fetched and reports written, then again.
     - reset with AXI reads and writes in flight
   * - ``long_then_short``
     - A long QPSK rate-0.2 burst near its threshold, then ten short bursts on its carrier.
     - payload buffers held in sequence order behind a slow decode
   * - ``desc_read_error``, ``read_error_rejections``
     - SLVERR on the fourth (seventh) descriptor: reports only before it, fetching halted,
       ``STATUS.DESC_READ_ERROR`` and its interrupt set.
     - descriptor read error, fetching halted
   * - ``desc_write_error``, ``write_error_rejections``
     - SLVERR on the third (sixth) report: the producer index stops before it, the error and
       its interrupt are set, and after ``ENABLE`` is cleared the instance goes idle with every
       later report discarded and counted.
     - report write error, discarding after disable
   * - ``uw_window_edges``
     - UWs exactly 32 symbols early or late (and ±63.6 samples) at ±2.5% frequency, all four
       sign pairs, UW lengths 32, 64 and 128 at 4 to 12 dB.
     - both window edges, largest frequency offset of both signs
   * - ``uw_window_near_edges``
     - The same at ±63.5 samples, half a sample inside the window.
     - peak lag at the window edge with a fractional timing
   * - ``offset_edges_qpsk``, ``_8psk``, ``_16apsk``
     - One burst in the loss format for each pair of window edge and ±2% frequency, at the
       Es/N0 of the table below.
     - each modulation near its operating point at both window edges and both frequency signs
   * - ``rate_change_ring_before``, ``rate_change_ring_after``
     - A rate change at frame 2 while the carrier's last frame-1 burst decodes, with every
       descriptor fetched in frame 0, in both ring orders. In the second, a change that follows
       its carrier's frame-2 burst is rejected as overlap and the burst decodes at the old rate.
     - rate change with bursts in flight, bursts fetched a frame ahead, both ring orders, the
       later of a conflicting pair rejected
   * - ``eight_ends_ci``
     - The full-load plan at rate 3: eight QPSK rate-0.2 bursts with Zc = 192 ending together,
       ``EARLY_STOP_DISABLE`` set, 10 iterations each, verdicts within 15,000 cycles.
     - eight ends together, both engines busy for four decodes each, capacity load 18,960
   * - ``apsk_operating_points``
     - 8PSK at rates 0.6 and 0.75 and 16APSK at 0.67, 0.75 and 0.9 near their thresholds (table
       below), with ring ratios 2.70, 2.60 and 2.50 and reordered, inverted label tables
       programmed for rate indices 4, 9 and 12.
     - programmed ring ratios and labels, 8PSK and 16APSK near their thresholds
   * - ``neighbour_tail_empty_slot``
     - Empty slots 20 symbols after a 16 dB burst, between 6 dB bursts, report no-detect, on a
       carrier with and one without an earlier empty slot.
     - tail of a 10 dB stronger burst in an empty window, with and without a noise estimate
   * - ``neighbour_strong_both_sides``
     - A 6 dB burst whose window holds 22 symbols of a 16 dB burst on each side decodes with
       its timing within bounds.
     - a weak burst between two 10 dB stronger neighbours
   * - ``enable_toggle``
     - ``ENABLE`` cleared with a rate change pending, idle, ``FRAME_REF`` zero and ring
       indices kept, then registers programmed again with frames numbered from 0. A burst
       before its carrier's new rate change is invalid, bursts around the stale change decode,
       and sequence numbers, ring indices and statistics run on, because only a reset is
       specified to clear them.
     - disable with a pending rate change, carriers disabled and a new frame reference after
       enable
   * - ``context_reuse``
     - Thirty-two short bursts take every context, and the context freed by an empty slot's
       no-detect report is taken at once by a waiting burst.
     - context reused right after a no-detect, fetching paused on full contexts
   * - ``limit_burst_short_followers``
     - A 4,800-symbol burst decoded to the iteration limit (CRC fail) on one engine while four
       later short bursts of its carrier converge on the other, checked by two RESULT monitors.
     - a decode at the iteration limit while later bursts of its carrier finish on the other
       engine and hold payload buffers
   * - ``long_short_third_pages``
     - A 2,540, a 140 and a 1,200-symbol burst back to back on all eight carriers at rate 3 with
       no over-capacity or overrun report, and a ``PAGES_IN_USE`` peak of at least 16.
     - overlapping windows on every carrier at full input rate, page table wrap
   * - ``minimum_bursts_all_carriers``
     - 128-symbol bursts back to back on eight carriers, a window every 256 cycles. The
       detector backlog may never exceed 2.
     - detector and estimator at the aggregate minimum-burst rate
   * - ``eight_ends_two_more``
     - ``eight_ends_ci`` followed by two more bursts a carrier ending just outside the capacity
       rule's window (19,232 ticks later). No overrun, and an LLR buffer peak of at least 8.
     - LLR buffers reserved for the next bursts while the eight decodes run
   * - ``long_short_third_pages_half_rate``, ``eight_ends_two_more_half_rate``
     - The two plans above at rate 4, the second bursts of the latter with 520 data symbols.
     - the same plans at half the input rate
   * - ``full_rate_overlap_ready``
     - Two carriers with overlapping windows and two more with one open, at the full input
       rate. ``s_axis_sample_tready`` must stay high.
     - overlapping windows of two carriers at the full input rate with two more open
   * - ``pitch_throughput``
     - Four carriers at 75 Mbaud with bursts back to back rotating through pilot pitches 16, 24
       and 256. Every burst CRC pass, no overrun or over-capacity. Capacity load 14,400.
     - datapath at the full input rate with short and long pilot periods
   * - ``pitch_throughput_short``
     - The same with pitches 1, 4, 16, 24 and 256, the pitch-1 bursts having 400 blocks and
       reported invalid. Capacity load 9,600.
     - descriptors over the pilot-block limit in a running plan, pitch 4 at the full input rate
   * - ``pitch_throughput_short_255``
     - The same with pitch-1 bursts of 255 blocks, so that pitch 1 and 4 run at all times.
       Capacity load 14,240.
     - datapath at the full input rate with a pilot block after every one or four symbols
   * - ``pilot_block_limit``
     - Bursts with 255 blocks (one after a single last data symbol) decode, and bursts with 256
       are invalid, at pitches 4 and 1.
     - both sides of the limit of 255 pilot blocks, a partial last period at the limit
   * - ``reset_on_read``
     - Reset right after the first cycle from 28,000 with ``m_axi_arvalid`` or ``m_axi_rvalid``
       high (within 4,000 cycles), then a read in the first cycle and a fresh plan.
     - reset right after a read transfer (``c_reset_with_read``), access in the first cycle
   * - ``reset_on_read_data``
     - The same after a cycle with ``m_axi_rvalid`` high, cutting a descriptor read after its
       first beat, then a fresh plan on carriers the first run did not use.
     - reset right after a read data beat (``c_reset_with_read``), access in the first cycle
   * - ``capacity_ninth_end``
     - ``eight_ends_ci`` with a ninth burst of the largest cost whose load of 21,330 exceeds
       21,200 (over capacity, no sequence number), a burst at a load of 19,720 that decodes, and
       a later burst that decodes with sequence number 1.
     - a rejection by the capacity rule, a load just under the limit, the sequence number
       skipping an over-capacity rejection
   * - ``pool_exhausted``
     - With the payload stream held, sixteen waiting jobs hold every LLR buffer and new bursts
       keep their pages until the pool runs out: bursts at 16 pages end overrun, one at window
       open is over capacity, one that needs a page after its notice is overrun, and every other
       burst decodes after the hold. ``PAGES_IN_USE`` peaks at 128 and the LLR buffer owners at
       16. The model requires 256 ticks between the deciding requests.
     - pool out of pages (at window open, later, 16 pages held), every LLR buffer held, bursts
       waiting for an LLR buffer, contexts reused after a shortage
   * - ``pool_exhausted_shortage``
     - ``pool_exhausted`` up to the end of the shortage only.
     - as ``pool_exhausted``, without the reuse of contexts
   * - ``pool_exhausted_trailing``
     - A burst of one pilot period on a rate-7 carrier finds no page for its trailing words after
       the datapath has taken up its last period and must still decode, while seven 16-page
       bursts end overrun. Whether the trailing request comes before the datapath has read the
       burst cannot be seen at the ports.
     - pool out of pages while a burst's trailing words are stored, after its last period was
       taken up

The Es/N0 of each ``apsk_operating_points`` burst was chosen with the floating-point chain
(``python -m pbd_model.floatref``) 1 to 2 dB above a point where that chain still loses
packets (60 packets, seed 5), and it lost none of 100 packets (seed 9) at the chosen point.

==========================  =====  =======  =======================
Burst                       Ratio  Chosen   Losses 1 to 2 dB lower
==========================  =====  =======  =======================
8PSK, A = 600, rate 0.6            8.0 dB   34 at 6.0 dB
8PSK, A = 900, rate 0.75           10.5 dB  7 at 9.0 dB
16APSK, A = 700, rate 0.67  2.70   11.5 dB  10 at 10.0 dB
16APSK, A = 900, rate 0.75  2.60   12.5 dB  3 at 11.5 dB
16APSK, A = 1200, rate 0.9  2.50   15.5 dB  24 at 13.5 dB
==========================  =====  =======  =======================

The Es/N0 of each ``offset_edges`` case lies 1.5 dB above the 1% packet error point of the
floating-point model for its modulation and rate, rounded to 0.1 dB, which leaves room for the
implementation loss. 8PSK uses rate 2/3 (2 bits a symbol), so the three cases step through 1, 2
and 3 bits a symbol.

============================  =====================================================  =======  ============
Case                          Model 1% point                                         Chosen   Data symbols
============================  =====================================================  =======  ============
``offset_edges_qpsk``, 1/2    2.58 dB (``make loss``, 2,016 packets a point)         4.1 dB   1,000
``offset_edges_8psk``, 2/3    7.84 dB (``floatref``, 400 packets a point, seed 3:    9.3 dB   500
                              71 failed at 7.4 dB, 5 at 7.8 dB, none at 8.2 dB)
``offset_edges_16apsk``, 3/4  11.43 dB (``make loss``, 2,016 packets a point)        12.9 dB  334
============================  =====================================================  =======  ============

Debug tests
~~~~~~~~~~~

A case with a ``debug`` list carries a debug program, which the testbench plays in its own
process beside the traffic. The expected reports and payloads are those of the same plan
without the program, because a stopped and continued run must give the same output. Only the
report's latency field may differ, and the latency limit is raised by the time the program
holds the instance. A case can take the plan of a ``base`` case (``eight_carriers``,
``one_carrier_qpsk``, ``reset_mid_traffic``) and add rejected descriptors with ``add_bursts``,
and a model self-check confirms that its samples and payloads equal the base case's.

The model resolves the program into ``debug.txt`` with register addresses and expected values,
and writes ``contexts.txt`` (the expected context of every accepted burst and accepted rate
change), ``debug_regs.txt`` (debug register offsets and the event latency) and
``debug_reset.txt`` (every debug register at its reset value). Offsets come from the register
header, or else from the table of :doc:`registers`.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Action
   * - ``at_tick``, ``in_burst``
     - Wait until the sample counter reaches a frame offset, or a fraction of a burst's span.
   * - ``stop``, ``continue``
     - Write ``DBG_CTRL.STOP`` or ``CONTINUE`` and record the completing cycle. ``STOPPED`` and
       ``STOP_PENDING`` must be clear seven cycles after a continue.
   * - ``wait_stopped``
     - Poll ``DBG_STATUS`` until ``STOPPED``, within the step's limit. Then check the causes,
       ``DBG_GATE_STOPPED`` (every gate closed), that no packet is open when ``PAYLOAD_OUT``
       stops at packet granularity, and ``IRQ_STATUS.DEBUG_STOPPED``, which is then cleared.
       With ``pending_fallback``, a stop still pending at the limit prints the open gates, sets
       every gate to element and must then reach ``STOPPED`` within the same limit. The log
       counts these stops.
   * - ``hold``
     - Wait a number of cycles while the port checks below run.
   * - ``check_state``
     - Read the state readout and check it against the model (table below). The contexts are
       always read. ``debug_stop_continue`` and ``debug_stop_frames`` read every object, the
       other tests the contexts, buffer owners and engines.
   * - ``step_to_end``
     - Name the gate in ``STEP_GATE``, clear ``DBG_PASS_COUNT`` and single-step until every
       report is in. The steps and ``DBG_PASS_COUNT`` must equal the bursts that the model says
       pass the gate after the stop, and ``DBG_STEP_COUNT`` the steps seen.
   * - ``single_step``
     - Name the gate, write ``DBG_CTRL.STEP`` and poll ``DBG_STEP_COUNT`` until the step has
       ended. A ``wait_stopped`` step then waits for the stop that ends it.
   * - ``monitor``, ``granularity``, ``event_out``, ``external_stop``
     - Program a monitor, the granularity of named gates, the ``o_debug_event`` sources or
       ``EXT_STOP_ENABLE``, and read the value back.
   * - ``event_in``
     - Pulse ``i_debug_event`` for one cycle.
   * - ``expect_hit``
     - Check ``MON_HITS`` after a monitor stop and that the trigger burst holds a live context
       (and has no report yet, where the pipeline rules that out).
   * - ``hits_total``, ``events``
     - After the last report, check ``MON_HITS`` against the model's count and the
       ``o_debug_event`` pulses against the events of the selected sources.

The model gives a monitor's expected hits only where every burst's value lies clearly on one
side of the threshold within the testbench's bounds. A detected burst's UW metric is at least
1.0 and a no-detect verdict carries zero. A burst expected to fail CRC is marked ``hopeless``,
and a self-check confirms that the floating-point decoder fails it and decodes every other
burst of the plan. A program that the model cannot resolve to one outcome is refused.

While the instance is stopped the testbench checks every cycle that ``s_axis_sample_tready`` is
low, that no AXI address is presented or accepted and that no payload beat passes. The sample
check starts exactly 5 cycles after the completing cycle of an APB stop, or after the cycle in
which ``i_debug_event`` is high at the port. When DATAPATH_SYMBOL, TRACK_SYMBOL or DEMAP_LLR is
at burst or transaction granularity, it starts only when ``STOPPED`` is read, because
SAMPLE_IN may stay open while those gates finish. It ends 5 cycles after the continue.
``o_debug_event`` must be a one-cycle pulse, never high while no source is selected, and high
exactly two cycles after an APB stop, an ``i_debug_event`` or the first beat of a packet that a
selected PAYLOAD monitor watches by carrier.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Readout
     - Check while stopped
   * - Contexts
     - Every valid context holds a descriptor that the model accepts, with every field as the
       model derives it (carrier, sequence number, tag, descriptor index, rate, modulation, rate
       index, start and end time, Zc, K' and E), at most once, fetched and not yet reported.
       Every such descriptor has a context, except those fetched after an unreported rejection
       or acknowledgement.
   * - Reports
     - The reports already checked plus those waiting in the ring equal ``REPORT_PRODUCER``.
   * - Carriers
     - The stream time equals the stamp of the carrier's last accepted sample while enabled.
       Rate, enable and pending count match the accepted rate changes at that time (either
       side of a change within 1,024 ticks).
   * - Pool
     - Pages in use and free add up to 128, every context that holds pages is live, their sum
       equals the pages in use, and ``PAGES_IN_USE`` agrees.
   * - Buffers, queue, engines
     - Every LLR and payload buffer owner is a live context owning at most one buffer of each
       kind. Every queued job and busy engine belongs to a live context, and the queue's count
       equals its valid entries.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``debug_stop_continue``
     - ``eight_carriers`` stopped by APB in the middle of carrier 6's 16APSK burst, checked,
       held 4,000 cycles, checked again and continued. A malformed descriptor posted during the
       hold must not be fetched before the continue.
   * - ``debug_stop_frames``
     - ``one_carrier_qpsk`` stopped in its frame-3 burst with the frame-4 rate change pending
       and held three frame periods (49,152 cycles). The readout shows the old rate and one
       pending change before and after, and a descriptor posted during the hold waits.
   * - ``debug_single_step``
     - ``eight_carriers`` stopped in its first burst, then single-stepped on ``DECODE_JOB`` to
       the end: 16 steps, ``DBG_STEP_COUNT`` and ``DBG_PASS_COUNT`` 16, one event a step.
   * - ``debug_monitor_metadata``
     - Four carriers with a CRC-failing 16APSK burst and an empty slot. Stops from a DETECT
       monitor on carrier and tag (element), from ``i_debug_event``, and from a DETECT monitor on
       no-detect with a UW metric below 1 (``PAYLOAD_OUT`` and both ``HARD`` gates at burst
       granularity). A REPORT monitor on CRC fail and a PAYLOAD monitor on carrier 0 count.
   * - ``debug_monitor_metrics``
     - The same plan with ``PAYLOAD_OUT`` and ``HARD`` at transaction granularity. Stops from a
       COARSE monitor (frequency at least 0.01 cycles a symbol), a RESULT monitor (not
       converged, at least 8 iterations) and an ESN0 monitor (below 8 dB), each on one burst,
       and a DETECT monitor that counts carrier 1's detections with a metric of at least 1.0.
   * - ``debug_apb_registers``
     - ``eight_carriers`` without a stop. Before the first burst and again in flight, back-to-
       back transfers write and read every debug register with patterns for every field, the
       clamp of ``STEP_GATE``, the stored zero for a mode of 3 and the clearing writes, with
       monitors parked on a status no source carries. Unmapped and unaligned addresses in and
       outside the window answer ``pslverr`` and read zero. Every context is read twice while
       bursts run (at 30% of carrier 6's first burst and half of carrier 3's second) and must
       match the model, and every burst live between its posting and its end must be found.
   * - ``debug_stop_granularity``
     - Three carriers at rate 2 with pilot pitches 1, 4, 16 and 24 and a last pitch-256 burst.
       Four stops: element in a pitch-1 burst (``STOPPED`` within 4,000 cycles: 5 cycles of
       event latency, one 2,400-cycle decode, the 256 quiet cycles and polling), every gate at
       burst granularity in a pitch-4 burst and at transaction granularity in a pitch-1 burst
       (12,000 cycles each), and burst granularity from an ESN0 monitor on the last burst
       (60,000 cycles from programming the monitor). No stop may fall back to element.
   * - ``debug_stop_granularity_pitch2``
     - The same program with pitch-2 bursts (blocks of 1) in place of pitch 1.
   * - ``debug_stop_burst_midburst``
     - The same plan with four mid-burst APB stops that may not fall back to element: every
       gate at burst granularity in a pitch-4 burst, at transaction granularity in a pitch-24
       burst, at burst but DEMAP_LLR at transaction in a pitch-4 burst, and at burst but
       DATAPATH_SYMBOL at transaction in the pitch-256 burst. Each reaches ``STOPPED`` within
       12,000 cycles (half a burst of 4,300 to 5,400 cycles, the idle latency of 4,800, one
       2,400-cycle decode, 256 quiet cycles, polling). The design without the holds of the
       interface specification (Granularity) fails the first stop.
   * - ``debug_step_then_burst_stop``
     - The same plan with two single steps from element stops: DEMAP_LLR stepped one LLR beat
       with DATAPATH_SYMBOL at burst granularity in the pitch-4 burst, and POOL_SAMPLE stepped
       one sample with DEMAP_LLR at burst granularity in the pitch-256 burst. The stop that ends
       each step must come within 12,000 cycles without fallback. The design whose step gate
       stays closed at that stop fails the first step.
   * - ``debug_reset_stopped``
     - ``reset_mid_traffic`` with monitors, granularity, event sources and readout select set,
       stopped mid-burst and reset while stopped. ``DBG_GATE_STOPPED`` is read in the first
       cycle after reset, every debug register is read at its reset value, and the case runs
       again in full.

Every debug test also checks the readout at each stop and that the output equals the unstopped
run's.

Coverage
--------

``make coverage`` measures line and branch coverage with Verilator's line coverage, which
counts every statement block and both arms of every branch, over the files in ``rtl/``. The
target is 90% of lines and of branches. ``scripts/coverage.sh`` merges the files with
``verilator_coverage``, reports lines and branches with ``lcov``, writes the per-file list to
``build/coverage/files.txt`` and lists every cover point hit or missed. A simulation that stops
on a failed assertion writes no coverage file, so a known failure adds nothing.

Exclusions are made only in ``dv/coverage/exclusions.vlt``, each with its reason in a comment
above it. The file excludes nothing but the simulator's own library (``verilated_std.sv``),
which is not part of the design. Testbench code is outside ``rtl/`` and needs no entry.

The cover points of the test plan are cover properties in ``dv/coverage``, bound to the units
like the proof properties (next section), and ``scripts/coverage.sh`` reads their counts from
the merged database. The ``c_status_*`` properties cover every report status, more than the
plan's statuses 5 to 8. Plan points without a property are listed in :doc:`known_issues`.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point of the test plan
     - Cover properties
   * - Zc from 8 to 192
     - ``c_zc_8``, ``c_zc_192``
   * - repetition in rate matching, E larger than N
     - ``c_repetition``
   * - UW lengths 32 and 128
     - ``c_uw_32``, ``c_uw_128``
   * - every carrier
     - ``c_carrier_0`` to ``c_carrier_7``
   * - every modulation
     - ``c_qpsk``, ``c_8psk``, ``c_16apsk``
   * - both engines busy
     - ``c_both_engines_busy``
   * - 16 bursts in flight
     - ``c_16_in_flight``
   * - page reuse
     - ``c_page_reuse``
   * - payload buffers full, decode jobs waiting
     - ``c_jobs_wait_for_payload_buffer``, ``c_payload_backpressure``
   * - reset with AXI and stream transfers in flight
     - ``c_reset_with_read``, ``c_reset_with_write``, ``c_reset_with_samples``
   * - access in the first cycle after reset
     - ``c_access_after_reset``
   * - every report status
     - ``c_status_crc_pass`` to ``c_status_rate_ack``
   * - descriptor read error
     - ``c_descriptor_read_error``
   * - report write error
     - ``c_report_write_error``

Formal proofs
-------------

Each proof property is written once in a property module (``dv/formal/<unit>/*_props.sv``) that
sees only the ports of its unit. Under ``FORMAL`` the macros of
``dv/formal/pbd_formal_defs.svh`` turn every property into an immediate assertion at the clock
edge, the form that SymbiYosys takes through ``read_slang``. Otherwise they become concurrent
assertions, and the assumptions about the neighbouring units become assertions too.
``dv/formal/checkers.txt`` binds each property module to its unit in every testbench that holds
the unit, so the same properties run in every unit and top-level simulation. The older
harnesses of the decoder scheduler and of rate recovery keep their properties inside the
harness. The units' own assertions check related rules there (``a_release_owned`` and
``a_progress`` in ``pbd_decsched``, ``a_one_buffer_per_burst`` and ``a_grant_buffer_owned`` in
``pbd_raterec_owner``).

The proofs run at reduced sizes, set through the units' parameters or, where a size is a
package constant, through assumptions on the inputs. Every proof in ``make formal`` is
unbounded. Run one alone with ``scripts/formal.sh NAME``. The six take about one CPU-minute in
all.

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 18

   * - Proof
     - Properties
     - Size
     - Engine
   * - ``debug/pbd_debug_gate``
     - Stop gate: a beat is taken on one side exactly when it is taken on the other, a
       presented beat is neither withdrawn nor changed, a closed gate passes nothing, no beat
       starts through an element gate in a stop cycle, and a step lets one unit through and
       closes the gate. AXI write gate: no data beat is dropped, duplicated or withdrawn, no
       data leaves while the gate holds its address, and quiet means no write in flight. AXI
       read gate: no read address is dropped, duplicated, withdrawn or changed, nothing new
       starts while stopped or closed, a step passes one read, and quiet means exactly that no
       read is in flight.
     - 4-bit payload and address, every granularity
     - abc pdr, and a 30-cycle smtbmc run of the stop gate
   * - ``debug/pbd_debug_net``
     - Every gate sees a stop, continue or step exactly ``EVENT_LATENCY`` cycles after its
       source cycle at the network's input, one cycle after the source cycle at the instance
       because every source is registered first. A stop wins over a continue or step of the
       same cycle. The step reaches only the chosen gate and is a continue at every other gate.
       The causes and ``o_debug_event`` follow one cycle after the source cycle.
     - all 33 gates
     - abc pdr
   * - ``decsched/pbd_decsched``
     - A payload buffer is never given to a job while another owns it. A job appears at an
       engine only when one was queued, and only one engine gets a new job in a cycle. A job
       leaves within 5 cycles once a job is queued, a buffer is free and an engine is idle.
     - 4 queue slots, 2 payload buffers
     - abc pdr
   * - ``output/pbd_output_order``
     - A report leaves only for an accepted burst that has its verdict and no report yet, and
       the unit is never idle while such a burst waits. A payload leaves only for a buffer that
       holds a passed burst. Reports and payloads of two bursts of one carrier leave in
       acceptance order.
     - 3 contexts, 2 carriers, 2 payload buffers, report queue of 2
     - k-induction over 3 cycles, smtbmc yices
   * - ``pool/pbd_pool_freelist``
     - A page is never handed out while it is owned. The free count equals the pages not held,
       and while any page is not held one is available or on its way back. Ownership is
       followed for one arbitrary page.
     - 8 pages, 2 prefetched
     - k-induction over 3 cycles, smtbmc yices
   * - ``raterec/pbd_raterec_owner``
     - No burst holds two LLR buffers before decoding. A grant names a buffer in write owned by
       its burst, and an offered job names a queued buffer owned by its burst.
     - 4 buffers, 4 contexts
     - k-induction over 4 cycles, smtbmc yices

Each environment assumes reset in its first cycle and only the contract of the neighbouring
units, which the simulations check as assertions where the properties are bound. The read gate
assumes a master that holds its read address until it is taken and a link that finishes only
issued reads. The event network assumes that the step gate setting does not change in the
second and third cycles after a step command, because it reads the setting in the third.

The output order, free list and LLR buffer owner proofs use k-induction, because abc pdr did
not finish on them. Each harness asserts strengthening invariants beside the properties, and the
induction proves both together, so nothing in them is assumed:

- Output order: every pending burst is in exactly one place (its carrier list, the assembly
  stage or the report queue), the carrier lists are well formed, every owed payload buffer has
  exactly one holder, and the two watched bursts stay in acceptance order.
- Free list: the followed page is either owned or free in exactly one place (fresh, stored, in
  the read pipeline or prefetched), and the free and held pages add up to the pool.
- LLR buffer owner: every queued buffer is in exactly one place on the way to the decoder,
  every entry names its buffer's owner, and only the buffer in setup is in the setup state.

Because the base case covers only a few cycles, probe runs on copies of the harnesses with an
assertion that an event never happens showed that the proved events are reached from reset (at
cycle 9 for the second burst's report and payload, 10 for a returned page handed out again and
27 for the first job offered to the decoder). Faults put into copies of the RTL made each proof
fail: a report retired before its verdict, a carrier list not reloaded when it empties and
refills in one cycle, a page from the wrong prefetch slot, an LLR grant that ignores an abort, an
extra network stage, a stop that no longer cancels a continue, and a read gate quiet with a read
in flight.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the one-line faults, each with its unit, file, line, class
(control or data), old and new text, testbench and the test that kills it (or its proof or
waiver). A script draws the lines and picks each fault from a fixed list of operators, half in
control logic. The table is committed before a row runs, a row leaves it only when it does not
build or its line is gone, and later draws only add rows. A unit's rows run in CI once it is
listed in ``dv/mutants/active_units``, which happens when its own tests first pass.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - Use
   * - ``scripts/mutants.sh draw UNIT COUNT``
     - Add COUNT rows for a unit, half control and half data (``make mutants-draw``).
   * - ``make mutants`` (``scripts/mutants.sh run [ID...]``)
     - Apply each active row to a copy in ``build/mutants`` and run its testbench until the
       first failing test, trying the test that killed it last time first. A row proved
       equivalent is proved again with ``scripts/mutants_equiv.sh`` within ``EQUIV_TIMEOUT``
       (1,800 s).
   * - ``make mutants-repoint``
     - Follow rows whose line moved: each row's old text is looked for within 300 lines of its
       recorded line (``REPOINT_WINDOW``) and the line is updated when exactly one line matches.
       A row that cannot be followed is reported, left unchanged, and fails the target.
   * - ``scripts/mutants.sh fingerprint ID``
     - Print the hashes that a row's record must match.
   * - ``MUTANT_RERUN=1 make mutants``
     - Run every row again, ignoring the records.

Every outcome is recorded with the SHA-256 hashes of the files it depends on, and ``make
mutants`` takes a row from its record while every hash matches, printing for each row whether
it ran (and which file changed). The records are committed. A row whose line no longer holds
its old text is an error, never a skip, and a re-pointed row runs again at the next
``make mutants``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Row
     - Record
     - Hashed files
   * - killed or survived
     - ``dv/mutants/records/<row>.record``
     - The row without its ``killed_by`` column, the simulator's version and every file that
       the testbench's build and preparation read (``scripts/run_tests.sh --list-inputs
       <testbench>``): file lists and their files, the bound properties, the testbench folder
       and, with a ``prepare`` script, the model, every case script and the register
       description.
   * - proved equivalent
     - ``dv/mutants/equiv/<row>/proof.record``
     - The row, the proof files, the mutated file and the design sources the proof reads.

A survivor gets a new test or is proved equivalent with eqy or SymbiYosys, and at most two are
waived. ``dv/mutants/outcomes`` gives the reason of every proof, and ``dv/mutants/waived`` the
reason of every waiver.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Rows
   * - killed by a test
     - M01, M04 to M07, M09, M10, M13 to M15, M18, M20 to M27, M29 to M32, M34 to M37
   * - proved equivalent
     - M03 (sby, abc pdr on a miter at 16 pages), M08 and M16 (eqy, k-induction), M11 and M12
       (sby on the mutated statement alone)
   * - waived
     - M02 (the pool's idle flag for a burst released before its gather slot was loaded, whose
       timing the specification does not give), M28 (the output unit's idle flag during reset,
       which no port can observe)

M17 and M19 left the table because their lines are gone, and M31 and M36 were drawn in their
place with ``scripts/mutants.sh draw symdp 1`` and ``draw demap 1``. M33 left when the stop
gate's drain condition was rewritten, and M37 was drawn with ``draw debug 1``.

Long runs
---------

``dv/top/long_tests`` lists the runs that are too long for CI, and ``make long`` runs them all
with ``TEST_TIMEOUT=7200``. To build their cases by hand, or to run one alone::

   dv/top/prepare OUTPUT dv/top/long_tests
   TESTS_FILE=long_tests scripts/run_tests.sh --jobs 1 --only dv/top:full_load_latency_long_period

The latency runs pass ``+timeline``, which makes the testbench print, for every burst whose end
time has passed, the cycle of each step from the pool fill to the release of its context. In
these runs the testbench counts missed bursts, false detections and values outside the bounds
instead of failing on the first one, and compares the counts with the case's limits. Their
descriptors are posted 40,000 ticks ahead of each burst, so that fetching never waits for a
free context long enough to make a descriptor late.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Run
     - Plan and limit
   * - ``full_load_latency``
     - Eight QPSK rate-0.2 bursts with Zc = 192 at rate 7 (2.34 Mbaud) ending in the same
       symbol, near their threshold. 15,000 cycles.
   * - ``full_load_latency_long_period``
     - The worst case of the latency bound (Decode capacity in :doc:`units/timeplan`): eight
       QPSK bursts at rate 7 of 4,864 data symbols in 19 periods of 256 and a block of 15, so
       every last period holds 271 symbols, ending together, not codewords, at 10 dB, every
       decode 10 iterations of 42 rows (cost 2,370). 15,000 cycles. About 510 s of CPU.
   * - ``idle_latency_slowest``
     - One burst of ``full_load_latency`` alone. 4,800 cycles.
   * - ``idle_latency_limit``
     - The same burst at 10 dB, not a codeword, decoded to the iteration limit. 4,800 cycles.
   * - ``idle_latency_limit_short_pitch``
     - 16APSK at 14 dB, 128-symbol UW, 255 data symbols each followed by a one-symbol block
       (the limit), rate 7, not a codeword, A = 108 and E = 1,020 so Zc = 22 and 42 rows.
       4,800 cycles.
   * - ``idle_latency_limit_pitch10``
     - 16APSK at 14 dB, 128-symbol UW, 2,400 data symbols with a block after every 10 (240
       blocks, the shortest pitch such a burst allows), rate 7, not a codeword, E = 9,600 so
       Zc = 192 and 42 rows. 4,800 cycles.
   * - ``idle_latency_limit_long_period``
     - QPSK at 10 dB with 4,864 data symbols in 19 periods of 256 and a block of 15, so its
       last period is full, rate 7, not a codeword. 4,800 cycles.
   * - ``idle_latency_limit_word_edge``
     - The burst of ``idle_latency_limit`` one sample later, so that the last needed sample is
       the first of its pool word. 4,800 cycles.
   * - ``acquisition_run``
     - 2,000 bursts and 2,000 empty slots on eight carriers at -3 dB with a 128-symbol UW,
       timing uniform over the ±32-symbol window and frequency over ±2.5%, every carrier's
       first slot a burst, slot ends 1,520 ticks apart to meet the capacity rule. At most 2
       misses and 2 false detections. It simulates about 6.1 million cycles.
   * - ``esn0_sweep_qpsk``, ``_8psk``, ``_16apsk`` and their ``_high_rate`` forms
     - Es/N0 accuracy at code rate 1/5 and at a high rate (next section).

Es/N0 sweeps
~~~~~~~~~~~~

Each sweep sends 672 bursts of 1,000 data symbols with a 128-symbol UW and 4 pilot symbols after
every 200 data symbols, on six carriers at rate 3 (37.5 Mbaud), 112 slots a carrier. The slots
step through every integer Es/N0 from 0 to 15 dB in turn, 42 bursts a point. Frequency is drawn
per burst within ±2% of the symbol rate, timing within ±31 samples and phase over the whole
circle. 16APSK uses rate index 7 (ring ratio 2.85, default labels). 8PSK and 16APSK cannot
reach rate 3/4 with 1,000 data symbols, because one code block carries at most 1,896 payload
bits, so their high-rate sweeps use the largest payload.

================================  ============  =========  ======================
Sweep                             Payload bits  Code rate  Every burst passes from
================================  ============  =========  ======================
``esn0_sweep_qpsk``               376           1/5        0 dB
``esn0_sweep_8psk``               576           1/5        1 dB
``esn0_sweep_16apsk``             776           1/5        4 dB
``esn0_sweep_qpsk_high_rate``     1,476         3/4        6 dB
``esn0_sweep_8psk_high_rate``     1,896         0.64       8 dB
``esn0_sweep_16apsk_high_rate``   1,896         0.48       8 dB
================================  ============  =========  ======================

A sweep passes as a test, because it counts values outside the model's bounds rather than
failing on them. ``make long`` then runs ``scripts/esn0_stats.py`` on the six logs, and you can
run it on one log by hand::

   scripts/esn0_stats.py --build build/tests/top esn0_sweep_qpsk

The truth of each burst is the Es/N0 that the model puts on the channel, read from the centre of
the report bound in the case's ``expect.txt``. For every point the script prints the bursts
sent, the CRC pass and fail counts, the bursts without an estimate, and the mean error and the
95th percentile of the absolute error over every burst with an estimate, CRC pass and fail
alike. The percentile is the nearest rank, the 40th of 42 errors. A burst that was not detected
or carries no Es/N0 makes its point a miss, and so does a mean outside ±0.5 dB or a 95th
percentile above 0.5 dB. The script fails on any miss, a missing log or case, and a line that it
cannot parse.

Implementation loss
-------------------

``make loss LOSS_ARGS="--jobs 4 --model-jobs 2 --time-limit 80"`` runs ``scripts/loss.py`` with
those arguments on the bursts and conditions of
:doc:`specification` (Implementation loss conditions). Each point is played in shards of 252
packets, 42 slots on each of six carriers, and each shard is one model case and one
simulation. A shard's seed follows from the curve, the Es/N0 and the shard number, so a rerun
draws the same bursts, and the model and the RTL decode the same bursts where their points
coincide. Shards are kept under ``build/loss/rtl`` and run again on a rerun.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Argument
     - Use
   * - ``--jobs``, ``--model-jobs``
     - Simulations and model processes run side by side.
   * - ``--qpsk-rtl``, ``--qpsk-model``, ``--apsk-rtl``, ``--apsk-model``
     - The Es/N0 points of each curve and chain, in dB.
   * - ``--time-limit``
     - Stop starting shards after the given minutes, so that a run on a busy machine ends with
       fewer packets a point rather than late.
   * - ``--variants``
     - Add model chains that each carry one impairment of the instance: ``pilot_phase``
       (symbols rotated by the phase interpolated linearly between the UW and pilot
       estimates), ``nms`` (py3gpp's normalized min-sum, factor 0.75), ``fixed`` (LLRs of six
       bits at four units a natural-log unit, decoded by the engine's fixed-point model
       ``dv/unit/ldpc/ldpc_model.py``) and ``pilot_fixed`` (both).
   * - ``--no-rtl``
     - Run the model chains alone.
   * - ``--simulator``
     - Use a testbench already built.

The testbench counts every burst report other than CRC pass as a packet error and compares
every passing payload bit for bit. A shard whose log lacks ``TEST PASSED`` or the statistics
line, holds another number of burst reports than bursts sent, or holds any other status stops
the run. The floating-point chain builds the same case with the model, so it reads exactly the
quantized samples that the testbench plays, and counts an error when py3gpp's CRC check fails
or the payload differs. py3gpp's default layered decoder (version 0.6.0) uses the unscaled
min-sum update and always runs its 10 iterations.

A point gets at most 2,016 packets (eight shards), and no shard is started once it has 100
errors. Each point's packet error rate has its 95% Clopper-Pearson interval. The 1% point is
interpolated linearly in the logarithm of the packet error rate between the first two points
that bracket 1% (a point without errors counts as half an error). Its interval runs between the
crossings of the curves of lower and upper bounds, and the loss interval from the RTL interval's
ends less the model interval's opposite ends. A binomial simulation of this rule
(``dv/model/tests/test_loss.py``) shows that the interval covers the true point in more than
95% of draws, with a half width of about 0.07 to 0.1 dB at 2,016 packets and steps of 0.2 dB,
about 20 errors at 1%. The run fails when a 1% point or its interval is not bracketed by the
points run, or when the RTL's loss exceeds 0.4 dB.

One simulation takes about 0.75 s of CPU time a QPSK packet and 0.34 s a 16APSK packet, plus
about 12 s a shard, and the floating-point chain about 0.3 s a packet. Four RTL and up to four
model points a curve at 2,016 packets, with ``--jobs 4 --model-jobs 2``, take about 40 minutes
on an idle 8-core machine.

Synthesis
---------

``make synth`` runs ``scripts/synth.sh``, which takes a module and a file list (``pbd_top`` and
``rtl/top/top.f`` by default). It runs the flow's synthesis with ``syn/asap7/config.mk`` in
``build/synth/<module>``, times the data pins of the netlist at the slow corner with OpenSTA
(``syn/asap7/sta_synth.tcl``) and prints a summary with ``scripts/synth_report.py``: cells,
macros and area of each instance, with the named cells of units flattened into the top level,
WNS and TNS, the 20 worst paths, and the failing endpoints grouped by unit with the most common
pair of start and end registers (``(top)`` for the module's own registers, ``(port)`` for
ports). ``SYNTH_MINIMUM_KEEP_SIZE`` sets the size in NAND2 equivalents below which modules are
flattened (40,000 in ``syn/asap7/config.mk``), and ``NUM_CORES`` the threads. To synthesize one
unit alone::

   SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh pbd_demap rtl/top/top.f

The summary fails, and ``make synth`` with it, when a report or the netlist is missing or
empty, when a line of the reports cannot be read, when a module has no area or the units do not
add up to the design's totals, when a port other than ``i_clk`` lacks a minimum or a maximum
delay in the constraints as the timer applied them, and when the failing endpoints do not add up
to the timer's WNS and TNS.

Layout
------

The design is laid out unit by unit from one flow configuration (``syn/asap7/config.mk``) and
one SDC (``syn/asap7/constraint.sdc``), because the whole design has far more than 40,000
cells. ``make pnr UNIT=<module>`` runs the stock OpenROAD flow on ASAP7 for one module of
``rtl/top/top.f`` through synthesis, floorplan, placement, clock tree synthesis, routing and
the flow's final report, and then the gate-level check below. The stages run one at a time in
``build/pnr/<module>``, each with its own log (``flow_<stage>.log``), and a stage that fails
stops the run. Every run starts from an empty build folder. When a run had to be stopped,
``RESUME=1 scripts/pnr.sh <module>`` keeps the finished stages and starts at the first
unfinished one. Use it only with the same sources and settings, because the flow does not rerun
a finished stage when a setting changes.

The unit is timed and repaired at both corners, setup at WC and hold at BC. The macros of the
RAM wrappers are placed by the flow's macro placer with a halo of 2 um. Expect most hold buffers
on paths from input ports, because the SDC's 20 ps minimum input delay is taken from the ideal
clock edge while the flops see the clock tree's insertion delay.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Setting
     - Default
     - Use
   * - ``CORE_UTILIZATION``
     - 40
     - Cell and macro area as a percentage of the core. Lower it for a unit with macros.
   * - ``PLACE_DENSITY``
     - 0.60
     - Target density of global placement, above the utilization.
   * - ``NUM_CORES``
     - 1
     - Threads of the flow's tools.

After the final report, ``syn/asap7/pnr_report.tcl`` runs inside the flow on the routed design
with its parasitics, and ``scripts/pnr_report.py`` prints the figures below. A missing report,
figure or unreadable line fails the run, and ``make pnr`` fails when the unit misses the layout
target: every net routed, no DRC violation and no negative setup or hold slack.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Source
   * - Area and utilization
     - The flow's last ``Design area`` line in ``6_report.log``
   * - Cells and macros
     - Placed instances of the routed design, without fill, decap, tap and tie cells
   * - Every net routed
     - OpenROAD's ``design_is_routed`` on the routed design
   * - Setup WNS and TNS at WC, hold WNS and TNS at BC
     - OpenSTA on the routed design with the flow's parasitics, one corner each
   * - DRC violations
     - The detailed router's last violation count in ``5_2_route.log``
   * - Antenna violations
     - The nets that the flow's last antenna check in ``5_2_route.log`` reports

Gate-level check
----------------

``make gates UNIT=<module>`` checks the routed netlist of the last ``make pnr`` of that unit
(``results/asap7/<module>/base/6_final.v``), and ``make pnr`` runs it as its last step.
``scripts/gates.py --design <module> --netlist <file>`` checks another netlist of the unit, such
as the synthesized one. It uses the PDK's ASAP7 cell models and the project's macro models in
``syn/asap7/models``.

The reset check runs in Icarus. ``scripts/gates.py`` writes a small testbench for the netlist's
ports, drives every input low, holds ``i_rst_n`` low for 8 cycles, releases it and checks every
output at each of the next 64 cycles. An output with an X or Z bit is an error. Data outputs are
left out, because their registers are not reset and each is qualified by a valid output. On a
copy of the generated testbench that never asserts reset, every checked output of
``pbd_decsched`` and 6 of the 11 of ``pbd_ingest`` stayed unknown, so the check does fail on
state that relies on an initial value.

The unit tests run in Verilator, because Icarus 13 cannot compile the unit testbenches (it
rejects ``sort() with`` and unpacked structs). The named tests of the unit's own testbench run
on the netlist with the PDK's combinational cell models, and the one flop that the flow maps to
(``DFFHQx4_ASAP7_75t_R``) is simulated from its Liberty function by
``dv/gates/DFFHQx4_ASAP7_75t_R.sv``. A netlist with any other sequential cell does not build. A
wrapper in ``dv/gates`` gives the netlist the unit's own ports where it packs an unpacked array
port into a vector. The bound checks (``dv/formal/checkers.txt``) are left out, because they
look inside the unit.

.. list-table:: Units with gate-level settings (``UNITS`` in ``scripts/gates.py``)
   :header-rows: 1
   :widths: 20 20 22 38

   * - Unit
     - Testbench
     - Tests on the netlist
     - Data outputs left out of the reset check
   * - ``pbd_decsched``
     - ``dv/unit/decsched``
     - ``reset``, ``random``
     - ``o_engine_job``, ``o_debug_queue_ctx``
   * - ``pbd_ingest``
     - ``dv/unit/ingest``
     - ``reset``, ``rate_change``, ``mismatch``
     - ``o_sample``

``make gates`` fails for a unit without a row.

Reference model
---------------

The model is the package ``pbd_model`` in ``dv/model``. Its random numbers come from
``numpy.random.default_rng`` with the seed of the case, so the files are identical on every run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - ``code``
     - ``code_params`` (K', Kb, Zc, K, F, N, E, rows, validity), CRC24A with py3gpp, base graph 2
       encoding with py3gpp's row encoder, bit selection and the Qm-row interleaver (also for
       8PSK), rate recovery and the floating-point decoder ``decode_float``.
   * - ``modem``
     - QPSK, 8PSK and 16APSK maps, the default 16APSK ring ratios and labels, the max-log
       demapper, UW tables and burst assembly with pilot blocks.
   * - ``channel``
     - Root-raised cosine pulse (roll-off 0.25, 2 samples a symbol, 24 symbols each side),
       pulse shaping at any fractional position, frequency offset and phase, AWGN and 12-bit
       quantization.
   * - ``plan``
     - ``TimePlan``, the descriptor checks in the order of :doc:`interface`, with rate
       schedules, sequence numbers and burst times. The capacity rule of :doc:`units/timeplan`
       is decided only when it does not depend on which bursts still hold a context: a burst
       counts as live for certain while the stream has not reached its window start, and a case
       whose outcome depends on the difference is refused.
   * - ``case``, ``randomplan``
     - Case builder and random plans. ``python -m pbd_model.build`` writes the files below.
   * - ``receiver``
     - An ideal receiver with known timing and frequency, used by the self-checks to decode
       every generated burst from the quantized stream.
   * - ``regmap``
     - Register offsets and fields from ``sw/pbd_regs.h``.
   * - ``reenable``
     - The second part of a case that clears ``ENABLE`` and sets it again: its frame reference,
       ring index, sequence and statistics bases, and a rate change left pending at the disable.
   * - ``capacity``
     - The decode cost of a burst, and the capacity rule as an upper bound that counts every
       earlier accepted burst as live. The self-checks keep the corner cases under its limit.
   * - ``pool``
     - Pool pages of bursts that keep every page until read, given out in tick order at the
       first word of each page, with the outcomes of :doc:`units/ingest` for a burst that finds
       no free page. A shortage after the datapath has taken up a burst's last period is moot.
   * - ``floatref``
     - Floating-point chain of the loss comparison: the ideal receiver on a case's own samples,
       max-log LLRs and py3gpp's decoder, and the chains that attribute a loss.

py3gpp's encoder and decoder pick the lifting set from Kb, which is wrong for base graph 2 below
K = 640, so the model calls py3gpp's row encoder with the right base graph, and
``decode_float`` accepts only Zc of 13 or more.

A case definition is a JSON file in ``dv/tests/cases``. ``carriers`` gives each carrier's rate
plan as ``[first frame, k]`` pairs, and the model writes a rate-change descriptor for each.
``bursts`` and ``rate_changes`` list descriptors with their frame, offset in samples,
modulation, code parameters, Es/N0, timing offset in samples, frequency offset in cycles a
symbol and phase in radians. A descriptor expected to be rejected carries ``rejected`` with the
status name, and the model refuses a case whose checks give another outcome or depend on when
the instance fetches. ``settings`` overrides the defaults in ``case.py`` (frame period, counter
start, ring sizes, link latencies, back-pressure, bounds, watchdog, error slots, link holds,
``early_stop_disable``, ``apsk_ratio`` and ``apsk_labels`` per rate index, ``tail_ticks``).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Key
     - Effect
   * - ``stream_only``
     - The carriers stream samples but no rate change enables them.
   * - ``replaces_plan``
     - A listed rate change takes the ring position of its ``post`` instead of the automatic
       descriptor of the same plan entry.
   * - ``after_enable``
     - A second part that runs after ``ENABLE`` is cleared and set again. A first-part rate
       change marked ``pending_at_end`` names its frame as ``frame_after_enable``.
   * - ``codeword``, ``iterations``
     - ``codeword`` false sends random bits in place of the codeword, and ``iterations`` gives
       the exact count that the report must show.
   * - ``probes``
     - The register probes above.
   * - ``reset_at``, ``after_reset``
     - Reset at that cycle and run again from a later counter start, with the plan and settings
       of ``after_reset`` where they differ.
   * - ``reset_on_read``, ``reset_on_read_data``
     - Reset right after the first edge from ``reset_at`` on that ends a cycle with
       ``m_axi_arvalid`` or ``m_axi_rvalid`` high (``m_axi_rvalid`` only with
       ``reset_on_read_data``), failing when none comes within the given cycles.
   * - ``reset_trigger``
     - ``reset_at`` becomes the last cycle by which the condition of ``reset_in_flight`` must be
       reached.
   * - ``read_hold``, ``write_hold``, ``payload_hold``
     - Stimulus, not checks: hold the rest of the read burst of a descriptor (named by tag), the
       write response of its report, or ``tready`` after a number of beats of one packet or from
       enable until the payload buffers are full (``until_full`` with its ``limit``).

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - File
     - Lines
   * - ``samples.txt``
     - tick, carrier, ``tuser`` and ``tdata``, in hex, in tick order
   * - ``descriptors.txt``
     - ring index, post tick and the two 128-bit words of the descriptor
   * - ``apb.txt``
     - register program: ``W address data``, ``R address value mask`` or ``E address``
       (expects ``pslverr``)
   * - ``final.txt``
     - register checks after the last report, in the same form
   * - ``regmap.txt``
     - register names and offsets for the testbench
   * - ``expect.txt``
     - ``R`` lines with a report's identity, allowed statuses, sequence number, payload size,
       bounds and watched ticks, and ``P`` lines with each expected payload
   * - ``config.txt``
     - time base, ring placement, link settings, counts and the watchdog
   * - ``probe.txt``
     - poll period, watched window samples and the probe checks

The self-checks compare the CRC with a bitwise reference, check every parity row of each
codeword, compare rate matching with py3gpp's for QPSK and 16QAM orders, check the three-row
interleaver, the constellations, the pulse and the Es/N0 calibration, every descriptor rule,
and decode every burst of a mixed case from its quantized samples with the ideal receiver and
the floating-point decoder.
