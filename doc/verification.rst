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
constraints and macro models, and ``scripts/`` the runners and flow wrappers.

=============================  ====================================================================
Target                         What it runs
=============================  ====================================================================
``check``                      What continuous integration runs: ``lint``, ``elab`` and ``formal``
                               in the background, the tests built once with coverage, the coverage
                               report and the mutants, with as many jobs as the machine has cores.
                               It prints when each part finishes.
``lint``                       Verilator ``-Wall`` and slang on ``pbd_top`` in two builds: the RTL
                               as simulated, and the RAM mapping that ``synth`` and ``pnr`` use
                               (``PBD_ASAP7_MACROS`` defined, with the macro models of
                               ``syn/asap7/models``). Both builds keep the assertions, because
                               ``SYNTHESIS`` is not defined. Waivers and their reasons are in
                               ``rtl/lint/waivers.vlt``. Every run goes ahead after a failure, and
                               the target fails if any of the four fails.
``elab``                       Yosys reads the whole design (``syn/elab.ys``) and rejects latches,
                               loops, undriven and multiply driven nets.
``test``                       Every testbench under ``dv`` with its ``tests`` file.
``coverage``                   ``make test`` with ``COVERAGE=1``, then ``scripts/coverage.sh``.
                               ``make coverage-report`` reports the files of the last coverage run
                               again.
``formal``                     Every ``.sby`` file under ``dv/formal`` with all its tasks, one at a
                               time (``FORMAL_JOBS``), each within ``FORMAL_TIMEOUT`` (900 s). A
                               proof that fails, times out or ends undecided fails the target. A
                               new proof joins by being placed in a folder there.
``mutants``                    The mutant table (Mutants below). ``mutants-draw`` and
                               ``mutants-repoint`` maintain it.
``long``                       The runs of ``dv/top/long_tests`` with ``TEST_TIMEOUT=7200``, then
                               ``scripts/esn0_stats.py`` on the six Es/N0 sweeps. Outside CI.
``loss``                       ``scripts/loss.py $(LOSS_ARGS)``, the implementation loss. Outside
                               CI.
``synth``, ``pnr``, ``gates``  Synthesis of the whole design, the layout of every unit (or of
                               ``UNIT=<module>``) with its gate-level check, and the gate-level
                               check of one unit's last layout. Outside CI.
=============================  ====================================================================

Continuous integration runs ``.ci/run``, which installs the Python packages into
``build/venv`` and then runs ``make check PYTHON=build/venv/bin/python``. It must finish within
75 minutes on a 2-core machine with 24 GB, because a run that takes longer than 120 minutes
does not land. Most of the time goes to Verilator's builds (one for each of the 20
testbenches), the top-level tests and any mutant row whose record no longer matches.

``scripts/run_tests.sh`` is the test runner. It prints one line a test with its seed and ends
with ``N passed, N failed``. To run one testbench or one test::

   scripts/run_tests.sh --only dv/unit/pool
   scripts/run_tests.sh --only dv/unit/pool:wrap
   scripts/run_tests.sh --jobs 2 --only dv/top:one_carrier_qpsk

A test line starting with ``xfail`` in a ``tests`` file marks a known failure, which runs and is
reported as such. The runner prepares and builds each testbench once and runs the tests from one
pool of jobs, one a core (``nproc``, which follows ``taskset``) unless ``--jobs`` says
otherwise, longest first by their time in the last run. Each test writes its own log and, with
coverage, its own coverage file, and a ``cpu:`` line for each testbench gives the CPU seconds of
its preparation, build and tests. When ``ccache`` is installed, the runner passes it to
Verilator (cache in ``build/ccache``).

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
   verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR -Wno-lint -Wno-style \
     --x-assign unique --x-initial unique -O1 --Mdir build/top/obj \
     -f dv/top/tb.f --top-module pbd_top_tb -o sim
   build/top/obj/sim +verilator+rand+reset+2 +cases=build/top/cases +case=one_carrier_qpsk

Top-level testbench
-------------------

The testbench is plain SystemVerilog: classes in ``pbd_tb_pkg``, interfaces with protocol
assertions in ``pbd_tb_if.sv`` and the top module ``pbd_top_tb``. Every model is advanced once
a cycle from one ``always`` block, and random choices use ``$urandom`` on the simulator seed.

================  =================================================================================
Component         Behaviour
================  =================================================================================
Time base         Drives ``i_sample_count`` from the case's start value and pulses
                  ``i_frame_pulse`` at every frame start, leaving out the pulse of one frame or
                  adding one pulse off the frame grid where the case says so.
``SampleDriver``  Plays ``samples.txt`` as the channelizer, a sample no earlier than its tick plus
                  the channel delay and at most one a cycle, held until ``tready``.
``AxiMemory``     AXI4 slave holding both rings, with the case's latencies and random ready delays.
                  It checks burst type, size, alignment, 4 KB crossings and ``wlast``. An address
                  range can answer with SLVERR, and a case can hold the rest of one read burst or
                  one write response.
``ApbDriver``     APB4 requester that plays ``apb.txt`` and serves the ring index accesses.
``PayloadSink``   Takes packets with random ``tready`` and checks ``tkeep``, ``tid`` and ``tuser``
                  within a packet. A case can hold ``tready`` low within one packet or from enable,
                  and the held cycles are counted for the latency check.
``Scoreboard``    Compares reports and payloads with ``expect.txt``.
Watchdog          Fails the run when the case's cycle budget is spent before every report and
                  payload has arrived.
================  =================================================================================

Descriptors are written into their ring slots when the sample counter reaches their post time
and the ring has room, and ``DESC_PRODUCER`` is then advanced. Reports are collected by polling
``REPORT_PRODUCER`` every 100 cycles. Each report slot is filled with a poison pattern before use
and again after it is read, and ``REPORT_CONSUMER`` is advanced after the check.

``dv/top/selftest`` builds the same testbench around ``pbd_tb_stub``, a behavioural stand-in
with the ports of ``pbd_top`` that acknowledges rate changes and rejects every burst as
invalid, and checks the testbench's own drivers, ring handling and report checks and the debug
steps against a stand-in with three gates. The register file and debug testbenches share
``pbd_apb_if`` and its bus checker ``pbd_apb_checker`` in ``dv/common``. ``ApbDriver`` is not
shared with them, because it drives at the rising edge and serves several processes.

Checks
~~~~~~

==================  ===============================================================================
Check               Rule
==================  ===============================================================================
Report identity     Type, carrier and tag equal the descriptor's, and exactly one report arrives
                    for every descriptor index.
Report status       Within the set the model allows. Directed cases allow exactly one status.
Report order        Burst outcomes arrive in sequence order per carrier, with the sequence number
                    the model assigns (0 for the first accepted burst of a carrier after reset).
                    Rejections and rate-change acknowledgements arrive in descriptor order.
Report publication  Both words of a report are written and their responses given before the
                    producer index shows it, and the producer never runs more than a ring ahead.
Measurements        For status 0 and 1: iterations 1 to 10, UW metric not zero, and Es/N0,
                    frequency and timing within the bounds below. Other statuses except 4 hold zero
                    in bytes 12 to 27, and so does status 4 where the model marks the burst as cut
                    off by a clear of ``ENABLE``. Bytes 30 and 31 are zero.
Payload             Bit for bit equal to the model's payload, in sequence order per carrier, with
                    tag and sequence number in ``tuser``. No payload for a burst that the model
                    does not pass.
Latency             From the input cycle of the sample at the burst's last symbol to the write of
                    its report, at most the case's limit. The report's latency field may not exceed
                    the time from the stamp of the burst's last stored sample to that write, and is
                    zero when the report is written before that stamp.
Idle                ``STATUS.IDLE`` is set after the last report, and nothing arrives in the 3,000
                    cycles after it.
Iterations          With ``EARLY_STOP_DISABLE`` set, every decoded report shows the iteration
                    limit.
Re-enable           In a case with a second part, ``ENABLE`` is cleared after the first part's
                    checks. ``STATUS.IDLE`` must follow, ``FRAME_REF`` must read zero, and
                    ``DESC_CONSUMER`` and ``REPORT_PRODUCER`` keep their counts. The second part is
                    checked like a case of its own, with ring indices, sequence numbers and
                    statistics counted on.
Kept stream         In a case with ``keep_stream`` the channelizer plays one file through both
                    parts and keeps its queue. The first part ends once the stream has passed
                    its end and its debug program is done, without waiting for ``STATUS.IDLE``.
                    ``ENABLE`` must be set again more than 100 cycles from either frame pulse,
                    the channelizer's lag must lie within the bounds that the model assumed,
                    and no cycle may pass without a sample. At the end ``SAMPLES_DROPPED`` must
                    equal the first part's count plus the samples taken after the clear, less
                    those that the second part enables, within 16 samples, because the
                    specification does not say which samples around the clear the ingest still
                    takes. Where the second part restarts the channelizer, the count also takes
                    every sample of its new file, at least one cycle must pass without a beat
                    between the two files, and none may pass anywhere else.
Disable             In a case with ``disable``, ``ENABLE`` is cleared at the model's tick, after
                    the channelizer has stopped sending. Every accepted burst whose stored samples
                    were not all sent must report status overrun with bytes 12 to 27 zero. From
                    4,800 cycles after the clear (the idle-decoder latency) until 20,000 cycles
                    after it, every poll must read ``STATUS.IDLE`` set, ``PAGES_IN_USE`` zero and
                    ``REPORT_PRODUCER`` at the last expected report.
Registers           ``ID`` reads its value and an undefined address answers with ``pslverr``. Every
                    access is checked cycle by cycle: ``pready`` is low for exactly the wait states
                    of its address range (``APB_WAIT_STATES`` and ``APB_DEBUG_WAIT_STATES`` in the
                    model), a write completes with ``prdata`` zero, ``pready`` is high outside
                    access phases and reset cycles, and ``pslverr`` comes only in a completing
                    cycle. After the run ``FRAME_REFERENCE`` equals the first frame pulse after
                    enable (zero where ``ENABLE`` was never set or was cleared), the error bits of
                    ``STATUS`` are as expected, ``PAGES_IN_USE`` and ``REPORTS_DISCARDED`` are
                    zero, ``REPORT_COUNT`` matches the statuses (where every status is exact),
                    ``SAMPLES_DROPPED`` equals the samples that the model's rate schedule leaves
                    disabled, and ``MAX_LATENCY`` equals the largest latency field.
Interrupt           ``IRQ_STATUS`` holds exactly the expected events, ``o_irq`` follows it, and it
                    falls after the bits are cleared.
Sample stream       ``tready`` is never low outside reset cycles and debug stops once the stream
                    has started.
Protocols           On every AXI and AXI4-Stream output, valid holds and the payload is stable
                    until accepted.
Reset               The output rules of Reset in :doc:`interface`, in every test (below).
==================  ===============================================================================

======================  ===========================================================================
Report field            Bound
======================  ===========================================================================
Es/N0                   The sanity bound of :doc:`specification` (Es/N0 estimate spread): the true
                        value ± (1.0 dB + 3 sigma), with sigma the spread of an estimate over the
                        burst's data symbols, or over its UW and pilot symbols for a report with
                        status CRC fail. The Es/N0 sweeps count reports outside ±0.5 dB instead.
Frequency offset        true value ±0.004 cycles a symbol
Timing offset           true value ±0.5 sample
Latency, idle decoders  4,800 cycles
Latency, other cases    15,000 cycles (1,000,000 with heavy payload back-pressure), plus the cycles
                        in which the payload sink held ``tready`` low on purpose after the burst's
                        last symbol
======================  ===========================================================================

The bounds are per burst and deliberately loose. They catch a wrong sign, unit or scale, and
the accuracy targets are measured by the long runs and by the cases with ``esn0_accuracy_db``.

The reset assertions count cycles from the clock edges at which ``i_rst_n`` is sampled. A reset
that is low at edges A to B-1 has its reset cycles from A up to the cycle that ends at edge B,
and the cycle that ends at edge A is an ordinary cycle. ``s_apb_pready`` must be high in every
cycle with ``i_rst_n`` high that is neither a reset cycle nor an access phase. At every edge
with ``i_rst_n`` sampled low the link models drop every burst, response, sample and open
packet in flight and drive their valids and readies low, and a handshake at such an edge does
not count. The APB driver abandons a transfer that any edge up to its completion finds in
reset and starts none in a reset cycle, which an assertion on ``psel`` checks. The first
access after a reset is the only one whose setup phase is the cycle that ends at edge B.

Register probes
~~~~~~~~~~~~~~~

A case with ``probes`` programs counting monitors (no stop, no metric) after enable and has the
model write ``probe.txt``. The testbench reads the named registers every ``period`` cycles
(16 unless the case says otherwise) beside the ring accesses and checks them at the end of the
run, or at once where a value is given for a window of ticks. A run does not end before the last
such window has passed.

===============  ==================================================================================
Probe            Check
===============  ==================================================================================
``peaks``        The largest value read from a register (``PAGES_IN_USE``) lies within the case's
                 bounds.
``backlog``      Windows delivered minus the hits of a DETECT monitor stays within the case's
                 limit, the hits never exceed the windows and at the end equal the accepted bursts.
                 A window is delivered when the sample that completes its notice word (burst sample
                 ``152 + 2 * UW length``, rounded up to the end of its pool word) is accepted.
``llr_buffers``  The peak count of valid LLR buffer owners (``DBG_READ_SELECT`` on BUFFERS) lies
                 within the case's bounds. A readout while running may be inconsistent, which a
                 peak tolerates.
``first``        When one monitor's hits first reach a count, another monitor's hits, read just
                 before, must be at least a given count.
``expect``       Every poll within a window of ticks, given from the frame reference, must read a
                 register field at a given value (``register``, ``field``, ``value``, ``from``,
                 ``until``). A case with ``disable`` adds the reads of the Disable check.
``mismatch``     ``STATUS.FRAME_MISMATCH`` is polled up to the start of frame ``until_frame``. Each
                 time it is set, ``IRQ_STATUS.FRAME_MISMATCH`` and ``o_irq`` must be set too, both
                 bits are cleared, and one event is counted. The events must equal the pulses
                 that the model finds off the computed frame starts, and the first must come no
                 earlier than the first such pulse.
===============  ==================================================================================

Test plan
---------

Unit testbenches
~~~~~~~~~~~~~~~~

Each unit testbench checks its unit against a reference written from the unit's page or a model
of its own, with random stalls and back-pressure on fixed seeds. The tests are named in the
bench's ``tests`` file and described on the unit's page.

=======================  =====  ===================================================================
Bench                    Tests  What it covers
=======================  =====  ===================================================================
``dv/unit/ingest``       27     Sample ingest, frame numbering and its keeping across an enable
                                clear, rate changes, holds, pulse checks, idle
                                (:doc:`units/ingest`)
``dv/unit/pool``         28     Page pool, windows, wrap, capacity, release races, bandwidth,
                                open words at the end of slow windows, bursts ended when the
                                enable is cleared (:doc:`units/ingest`)
``dv/unit/timeplan``     18     Descriptor fetch and checks, rate schedule, contexts, capacity
                                rule, stale times (:doc:`units/timeplan`)
``dv/unit/detect``       9      Unique-word detection against a bit-true model, acquisition
                                (:doc:`units/detect`)
``dv/unit/coarse``       9      Coarse estimation against a floating-point model
                                (:doc:`units/detect`)
``dv/unit/symdp``        118    Symbol datapath and tracking chained, bit for bit whatever the
                                chunk cuts, aborts at every offset, reads served with only the
                                samples stored so far, throughput at the full input rate, catch-up,
                                latency and the exact last-segment wait, stop gates, LLR buffer
                                request order
                                (:doc:`units/symdp`)
``dv/unit/demap``        57     LLRs and Es/N0 against a fixed-point model, Es/N0 statistics,
                                the combined estimate formed before the engine result and engine
                                results held while it is formed, the fit over decoded symbols and
                                the timing of its walks, reports of tracked bursts against the
                                spread bound (:doc:`units/demap`)
``dv/unit/raterec``      11     Rate recovery against py3gpp's rate matcher, row starts at setup,
                                buffer ownership, aborts (:doc:`units/demap`)
``dv/unit/decoded``      9      The decoded-bit banks of the walk, segment by segment against the
                                row walk of the demapper model, at every lifting size with and
                                without fillers, with backpressure, passes written during a walk,
                                resets in mid-walk and the walk's cycles (:doc:`units/demap`)
``dv/unit/ldpc``         13     One engine against its fixed-point model, timing at Zc 192
                                (:doc:`units/ldpc`)
``dv/unit/ldpc_slots``   4      The engine with two state slots
``dv/unit/ldpc_macros``  2      The engine on the ASAP7 macro models. ``write_pins.py`` beside it
                                checks, without synthesis, that every write enable and column pin
                                of the memory tiles is driven by a flop of its own group
``dv/unit/ram``          1      The RAM wrappers, behavioural
``dv/unit/ram_macros``   1      The RAM wrappers on the ASAP7 macro models
``dv/unit/decsched``     5      Earliest-deadline-first scheduling, payload buffer reservation
                                (:doc:`units/output`)
``dv/unit/output``       8      CRC24A, per-carrier order, report and payload writers, write errors,
                                reports of bursts ended by a clear of the enable
                                (:doc:`units/output`)
``dv/unit/csr``          10     Register file with a debug stand-in, access timing cycle by cycle,
                                reads of the live registers against a bench model with events
                                in their setup phases (:doc:`units/debug`)
``dv/unit/debug``        14     ``pbd_csr`` and ``pbd_debug`` with 33 gates on random streams
                                (:doc:`units/debug`)
``dv/unit/skid``         6      The port slice ``pbd_skid``: numbered beats leave once, in order
                                and unchanged, and ready is low only while two beats are held,
                                under random traffic, stalls and resets
``dv/unit/fifo``         4      ``pbd_fifo`` against a reference queue under random traffic, with
                                synchronous flushes (also when full) and resets in mid-traffic
``dv/top/selftest``      7      The top-level testbench around ``pbd_tb_stub``, and the debug steps
                                against a stand-in
=======================  =====  ===================================================================

Top-level tests
~~~~~~~~~~~~~~~

Each test of ``dv/top/tests`` plays the case of the same name in ``dv/tests/cases``, which
holds its plan, impairments, link settings and limits, and gets every check above. The table
gives what each test adds and the cover points of the plan that it reaches.

==========================================  ========================================================
Test                                        What it covers
==========================================  ========================================================
``one_carrier_qpsk``                        QPSK at rates 0.2 to 0.9, Zc 8 to 192, repetition, UW
                                            lengths 32 and 128, a rate change with a burst in
                                            flight, idle-decoder latency
``eight_carriers``                          Eight carriers at the full input rate, every modulation,
                                            both engines busy, 16 bursts in flight
``back_to_back``                            Bursts one and ten symbols apart, samples shared by two
                                            bursts
``pool_wrap``                               345 pages of bursts (2.7 pools), page reuse, page table
                                            wrap in a long burst, E larger than N
``payload_backpressure``                    ``tready`` high in 8% of cycles, payload buffers full,
                                            jobs waiting
``payload_hold``                            ``tready`` low until all payload buffers are owned and a
                                            job waits, then order and latency
``payload_hold_order``                      47 short QPSK bursts back to back on two carriers at
                                            rate 2, ``tready`` held for 60,000 cycles from enable,
                                            so that jobs wait in every LLR buffer and later bursts
                                            in the pool. Two descriptors of different carriers are
                                            swapped in the ring, so that a waiting burst holds a
                                            higher context than later bursts of its carrier. Order
                                            per carrier and latency after the hold
``reset_mid_traffic``                       Reset with AXI and stream transfers in flight and the
                                            link models reset, ``ID`` read in the first cycle, ring
                                            indices 0, then the case again
``reset_mid_bursts``                        The same on another seed
``reset_in_flight``                         The shortest reset (two cycles, as at power-up) in a
                                            debug window read, with the datapath and both engines
                                            busy and every link mid-transfer
``random_plan``                             Random bursts on five carriers at rates 3 to 5, gaps
                                            down to two symbols
``descriptor_rejections``                   Statuses 5 to 8, sequence numbers skipping rejections
``descriptor_invalid``                      Every invalid rule but the 255-block limit
``ring_wrap_rejections``                    Both rings wrapping, fetch pausing on a full report ring
``reset_rejections``                        Reset with AXI reads and writes in flight, twice
``long_then_short``                         Payload buffers held in sequence order behind a slow
                                            decode
``desc_read_error``                         SLVERR on the fourth descriptor: fetching halted,
                                            ``STATUS.DESC_READ_ERROR`` and its interrupt
``read_error_rejections``                   The same on the seventh descriptor of a plan of
                                            rejections
``desc_write_error``                        SLVERR on the third report: producer stopped, error and
                                            interrupt set, later reports discarded and counted after
                                            disable
``write_error_rejections``                  The same on the sixth report of a plan of rejections
``uw_window_edges``                         UWs exactly 32 symbols early or late at ±2.5% frequency,
                                            all sign pairs, UW lengths 32, 64 and 128
``uw_window_near_edges``                    The same half a sample inside the window
``offset_edges_qpsk``                       QPSK near its operating point (table below) at both
                                            window edges and frequency signs
``offset_edges_8psk``                       The same for 8PSK
``offset_edges_16apsk``                     The same for 16APSK
``rate_change_ring_before``                 A rate change while the carrier's last burst decodes,
                                            descriptors fetched a frame ahead
``rate_change_ring_after``                  The same in the other ring order, the later of a
                                            conflicting pair rejected
``eight_ends_ci``                           Eight QPSK rate-0.2 bursts with Zc = 192 ending together
                                            at rate 3, 10 iterations, capacity load 18,960
``idle_latency_two_periods``                A QPSK burst of A = 24 in two pilot periods of 256 with
                                            blocks of 15 at rate 7, 10 iterations, within 4,800
                                            cycles
``idle_latency_one_period``                 The same in one period, with the last symbol centre on a
                                            sample. ``idle_latency_one_period_8psk_zc16`` and
                                            ``idle_latency_one_period_16apsk_zc22`` are the same in
                                            8PSK at A = 72 and 16APSK at A = 104, the largest
                                            lifting sizes (16 and 22) that use all 42 rows in one
                                            period
``idle_latency_rate6_two_periods``          ``idle_latency_two_periods`` at rate 6, so that the
                                            converged burst is walked (512 data symbols), within
                                            4,800 cycles
``idle_latency_one_period_zc8``             ``idle_latency_one_period`` with the slowest AXI
                                            settings of any case (every ready high in one cycle of
                                            five at random, write responses 40 cycles late), on a
                                            seed whose verdict does not come one sample early, as at
                                            two of the five seeds tried
``idle_latency_one_period_zc11``            The same at A = 42 (Zc = 11), the largest lifting size
                                            at which 256 QPSK data symbols use all 42 rows
``idle_latency_two_periods_zc22``           ``idle_latency_two_periods`` at A = 108 (Zc = 22), the
                                            largest such size for 512 data symbols, with the AXI
                                            settings of ``idle_latency_one_period_zc8``
``idle_latency_converged_rate7``            A QPSK burst of 1,024 data symbols in four periods of
                                            256 with blocks of 15 at rate 7, A = 300 (Zc = 44, 42
                                            rows), 20 dB and 10 iterations, CRC pass within 4,800
                                            cycles
``apsk_operating_points``                   8PSK and 16APSK near their thresholds (table below),
                                            programmed ring ratios and label tables
``esn0_bound_16apsk_short``                 36 16APSK bursts of 226 data symbols at 9.3 dB on four
                                            carriers at rate 2, reset ring ratio of rate index 0,
                                            the Es/N0 sanity bound on every report
``esn0_accuracy_one_pilot_*``               40 bursts of 1,000 data symbols with a one-symbol pilot
                                            block after every 128, on eight carriers at rate 3, 8PSK
                                            at 8 dB and 16APSK at 12 dB (rate index 7), code rate
                                            1/3 and every burst CRC pass. The Es/N0 statistics of
                                            :doc:`interface` over their reports
``esn0_bound_qpsk_rate7``                   Eight QPSK bursts of A = 600 and 1,000 data symbols with
                                            a 64-symbol UW and a one-symbol pilot block after every
                                            128, one on each carrier at rate 7, at 3 dB with
                                            frequency within ±2% and timing within ±60 samples.
                                            Every burst CRC pass with its Es/N0 within the sanity
                                            bound (1.42 to 4.58 dB)
``esn0_bound_short_one_pilot``              18 QPSK bursts of 60 data symbols (A = 24, UW 128, a
                                            one-symbol pilot block after every 16) at 4, 8 and 12
                                            dB, on two carriers at rate 2 and four at rate 7. Every
                                            burst CRC pass with its Es/N0 within the sanity bound
``neighbour_tail_empty_slot``               Empty slots next to a 10 dB stronger burst report
                                            no-detect
``neighbour_strong_both_sides``             A weak burst between two 10 dB stronger neighbours
``enable_toggle``                           Disable with a rate change pending, a new frame
                                            reference, counts running on
``enable_clear_stopped``                    ``enable_toggle`` with ``ENABLE`` cleared while stopped,
                                            then a continue, the wait for ``STATUS.IDLE`` and the
                                            set
``context_reuse``                           Every context taken, one reused right after a no-detect
``limit_burst_short_followers``             A decode at the iteration limit while later bursts of
                                            its carrier finish on the other engine
``long_short_third_pages``                  Overlapping windows on every carrier at the full input
                                            rate, ``PAGES_IN_USE`` peak of at least 16
``minimum_bursts_all_carriers``             The aggregate minimum-burst rate, detector backlog at
                                            most 2
``eight_ends_two_more``                     ``eight_ends_ci`` and two more bursts a carrier, LLR
                                            buffers reserved during the decodes (peak at least 8)
``long_short_third_pages_half_rate``        ``long_short_third_pages`` at half the input rate
``eight_ends_two_more_half_rate``           ``eight_ends_two_more`` at half the input rate, second
                                            bursts of 520 data symbols
``full_rate_overlap_ready``                 Overlapping windows at the full input rate,
                                            ``s_axis_sample_tready`` always high
``pitch_throughput``                        Four carriers at 75 Mbaud, pilot pitches 16, 24 and 256,
                                            capacity load 14,400
``pitch_throughput_short``                  Pitches 1 to 256, pitch-1 bursts over the block limit
                                            invalid, load 9,600
``pitch_throughput_short_255``              Pitch-1 bursts of 255 blocks, so that pitches 1 and 4
                                            run at all times, load 14,240
``pilot_block_limit``                       Both sides of the 255-block limit at pitches 4 and 1
``reset_on_read``                           Reset right after a read address or data cycle
                                            (``c_reset_with_read``), then a fresh plan
``reset_on_read_data``                      The same after a read data beat, cutting a descriptor
                                            read
``capacity_ninth_end``                      A capacity rejection (load 21,330 over 21,200), a load
                                            of 19,720 that decodes, the sequence number skipping the
                                            rejection
``pool_exhausted``                          Payload stream held: every LLR buffer held, the pool out
                                            of pages, overrun and over-capacity outcomes, contexts
                                            reused after the shortage
``pool_exhausted_shortage``                 ``pool_exhausted`` up to the end of the shortage
``pool_exhausted_trailing``                 No page for a burst's trailing words after its last
                                            period was taken up, and it still decodes. Whether the
                                            trailing request comes before the datapath has read the
                                            burst cannot be seen at the ports.
``pool_wrap_open_word``                     A rate-7 burst whose first page is the 128th page
                                            request of the run and whose second, a returned page,
                                            holds the open last word
``full_rate_open_word``                     Eight carriers at rates 2, 2, 2, 3, 4, 5, 6 and 6, one
                                            sample a cycle, two windows open on every carrier while
                                            a rate-6 burst's open last word fills
``overrun_open_word``                       A rate-7 burst whose last needed sample is the first of
                                            a page that finds the pool empty ends overrun, and the
                                            next burst of the carrier decodes
``rate_change_open_word``                   A rate-5 burst whose last stored sample lies one sample
                                            before a change of its carrier to rate 3, with its last
                                            word open
``pitch_throughput_fine``                   Four carriers at rate 2 with pitch-2 and pitch-8 bursts
                                            back to back, no overrun, every verdict within 15,000
                                            cycles
``idle_while_streaming``                    ``ENABLE`` never set while carriers 0 to 3 stream at
                                            rate 2, one sample a cycle. ``STATUS.IDLE`` must be set
                                            in every poll from 256 cycles after the first sample, a
                                            bound for the ingest pipeline alone, because a dropped
                                            sample is not in flight
``disable_before_window``                   ``ENABLE`` cleared 8,192 ticks after the post of a
                                            rate-2 burst (UW 32, 94 data symbols) whose start lies
                                            20,000 ticks beyond the earliest start that is not late.
                                            One overrun report, then idle, and a later burst of the
                                            carrier decodes after re-enable
``disable_mid_window``                      ``ENABLE`` cleared when half of a burst's stored samples
                                            (UW 64, 600 data symbols) have arrived, with the same
                                            checks
``stream_after_reference``                  The channelizer starts two frames after the reference
                                            pulse with that frame's number. The burst decodes and no
                                            frame mismatch is raised
``frame_pulse_extra``                       One extra pulse half a frame after a correct one gives
                                            exactly one frame-mismatch event and interrupt, and the
                                            bursts decode
``frame_pulse_missing``                     One correct pulse left out gives no frame mismatch, and
                                            the bursts decode
``time_base_keep_enable_clear``             ``FRAME_PERIOD`` 8,192 and four carriers at k = 2, so
                                            the channelizer sends a sample in every cycle. A stop
                                            held for two frame periods and 500 cycles after
                                            ``STOPPED`` leaves at least 17,164 samples queued, which
                                            stay while it streams. ``ENABLE`` is cleared and set
                                            again 3,700 cycles before a frame pulse, ``FRAME_REF``
                                            must read that pulse, and a rate change posted after the
                                            first marker after it, from that reference and so two
                                            frames after the newest marker, must be acknowledged and
                                            a QPSK burst after it decoded.
                                            ``time_base_keep_enable_clear_unstopped`` plays the same
                                            sequence without the stop. In both, ``SAMPLES_DROPPED``
                                            is checked within 16 samples, because :doc:`interface`
                                            does not say which samples around the clear are dropped
                                            and counted
``time_base_keep_stop_over_clear``          The carriers of
                                            ``time_base_keep_enable_clear_unstopped``. After the
                                            first part a stop is held for two frame periods and 500
                                            cycles after ``STOPPED``, and ``ENABLE`` is cleared
                                            while stopped. The port must then take every offered
                                            sample although SAMPLE_IN stays closed. After a continue
                                            and ``STATUS.IDLE`` the bit is set again, and the rate
                                            change from the new reference and the QPSK burst after
                                            it must be acknowledged and decoded with the kept
                                            numbering
``time_base_keep_channelizer_restart``      The first part of ``time_base_keep_enable_clear``. While
                                            ``ENABLE`` is clear the channelizer drops its queue,
                                            leaves one cycle without a beat and restarts one frame
                                            before the new reference, with frame numbers 4,646 ahead
                                            of the kept numbering. The numbering must be dropped, so
                                            a rate change one frame after the reference and a QPSK
                                            burst after it must be acknowledged and decoded with the
                                            new numbers
``time_base_keep_rate_before_reference``    The sequence of ``time_base_keep_enable_clear`` with one
                                            more rate change, effective one frame before
                                            ``FRAME_REF`` and so after the newest marker and beyond
                                            ``SETUP_MARGIN``. It must be reported invalid (status
                                            5), and the change from ``FRAME_REF`` and the burst
                                            after it acknowledged and decoded
==========================================  ========================================================

The Es/N0 of each ``apsk_operating_points`` burst lies 1 to 2 dB above a point where the
floating-point chain (``python -m pbd_model.floatref``) still loses packets (60 packets, seed
5), and that chain lost none of 100 packets (seed 9) at the chosen point. The Es/N0 of each
``offset_edges`` case lies 1.5 dB above the 1% packet error point of the floating-point model,
rounded to 0.1 dB, to leave room for the implementation loss. They are the last three rows
below, and the three cases step through 1, 2 and 3 bits a symbol.

==========================  =====  =======  ===================================================
Burst                       Ratio  Chosen   Reference
==========================  =====  =======  ===================================================
8PSK, A = 600, rate 0.6            8.0 dB   34 losses at 6.0 dB
8PSK, A = 900, rate 0.75           10.5 dB  7 losses at 9.0 dB
16APSK, A = 700, rate 0.67  2.70   11.5 dB  10 losses at 10.0 dB
16APSK, A = 900, rate 0.75  2.60   12.5 dB  3 losses at 11.5 dB
16APSK, A = 1200, rate 0.9  2.50   15.5 dB  24 losses at 13.5 dB
QPSK 1/2, 1,000 symbols            4.1 dB   1% at 2.58 dB (``make loss``, 2,016 packets a point)
8PSK 2/3, 500 symbols              9.3 dB   1% at 7.84 dB (``floatref``, 400 packets a point,
                                            seed 3: 71 failed at 7.4 dB, 5 at 7.8 dB, none at
                                            8.2 dB)
16APSK 3/4, 334 symbols            12.9 dB  1% at 11.43 dB (``make loss``, 2,016 packets a point)
==========================  =====  =======  ===================================================

Debug tests
~~~~~~~~~~~

A case with a ``debug`` list carries a debug program, which the testbench plays in its own
process beside the traffic. The expected reports and payloads are those of the same plan
without the program, because a stopped and continued run must give the same output, and the
latency limit is raised by the time the program holds the instance. A case can take the plan of
a ``base`` case and add rejected descriptors with ``add_bursts``, and a model self-check
confirms that its samples and payloads equal the base case's. The model resolves the program
into ``debug.txt`` and writes the expected contexts (``contexts.txt``), the debug register
offsets and event latency (``debug_regs.txt``) and the debug reset values (``debug_reset.txt``),
with offsets from the register header, or else from the table of :doc:`registers`.

A case with ``same_as_unstopped`` is played twice in one simulation, first without its program
and then with it, and the two runs are compared with each other as well as with the model. The
model writes the first run into the case folder and the second into ``stopped``, a whole number
of frame periods later, and refuses the pair unless samples, descriptors and expectations differ
by that shift alone. ``same_as_unstopped`` can set only ``latency_limit`` and ``watchdog`` for the
second run, which the stops lengthen. The testbench plays the first run, resets the instance and
plays the second. Every report of the second run must equal the first run's report of the same
carrier and tag in every byte except the latency field, every payload must equal the first
run's, and the registers of ``statistics.txt`` (every statistic except ``MAX_LATENCY``) must end
at the same values. Tags must therefore be unique on each carrier.

=================  ================================================================================
Step               Action
=================  ================================================================================
``at_tick``        Wait until the sample counter reaches a frame offset.
``in_burst``       Wait until a fraction of a burst's span has passed.
``stop``           Write ``DBG_CTRL.STOP``.
``continue``       Write ``DBG_CTRL.CONTINUE``. ``STOPPED`` and ``STOP_PENDING`` must be clear
                   seven cycles later.
``wait_stopped``   Poll ``DBG_STATUS`` until ``STOPPED`` within the step's limit, then check the
                   causes, ``DBG_GATE_STOPPED``, that no packet is open when ``PAYLOAD_OUT``
                   stops at packet granularity, and ``IRQ_STATUS.DEBUG_STOPPED``. The port
                   gates must read closed, except SAMPLE_IN while the channelizer offers a
                   sample with ``tready`` low. An inner gate can stay open while it offers a beat
                   that a stopped consumer does not take, so an open gate must read the same
                   512 cycles later with ``STOPPED`` still set. With
                   ``pending_fallback``, a stop still pending at the limit sets every gate to
                   element and must then stop within the same limit.
``hold``           Wait a number of cycles while the port checks below run.
``check_state``    Check the state readout against the model (table below). ``debug_stop_continue``
                   and ``debug_stop_frames`` read every object, the others the contexts, buffer
                   owners and engines.
``step_to_end``    Single-step the gate named in ``STEP_GATE`` until every report is in. The steps
                   and ``DBG_PASS_COUNT`` must equal the bursts that the model says pass it.
``single_step``    Write ``DBG_CTRL.STEP`` and poll ``DBG_STEP_COUNT`` until the step has ended.
``monitor``        Program a monitor and read it back.
``granularity``    Set the granularity of named gates and read it back.
``event_out``      Select the ``o_debug_event`` sources and read them back.
``external_stop``  Set ``EXT_STOP_ENABLE`` and read it back.
``event_in``       Pulse ``i_debug_event`` for one cycle.
``expect_hit``     After a monitor stop, check ``MON_HITS`` and that the trigger burst holds a live
                   context.
``hits_total``     After the last report, check ``MON_HITS`` against the model's count.
``reference``      Check that ``FRAME_REF`` reads the case's reference pulse.
``marker_lead``    Check that a marker has been taken after the reference pulse and that the named
                   rate change takes effect more than ``SETUP_MARGIN`` plus a number of ticks
                   after the frame start of the newest marker taken.
``repeat``         Play its list of ``steps`` ``count`` times.
``events``         After the last report, check the ``o_debug_event`` pulses against the selected
                   sources.
=================  ================================================================================

The model gives a monitor's expected hits only where every burst's value lies clearly on one
side of the threshold, marks a burst expected to fail CRC as ``hopeless`` (a self-check
confirms that the floating-point decoder fails it and decodes the rest), and refuses a program
that it cannot resolve to one outcome.

While the instance is stopped the testbench checks every cycle that ``s_axis_sample_tready`` is
low, that no AXI address is presented or accepted and that no payload beat passes. The sample
check starts exactly 5 cycles after the completing cycle of an APB stop or the cycle with
``i_debug_event`` high, or only when ``STOPPED`` is read if a symbol gate is at burst or
transaction granularity, and ends 5 cycles after the continue. Until the port has taken the
first marker after the reference pulse (in a cycle after the pulse), it must instead take every
offered sample, and ``s_axis_sample_tready`` may stay high for two more cycles after that
marker. The testbench knows only the case's reference, so it cannot check a stop across a clear
of ``CTRL.ENABLE``. ``o_debug_event`` must be a one-cycle pulse, never high while no source is selected, and high exactly two cycles after an
APB stop, an ``i_debug_event`` or the first beat of a packet that a selected PAYLOAD monitor
watches.

=======================  ==========================================================================
Readout                  Check while stopped
=======================  ==========================================================================
Contexts                 Every valid context holds, at most once, a descriptor that the model
                         accepts, fetched and not yet reported, with every field as the model
                         derives it. Every such descriptor has a context, except those fetched
                         after an unreported rejection or acknowledgement.
Reports                  The reports already checked plus those waiting in the ring equal
                         ``REPORT_PRODUCER``.
Carriers                 The stream time equals the stamp of the last accepted sample while
                         enabled, and rate, enable and pending count match the accepted rate
                         changes (either side of a change within 1,024 ticks).
Pool                     Pages in use and free add up to 128, and the pages of live contexts add up
                         to the pages in use and ``PAGES_IN_USE``.
Buffers, queue, engines  Every buffer owner, queued job and busy engine belongs to a live context,
                         with at most one buffer of each kind a context, and the queue's count
                         equals its valid entries.
=======================  ==========================================================================

=================================  ================================================================
Test                               What it covers
=================================  ================================================================
``debug_stop_continue``            An APB stop in a 16APSK burst, a 4,000-cycle hold, every object
                                   read, a descriptor posted during the hold not fetched before the
                                   continue
``debug_stop_frames``              A stop held three frame periods with a rate change pending,
                                   which stays pending
``debug_single_step``              Single steps on ``DECODE_JOB`` to the end, 16 steps with one
                                   event each
``debug_monitor_metadata``         Stops from DETECT monitors on carrier and tag and on no-detect
                                   and from ``i_debug_event``, and counting REPORT and PAYLOAD
                                   monitors
``debug_monitor_metrics``          Stops from COARSE, RESULT and ESN0 monitors, and a counting
                                   DETECT monitor
``debug_apb_registers``            Back-to-back access to every debug register field, unmapped and
                                   unaligned addresses, contexts read while bursts run
``debug_stop_granularity``         Stops at element, burst and transaction granularity in bursts of
                                   pilot pitch 1, 4, 16, 24 and 256, none falling back to element
``debug_stop_granularity_pitch2``  The same with pitch-2 bursts in place of pitch 1
``debug_stop_uw_chunk``            Two transaction stops and an element stop with a transaction
                                   step of DATAPATH_SYMBOL, each issued while the UW chunk of a
                                   burst of two periods is in progress (``+uw_chunk_stops``)
``debug_stop_burst_midburst``      Four mid-burst stops at burst and transaction granularity within
                                   12,000 cycles, which the design without the holds of Granularity
                                   in :doc:`interface` fails
``debug_step_then_burst_stop``     Single steps followed by a stop at burst granularity, which the
                                   design whose step gate stays closed at that stop fails
``debug_reset_stopped``            Reset while stopped, every debug register at its reset value,
                                   the case run again
``debug_stop_same_reports``        Bursts at rates 3, 6 and 7, every converged one walked
                                   (:doc:`units/demap`), with stops at every granularity in mid-burst,
                                   in a decode and in a walk, held up to 20,000 cycles. Both runs
                                   start after tick 2^32, so neither crosses the wrap of the low
                                   32 bits of time
``debug_step_held_period``         Random QPSK, 8PSK and 16APSK bursts of up to 400 symbols at 18
                                   to 24 dB on three carriers at rate 2, among them a 16APSK burst
                                   of pilot pitch 1 and a QPSK burst of pitch 24 whose last period
                                   holds two data symbols, both with one-symbol pilot blocks. A
                                   stop in the QPSK burst with element steps on POOL_SAMPLE,
                                   COARSE_METRICS and DATAPATH_READ, then a stop right after the
                                   continue with 40 pairs of steps on POOL_SAMPLE and DATAPATH_READ
``time_base_stop_two_frames``      A stop written right after ``CTRL.ENABLE``, more than 1,000
                                   cycles before the reference pulse, and held until 500 cycles
                                   after the second frame start after it, with carrier 0 sent at
                                   k = 2 (disabled) and ``FRAME_PERIOD`` 4,096. ``STOPPED`` must
                                   read set 200 and 1,024 cycles after the reference, with
                                   ``IRQ_STATUS.DEBUG_STOPPED`` not set again. ``FRAME_REF`` is read
                                   while stopped, and a rate change posted after the held samples
                                   have drained, 7,704 ticks after the stream time, must be
                                   acknowledged and a burst after it decoded
``time_base_stop_within_frame``    The same with the stop ended 3,000 cycles after the reference,
                                   within one frame period
=================================  ================================================================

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
like the proof properties, and ``scripts/coverage.sh`` reads their counts from the merged
database. The ``c_status_*`` properties cover every report status. Plan points without a
property are listed in :doc:`known_issues`.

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
edge, the form that SymbiYosys takes through ``read_slang``, and otherwise into concurrent
assertions, with the assumptions about neighbouring units as assertions too.
``dv/formal/checkers.txt`` binds each property module to its unit in every testbench that holds
it. The older harnesses of the decoder scheduler and rate recovery keep their properties
inside the harness, and related unit assertions run in simulation (``a_release_owned`` and
``a_progress`` in ``pbd_decsched``, ``a_one_buffer_per_burst`` and ``a_grant_buffer_owned`` in
``pbd_raterec_owner``).

The proofs run at reduced sizes, set through the units' parameters or, for package constants,
through assumptions on the inputs. Every proof is unbounded. Run one alone with
``scripts/formal.sh NAME``.

.. list-table::
   :header-rows: 1
   :widths: 20 44 18 18

   * - Proof
     - Properties
     - Size
     - Engine
   * - ``debug/pbd_debug_gate``
     - Stop gate: a beat is taken on one side exactly when on the other, is never withdrawn or
       changed, a closed gate passes nothing, no beat starts through an element gate in a stop
       cycle, and a step passes one unit and closes the gate. AXI write gate: no
       data beat is dropped, duplicated or withdrawn, none leaves while the gate holds its
       address, and quiet means no write in flight. AXI read gate: no read address is dropped,
       duplicated, withdrawn or changed, nothing starts while stopped or closed, a step passes
       one read, and quiet means exactly no read in flight.
     - 4-bit payload and address, every granularity
     - abc pdr, and a 30-cycle smtbmc run of the stop gate
   * - ``debug/pbd_debug_net``
     - Every gate sees a stop, continue or step exactly ``EVENT_LATENCY`` cycles after its
       source cycle at the network's input, one cycle after the source cycle at the instance
       because every source is registered first. A stop wins over a continue or step of the
       same cycle, and the step reaches only the chosen gate. The causes and ``o_debug_event``
       follow one cycle after the source.
     - all 33 gates
     - abc pdr
   * - ``decsched/pbd_decsched``
     - A payload buffer is never given to a job while another owns it, a job appears at an
       engine only when one was queued, only one engine gets a new job in a cycle, and a job
       leaves within 5 cycles once one is queued, a buffer is free and an engine is idle.
     - 4 queue slots, 2 payload buffers
     - abc pdr
   * - ``output/pbd_output_order``
     - A report leaves only for an accepted burst with its verdict and no report yet, and the
       unit is never idle while one waits. A payload leaves only for a passed burst. Reports and
       payloads of two bursts of one carrier leave in acceptance order.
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
units, which the simulations check as assertions. The read gate assumes a master that holds its
read address until it is taken and a link that finishes only issued reads. The event network
assumes that the step gate setting does not change in the second and third cycles after a step
command, because it reads the setting in the third.

The k-induction harnesses assert strengthening invariants beside the properties, and the
induction proves both together, so nothing in them is assumed: every pending burst, followed
page or queued buffer is in exactly one place, and the counts add up. Probe runs on copies of
the harnesses showed that the proved events are reached from reset, and faults put into copies
of the RTL made each proof fail.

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
       first failing test, the last killer first. A row proved equivalent is proved again with
       ``scripts/mutants_equiv.sh`` within ``EQUIV_TIMEOUT`` (1,800 s).
   * - ``make mutants-repoint``
     - Follow rows whose line moved: a row's line is updated when exactly one line within 300
       lines (``REPOINT_WINDOW``) holds its old text. Otherwise the row is reported, left
       unchanged, and the target fails.
   * - ``scripts/mutants.sh fingerprint ID``
     - Print the hashes that a row's record must match.
   * - ``MUTANT_RERUN=1 make mutants``
     - Run every row again, ignoring the records.

Every outcome is recorded with the SHA-256 hashes of the files it depends on, and ``make
mutants`` takes a row from its record while every hash matches, printing whether each row ran
and which file changed. The records are committed. A row whose line no longer holds its old
text is an error, never a skip, and a re-pointed row runs again.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Row
     - Record
     - Hashed files
   * - killed or survived
     - ``dv/mutants/records/<row>.record``
     - The row without its ``killed_by`` column, the simulator's version and every file that the
       testbench's build and preparation read (``scripts/run_tests.sh --list-inputs
       <testbench>``): file lists and their files, the bound properties, the testbench folder
       and, with a ``prepare`` script, the model, every case script and the register
       description.
   * - proved equivalent
     - ``dv/mutants/equiv/<row>/proof.record``
     - The row, the proof files, the mutated file and the design sources the proof reads.

A survivor gets a new test or is proved equivalent with eqy or SymbiYosys, and at most two are
waived. ``dv/mutants/outcomes`` gives the reason of every proof, and ``dv/mutants/waived`` the
reason of every waiver.

=================  ================================================================================
Outcome            Rows
=================  ================================================================================
killed by a test   M01, M04 to M07, M09, M10, M13 to M15, M18, M20 to M27, M29 to M32, M34 to M37
proved equivalent  M03 (sby, abc pdr on a miter at 16 pages), M08 and M16 (eqy, k-induction), M11
                   and M12 (sby on the mutated statement alone)
waived             M02 (the pool's idle flag for a burst released before its gather slot was
                   loaded, whose timing the specification does not give), M28 (the output unit's
                   idle flag during reset, which no port can observe)
=================  ================================================================================

Long runs
---------

``dv/top/long_tests`` lists the runs that are too long for CI, and ``make long`` runs them all
with ``TEST_TIMEOUT=7200``. To build their cases by hand, or to run one alone::

   dv/top/prepare OUTPUT dv/top/long_tests
   TESTS_FILE=long_tests scripts/run_tests.sh --jobs 1 --only dv/top:full_load_latency_long_period

The latency runs pass ``+timeline``, which prints for every finished burst the cycle of each
step from the pool fill to the release of its context. These runs count misses, false
detections and values outside the bounds instead of failing on the first, and compare the
counts with the case's limits. Their descriptors are posted 40,000 ticks ahead of each burst.

==================================  ===============================================================
Run                                 Plan and limit
==================================  ===============================================================
``full_load_latency``               Eight QPSK rate-0.2 bursts with Zc = 192 at rate 7 (2.34 Mbaud)
                                    ending in the same symbol, near their threshold. 15,000 cycles.
``full_load_latency_long_period``   The worst case of the latency bound (Decode capacity in
                                    :doc:`units/timeplan`): eight QPSK bursts at rate 7 of 4,864
                                    data symbols in 19 periods of 256 and a block of 15, ending
                                    together, not codewords, at 10 dB, 10 iterations of 42 rows.
                                    15,000 cycles.
``full_load_latency_rate6``         The bursts of ``full_load_latency_long_period`` at rate 6 as
                                    codewords at 10 dB with ``CTRL.EARLY_STOP_DISABLE`` set, so that
                                    all eight converge after 10 iterations of 42 rows and are
                                    walked over 1,024 data symbols. 15,000 cycles.
``idle_latency_slowest``            One burst of ``full_load_latency`` alone. 4,800 cycles.
``idle_latency_limit``              The same burst at 10 dB, not a codeword, decoded to the
                                    iteration limit. 4,800 cycles.
``idle_latency_limit_short_pitch``  16APSK at 14 dB, 255 data symbols each followed by a one-symbol
                                    block, rate 7, not a codeword, Zc = 22 and 42 rows. 4,800
                                    cycles.
``idle_latency_limit_pitch10``      16APSK at 14 dB, 2,400 data symbols with a block after every
                                    10, rate 7, not a codeword, Zc = 192 and 42 rows. 4,800 cycles.
``idle_latency_limit_long_period``  QPSK at 10 dB with 4,864 data symbols in 19 periods of 256 and
                                    a block of 15, rate 7, not a codeword. 4,800 cycles.
``idle_latency_limit_word_edge``    The burst of ``idle_latency_limit`` one sample later, so that
                                    the last needed sample is the first of its pool word. 4,800
                                    cycles.
``idle_latency_worst``              The idle worst case: QPSK rate 0.2 with Zc = 192 at rate 7, the
                                    longest last period, the last needed sample opening its pool
                                    word, and a codeword reached in the tenth iteration, so that the
                                    final parity check covers every row. CRC pass, 10 iterations and
                                    4,800 cycles. The Es/N0 (-2.65 dB) and seed were chosen so that
                                    the decode needs exactly ten iterations, and a design change can
                                    move that, which the iteration check reports.
``idle_latency_rate6_worst``        The idle worst case of a walked burst: the burst of
                                    ``idle_latency_worst`` at rate 6 and -2.72 dB, with the codeword
                                    found in the tenth iteration and walked over 1,024 stored data
                                    symbols, the longest walk. CRC pass, 10 iterations and 4,800
                                    cycles. The Es/N0 was chosen as for ``idle_latency_worst``.
``idle_latency_rate6``              The same burst at 20 dB with ``CTRL.EARLY_STOP_DISABLE`` set,
                                    so that it settles on its codeword and runs 10 iterations of
                                    42 rows whatever the decode. 4,800 cycles.
``acquisition_run``                 2,000 bursts and 2,000 empty slots on eight carriers at -3 dB
                                    with a 128-symbol UW, timing uniform over the ±32-symbol window
                                    and frequency over ±2.5%, every carrier's first slot a burst.
                                    At most 2 misses and 2 false detections.
``esn0_sweep_*``                    Es/N0 accuracy of the three modulations at code rate 1/5 and at
                                    a high rate (next section).
==================================  ===============================================================

Es/N0 sweeps
~~~~~~~~~~~~

Each sweep sends 672 bursts of 1,000 data symbols with a 128-symbol UW and 4 pilot symbols after
every 200 data symbols, on six carriers at rate 3 (37.5 Mbaud). The slots step through every
integer Es/N0 from 0 to 15 dB, 42 bursts a point. Frequency is drawn within ±2% of the symbol
rate, timing within ±31 samples and phase over the whole circle. 16APSK uses rate index 7 (ring
ratio 2.85, default labels). 8PSK and 16APSK cannot reach rate 3/4 with 1,000 data symbols, so
their high-rate sweeps use the largest payload.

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

A sweep passes as a test, and ``make long`` then runs ``scripts/esn0_stats.py`` on the six
logs. To run it on one log::

   scripts/esn0_stats.py --build build/tests/top esn0_sweep_qpsk

The truth of each burst is the Es/N0 on the channel, read from the centre of the report bound
in the case's ``expect.txt``. For every point the script prints the bursts sent, the CRC pass
and fail counts, the bursts without an estimate, the mean error and the 95th percentile of the
absolute error (the nearest rank, the 40th of 42) over every burst with an estimate. A point
misses when a burst was not detected or carries no Es/N0, when the mean lies outside ±0.5 dB
or when the 95th percentile exceeds 0.5 dB. The script fails on any miss, a missing log or
case, and a line that it cannot parse.

Implementation loss
-------------------

``make loss LOSS_ARGS="--jobs 4 --model-jobs 2 --time-limit 80"`` runs ``scripts/loss.py`` on
the bursts and conditions of :doc:`specification` (Implementation loss conditions). Each point
is played in shards of 252 packets, 42 slots on each of six carriers, each shard one model case
and one simulation. A shard's seed follows from the curve, the Es/N0 and the shard number, so a
rerun draws the same bursts, and the model and the RTL decode the same bursts where their points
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
the run. The floating-point chain reads exactly the quantized samples that the testbench plays
and counts an error when py3gpp's CRC check fails or the payload differs. py3gpp's default
layered decoder (version 0.6.0) uses the unscaled min-sum update and always runs its 10
iterations.

A point gets at most 2,016 packets (eight shards), and no shard is started once it has 100
errors. Each point's packet error rate has its 95% Clopper-Pearson interval. The 1% point is
interpolated linearly in the logarithm of the packet error rate between the first two points
that bracket 1% (a point without errors counts as half an error). Its interval runs between the
crossings of the curves of lower and upper bounds, and the loss interval from the RTL interval's
ends less the model interval's opposite ends. A binomial simulation of this rule
(``dv/model/tests/test_loss.py``) shows that the interval covers the true point in more than
95% of draws, with a half width of about 0.07 to 0.1 dB at 2,016 packets and steps of 0.2 dB.
The run fails when a 1% point or its interval is not bracketed by the points run, or when the
RTL's loss exceeds 0.4 dB.

Synthesis
---------

``make synth`` runs ``scripts/synth.sh``, which takes a module and a file list (``pbd_top`` and
``rtl/top/top.f`` by default). It runs the flow's synthesis with ``syn/asap7/config.mk`` in
``build/synth/<module>``, times the data pins of the netlist at the slow corner with OpenSTA
(``syn/asap7/sta_synth.tcl``) and prints a summary with ``scripts/synth_report.py``: cells,
macros and area of each instance, WNS and TNS, the 20 worst paths, and the failing endpoints
grouped by unit with the most common pair of start and end registers (``(top)`` for the module's
own registers, ``(port)`` for ports). ``SYNTH_MINIMUM_KEEP_SIZE`` sets the size in NAND2
equivalents below which modules are flattened (40,000 in ``syn/asap7/config.mk``), and
``NUM_CORES`` the threads. To synthesize one unit alone::

   SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh pbd_demap rtl/top/top.f

The summary fails, and ``make synth`` with it, when a report or the netlist is missing or
empty, when a line of the reports cannot be read, when the units do not add up to the design's
totals, when a port other than ``i_clk`` lacks a minimum or a maximum delay of its own in the
constraints that OpenSTA writes back (``sta_constraints.sdc``), and when the failing endpoints do
not add up to the timer's WNS and TNS. A constraint line other than a port delay, the clock, its
uncertainty and the design name cannot be read, so a timing exception also fails the summary.
After printing the figures it fails when any endpoint has negative slack.

Layout
------

The design is laid out unit by unit from one flow configuration (``syn/asap7/config.mk``) and
one SDC (``syn/asap7/constraint.sdc``), because the whole design has far more than 40,000 cells.
``make pnr`` lays out every module of ``LAYOUT_UNITS`` in ``syn/asap7/units.mk`` in turn, with
the parameters of its ``UNIT_PARAMS_<module>`` (the reduced size of a unit past 40,000 cells, or
the widest instance in ``pbd_top``) and the flow settings of its ``UNIT_FLOW_<module>`` (a
wider core for the smallest units), goes on after a failure, and ends with one line a unit: met,
missed with the reasons, or the stage that failed, and the result of the gate-level check. The
target fails if any unit failed. ``make pnr UNIT=<module>`` lays out one module. The log of each
unit is ``build/pnr/<module>.log``. Units of 13,000 to 30,000 cells have taken 19 to 95
minutes on three cores, alone or beside other runs, and detailed routing needs about 9 to 11 GB
for 20,000 to 30,000 cells, so run one layout at a time on a machine of 24 GB (Layout in
:doc:`known_issues`). The whole target has not been run end to end, and its largest units do
not fit on such a machine.

``scripts/pnr.sh`` runs the stock OpenROAD flow on ASAP7 for one module of ``rtl/top/top.f``
through synthesis, floorplan, placement, clock tree synthesis, routing and the final report, and
then the gate-level check below runs. The stages run one at a time in
``build/pnr/<module>``, each with its own log (``flow_<stage>.log``), and a stage that fails
stops the run. Every run starts from an empty build folder, except that ``RESUME=1
scripts/pnr.sh <module>`` keeps the finished stages of a stopped run and starts at the first
unfinished one. Use it only with the same sources and settings, because the flow does not rerun
a finished stage when a setting changes.

The unit is timed and repaired at both corners, setup at WC and hold at BC. The macros are
placed by the flow's macro placer with a halo of 2 um. Port delays are timed from the clock pin
of the unit's first flop by name, because every port meets a register on the same clock tree,
and hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because detailed routing
can take a few picoseconds of hold slack that the flow does not repair again.
``CORE_UTILIZATION`` (default 40) sets cell and macro area as a percentage of the core, to be
lowered for a unit with macros, ``PLACE_DENSITY`` (default 0.60) the target density of global
placement, and ``NUM_CORES`` (default ``nproc``) the threads.

``syn/asap7/pnr_report.tcl`` then runs on the routed design with its parasitics, and
``scripts/pnr_report.py`` prints the figures below. A missing report, figure or unreadable line
fails the run, and ``make pnr`` fails when the unit misses the layout target: every net routed,
no DRC violation, no negative setup or hold slack, and a minimum and a maximum delay of its own
on every port but ``i_clk`` in the constraints of the routed unit as OpenSTA writes them back
(``pnr_constraints.sdc``, read as in ``make synth``).

==================  ===============================================================================
Figure              Source
==================  ===============================================================================
Area, utilization   The flow's last ``Design area`` line in ``6_report.log``
Cells and macros    Placed instances of the routed design, without fill, decap, tap and tie cells
Every net routed    OpenROAD's ``design_is_routed`` on the routed design
Setup, hold         WNS and TNS of setup at WC and hold at BC, from OpenSTA on the routed design
                    with the flow's parasitics
DRC violations      The detailed router's last violation count in ``5_2_route.log``
Antenna violations  The nets that the flow's last antenna check in ``5_2_route.log`` reports
==================  ===============================================================================

Gate-level check
----------------

``make gates UNIT=<module>`` checks the routed netlist of the last ``make pnr`` of that unit
(``results/asap7/<module>/base/6_final.v``), and ``make pnr`` runs it after each layout.
``scripts/gates.py --design <module> --synth`` checks the netlist of the last ``scripts/synth.sh
<module>``, and ``--netlist <file> --params "<NAME> <VALUE> ..."`` any other. Both flow scripts
record the parameters of their run, which decide whether the unit tests run. ``make gates``
fails for a unit without a row in ``UNITS`` of ``scripts/gates.py``.

The reset check runs in Icarus with the PDK's cell models and the macro models in
``syn/asap7/models``. It drives every input low, holds ``i_rst_n`` and ``i_port_rst_n`` low for
8 cycles, releases them and checks every output at each of the next 64 cycles, and an output
with an X or Z bit is an error. Data outputs are left out, because their registers are not reset and each is
qualified by a valid output. On a copy of the testbench that never asserts reset, every checked
output of ``pbd_decsched`` and 6 of the 11 of ``pbd_ingest`` stayed unknown, so the check does
fail on state that relies on an initial value.

The unit tests run on the netlist in Verilator, because Icarus 13 cannot compile the unit
testbenches (it rejects ``sort() with`` and unpacked structs). The PDK's combinational cell
models are used, and the one flop that the flow maps to (``DFFHQx4_ASAP7_75t_R``) is simulated
from its Liberty function by ``dv/gates/DFFHQx4_ASAP7_75t_R.sv``, so a netlist with any other
sequential cell does not build. A wrapper in ``dv/gates`` restores unpacked array ports, and the
bound checks are left out because they look inside the unit. The other modules that a bench
instantiates are compiled from their RTL, and a bench with a ``prepare`` script gets its inputs
written as the test runner writes them. The tests run only on a netlist with the parameters
that the bench is built for, so a unit laid out at a reduced size gets only the reset check, and
the check says so. A bench that reads signals inside its unit does not build on a netlist, so
such a unit also gets only the reset check. On a copy of the synthesized ``pbd_debug`` netlist with bit 3 of
``o_gate_stop`` tied low, both of its tests fail.

.. list-table::
   :header-rows: 1
   :widths: 20 20 22 38

   * - Unit
     - Testbench
     - Tests on the netlist
     - Data outputs left out of the reset check
   * - ``pbd_reset_pipe``, ``pbd_debug_gate``, ``pbd_debug_read_gate``,
       ``pbd_debug_write_gate``
     - none
     - none
     - none
   * - ``pbd_skid``
     - none (``dv/unit/skid`` is built for 32 bits)
     - none
     - ``o_data``
   * - ``pbd_decsched``
     - ``dv/unit/decsched``
     - ``reset``, ``random``
     - ``o_engine_job``, ``o_debug_queue_ctx``
   * - ``pbd_debug`` (19 ungated streams, the bench drives 16)
     - ``dv/unit/debug``
     - ``gate_element``, ``step``
     - none
   * - ``pbd_ingest``
     - ``dv/unit/ingest``
     - ``reset``, ``rate_change``, ``mismatch``
     - ``o_sample``
   * - ``pbd_csr``
     - ``dv/unit/csr``
     - ``reset_values``, ``access``, ``back_to_back``
     - none
   * - ``pbd_timeplan``
     - none
     - none
     - ``m_axi_araddr``, ``m_axi_arlen``, ``o_burst``, ``o_rate``, ``o_outcome``
   * - ``pbd_output``
     - none
     - none
     - ``o_paybuf_release``, ``o_ctx_release``, ``m_axi_awaddr``, ``m_axi_wdata``, the payload
       stream's ``tdata``, ``tkeep``, ``tlast``, ``tid`` and ``tuser``, ``o_report_status``,
       ``o_report_latency``
   * - ``pbd_pool``
     - none
     - none
     - ``o_window``, ``o_fill``, ``o_outcome``
   * - ``pbd_coarse``
     - ``dv/unit/coarse``
     - ``basic``
     - ``o_read``, ``o_init``, ``o_metrics``
   * - ``pbd_raterec``
     - none
     - none
     - ``o_llr_grant``, ``o_chunk_done``, ``o_job``, ``o_start``, ``o_read_data`` (qualified
       by the engine's read)
   * - ``pbd_track``
     - none (``dv/unit/symdp`` runs it only with ``pbd_symdp`` and reads signals inside both)
     - none
     - ``o_timing``, ``o_symbol``, ``o_saved``
   * - ``pbd_symdp``
     - none (``dv/unit/symdp`` reads signals inside the unit)
     - none
     - ``o_read``, ``o_release``, ``o_llr_request``, ``o_llr_abort``, ``o_symbol``,
       ``o_outcome``
   * - ``pbd_demap``
     - none (``dv/unit/demap`` reads signals inside the unit)
     - none
     - ``o_llr``, ``o_esn0``, ``o_saved``
   * - ``pbd_ldpc``
     - none
     - none
     - ``o_read_buffer``, ``o_release_buffer``, ``o_hard``, ``o_result``, ``o_column``
   * - ``pbd_detect``
     - none
     - none
     - ``o_read``, ``o_result``, ``o_release``, ``o_outcome``

Reference model
---------------

The model is the package ``pbd_model`` in ``dv/model``. Its random numbers come from
``numpy.random.default_rng`` with the seed of the case, so the files are identical on every run.
``python -m pbd_model.build`` writes a case's files.

Its modules are ``code`` (``code_params``, CRC24A, base graph 2 encoding, bit selection, the
Qm-row interleaver, rate recovery and ``decode_float``), ``modem`` (constellations, max-log
demapper, UW tables, burst assembly), ``channel``, ``plan`` (``TimePlan``, the descriptor checks
in the order of :doc:`interface`), ``case`` and ``randomplan`` (case builder and random plans),
``receiver`` (an ideal receiver with known timing and frequency for the self-checks), ``regmap``
(offsets and fields from ``sw/pbd_regs.h``), ``reenable`` (the second part of a case that clears
``ENABLE``, the one stream of a kept case and the two streams of a restart), ``capacity`` (the
capacity rule as an upper bound), ``pool`` and ``floatref`` (the floating-point chain of the loss
comparison). The channel uses a root-raised cosine pulse (roll-off 0.25, 2 samples a symbol, 24
symbols each side) at any fractional position, frequency offset and phase, AWGN and 12-bit
quantization.

The capacity rule of :doc:`units/timeplan` is decided only when it does not depend on which
bursts still hold a context: a burst counts as live for certain while the stream has not
reached its window start, and a case whose outcome depends on the difference is refused. The
pool model gives pages out in tick order at the first word of each page, and a shortage after
the datapath has taken up a burst's last period is moot. py3gpp picks
the lifting set from Kb, which is wrong for base graph 2 below K = 640, so the model calls its
row encoder with the right base graph, and ``decode_float`` accepts only Zc of 13 or more.

A case definition is a JSON file in ``dv/tests/cases``. ``carriers`` gives each carrier's rate
plan as ``[first frame, k]`` pairs, from which the model writes the rate-change descriptors.
``bursts`` and ``rate_changes`` list descriptors with their frame, offset in samples,
modulation, code parameters, Es/N0, timing offset in samples, frequency offset in cycles a
symbol and phase in radians. A descriptor expected to be rejected carries ``rejected`` with the
status name, and the model refuses a case whose checks give another outcome or depend on when
the instance fetches. ``settings`` overrides the defaults in ``case.py`` (frame period, counter
start, ring sizes, link latencies, back-pressure, bounds, watchdog, error slots, link holds,
``early_stop_disable``, ``apsk_ratio`` and ``apsk_labels`` per rate index, ``tail_ticks``).

======================  ===========================================================================
Key                     Effect
======================  ===========================================================================
``stream_only``         The carriers stream samples but no rate change enables them.
``enable``              False leaves ``ENABLE`` clear for the whole run.
``stream_start_frame``  The channelizer sends nothing before the start of this frame, whose marker
                        carries its own frame number.
``stream_before_plan``  Every carrier is sent from the start of the stream at the rate of its first
                        plan entry, also in the frames before that entry, whose samples are dropped.
``extra_pulse``         One more frame pulse, ``[frame, ticks]`` after the start of that frame.
``missing_pulse``       The frame whose pulse is left out. The reference pulse cannot be.
``disable``             Clear ``ENABLE`` at ``after_post`` ticks after the post of the descriptor
                        with ``tag``, or when the fraction ``window_fraction`` of that burst's
                        stored samples has been sent. The stream ends 88 ticks before the clear
                        (the channel delay and 64 ticks), so every sample is taken while enabled.
                        A burst that the clear cuts off must carry ``"expect": "overrun"``, and
                        the model refuses a case with a descriptor posted later than
                        ``check_allowance`` before the clear, a rate change pending at it, or a
                        burst whose last pilot period is stored but not its whole window, because
                        the datapath may take that period up on either side of the clear.
``replaces_plan``       A listed rate change takes the ring position of its ``post`` instead of the
                        automatic descriptor of the same plan entry.
``after_enable``        A second part that runs after ``ENABLE`` is cleared and set again. A
                        first-part rate change marked ``pending_at_end`` names its frame as
                        ``frame_after_enable``.
``stop_over_disable``   With ``after_enable``, stop after the first part, wait up to ``limit``
                        cycles (2,000) for ``STOPPED``, hold ``hold`` cycles (none), clear
                        ``ENABLE`` while stopped, continue 2,000 cycles later, and only then wait
                        for idle. From 16 cycles after the clear until the continue the sample
                        port must take every offered sample, the same allowance as that of the
                        dropped count. With ``keep_stream`` the queue grows from the stop to the
                        clear.
``keep_stream``         With ``after_enable``, the channelizer streams on through the clear and
                        the new enable with one sample file, its frame numbers and its queue. It
                        must send one sample a tick. The second part checks its descriptors
                        against a stream that lags by the queue that the first part's stops
                        leave, from the quiet cycles and holds up to the wait limits.
``stream_restart``      In the second part of a ``keep_stream`` case, the channelizer drops its
                        queue while ``ENABLE`` is clear and plays the part's own file from
                        ``restart_gap`` cycles (1) before its first sample. The file starts before
                        ``ENABLE`` is set again, and the model refuses one that numbers the frame
                        of the new reference as the kept numbering would.
``codeword``            False sends random bits in place of the codeword.
``iterations``          The exact count that the report must show.
``probes``              The register probes above.
``same_as_unstopped``   Play the case unstopped, then with its debug program, and compare the runs
                        (Debug tests).
``reset_at``            Reset at that cycle and run again from a later counter start, with the plan
                        and settings of ``after_reset`` where they differ.
``reset_on_read``       Reset right after the first edge from ``reset_at`` on that ends a cycle
                        with ``m_axi_arvalid`` or ``m_axi_rvalid`` high, failing when none comes
                        within the given cycles.
``reset_on_read_data``  The same with ``m_axi_rvalid`` only.
``reset_trigger``       ``reset_at`` becomes the last cycle by which the condition of
                        ``reset_in_flight`` must be reached.
``read_hold``           Stimulus, not a check: hold the rest of the read burst of a descriptor
                        (named by tag).
``write_hold``          Hold the write response of a descriptor's report.
``payload_hold``        Hold ``tready`` after a number of beats of one packet, from enable until
                        the payload buffers are full (``until_full`` with its ``limit``), or from
                        enable for a number of cycles (``from_enable`` with ``cycles``).
``esn0_accuracy_db``    At every channel Es/N0 of the case, the Es/N0 reports of the CRC-pass
                        bursts must have a mean error within this many dB and a 95th percentile of
                        the absolute error (nearest rank) of at most as many. The model refuses a
                        burst of fewer than 1,000 data symbols or outside 0 to 15 dB.
======================  ===========================================================================

===================  ==============================================================================
File                 Lines
===================  ==============================================================================
``samples.txt``      tick, carrier, ``tuser`` and ``tdata``, in hex, in tick order (none in the
                     second part of a kept stream, which plays on from the first part's, unless
                     the channelizer restarts)
``descriptors.txt``  ring index, post tick and the two 128-bit words of the descriptor
``apb.txt``          register program: ``W address data``, ``R address value mask`` or ``E
                     address`` (expects ``pslverr``)
``final.txt``        register checks after the last report, in the same form
``regmap.txt``       register names and offsets for the testbench
``expect.txt``       ``R`` lines with a report's identity, allowed statuses, sequence number,
                     payload size, bounds and watched ticks (or a trailing 1 where bytes 12 to 27
                     of an unmeasured report must be zero), ``P`` lines with each expected
                     payload, and ``E`` lines with each measured burst's channel Es/N0 in 1/256 dB
                     where the case sets ``esn0_accuracy_db``
``config.txt``       time base, added and missing pulses, the tick of a clear of ``ENABLE``, ring
                     placement, link settings, counts and the watchdog
``probe.txt``        poll period, watched window samples and the probe checks
``statistics.txt``   address and name of each statistic that a replayed case compares
===================  ==============================================================================

The self-checks compare the CRC with a bitwise reference, check every parity row of each
codeword, compare rate matching with py3gpp's for QPSK and 16QAM orders, check the three-row
interleaver, the constellations, the pulse and the Es/N0 calibration, every descriptor rule,
and decode every burst of a mixed case from its quantized samples with the ideal receiver and
the floating-point decoder.
