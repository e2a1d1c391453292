Verification
============

The instance is verified at its ports against a transaction-level reference model. The
model is written in Python with NumPy and SciPy from :doc:`interface` and :doc:`registers`
alone, and py3gpp provides the NR LDPC encoder, rate matcher, CRC and floating-point decoder
as an independent implementation. For each test case the model writes a sample stream,
descriptors, a register program and the expected reports and payloads. The SystemVerilog
testbench plays these files into ``pbd_top`` and checks everything that comes out.

Running the tests
-----------------

The checks need Verilator 5.052, slang, Yosys with ``read_slang``, SymbiYosys with yices and
abc, eqy, lcov, GNU make and Python 3.11 with the packages in ``dv/model/requirements.txt``
(NumPy, SciPy, py3gpp, pytest). ``make synth``, ``make pnr`` and ``make gates`` also need the
OpenROAD flow, with ``FLOW_HOME`` pointing to it. The repository holds these folders:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Folder
     - Content
   * - ``rtl/``
     - Design, one folder a unit, each with its ``.f`` file list. ``rtl/top/top.f`` lists the
       whole design.
   * - ``dv/``
     - Unit testbenches (``dv/unit/``), the top-level testbench (``dv/top/``), the reference
       model (``dv/model/``), test inputs (``dv/tests/cases/``), proofs and their properties
       (``dv/formal/``), cover points and coverage exclusions (``dv/coverage/``) and the
       mutant table (``dv/mutants/``).
   * - ``doc/``
     - Interface and register specification, design specification, unit pages, verification
       plan, design review record and known issues.
   * - ``syn/``
     - Elaboration script, ASAP7 flow configuration, constraints, macro models and a reset fan-out check.
   * - ``sw/``
     - C register header ``pbd_regs.h``.
   * - ``scripts/``
     - Test, coverage, proof and mutant runners, the check, and the synthesis, layout and
       gate-level wrappers.

``make check`` runs ``lint``, ``elab``, ``test`` (built once with coverage), ``coverage``,
``formal`` and ``mutants``, with as many jobs as the machine has cores. The test runner prints
one line a test with its seed and ends with ``N passed, N failed``, and
``scripts/run_tests.sh --only dv/unit/pool`` runs one testbench (``--only dv/unit/pool:wrap``
one test of it).

``make test`` runs every testbench, including the top level in ``dv/top``. For the top level
the runner first calls ``dv/top/prepare`` with an output folder. The script runs the model's
self-checks (``pytest`` in ``dv/model/tests``) and then builds every case that ``dv/top/tests``
names from its definition in ``dv/tests/cases``. Sample files are generated at this point
and are never committed. You can run one case by hand from the repository root::

   dv/top/prepare build/top/cases
   verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
     --x-assign unique --x-initial unique -O1 --Mdir build/top/obj \
     -f dv/top/tb.f --top-module pbd_top_tb -o sim
   build/top/obj/sim +verilator+rand+reset+2 +cases=build/top/cases +case=one_carrier_qpsk

A test passes when the simulation prints ``TEST PASSED`` and exits 0. Every failed check
prints a line that starts with ``ERROR:`` and ends the run with ``$fatal``.

Every simulation starts from its own random initial state. The runner passes
``+verilator+rand+reset+2`` and ``+verilator+seed+N``, where N is the CRC (``cksum``) of
``<bench>:<test>`` (for example ``top:one_carrier_qpsk``), and prints N in the test's line, so
you can repeat a failing run by hand with the same seed. The testbench's own ``$urandom``
choices follow the same seed.

The runner prepares and builds each testbench once and then runs its tests side by side. The
tests of all testbenches share one pool of jobs, with one job a core (``nproc``, which follows
``taskset``), or as many as ``--jobs`` gives. Preparation and builds are queued first, those of
the top level ahead of the others, and the tests follow longest first. A test's expected time is
its time in the last run in the same build folder. In a clean build folder the top-level tests
are taken as the longest, so they start as soon as their testbench is built and do not run
alone at the end. Each test writes its own log and, with coverage, its own coverage file. The
results are printed in the order of the ``tests`` files once every job has finished, followed
by a ``cpu:`` line for each testbench with the CPU seconds of its preparation, its build and
its tests.

A test counts as failed when its testbench does not prepare or build, when it exits with an
error or a crash, when it runs past ``TEST_TIMEOUT`` (900 s of wall-clock time) and when it
leaves no result. When ``ccache`` is installed, the runner passes it to Verilator's builds
(cache in ``build/ccache``), so the simulator's runtime library is compiled once for all
testbenches and a build repeated with mostly unchanged sources is mostly taken from the cache.

``dv/top/selftest`` builds the same testbench around ``pbd_tb_stub``, a behavioural stand-in
with the ports of ``pbd_top`` that acknowledges rate changes and rejects every burst as
invalid. It checks the testbench's own APB driver, AXI memory, ring handling, sample driver
and report checks while the design cannot run, and it uses the two cases whose outcome it
can give.

Testbench
---------

The testbench is plain SystemVerilog: classes in ``pbd_tb_pkg``, interfaces with protocol
assertions in ``pbd_tb_if.sv`` and the top module ``pbd_top_tb``. Every model is advanced
once a cycle from one ``always`` block, and random choices use ``$urandom`` on the simulator
seed, so a run is repeatable.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Behaviour
   * - Time base
     - Drives ``i_sample_count`` from the case's start value, one count a cycle, and pulses
       ``i_frame_pulse`` in every cycle in which the count is a frame start.
   * - ``SampleDriver``
     - Plays ``samples.txt`` as the channelizer. A sample is offered no earlier than its tick
       plus the channel delay, at most one a cycle, and held until ``tready``. It records
       the input cycle of the samples that the latency checks need.
   * - ``AxiMemory``
     - AXI4 slave holding both rings. Read latency, write-response latency and random ready
       delays come from the case. It checks burst type, size, alignment, 4 KB crossings and
       ``wlast``, and records when each word was written and when its response was given.
       An address range can be set to answer with SLVERR. A case can hold the rest of one
       read burst, or one write response, for a number of cycles.
   * - ``ApbDriver``
     - APB4 requester. It plays ``apb.txt`` and serves the ring index accesses. A semaphore
       keeps accesses from different processes apart.
   * - ``PayloadSink``
     - Takes packets with random ``tready`` (the case's back-pressure percentage). It checks
       ``tkeep``, ``tid`` and ``tuser`` within a packet. A case can hold ``tready`` low in
       the middle of one packet, or from enable until the testbench releases it, and the
       held cycles are recorded for the latency check.
   * - ``Scoreboard``
     - Compares reports and payloads with ``expect.txt`` as described below.
   * - Watchdog
     - Fails the run when the case's cycle budget is spent before every report and payload
       has arrived.

Descriptors are written into their ring slots when the sample counter reaches their post
time and the ring has room, and then ``DESC_PRODUCER`` is advanced. Reports are collected
by polling ``REPORT_PRODUCER`` every 100 cycles. Each report slot is filled with a poison
pattern before use and again after it is read, and ``REPORT_CONSUMER`` is advanced after
the check.

The register file and debug testbenches (``dv/unit/csr`` and ``dv/unit/debug``) share their
APB requester, the interface ``pbd_apb_if`` in ``dv/common``, and its bus checker
``pbd_apb_checker``. ``ApbDriver`` is not shared with them, because it drives at the rising
edge, checks the wait states itself and serves several processes through its semaphore.

Checks
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Report identity
     - Type, carrier and tag equal the descriptor's, and exactly one report arrives for
       every descriptor index.
   * - Report status
     - Within the set the model allows. Directed cases allow exactly one status.
   * - Report order
     - Burst outcomes arrive in sequence order per carrier, with the sequence number the
       model assigns (0 for the first accepted burst of a carrier after reset). Rejections
       and rate-change acknowledgements arrive in descriptor order.
   * - Report publication
     - Both words of a report are written and their write responses given before the
       producer index shows it, and the producer never runs more than a ring ahead.
   * - Measurements
     - For status 0 and 1: iterations 1 to 10, UW metric not zero, and Es/N0, frequency and
       timing within the model's bounds (next table). Other statuses except 4 hold zero in
       bytes 12 to 27. Bytes 30 and 31 are zero.
   * - Payload
     - Bit for bit equal to the model's payload, in sequence order per carrier, with the
       tag and sequence number in ``tuser``. No payload appears for a burst that the model
       does not expect to pass.
   * - Latency
     - From the input cycle of the sample at the burst's last symbol to the write of its
       report, at most the case's limit. The report's own latency field may not exceed the
       time from the stamp of the burst's last stored sample to that write, and it must be
       zero when the report is written before that sample's stamp.
   * - Idle
     - ``STATUS.IDLE`` is set after the last report, and nothing arrives in the 3,000
       cycles after it.
   * - Iterations
     - In a case with ``EARLY_STOP_DISABLE`` set, every decoded report shows the iteration limit.
   * - Re-enable
     - In a case with a second part, ``ENABLE`` is cleared after the first part's checks.
       ``STATUS.IDLE`` must follow, ``FRAME_REF`` must read zero, and ``DESC_CONSUMER`` and
       ``REPORT_PRODUCER`` must keep their counts. The second part is then checked like a case
       of its own, with ring indices, sequence numbers and the statistics counted on.
   * - Registers
     - ``ID`` reads its value and an undefined address answers with ``pslverr``. The driver
       checks every access cycle by cycle: ``pready`` is low for exactly the wait states that
       the register access rules give for its address range (``APB_WAIT_STATES`` and
       ``APB_DEBUG_WAIT_STATES`` in the model), and a write completes with ``prdata`` zero.
       Assertions require ``pready`` high outside access phases and reset cycles (below), and
       ``pslverr`` only in a completing cycle.
       After the run, ``FRAME_REFERENCE`` equals the first frame pulse after enable, the error bits of ``STATUS`` are as the case expects,
       ``PAGES_IN_USE`` and ``REPORTS_DISCARDED`` are zero, ``REPORT_COUNT`` matches the
       statuses (where every status is exact), ``SAMPLES_DROPPED`` equals the samples that
       the model's rate schedule leaves disabled, and ``MAX_LATENCY`` equals the largest
       latency field.
   * - Interrupt
     - ``IRQ_STATUS`` holds exactly the expected events, ``o_irq`` follows it, and it falls
       after the bits are cleared.
   * - Sample stream
     - ``tready`` is never low outside reset cycles and debug stops once the stream has
       started.
   * - Protocols
     - Assertions on every AXI and AXI4-Stream output: valid holds and the payload is
       stable until accepted.
   * - Reset
     - Assertions in every test, on the reset rule of :doc:`interface` (next table).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Report field
     - Bound
   * - Es/N0
     - The sanity bound of :doc:`specification` (Es/N0 estimate spread): the true value
       ± (1.0 dB + 3 sigma), with sigma the spread of an estimate over the burst's data
       symbols. The Es/N0 sweeps count reports outside ±0.5 dB instead, without the
       deviation term.
   * - Frequency offset
     - true value ±0.004 cycles a symbol
   * - Timing offset
     - true value ±0.5 sample
   * - Latency, idle decoders
     - 4,800 cycles
   * - Latency, other cases
     - 15,000 cycles (1,000,000 with heavy payload back-pressure), plus the cycles in which
       the payload sink held ``tready`` low on purpose after the burst's last symbol

The reset assertions count cycles from the clock edges at which ``i_rst_n`` is sampled. A
reset cycle is a cycle that follows an edge with ``i_rst_n`` sampled low, so a reset that is
low at edges A to B-1 has the reset cycles after A up to the cycle that ends at edge B. The
cycle that ends at edge A is an ordinary cycle for these checks.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Outputs
     - Rule
   * - ``s_axis_sample_tready``, ``m_axi_rready``, ``m_axi_bready``, ``s_apb_pready``,
       ``s_apb_pslverr``, ``o_irq``, ``o_debug_event``
     - Low in every reset cycle.
   * - ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axis_payload_tvalid``
     - Low in every reset cycle and in the cycle after edge B.
   * - ``s_axis_sample_tready``, ``m_axi_rready``, ``m_axi_bready``
     - High in the cycle after edge B, because every gate is open after reset and the port
       register slices are empty.
   * - ``s_apb_pready``
     - High in every cycle with ``i_rst_n`` high that is neither a reset cycle nor an access
       phase, so also in the cycle after edge B.

The link models take the same reset. At every edge with ``i_rst_n`` sampled low, the memory
drops every read and write burst in flight with its pending responses, the channelizer drops
the sample it offers, and the payload sink drops an open packet, and each drives its valids
and readies low. A handshake at such an edge is not counted as completed. The APB driver
abandons a transfer whose setup edge or any later edge up to its completion has ``i_rst_n``
sampled low, and starts no transfer in a reset cycle while ``i_rst_n`` is low, which an
assertion on ``psel`` checks. The first access after a reset is the only one whose setup
phase is the cycle that ends at edge B.

The bounds are per burst and deliberately loose. They catch a wrong sign, unit or scale,
not the accuracy targets, which need the statistical runs listed under Long runs.

Register probes
~~~~~~~~~~~~~~~

A case with ``probes`` programs counting monitors (no stop, no metric) after enable and has the
model write ``probe.txt``. The testbench then reads the named registers over APB every
``period`` cycles (16 in every case so far) while traffic runs, beside the ring accesses, and
checks them at the end of the run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Probe
     - Check
   * - ``peaks``
     - The largest value read from a register (``PAGES_IN_USE``) is printed and must lie
       within the case's bounds.
   * - ``backlog``
     - Windows delivered minus the hits of a DETECT monitor. A window counts as delivered in
       the cycle in which the sample that completes its notice word (burst sample
       ``152 + 2 * UW length``, rounded up to the end of its pool word) is accepted. The peak is
       printed and may not exceed the case's limit, the hits may never exceed the windows, and
       at the end the hits must equal the accepted bursts.
   * - ``llr_buffers``
     - ``DBG_READ_SELECT`` is set to the BUFFERS object once, and the valid bits of the 16 LLR
       buffer owners are counted at every poll. A readout while running may be inconsistent,
       which a peak of valid bits tolerates. The peak is printed and must lie within the case's
       bounds.
   * - ``first``
     - When one monitor's hits first reach a count, another monitor's hits, read just before,
       must be at least a given count. The check must have been made by the end of the run.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - What it checks
     - Cover points
   * - ``one_carrier_qpsk``
     - One carrier, seven QPSK bursts at code rates 0.2 to 0.9, payloads of 24 to 1,896
       bits, timing up to 12 samples, frequency up to 2% of the symbol rate. The carrier
       changes from rate 2 to rate 4 at a frame start while a burst is still decoding.
     - Zc from 8 to 192, repetition in rate matching, both UW lengths 32 and 128, rate
       change with a burst in flight, idle-decoder latency
   * - ``eight_carriers``
     - Eight carriers at rate 3 (the full input rate), two bursts each, the first eight
       overlapping in time, QPSK, 8PSK and 16APSK with two ring ratios.
     - every carrier, every modulation, both engines busy, 16 bursts in flight
   * - ``back_to_back``
     - Three bursts on one carrier with gaps of ten symbols and one symbol, so their sample
       windows overlap.
     - shared samples written to two bursts
   * - ``pool_wrap``
     - Four carriers at rate 2 with two bursts of 42 to 44 pages each, then a burst with a
       128-symbol UW. The bursts take 345 pages in all, 2.7 times the pool, so pages are reused
       whatever order the pool hands them out in, and every burst must decode bit for bit.
     - page reuse, page table wrap within a long burst, E larger than N
   * - ``payload_backpressure``
     - Six long bursts on two carriers with ``tready`` high in 8% of cycles.
     - payload buffers full, decode jobs waiting
   * - ``payload_hold``
     - Twelve CRC-passing bursts on four carriers at rate 3 while ``tready`` is held low from
       enable. Every 64 cycles the testbench reads the payload buffer owners and the decoder
       scheduler's queue through the state readout, and it releases ``tready`` once all
       eight payload buffers are owned and a job waits. It fails when this is not seen within
       150,000 cycles. Every payload and report must then arrive in order per carrier, and
       each verdict latency is printed and checked against 15,000 cycles plus the cycles held
       after the burst's last symbol.
     - payload buffers full, decode jobs waiting
   * - ``reset_mid_traffic``, ``reset_mid_bursts``
     - Reset in the middle of a burst with the AXI, APB and stream models reset too. An APB
       read of ``ID`` starts in the first cycle after reset, ``DESC_CONSUMER`` and
       ``REPORT_PRODUCER`` read 0, then the whole case runs again and is checked in full.
       The two cases differ in their seed.
     - reset with AXI and stream transfers in flight, access in the first cycle
   * - ``reset_in_flight``
     - Four carriers at rate 2 send bursts of 4,800 data symbols (Zc = 192, 10 iterations each)
       that end together, then one more burst each, while eleven invalid descriptors are
       posted one every 1,000 ticks. The memory holds the second beat of the last one's read
       and the write response of the report of the one before it, and the payload sink holds
       ``tready`` low after the first beat of the first packet. The testbench polls
       ``STATUS.UNIT_IDLE`` until a poll shows the datapath and both engines busy while a read
       burst has some but not all beats delivered, a report write has its address or data
       accepted and no response, and a packet is open. It then starts a debug window read and,
       two cycles later, in the read's wait states, asserts reset for two cycles, the shortest
       that :doc:`interface` allows, after checking that the three link transfers are still
       open. It fails when the condition is not seen by cycle 100,000. After reset an APB read
       starts in the first cycle, and a plan of three bursts on two carriers runs and is checked
       in full. The power-up reset of this case is two cycles long as well.
     - reset with the datapath and both engines busy and every link mid-transfer, the
       shortest reset
   * - ``random_plan``
     - Random bursts on five carriers at rates 3 to 5, fixed seed, random modulation, code
       rate, UW, pilot pattern, timing, frequency and phase.
     - mixed rates, random gaps down to two symbols
   * - ``descriptor_rejections``
     - Accepted bursts mixed with a burst overlapping its predecessor, a pitch beyond twice
       the UW length, a rate change under an accepted burst, a burst crossing a pending
       rate change, an invalid rate, a late rate change, a late burst and an unknown
       modulation.
     - statuses 5, 6, 7 and 8, sequence numbers skipping rejections
   * - ``descriptor_invalid``
     - Ten invalid bursts (field ranges, reserved bits, code rate, off-grid start, far
       ahead, disabled carrier, short burst) after two rate changes.
     - every invalid rule the model knows except the limit of 255 pilot blocks, which
       ``pilot_block_limit`` checks
   * - ``ring_wrap_rejections``
     - Twenty bursts through an 8-slot descriptor ring and a 4-slot report ring. Every
       carrier streams at rate 7 and none is enabled, so every burst is invalid.
     - both rings wrapping, fetch pausing on a full report ring
   * - ``reset_rejections``
     - The same plan with a reset while descriptors are fetched and reports written, then
       the plan again.
     - reset with AXI reads and writes in flight
   * - ``long_then_short``
     - A long QPSK rate-0.2 burst near its threshold (up to the iteration limit), followed
       on the same carrier by ten short bursts at high Es/N0.
     - payload buffers held in sequence order behind a slow decode
   * - ``desc_read_error``, ``read_error_rejections``
     - The fourth (seventh) descriptor's slot answers with SLVERR. Reports arrive for the
       descriptors before it and for no later one, ``STATUS.DESC_READ_ERROR`` and its
       interrupt are set.
     - descriptor read error, fetching halted
   * - ``uw_window_edges``
     - Eight bursts on four carriers whose UW arrives exactly 32 symbols early or late (timing
       -64 or +64 samples, and ±63.6 on one carrier) at a frequency offset of ±2.5% of the
       symbol rate, all four sign pairs, UW of 32, 64 and 128 symbols at 4 to 12 dB.
     - both window edges, largest frequency offset of both signs
   * - ``uw_window_near_edges``
     - The same plan at ±63.5 samples, half a sample inside the window.
     - peak lag at the window edge with a fractional timing
   * - ``offset_edges_qpsk``, ``offset_edges_8psk``, ``offset_edges_16apsk``
     - One modulation each, at the Es/N0 of the table below. Four carriers at rate 2 (75
       Mbaud) send one burst each in the format of the implementation loss conditions (976
       payload bits, 128-symbol UW, 4 pilot symbols after every 200 data symbols), at a
       frequency offset of +2% or -2% of the symbol rate with the UW exactly 32 symbols early
       or late (timing -64 or +64 samples), all four pairs.
     - each modulation near its operating point at both window edges and both frequency
       signs
   * - ``rate_change_ring_before``, ``rate_change_ring_after``
     - Four carriers at rates 3 and 4. Carrier 0 changes from rate 3 to 4 at the start of frame
       2 while its last frame-1 burst, which ends 90 symbols before the boundary, is still being
       decoded, and bursts of the other carriers cross the boundary. Every descriptor is fetched
       during frame 0. In the first case the change precedes the next frame's bursts in the
       ring, and carrier 3 also changes from rate 4 to 3. In the second the change of carrier 0
       follows the other carriers' frame-2 bursts and precedes its own, and carrier 3's change
       follows its own frame-2 burst, so it is rejected as overlap and the burst decodes at the
       old rate.
     - rate change with bursts in flight, bursts fetched a frame ahead, both ring orders,
       the later of a conflicting pair rejected
   * - ``eight_ends_ci``
     - The full-load plan at rate 3 instead of 7: eight QPSK rate-0.2 bursts with Zc = 192 that
       end in the same symbol, with ``EARLY_STOP_DISABLE`` set so that every decode runs 10
       iterations. Every report must show 10 iterations and its verdict must come within 15,000
       cycles of the burst's last symbol.
     - eight ends together, both engines busy for four decodes each, capacity load 18,960
   * - ``apsk_operating_points``
     - 8PSK at rates 0.6 and 0.75 and 16APSK at rates 0.67, 0.75 and 0.9, at the Es/N0 of the
       table below. Rate indices 4, 9 and 12 are programmed with ring ratios 2.70, 2.60 and 2.50
       and with label tables made by reordering and inverting the bits of the default table,
       all different from the reset values.
     - programmed ring ratios and labels, 8PSK and 16APSK near their thresholds
   * - ``neighbour_tail_empty_slot``
     - On two carriers an empty slot starts 20 symbols after the last symbol of a 16 dB burst,
       so its window holds that burst's tail, between 6 dB bursts. Carrier 0 has an empty slot
       first, carrier 1 has none. The empty slots must report no-detect.
     - tail of a 10 dB stronger burst in an empty window, with and without a noise estimate
   * - ``neighbour_strong_both_sides``
     - A 6 dB burst whose window holds the last 22 symbols of a 16 dB burst before it and the
       first 22 symbols of a 16 dB burst after it, on two carriers. It must decode with its
       timing within the bounds.
     - a weak burst between two 10 dB stronger neighbours
   * - ``enable_toggle``
     - Three bursts and an accepted rate change of carrier 1 that is still pending. Then
       ``ENABLE`` is cleared, the testbench waits for ``STATUS.IDLE`` and checks that
       ``FRAME_REF`` reads zero and the ring indices are kept. Seven frames later the registers
       are programmed again and ``ENABLE`` is set, the channelizer numbers its frames from 0
       again, and new rate changes and bursts follow. A burst on carrier 0 before its new rate
       change must be invalid, carrier 1's bursts around the stale change's time must decode,
       and ``FRAME_REF`` must hold the new reference. Sequence numbers, ring indices and the
       statistics run on from the first part.
     - disable with a pending rate change, carriers disabled and a new frame reference after
       enable
   * - ``context_reuse``
     - Thirty-two short bursts on carriers 0 to 3, posted at once, take every burst context.
       The first is an empty slot, so its no-detect report frees the only context, and the
       first burst of carrier 4, waiting in the ring, takes it at once. A second empty slot
       follows on carrier 2. Every payload is checked bit for bit.
     - context reused right after a no-detect, fetching paused on full contexts
   * - ``desc_write_error``, ``write_error_rejections``
     - The third (sixth) report's slot answers with SLVERR. The producer index stops before
       it, ``STATUS.REPORT_WRITE_ERROR`` and its interrupt are set, and after ``ENABLE`` is
       cleared the instance goes idle with every later report discarded and counted.
     - report write error, discarding after disable
   * - ``limit_burst_short_followers``
     - Carrier 0 at rate 2 sends a 4,800-symbol QPSK burst (Zc = 192, 42 rows) and then four
       140-symbol bursts at 18 dB. Four 16APSK bursts with 42 rows on carriers 1 to 4 at rate 3
       end just before the long one. The five long bursts carry random bits instead of a
       codeword, so each must report CRC fail after exactly 10 iterations. The four forced
       decodes keep both engines busy until the short bursts are queued, so the long burst
       starts on one engine and the short ones run on the other. Two RESULT monitors count the
       converged and the failed decodes of carrier 0, and when the failed count reaches 1 the
       converged count must already be 4. Reports and payloads follow in sequence order.
     - a decode at the iteration limit while later bursts of its carrier finish on the other
       engine and hold payload buffers
   * - ``long_short_third_pages``
     - Eight carriers at rate 3, each with a 2,540-symbol burst, a 140-symbol burst (100 data
       symbols) one symbol after it and a 1,200-symbol burst one symbol after that, aligned
       across carriers. Every burst must decode, so no over-capacity or overrun report is
       allowed. ``PAGES_IN_USE`` is polled and its peak printed. The peak must be at least 16,
       because between the short burst's window start and the long burst's last stored sample
       both bursts of every carrier hold a page.
     - overlapping windows on every carrier at full input rate, page table wrap
   * - ``minimum_bursts_all_carriers``
     - Eight carriers at rate 3, each with three 128-symbol bursts (UW of 96 symbols, 28 data
       symbols) back to back, carrier c delayed by 256c ticks, so a window completes every 256
       cycles, the aggregate rate that the minimum burst length allows. A DETECT monitor counts
       verdicts, and the testbench polls it against the windows delivered (the input cycle of
       the sample that completes each window notice). The backlog may never exceed 2, one burst
       in detection and one waiting, and every burst must decode within 15,000 cycles.
     - detector and estimator at the aggregate minimum-burst rate
   * - ``eight_ends_two_more``
     - The plan of ``eight_ends_ci`` (eight bursts ending together, 10 iterations each), then on
       every carrier a 1,202-symbol burst one symbol later and a 204-symbol burst after it.
       The second bursts end 19,232 ticks after the first group, just outside the capacity
       rule's window. Every verdict must come within 15,000 cycles of the burst's last symbol,
       and no burst may end as overrun. The peak of LLR buffers in use is printed and must be at
       least 8, because each of the eight long bursts holds one from its first data chunk until
       an engine loads it.
     - LLR buffers reserved for the next bursts while the eight decodes run
   * - ``long_short_third_pages_half_rate``, ``eight_ends_two_more_half_rate``
     - The plans of ``long_short_third_pages`` and ``eight_ends_two_more`` with every carrier at
       rate 4, half the input rate, and the same checks. The bursts keep their lengths in
       symbols, except that the second bursts of ``eight_ends_two_more_half_rate`` have 520 data
       symbols, so that they still end just outside the capacity rule's window around the first
       eight.
     - the same plans at half the input rate
   * - ``full_rate_overlap_ready``
     - Every carrier at rate 3 (the full input rate). Carriers 0 to 3 each send one 128-symbol
       burst, and carriers 0 and 1 a second one a symbol later, so two carriers have overlapping
       windows while two more have a window open. ``s_axis_sample_tready`` must stay high, and
       every burst must decode.
     - overlapping windows of two carriers at the full input rate while two more carriers
       have one window open
   * - ``pitch_throughput``
     - Four carriers at rate 2 (75 Mbaud, the full input rate), each with five QPSK bursts of
       848 to 893 symbols back to back with gaps of one symbol. The bursts rotate through pilot
       pitches of 16 data symbols with blocks of 4, 24 with blocks of 4 and 256 with blocks of
       15 (the longest period, with a 128-symbol UW), so every pitch runs on some carrier at all
       times. The datapath must keep up with the full input rate, as its rate of two samples a
       cycle less the chunk overhead allows. Every burst must decode bit for bit with CRC pass,
       so no overrun or over-capacity report is allowed, and every verdict must come within
       15,000 cycles of the burst's last symbol. The capacity rule's worst load is 14,400.
     - datapath at the full input rate with short and long pilot periods
   * - ``pitch_throughput_short``
     - The plan of ``pitch_throughput`` with the five layouts of pitch 1 (400 data symbols,
       blocks of 1), 4 (blocks of 2), 16, 24 and 256. Each pitch-1 burst has 400 pilot blocks
       and must be reported invalid, so a pitch-4 burst runs on one carrier at all times. The
       other bursts get the checks of ``pitch_throughput``, and the capacity rule's worst load
       is 9,600.
     - descriptors over the pilot-block limit in a running plan, datapath at the full input
       rate with a pilot block after every four data symbols
   * - ``pitch_throughput_short_255``
     - The plan of ``pitch_throughput_short`` with pitch-1 bursts of 255 data symbols (255
       pilot blocks), so that a pitch-1 and a pitch-4 burst run on two carriers at all times,
       with the checks of ``pitch_throughput``. The capacity rule's worst load is 14,240.
     - datapath at the full input rate with a pilot block after every one or four data symbols
   * - ``pilot_block_limit``
     - Four QPSK bursts with blocks of one symbol on one carrier at rate 3. A pitch-4 burst of
       1,017 data symbols has 255 blocks, the last after a single data symbol, and must decode.
       A pitch-4 burst of 1,021 data symbols and a pitch-1 burst of 256 have 256 blocks and
       must be reported invalid. A pitch-1 burst of 255 data symbols follows and must decode.
     - both sides of the limit of 255 pilot blocks, a partial last period at the limit
   * - ``reset_on_read``
     - The plan of ``reset_mid_traffic`` with two invalid descriptors posted in the middle of
       its first bursts. From cycle 28,000 the testbench waits for the first clock edge that
       ends a cycle with ``m_axi_arvalid`` or ``m_axi_rvalid`` high and asserts reset right
       after it, so the reset edge follows a cycle with a read on the port, with the memory,
       channelizer, payload sink and APB driver reset too. It fails when no read comes within
       4,000 cycles. An APB read starts in the first cycle after reset, and a fresh plan of
       three bursts with pilot pitches 4, 16 and 24 on two carriers runs and is checked in
       full.
     - reset right after a read transfer (``c_reset_with_read``), access in the first cycle
   * - ``reset_on_read_data``
     - The plan of ``reset_on_read`` with its own seeds, except that the reset follows the first
       clock edge from cycle 28,000 on that ends a cycle with ``m_axi_rvalid`` high, so that it
       cuts a descriptor read after its first data beat. A fresh plan of two QPSK bursts on
       carrier 1 at rate 3 and an 8PSK burst on carrier 3 at rate 2, which the first run did not
       use, runs after the reset and is checked in full.
     - reset right after a read data beat (``c_reset_with_read``), access in the first cycle
   * - ``capacity_ninth_end``
     - The plan of ``eight_ends_ci`` (eight bursts of the largest decode cost, 2,370 cycles,
       ending in the same symbol at 10 iterations) with three more bursts posted with it. A
       ninth burst of the largest cost (24 payload bits in 181 QPSK symbols, so that all 42
       rows are decoded) ends 4,736 ticks after the group on carrier 0. The load is 21,330
       against 21,200, so it must be reported over capacity, with no sequence number. A burst
       of 760 cycles ending 5,904 ticks after the group on carrier 1 brings the load to 19,720
       and must decode, which it could not if the rejected burst were counted. A burst of
       carrier 0 ending more than 18,200 ticks after the group must decode with sequence number
       1. The eight reports of the group are checked in full, as in ``eight_ends_ci``.
     - a rejection by the capacity rule, a load just under the limit, the sequence number
       skipping an over-capacity rejection
   * - ``pool_exhausted``
     - Eight carriers at rate 3. The payload sink holds ``tready`` low for 53,000 cycles after the
       first beat of the first packet (237 bytes). Twenty-four short bursts then fill the eight
       payload buffers and leave sixteen decode jobs waiting, which hold every LLR buffer, so the
       bursts that follow are not dispatched and keep every page they take. Six bursts of 2,000
       symbols on carriers 0 to 5 take 16 pages each and must end as overrun when they need a
       seventeenth. Complete bursts of 16 and 13 pages on carriers 6 and 7 and three pages of a
       further burst of carrier 7 take the rest of the 128 pages. A burst of carrier 6 whose
       window opens next must be reported over capacity, and the carrier 7 burst, which needs
       its fourth page after its window notice, overrun. After the hold every other burst must
       decode, and so must a burst on every carrier in frames 4 and 5, in all three modulations.
       ``PAGES_IN_USE`` must peak at 128 and the LLR buffer owners at 16. The model (``pool``)
       gives the pages out in tick order, and its self-check requires the requests that fill the
       pool and the first two shortages to lie at least 256 ticks from any other request.
     - sample pool out of pages (no free page at window open, no free page later, 16 pages
       held), every LLR buffer held, bursts waiting for an LLR buffer, contexts reused after a
       shortage
   * - ``pool_exhausted_shortage``
     - The plan of ``pool_exhausted`` up to the end of the shortage, with no later bursts, so
       that the outcomes of the shortage are checked alone.
     - as ``pool_exhausted``, without the reuse of contexts
   * - ``pool_exhausted_trailing``
     - Carriers 0 to 6 at rate 3 and carrier 7 at rate 7, with the payload hold of
       ``pool_exhausted`` (93,500 cycles). Twenty-three short bursts leave fifteen decode jobs
       waiting, so that a burst of carrier 7 with a single pilot period (340 symbols, 128-symbol
       UW) gets the last LLR buffer and is read in one chunk once its last needed word is
       stored. Complete bursts of 8 and 5 pages and seven bursts that take 16 pages each then
       fill the pool, 848 ticks before that last word. The carrier 7 burst needs a new page for
       its trailing words 512 ticks after the last word, finds none and must still decode with
       CRC pass, because the datapath has taken up its last period. The seven 16-page bursts ask
       for a seventeenth 688 ticks later and must end as overrun. The model (``pool``) checks
       the order of these events with at least 256 ticks between them. Whether the trailing
       request comes before the datapath has finished reading the burst cannot be seen at the
       ports, and the outcome is the same either way.
     - pool out of pages while a burst's trailing words are stored, after its last period was
       taken up

The Es/N0 of each ``apsk_operating_points`` burst was chosen with the floating-point chain
(``python -m pbd_model.floatref`` with the burst's modulation, payload, code rate and ring
ratio). It lies 1 to 2 dB above a point where that chain still loses packets, and the chain
lost none of 100 packets (seed 9) at the chosen point.

.. list-table::
   :header-rows: 1
   :widths: 30 12 12 24 22

   * - Burst
     - Ratio
     - Chosen
     - Losses 1 to 2 dB lower (60 packets, seed 5)
     - Losses at the chosen point
   * - 8PSK, A = 600, rate 0.6
     - 
     - 8.0 dB
     - 34 at 6.0 dB
     - 0 of 100
   * - 8PSK, A = 900, rate 0.75
     - 
     - 10.5 dB
     - 7 at 9.0 dB
     - 0 of 100
   * - 16APSK, A = 700, rate 0.67
     - 2.70
     - 11.5 dB
     - 10 at 10.0 dB
     - 0 of 100
   * - 16APSK, A = 900, rate 0.75
     - 2.60
     - 12.5 dB
     - 3 at 11.5 dB
     - 0 of 100
   * - 16APSK, A = 1200, rate 0.9
     - 2.50
     - 15.5 dB
     - 24 at 13.5 dB
     - 0 of 100

The Es/N0 of each ``offset_edges`` case lies 1.5 dB above the 1% packet error point of the
floating-point model for its modulation and code rate, rounded to 0.1 dB. The QPSK and 16APSK
points come from the loss run, and the 8PSK point from the floating-point chain on exact
symbols, interpolated like the loss run's points. The margin covers the implementation loss
(up to 0.68 dB measured for 16APSK before the phase smoother) with room for four bursts to pass. 8PSK uses rate 2/3,
which carries 2 bits a symbol, so that the three cases step evenly through 1, 2 and 3 bits a
symbol between the two loss targets.

.. list-table::
   :header-rows: 1
   :widths: 28 36 18 18

   * - Case
     - Model 1% point
     - Chosen
     - Data symbols
   * - ``offset_edges_qpsk``, rate 1/2
     - 2.58 dB (``make loss``, 2,016 packets a point)
     - 4.1 dB
     - 1,000
   * - ``offset_edges_8psk``, rate 2/3
     - 7.84 dB (``python -m pbd_model.floatref``, 400 packets a point, seed 3: 71
       failed at 7.4 dB, 5 at 7.8 dB, none at 8.2 dB)
     - 9.3 dB
     - 500
   * - ``offset_edges_16apsk``, rate 3/4
     - 11.43 dB (``make loss``, 2,016 packets a point)
     - 12.9 dB
     - 334

Debug tests
-----------

A case with a ``debug`` list carries a debug program, which the testbench plays in its own
process beside the traffic. The expected reports and payloads are those of the same plan
without the program, because a stopped and continued run must give the same output. The latency
limit of a debug case is raised by the time the program holds the instance, and only the
report's latency field may differ. A case can name another case as its ``base`` and take that
case's plan, so the debug tests reuse ``eight_carriers``, ``one_carrier_qpsk`` and
``reset_mid_traffic``. Descriptors listed in ``add_bursts`` are added to the base plan. They are
rejected ones, because a transmitted burst would draw new random numbers, and a model
self-check confirms that the samples and payloads of these cases equal their base case's.

The model resolves the program into ``debug.txt`` with register addresses and expected values,
and writes ``contexts.txt`` (the expected context of every accepted burst and the accepted rate
changes), ``debug_regs.txt`` (debug register offsets and the event latency) and
``debug_reset.txt`` (every debug register at its reset value). Register offsets come from the
register header where it defines them and otherwise from the table of :doc:`registers`.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Step
     - Action
   * - ``at_tick``, ``in_burst``
     - Wait until the sample counter reaches a frame offset, or a fraction of a burst's span
       from its first to its last symbol.
   * - ``stop``, ``continue``
     - Write ``DBG_CTRL.STOP`` or ``CONTINUE``. The completing cycle of the write is
       recorded. ``STOPPED`` and ``STOP_PENDING`` must be clear seven cycles after a continue.
   * - ``wait_stopped``
     - Poll ``DBG_STATUS`` until ``STOPPED`` is set, and fail after the step's cycle limit.
       Then check the stop causes, ``DBG_GATE_STOPPED`` (every gate closed), that no payload
       packet is left open when ``PAYLOAD_OUT`` stops at packet granularity, and
       ``IRQ_STATUS.DEBUG_STOPPED``, which is then cleared. With ``pending_fallback``, a stop
       that still shows ``STOP_PENDING`` at the limit is handled as the debug page advises: the
       open gates are printed, every gate is set to element, and ``STOPPED`` must then follow
       within the same limit. The log counts these stops.
   * - ``hold``
     - Wait a number of cycles while the port checks below run.
   * - ``check_state``
     - Read the state readout and check it against the model (next table). A step can name
       the objects it reads. The contexts are always read. ``debug_stop_continue`` and
       ``debug_stop_frames`` read every object, the other debug tests the contexts, buffer
       owners and engines.
   * - ``step_to_end``
     - Name the gate in ``STEP_GATE`` and clear ``DBG_PASS_COUNT`` while stopped, then
       single-step on it until every report is in, counting the steps that end. The number
       of steps and ``DBG_PASS_COUNT`` must equal the bursts that the model says pass the gate
       after the stop, and ``DBG_STEP_COUNT`` the steps seen.
   * - ``single_step``
     - Name the gate in ``STEP_GATE``, write ``DBG_CTRL.STEP`` and poll ``DBG_STEP_COUNT`` until
       the step has ended, within the step's cycle limit. A ``wait_stopped`` step then waits for
       the stop that ends it.
   * - ``monitor``, ``granularity``, ``event_out``, ``external_stop``
     - Program a monitor, the granularity of named gates, the ``o_debug_event`` sources or
       ``EXT_STOP_ENABLE``, and read the value back.
   * - ``event_in``
     - Pulse ``i_debug_event`` for one cycle.
   * - ``expect_hit``
     - Check ``MON_HITS`` after a monitor stop and that the burst the model names as the
       trigger holds a live context (and has no report yet, where the pipeline rules that out).
   * - ``hits_total``, ``events``
     - After the last report, check ``MON_HITS`` against the model's count of hitting bursts,
       and the number of ``o_debug_event`` pulses against the events of the selected sources.

The model gives a monitor's expected hits only where every burst's value lies clearly on one
side of the threshold within the testbench's own bounds (the Es/N0 sanity bound, frequency ±0.004
cycles a symbol). A detected burst's UW metric is at least 1.0, because the peak cannot be below the
window's mean, and a no-detect verdict carries zero. A burst expected to fail its CRC is marked
``hopeless``, and a model self-check confirms that the floating-point decoder fails it while it
decodes every other burst of the plan, so its decode runs to the iteration limit without
converging. A program that the model cannot resolve to one outcome is refused when the case is
built.

While the instance is stopped the testbench checks every cycle that ``s_axis_sample_tready`` is
low, that no AXI read or write address is presented or accepted, and that no payload beat
passes. After an APB stop the sample check starts exactly 5 cycles after the completing cycle of
the write, and after ``i_debug_event`` 5 cycles after the cycle in which it is high at the port.
When the last write to ``DBG_GRANULARITY`` set DATAPATH_SYMBOL, TRACK_SYMBOL or DEMAP_LLR
to burst or transaction granularity, the sample check starts only when ``STOPPED`` is read,
because SAMPLE_IN may stay open while those gates finish their unit. It ends 5 cycles after the
continue. ``o_debug_event`` must be a one-cycle pulse, never high
while no source is selected, and high exactly two cycles after an APB stop, an
``i_debug_event`` or the first beat of a packet that a selected PAYLOAD monitor watches by
carrier.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Readout
     - Check while stopped
   * - Contexts
     - Every valid context holds a descriptor that the model accepts, with carrier, sequence
       number, tag, descriptor index, rate, modulation, rate index, start and end time, Zc, K'
       and E as the model derives them, at most once, fetched (below ``DESC_CONSUMER``) and not
       yet reported. Every such descriptor has a context, except those fetched after an
       unreported rejection or acknowledgement.
   * - Reports
     - The reports already checked plus those waiting in the ring equal ``REPORT_PRODUCER``.
   * - Carriers
     - The stream time equals the stamp of the carrier's last accepted sample while it is
       enabled. Rate and enable in the time plan and the ingest, and the pending count, match
       the accepted rate changes at that stream time (either side of a change within 1,024
       ticks of it).
   * - Pool
     - Pages in use and free add up to 128, every context that holds pages is live, their sum
       equals the pages in use, and ``PAGES_IN_USE`` agrees.
   * - Buffers, queue, engines
     - Every LLR and payload buffer owner is a live context and owns at most one buffer of each
       kind. Every queued job and busy engine belongs to a live context, and the queue's count
       equals its valid entries.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``debug_stop_continue``
     - ``eight_carriers`` stopped by APB in the middle of carrier 6's 16APSK burst, with the
       8PSK and 16APSK bursts of the first eight in flight. The state readout is checked, the
       stop is held 4,000 cycles, checked again and continued. A malformed descriptor posted
       during the hold must not be fetched before the continue. Every report and payload is
       checked as in the unstopped case.
   * - ``debug_stop_frames``
     - ``one_carrier_qpsk`` stopped in the middle of its frame-3 burst with the rate change of
       frame 4 pending, and held three frame periods (49,152 cycles). The readout before and
       after the hold shows the old rate and one pending change, and a malformed descriptor
       posted during the hold waits for the continue. Output as unstopped.
   * - ``debug_single_step``
     - ``eight_carriers`` stopped in the middle of its first burst, then single-stepped on
       ``DECODE_JOB`` until the end: 16 steps, ``DBG_STEP_COUNT`` and ``DBG_PASS_COUNT`` 16,
       ``o_debug_event`` once a step. Output as unstopped.
   * - ``debug_monitor_metadata``
     - Four carriers with a CRC-failing 16APSK burst and an empty slot. A DETECT monitor on
       carrier and tag stops at element granularity, ``i_debug_event`` stops, a DETECT monitor
       on the no-detect status and a UW metric below 1 stops with ``PAYLOAD_OUT`` and both
       ``HARD`` gates at burst granularity. A REPORT monitor on CRC-fail status and a PAYLOAD
       monitor on carrier 0 only count.
   * - ``debug_monitor_metrics``
     - The same plan with ``PAYLOAD_OUT`` and ``HARD`` at transaction granularity. Stops from a
       COARSE monitor (frequency at least 0.01 cycles a symbol), a RESULT monitor (not
       converged, at least 8 iterations) and an ESN0 monitor (below 8 dB), each on exactly one
       burst, and a DETECT monitor that counts carrier 1's detections with a UW metric of at
       least 1.0.
   * - ``debug_apb_registers``
     - ``eight_carriers`` without a stop. Before the first burst and again while the first
       eight are in flight, one run of back-to-back transfers writes and reads every debug
       register, with patterns that exercise every field, the clamp of ``STEP_GATE``, the
       stored zero for a granularity or metric mode of 3, and the clearing writes of the
       counters. Monitors are first parked on a status that no source carries, so no write
       can make one hit. The same run reads and writes unmapped and unaligned addresses in and
       outside the debug window, which must answer with ``pslverr`` and read zero. While
       bursts run, every context is read back to back (select, eight data words, the first two
       again, with the gap after the select that the register map asks for, if any) twice, at
       30% of carrier 6's first burst and at half of carrier 3's second. Every
       valid context must match the model's accepted descriptor, and every burst that the
       model places between its descriptor's posting and its end must be found.
   * - ``debug_stop_granularity``
     - Three carriers at rate 2 send bursts with pilot pitches of 1, 4, 16 and 24 back to
       back, and a last burst with the longest period (pitch 256, blocks of 15) follows. Four
       stops are made while bursts run: at element granularity in the middle of a pitch-1
       burst, with every gate at burst granularity in the middle of a pitch-4 burst, with every
       gate at transaction granularity in the middle of a pitch-1 burst, and with every gate at
       burst granularity by an ESN0 monitor on the last burst. The stop at element granularity
       must reach ``STOPPED`` within 4,000 cycles of the command: 5 cycles of event latency,
       one worst-case decode of 2,400 cycles that an engine finishes first, the 256 quiet
       cycles and the polling. The two mid-burst stops at burst and transaction granularity
       must reach it within 12,000 cycles, because the symbol gates first wait for the end of a
       burst or chunk (limits as in ``debug_stop_burst_midburst``). The monitor stop must be
       reached within 60,000 cycles of programming the monitor, which includes the wait for its
       hit. No stop may fall back to element. The readout is checked at every stop, and the
       output must equal the unstopped run.
   * - ``debug_stop_granularity_pitch2``
     - The program of ``debug_stop_granularity`` on the same plan with pitch-2 bursts (blocks
       of 1) in place of the pitch-1 bursts.
   * - ``debug_stop_burst_midburst``
     - The plan of ``debug_stop_granularity`` with four APB stops in the middle of bursts,
       none of which may fall back to element: every gate at burst granularity in a pitch-4
       burst, every gate at transaction granularity in a pitch-24 burst, every gate at burst
       granularity but DEMAP_LLR at transaction in a pitch-4 burst, and every gate at burst
       granularity but DATAPATH_SYMBOL at transaction in the pitch-256 burst. Each stop must
       reach ``STOPPED`` within 12,000 cycles of the command: the second half of a burst of
       4,300 to 5,400 cycles on air, the idle latency of 4,800 cycles, one worst-case decode of
       2,400 cycles, the 256 quiet cycles and the polling. The contexts, buffer owners and
       engines are read at each stop and the decode queue at the last, and the output must
       equal the unstopped run. The design without the holds of the interface specification
       (Granularity) fails the first stop with ``STOP_PENDING`` after 12,000 cycles.
   * - ``debug_step_then_burst_stop``
     - The plan of ``debug_stop_burst_midburst`` with two single steps, each from an element stop
       in the middle of a burst. In the pitch-4 burst DATAPATH_SYMBOL is set to burst
       granularity and DEMAP_LLR is stepped by one LLR beat, and in the pitch-256 burst
       DEMAP_LLR is set to burst granularity and POOL_SAMPLE is stepped by one sample. The stop
       that ends each step must reach ``STOPPED`` within 12,000 cycles of the end of the step,
       the limit of ``debug_stop_burst_midburst``, and it may not fall back to element.
       ``DBG_STEP_COUNT`` must count each step, the contexts, buffer owners and engines are read
       at every stop, and the output must equal the unstopped run. The design in which the step
       gate stays closed at that stop fails the first step with ``STOP_PENDING`` after 12,000
       cycles.
   * - ``debug_reset_stopped``
     - ``reset_mid_traffic`` with monitors, granularity, event sources and the readout select
       set, stopped mid-burst and reset while stopped. ``DBG_GATE_STOPPED`` is read in the first
       cycle after reset, then every debug register is read at its reset value, then the whole
       case runs again and is checked in full.

``dv/top/selftest`` checks the mechanics of these steps against a debug stand-in in
``pbd_tb_stub`` with three gates (sample input, descriptor fetch and report writes), the event
latency, commands, ``i_debug_event``, a REPORT monitor, single steps on report writes and an
empty readout (``stub_debug``, ``stub_debug_reset``).

Long runs
---------

``dv/top/long_tests`` lists the runs that are too long for CI. Build their cases with
``dv/top/prepare OUTPUT dv/top/long_tests`` and run them like the others. The latency runs pass
``+timeline``, which makes the testbench print, for every burst whose end time has passed, the
cycle of each step from the pool fill to the release of its context.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Purpose
   * - ``full_load_latency``
     - Eight QPSK rate-0.2 bursts with Zc = 192 at rate 7 (2.34 Mbaud) that end in the same
       symbol, near their threshold, checked against 15,000 cycles.
   * - ``full_load_latency_long_period``
     - The worst case of the latency bound in the time plan's Decode capacity: eight QPSK
       bursts at rate 7 with 4,864 data symbols in 19 periods of 256 data symbols and a block of
       15, so that every last period holds 271 symbols, ending in the same symbol. Their bits are
       not a codeword, at 10 dB, so every decode runs 10 iterations of 42 rows (cost 2,370) and
       ends with CRC fail. Checked against 15,000 cycles.
   * - ``idle_latency_slowest``
     - One such burst alone, checked against 4,800 cycles.
   * - ``idle_latency_limit``
     - The same burst at 10 dB with bits that are not a codeword, so that the decode runs to
       the iteration limit and ends with CRC fail, checked against 4,800 cycles.
   * - ``idle_latency_limit_short_pitch``
     - A 16APSK burst at 14 dB with a 128-symbol UW, 255 data symbols and a one-symbol pilot
       block after every data symbol (255 blocks, the limit), at rate 7, with bits that are not
       a codeword. A = 108 and E = 1,020 give Zc = 22, so the decode has 42 rows and runs all
       10 iterations. Checked against 4,800 cycles.
   * - ``idle_latency_limit_pitch10``
     - A 16APSK burst at 14 dB with a 128-symbol UW, 2,400 data symbols and a one-symbol pilot
       block after every 10 data symbols (240 blocks, the shortest pitch that such a burst
       allows), at rate 7, with bits that are not a codeword. E is 9,600 bits, so the decode
       has 42 rows with Zc = 192 and runs all 10 iterations. Checked against 4,800 cycles.
   * - ``idle_latency_limit_long_period``
     - A QPSK burst at 10 dB with 4,864 data symbols in 19 periods of the longest kind (256
       data symbols and a block of 15), so its last period is full, at rate 7, with bits that
       are not a codeword and 10 iterations of 42 rows. Checked against 4,800 cycles.
   * - ``idle_latency_limit_word_edge``
     - The burst of ``idle_latency_limit`` with its timing one sample later, so that the last
       sample the datapath needs is the first of its pool word. Checked against 4,800 cycles.
   * - ``acquisition_run``
     - 2,000 bursts and 2,000 empty slots on eight carriers at Es/N0 of -3 dB with a 128-symbol
       UW, timing uniform over the whole ±32-symbol window and frequency over ±2.5% of the
       symbol rate. Every carrier's first slot holds a burst. Slot ends are spread 1,520 ticks
       apart over all carriers, so that the plan meets the capacity rule. At most 2 missed
       bursts and 2 false detections.
   * - ``esn0_sweep_qpsk``, ``esn0_sweep_8psk``, ``esn0_sweep_16apsk``
     - Es/N0 accuracy at code rate 1/5, as described under Es/N0 sweeps.
   * - ``esn0_sweep_qpsk_high_rate``, ``esn0_sweep_8psk_high_rate``,
       ``esn0_sweep_16apsk_high_rate``
     - Es/N0 accuracy at a high code rate, at which the bursts below the modulation's
       threshold fail CRC.

In these runs the testbench counts missed bursts, false detections and values outside the
bounds instead of failing on the first one, and compares the counts with the case's limits.
Their descriptors are posted 40,000 ticks ahead of each burst, so that fetching never waits
for a free burst context long enough to make a descriptor late.

Es/N0 sweeps
~~~~~~~~~~~~

Each sweep sends 672 bursts of 1,000 data symbols with a 128-symbol UW and 4 pilot symbols
after every 200 data symbols, on six carriers at rate 3 (37.5 Mbaud), 112 slots a carrier.
The slots step through every integer Es/N0 from 0 to 15 dB in turn, so each point gets 42
bursts. Frequency is drawn per burst uniformly within ±2% of the symbol rate, timing within
±31 samples and phase over the whole circle. 16APSK uses rate index 7 (ring ratio 2.85,
default labels).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Sweep
     - Payload bits
     - Code rate
     - Every burst passes from
   * - ``esn0_sweep_qpsk``
     - 376
     - 1/5
     - 0 dB
   * - ``esn0_sweep_8psk``
     - 576
     - 1/5
     - 1 dB
   * - ``esn0_sweep_16apsk``
     - 776
     - 1/5
     - 4 dB
   * - ``esn0_sweep_qpsk_high_rate``
     - 1,476
     - 3/4
     - 6 dB
   * - ``esn0_sweep_8psk_high_rate``
     - 1,896
     - 0.64
     - 8 dB
   * - ``esn0_sweep_16apsk_high_rate``
     - 1,896
     - 0.48
     - 8 dB

8PSK and 16APSK cannot reach rate 3/4 with 1,000 data symbols, because one code block carries
at most 1,896 payload bits. Their high-rate sweeps therefore use the largest payload, which
still puts the threshold well inside the range.

Every burst counts. ``make long`` runs ``scripts/esn0_stats.py`` on the six logs, and you can
run it on one sweep's log by hand::

   scripts/esn0_stats.py --build build/tests/top esn0_sweep_qpsk

The truth of each burst is the Es/N0 that the model puts on the channel, read from the centre of
the report bound in the case's ``expect.txt``. For every integer point from 0 to 15 dB the script
prints the bursts that the case sent, the CRC pass and fail counts, the bursts without an
estimate, and the mean error and the 95th percentile of the absolute error over every burst
with an estimate, CRC pass and fail alike. The percentile is the nearest rank, the 40th of 42
errors. A burst that was not detected or whose report carries no Es/N0 has no estimate, and
it makes its point a miss. A point also misses when its mean lies outside ±0.5 dB or its 95th
percentile exceeds 0.5 dB. The script fails on any miss, a missing log or case, and a report or
``STAT`` line that it cannot parse.

The figures below come from ``make long`` on the design at commit 16d8b5a, with the phase
smoother in tracking and the segment refit of the decoder-aided estimate, all fourteen long
tests run six at a time on eight cores (44 minutes). Every burst of every sweep was detected
and reported an Es/N0, and every frequency and timing report lay within its bound, so each
point holds 42 errors and the CRC fail count is 42 less the pass count. Errors are in dB, and a
figure outside the target is marked with an asterisk. Every mean lies within ±0.5 dB, and
every sweep misses the 95th percentile at some points.

.. table:: QPSK, ``esn0_sweep_qpsk`` and ``esn0_sweep_qpsk_high_rate``

   ========  ==========  ==========  ==========  ==========  ==========  ==========
   Es/N0     Pass        Mean        p95         Pass        Mean        p95
             1/5         1/5         1/5         3/4         3/4         3/4
   ========  ==========  ==========  ==========  ==========  ==========  ==========
   0 dB      42          -0.32       1.09 *      0           -0.09       0.88 *
   1 dB      42          -0.27       0.78 *      0           -0.03       0.58 *
   2 dB      42          -0.14       0.53 *      0           -0.09       0.62 *
   3 dB      42          -0.23       0.66 *      0           -0.08       0.54 *
   4 dB      42          -0.11       0.47        1           -0.05       0.41
   5 dB      42          -0.04       0.41        42          -0.05       0.41
   6 dB      42          -0.02       0.41        42          -0.10       0.34
   7 dB      42          -0.04       0.28        42          -0.01       0.22
   8 dB      42          +0.01       0.28        42          -0.05       0.28
   9 dB      42          -0.02       0.34        42          -0.03       0.34
   10 dB     42          -0.03       0.34        42          -0.02       0.28
   11 dB     42          -0.01       0.28        42          -0.03       0.34
   12 dB     42          -0.04       0.34        42          -0.03       0.22
   13 dB     42          -0.03       0.28        42          -0.01       0.28
   14 dB     42          -0.04       0.22        42          -0.04       0.28
   15 dB     42          -0.02       0.22        42          -0.04       0.28
   ========  ==========  ==========  ==========  ==========  ==========  ==========

.. table:: 8PSK, ``esn0_sweep_8psk`` and ``esn0_sweep_8psk_high_rate``

   ========  ==========  ==========  ==========  ==========  ==========  ==========
   Es/N0     Pass        Mean        p95         Pass        Mean        p95
             1/5         1/5         1/5         0.64        0.64        0.64
   ========  ==========  ==========  ==========  ==========  ==========  ==========
   0 dB      35          -0.14       0.71 *      0           +0.04       0.79 *
   1 dB      42          -0.25       0.66 *      0           -0.01       0.65 *
   2 dB      42          -0.24       0.72 *      0           -0.03       0.57 *
   3 dB      42          -0.25       0.91 *      0           -0.04       0.51 *
   4 dB      42          -0.20       0.68 *      0           -0.05       0.48
   5 dB      42          -0.23       0.88 *      0           +0.02       0.48
   6 dB      42          -0.18       0.49        0           +0.01       0.56 *
   7 dB      42          -0.18       0.54 *      31          -0.09       0.35
   8 dB      42          -0.13       0.53 *      42          -0.19       0.42
   9 dB      42          -0.09       0.41        42          -0.13       0.41
   10 dB     42          -0.01       0.29        42          -0.14       0.42
   11 dB     42          -0.05       0.29        42          -0.09       0.29
   12 dB     42          -0.06       0.30        42          -0.04       0.30
   13 dB     42          -0.05       0.27        42          -0.08       0.42
   14 dB     42          -0.04       0.22        42          -0.05       0.41
   15 dB     42          -0.06       0.35        42          -0.08       0.42
   ========  ==========  ==========  ==========  ==========  ==========  ==========

.. table:: 16APSK, ``esn0_sweep_16apsk`` and ``esn0_sweep_16apsk_high_rate``

   ========  ==========  ==========  ==========  ==========  ==========  ==========
   Es/N0     Pass        Mean        p95         Pass        Mean        p95
             1/5         1/5         1/5         0.48        0.48        0.48
   ========  ==========  ==========  ==========  ==========  ==========  ==========
   0 dB      0           -0.19       0.84 *      0           -0.09       1.09 *
   1 dB      0           -0.11       1.13 *      0           -0.04       1.15 *
   2 dB      4           -0.07       1.04 *      0           -0.22       1.36 *
   3 dB      38          -0.14       0.57 *      0           -0.02       0.77 *
   4 dB      42          -0.17       0.57 *      0           -0.14       0.75 *
   5 dB      42          -0.18       0.48        0           -0.05       0.86 *
   6 dB      42          -0.24       0.71 *      0           -0.14       0.58 *
   7 dB      42          -0.14       0.74 *      10          +0.01       0.67 *
   8 dB      42          -0.12       0.48        42          -0.15       0.48
   9 dB      42          -0.19       0.60 *      42          -0.17       0.52 *
   10 dB     42          -0.13       0.47        42          -0.08       0.47
   11 dB     42          -0.14       0.53 *      42          -0.15       0.41
   12 dB     42          -0.09       0.30        42          -0.22       0.59 *
   13 dB     42          -0.10       0.30        42          -0.11       0.47
   14 dB     42          -0.14       0.52 *      42          -0.07       0.33
   15 dB     42          -0.08       0.35        42          -0.08       0.35
   ========  ==========  ==========  ==========  ==========  ==========  ==========

Two kinds of miss show. Where every burst fails CRC, the combined estimate keeps the mean
within -0.22 and +0.04 dB, and the 95th percentile misses at 0 to 3 dB for QPSK (0.54 to
0.88 dB), at 0 to 3 dB and 6 dB for 8PSK (0.51 to 0.79 dB), and for 16APSK at 0 to 2 dB at
rate 1/5 and 0 to 6 dB at rate 0.48 (0.58 to 1.36 dB). Below 3 dB (QPSK), 5 dB (8PSK) and
9 dB (16APSK) 1.96 times the Cramér-Rao bound of a burst's symbols already exceeds 0.5 dB
(see the demapper page), so only QPSK at 3 dB and 8PSK at 6 dB miss where the bound allows
the target.

Where every burst converges, the decoder-aided estimate keeps the mean within -0.32 and
+0.01 dB, and the 95th percentile misses for QPSK from 0 to 3 dB at rate 1/5 (0.53 to
1.09 dB), for 8PSK from 1 to 5 dB and at 7 and 8 dB at rate 1/5 (0.53 to 0.91 dB), and for
16APSK at 3, 4, 6, 7, 9, 11 and 14 dB at rate 1/5 and at 9 and 12 dB at rate 0.48 (0.52 to
0.74 dB). Every symbol of such a burst is known once it has decoded, and for a data-aided
estimate over its 1,128 symbols 1.96 times the Cramér-Rao bound is 0.43 dB at 0 dB, 0.35 dB at
3 dB and at most 0.30 dB from 6 dB. These misses therefore come from the receiver's own error
on the tracked symbols, not from the bound. A point at which only some bursts converge (8PSK
at 0 dB and 16APSK at 2 and 3 dB at rate 1/5, 8PSK and 16APSK at 7 dB at the high rate) is
counted above with the kind that most of its bursts belong to.

On the design at commit 22ed545, before the phase smoother and the refit, converged bursts
read lower (means down to -0.57 dB) and missed the 95th percentile at more points, up to
1.59 dB. On the design at commit d2e9b6a, before the combined estimate, the 95th percentile
was 0.59 to 1.78 dB at every point where every burst failed CRC.

Implementation loss
-------------------

``make loss`` measures the implementation loss outside CI with ``scripts/loss.py``, on the
bursts and conditions given in :doc:`specification` (Implementation loss conditions). Each
point of a curve is played in shards of 252 packets, 42 slots on each of six carriers, and
each shard is one model case and one simulation. A shard's seed is derived from the curve, the
Es/N0 and the shard number, so a rerun draws the same bursts, and the model and the RTL decode
the same bursts wherever their points coincide. ``--jobs`` simulations and ``--model-jobs``
model processes run side by side. Each shard's case definition, model log and simulation log
are kept under ``build/loss/rtl``, and every shard is run again on a rerun.

The testbench counts every burst report other than CRC pass (CRC fail or no-detect) as a
packet error and compares every passing payload bit for bit. A shard whose log lacks
``TEST PASSED`` or the statistics line, holds another number of burst reports than bursts
sent, or holds any other status stops the run with an error. The floating-point chain builds
the same case with the model, so it reads exactly the quantized samples that the testbench
plays, and counts a burst as an error when py3gpp's CRC check fails or the payload differs.
Note that py3gpp's default layered decoder (version 0.6.0) uses the unscaled min-sum check
update and always runs its 10 iterations.

A point gets at most 2,016 packets (eight shards), and no further shard is started once the
point has 100 errors, which only happens well above 1%. Each point's packet error rate is
given with its 95% Clopper-Pearson interval. The 1% point is interpolated linearly in the
logarithm of the packet error rate between the first two neighbouring points that bracket
1% (a point without errors is taken as half an error). Its interval runs from the crossing of
the curve of lower interval bounds to the crossing of the curve of upper bounds, and the
loss interval from the RTL interval's ends less the model interval's opposite ends. A binomial
simulation of this rule (``dv/model/tests/test_loss.py``) shows that the interval covers the
true point in more than 95% of draws, and with 2,016 packets a point and steps of 0.2 dB its
half width is about 0.07 dB where the curve falls three decades a dB and 0.1 dB where it falls
two. This is why a point gets 2,016 packets, about 20 errors at 1%. The run fails when a 1%
point or its interval is not bracketed by the points run, or when the RTL's loss exceeds
0.4 dB.

``--variants`` adds model chains that each carry one impairment of the instance, to attribute
a loss: ``pilot_phase`` rotates the symbols by the phase interpolated linearly between the UW
and pilot block estimates, as tracking does, ``nms`` decodes with py3gpp's normalized min-sum
(factor 0.75), ``fixed`` quantizes the LLRs to six bits at four units a natural-log unit and
decodes with the engine's fixed-point model (``dv/unit/ldpc/ldpc_model.py``, layers in row
order), and ``pilot_fixed`` combines the first and the last. ``--no-rtl`` runs the model
chains alone, and ``--qpsk-rtl``, ``--qpsk-model``, ``--apsk-rtl`` and ``--apsk-model`` set
the points. ``--time-limit`` stops starting shards after the given minutes, so that a run on a
busy machine ends with fewer packets a point rather than late.

One simulation process takes about 0.75 s of CPU time a QPSK packet and 0.34 s a 16APSK packet
(4,400 cycles a second), plus about 12 s a shard for reset and setup, and the floating-point
chain about 0.3 s a packet. The full plan (four RTL and up to four model points a curve, 2,016
packets each, ``--jobs 4 --model-jobs 2``) is therefore estimated at about 40 minutes on an idle 8-core
machine.

Implementation loss results
---------------------------

The run below was made on the design at commit c6c08a5, with the phase smoother in tracking,
with ``LOSS_ARGS="--jobs 6 --model-jobs 2 --qpsk-rtl 2.0 2.2 2.4 2.6 --qpsk-model 2.2 2.4 2.6
2.8 --apsk-rtl 11.6 11.8 12.0 --apsk-model 11.2 11.4 11.6"``, on six cores of an eight-core
machine shared with other builds. Every point reached 2,016 packets except those stopped at
100 errors (the model at 11.2 dB and 2.2 dB and the RTL at 2.0 dB). The run took 68 minutes,
at 1.66 s a packet for the RTL and 0.63 s for the model in one process, and passed. The model
chain draws the same bursts as in the earlier run below, so its points agree with it.

.. list-table::
   :header-rows: 1
   :widths: 22 14 18 18 28

   * - Curve and chain
     - Es/N0
     - Failed packets
     - PER
     - 95% interval
   * - QPSK 1/2, model
     - 2.2, 2.4, 2.6, 2.8 dB
     - 128 of 1,008, 52, 18, 1
     - 12.70%, 2.58%, 0.89%, 0.05%
     - 10.70 to 14.91%, 1.93 to 3.37%, 0.53 to 1.41%, 0 to 0.28%
   * - QPSK 1/2, RTL
     - 2.0, 2.2, 2.4, 2.6 dB
     - 101 of 1,512, 55, 15, 8
     - 6.68%, 2.73%, 0.74%, 0.40%
     - 5.47 to 8.06%, 2.06 to 3.54%, 0.42 to 1.22%, 0.17 to 0.78%
   * - 16APSK 3/4, model
     - 11.2, 11.4, 11.6 dB
     - 107 of 1,764, 27, 3
     - 6.07%, 1.34%, 0.15%
     - 5.00 to 7.28%, 0.88 to 1.94%, 0.03 to 0.43%
   * - 16APSK 3/4, RTL
     - 11.6, 11.8, 12.0 dB
     - 54, 20, 10
     - 2.68%, 0.99%, 0.50%
     - 2.02 to 3.48%, 0.61 to 1.53%, 0.24 to 0.91%

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Curve
     - Model 1% point (95% interval)
     - RTL 1% point (95% interval)
     - Loss (95% interval), target 0.4 dB
   * - QPSK 1/2
     - 2.58 dB (2.50 to 2.64 dB)
     - 2.35 dB (2.29 to 2.49 dB)
     - -0.22 dB (-0.35 to -0.01 dB), met
   * - 16APSK 3/4
     - 11.43 dB (11.39 to 11.49 dB)
     - 11.80 dB (11.72 to 11.96 dB)
     - 0.37 dB (0.23 to 0.58 dB), met

Both losses meet the target. The 16APSK interval still reaches 0.58 dB, so the run does not
exclude a loss above 0.4 dB. The QPSK loss is negative because the engine's normalized
min-sum decoder is stronger than py3gpp's unscaled one (see :doc:`known_issues`, Reference
decoder of the loss comparison).

Before the phase smoother
~~~~~~~~~~~~~~~~~~~~~~~~~

The run below was made on the design with the pilot phase tracker and the segment refinement
in tracking (commit b7a4e1f, before the Farrow coefficients were refitted), with
``LOSS_ARGS="--jobs 4 --model-jobs 1 --qpsk-model 2.4 2.6 2.8 3.0 --apsk-model 11.2 11.4 11.6
--qpsk-rtl 2.6 2.8 3.0 3.2 --apsk-rtl 11.8 12.0 12.2 12.4 --time-limit 95"``. Model shards of
the earlier run below were reused, and every point reached 2,016 packets (1,764 for the model
at 11.2 dB). The run took 61 minutes, at 0.84 s a packet for the RTL and 0.46 s for the model
in one process, and ended with an error because the 16APSK target was missed.

.. list-table::
   :header-rows: 1
   :widths: 22 14 18 18 28

   * - Curve and chain
     - Es/N0
     - Failed packets
     - PER
     - 95% interval
   * - QPSK 1/2, model
     - 2.4, 2.6, 2.8, 3.0 dB
     - 52, 18, 1, 0
     - 2.58%, 0.89%, 0.05%, 0
     - 1.93 to 3.37%, 0.53 to 1.41%, 0 to 0.28%, 0 to 0.18%
   * - QPSK 1/2, RTL
     - 2.6, 2.8, 3.0, 3.2 dB
     - 39, 30, 7, 4
     - 1.93%, 1.49%, 0.35%, 0.20%
     - 1.38 to 2.64%, 1.01 to 2.12%, 0.14 to 0.71%, 0.05 to 0.51%
   * - 16APSK 3/4, model
     - 11.2, 11.4, 11.6 dB
     - 107, 27, 3
     - 6.07%, 1.34%, 0.15%
     - 5.00 to 7.28%, 0.88 to 1.94%, 0.03 to 0.43%
   * - 16APSK 3/4, RTL
     - 11.8, 12.0, 12.2, 12.4 dB
     - 58, 29, 15, 6
     - 2.88%, 1.44%, 0.74%, 0.30%
     - 2.19 to 3.70%, 0.97 to 2.06%, 0.42 to 1.22%, 0.11 to 0.65%

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Curve
     - Model 1% point (95% interval)
     - RTL 1% point (95% interval)
     - Loss (95% interval), target 0.4 dB
   * - QPSK 1/2
     - 2.58 dB (2.50 to 2.64 dB)
     - 2.85 dB (2.80 to 2.94 dB)
     - 0.28 dB (0.16 to 0.44 dB), met
   * - 16APSK 3/4
     - 11.43 dB (11.39 to 11.49 dB)
     - 12.11 dB (11.99 to 12.26 dB)
     - 0.68 dB (0.50 to 0.88 dB), missed

Before the pilot phase tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below come from ``make loss`` with ``LOSS_ARGS="--jobs 4 --model-jobs 2
--qpsk-model 2.4 2.6 2.8 3.0 --apsk-model 11.2 11.4 11.6 --qpsk-rtl 3.0 3.2 3.4 3.6 --apsk-rtl
12.2 12.4 12.6 12.8 --time-limit 68 --simulator build/loss/obj/sim"``, with the testbench
built just before by the script's own Verilator command, on the design before the pilot phase
change in tracking. The machine was shared, with a load of about 20 on 8 cores, so a simulation took 3.6
to 4.1 s a QPSK packet and 1.7 to 2.4 s a 16APSK packet. The time limit therefore left 756
packets at most points instead of 2,016, and about 7 errors at 1%, so the upper ends of the RTL
intervals are not bounded by the points run.

.. list-table::
   :header-rows: 1
   :widths: 22 14 18 18 28

   * - Curve and chain
     - Es/N0
     - Failed packets
     - PER
     - 95% interval
   * - QPSK 1/2, model
     - 2.4 dB
     - 13 of 756
     - 1.72%
     - 0.92% to 2.92%
   * - QPSK 1/2, model
     - 2.6 dB
     - 10 of 756
     - 1.32%
     - 0.64% to 2.42%
   * - QPSK 1/2, model
     - 2.8 dB
     - 1 of 756
     - 0.13%
     - 0.00% to 0.73%
   * - QPSK 1/2, model
     - 3.0 dB
     - 0 of 756
     - 0
     - 0 to 0.49%
   * - QPSK 1/2, RTL
     - 3.0 dB
     - 25 of 756
     - 3.31%
     - 2.15% to 4.84%
   * - QPSK 1/2, RTL
     - 3.2 dB
     - 14 of 756
     - 1.85%
     - 1.02% to 3.09%
   * - QPSK 1/2, RTL
     - 3.4 dB
     - 5 of 756
     - 0.66%
     - 0.22% to 1.54%
   * - QPSK 1/2, RTL
     - 3.6 dB
     - 4 of 756
     - 0.53%
     - 0.14% to 1.35%
   * - 16APSK 3/4, model
     - 11.2 dB
     - 76 of 1,008
     - 7.54%
     - 5.99% to 9.35%
   * - 16APSK 3/4, model
     - 11.4 dB
     - 15 of 1,008
     - 1.49%
     - 0.84% to 2.44%
   * - 16APSK 3/4, model
     - 11.6 dB
     - 1 of 1,008
     - 0.10%
     - 0.00% to 0.55%
   * - 16APSK 3/4, RTL
     - 12.2 dB
     - 20 of 1,008
     - 1.98%
     - 1.22% to 3.05%
   * - 16APSK 3/4, RTL
     - 12.4 dB
     - 7 of 1,008
     - 0.69%
     - 0.28% to 1.43%
   * - 16APSK 3/4, RTL
     - 12.6 dB
     - 3 of 756
     - 0.40%
     - 0.08% to 1.16%
   * - 16APSK 3/4, RTL
     - 12.8 dB
     - 3 of 756
     - 0.40%
     - 0.08% to 1.16%

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Curve
     - Model 1% point (95% interval)
     - RTL 1% point (95% interval)
     - Loss (95% interval), target 0.4 dB
   * - QPSK 1/2
     - 2.62 dB (below 2.4 to 2.75 dB)
     - 3.32 dB (3.20 dB to above 3.6 dB)
     - 0.70 dB (0.45 dB and up), missed
   * - 16APSK 3/4
     - 11.43 dB (11.38 to 11.52 dB)
     - 12.33 dB (12.23 dB to above 12.8 dB)
     - 0.90 dB (0.71 dB and up), missed

An interval end written as below or above a point is not bounded by the points run, because
the curve of interval bounds does not cross 1% there. ``make loss`` therefore ends with an
error both for those open ends and for the missed target. At 11.8 and 12.0 dB an earlier run of
one shard each gave 16 and 11 RTL failures in 252 packets.

The loss was attributed with the model chains of ``--variants`` on the same bursts as the RTL
(``--no-rtl --model-jobs 1``, 252 or 504 packets a point, seeds as above). The first table
counts the failures of each chain in the first shard of one point a curve.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Chain
     - QPSK 1/2 at 3.2 dB
     - 16APSK 3/4 at 12.0 dB
   * - RTL
     - 2 of 252
     - 11 of 252
   * - ``ideal`` (the model)
     - 0
     - 0
   * - ``pilot_phase``
     - 9
     - 13
   * - ``nms``
     - 0
     - 0
   * - ``fixed``
     - 0
     - 0
   * - ``pilot_fixed``
     - 1
     - 9

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Chain, 1% point
     - QPSK 1/2
     - 16APSK 3/4
   * - ``ideal`` (the model)
     - 2.62 dB
     - 11.43 dB
   * - ``fixed`` (true phase, 6-bit LLRs, engine decoder)
     - below 2.4 dB (0 of 504 at 2.4, 2.6 and 2.8 dB)
     - 11.25 dB (12 of 504 at 11.2 dB, 0 of 504 at 11.4 dB)
   * - ``pilot_fixed`` (as ``fixed`` with the pilot phase)
     - 3.13 dB (12, 3, 2 and 4 of 504 at 3.0 to 3.6 dB)
     - 12.31 dB (9, 3, 1 and 1 of 504 at 12.2 to 12.8 dB)
   * - RTL
     - 3.32 dB
     - 12.33 dB

The pilot phase interpolation explains most of the loss. With it, the chain that otherwise
follows the engine reaches 1% within 0.2 dB (QPSK) and 0.02 dB (16APSK) of the RTL, and it
fails mostly the same bursts. In the shards that both ran, 31 of its 34 failed bursts also
failed in the RTL, which failed 49. Against the same decoder with the true phase, the pilot
phase costs about 1.06 dB for 16APSK and more than 0.7 dB for QPSK. The engine's decoder with
6-bit LLRs is better than the reference, by 0.18 dB for 16APSK and by more than 0.2 dB for
QPSK, because py3gpp's default decoder uses the unscaled min-sum update. That gain hides part
of the tracking loss, and a reference with a better decoder would show a larger loss. The
QPSK gap that the emulated chain leaves (about 0.2 dB) is not attributed. Every RTL packet error
of the run was a CRC failure after 10 iterations, none a missed detection, and the failed
bursts are spread over the frequency and timing draws like all bursts, so neither draw explains
that gap.

Synthesis
---------

``make synth`` runs ``scripts/synth.sh``, which takes a module and a file list (``pbd_top`` and
``rtl/top/top.f`` by default). It runs the flow's synthesis with ``syn/asap7/config.mk`` in
``build/synth/<module>``, times the data pins of the netlist at the slow corner with OpenSTA
(``syn/asap7/sta_synth.tcl``) and prints a summary with ``scripts/synth_report.py``. The
summary gives the cells, macros and area of each instance of the module, with the named cells
of units flattened into the top level listed beside them, then WNS and TNS, the 20 worst
paths, and the failing endpoints grouped by the unit at their end with the most common pair
of start and end registers. Path ends in the module's own registers are grouped as
``(top)`` and ports as ``(port)``.

The summary fails, and ``make synth`` with it, when a report or the netlist is missing or
empty, when a line of the statistics, slack or path reports cannot be read, when a module has
no area or the units do not add up to the design's totals, when a port other than ``i_clk``
lacks a minimum or a maximum delay in the constraints as the timer applied them, and when the
failing endpoints do not add up to the timer's WNS and TNS.

Layout
------

The design is laid out unit by unit from one flow configuration (``syn/asap7/config.mk``) and
one SDC (``syn/asap7/constraint.sdc``), because the whole design has far more cells than the
flow can route on a machine of this size. ``make pnr UNIT=<module>`` runs the stock OpenROAD
flow on ASAP7 for one module of ``rtl/top/top.f`` through synthesis, floorplan, placement,
clock tree synthesis, routing and the flow's final report, and then the gate-level check
below. ``FLOW_HOME`` must point to the flow. The stages run one at a time in
``build/pnr/<module>``, each with its own log (``flow_<stage>.log``), and the script prints
when each one starts and how long it took. A stage that fails stops the run.

Every run starts from an empty build folder. On a shared machine a run may have to be stopped,
for example when memory runs short. ``RESUME=1 scripts/pnr.sh <module>`` then keeps the stages
that the stopped run finished and starts again at the first unfinished one. Use it only with
the same sources and settings, because the flow does not rerun a finished stage when a
setting changes.

The unit is timed at both corners of the configuration, setup at WC and hold at BC, and the
flow repairs both. The macros of the RAM wrappers are placed by the flow's macro placer with a
halo of 2 um. The floorplan comes from the first two settings below, and you can give each
of them on the command line or in the environment.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Setting
     - Default
     - Use
   * - ``CORE_UTILIZATION``
     - 40
     - Cell and macro area as a percentage of the core. Lower it for a unit with macros,
       whose halos and channels take room that the percentage does not count.
   * - ``PLACE_DENSITY``
     - 0.60
     - Target density of global placement. It must stay above the utilization.
   * - ``NUM_CORES``
     - 1
     - Threads of the flow's tools.

After the final report, ``syn/asap7/pnr_report.tcl`` runs inside the flow on the routed
design with its extracted parasitics. It counts the standard cells and macros and writes the
worst slack and TNS of setup at WC and of hold at BC, with the worst path of each.
``scripts/pnr_report.py`` then prints the figures below. A missing report, a missing figure or
a line it cannot parse fails the run.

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
     - OpenROAD's ``design_is_routed`` on the routed design. The route stage also stops on an
       unrouted net
   * - Setup WNS and TNS at WC, hold WNS and TNS at BC
     - OpenSTA on the routed design with the flow's parasitics, one corner each
   * - DRC violations
     - The detailed router's last violation count in ``5_2_route.log``
   * - Antenna violations
     - The nets that the flow's last antenna check in ``5_2_route.log`` reports

The layout target is every net routed, no DRC violation and no negative setup or hold slack.
``make pnr`` fails when a unit misses it, after printing every figure.

Gate-level check
----------------

``make gates UNIT=<module>`` checks the routed netlist of the last ``make pnr`` of that unit
(``results/asap7/<module>/base/6_final.v``), and ``make pnr`` runs it as its last step. It
uses the ASAP7 cell models of the PDK in the flow, whose flops are user-defined primitives
that start at X, and the project's macro models in ``syn/asap7/models``. It has two parts.

The reset check runs in Icarus. ``scripts/gates.py`` writes a small testbench for the
netlist's ports into the build folder. It drives every input low, holds ``i_rst_n`` low for 8
cycles, releases it and then checks every output at each of the next 64 cycles. An output
with an X or Z bit is an error. Data outputs are left out, because their registers are not
reset and each one is qualified by a valid output. Every other output must be known, so no
control state may rely on an initial value.

The unit tests run in Verilator. Icarus 13 cannot compile the unit testbenches (it rejects
``sort() with`` and unpacked structs), so the named tests of the unit's own testbench run on
the netlist in Verilator with the PDK's combinational cell models. The one flop that the flow
maps to (``DFFHQx4_ASAP7_75t_R``) is simulated there from its Liberty function by
``dv/gates/DFFHQx4_ASAP7_75t_R.sv``, because with the PDK's flop model the ingest netlist failed
tests that it passes with the Liberty function (see :doc:`known_issues`). A netlist with any
other sequential cell does not build. The flops start from Verilator's random initial values,
not from X. A wrapper in ``dv/gates`` gives the
netlist the unit's own ports where the netlist packs an unpacked array port into a vector.
The checks bound into the RTL (``dv/formal/checkers.txt``) are not part of this build,
because they look inside the unit.

.. list-table:: Units with gate-level settings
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

A unit gets its row in ``UNITS`` in ``scripts/gates.py``. ``make gates`` fails for a unit
without one. ``scripts/gates.py --design <module> --netlist <file>`` checks another netlist of
the unit, such as the synthesized one.

Layout results
--------------

``pbd_decsched`` was laid out with ``NUM_CORES=3 scripts/pnr.sh pbd_decsched`` (the layout half
of ``make pnr``) at the default floorplan settings, on the RTL of commit afd7197, on a shared
8-core machine whose load average rose from about 5 at the start to between 21 and 29. It meets
the layout target. Runs on that machine are stopped when its available memory falls below
3 GB, and this one was stopped twice for memory that other runs held, once in the detailed
router's pin access and once as it started again. It was resumed each time with
``RESUME=1``, so every stage before detailed routing ran once. The stages took 30 minutes up to
the end of global route and 57 minutes from the last resume to the summary, about 88 minutes
in all without the stopped attempts. Wall times are those that ``scripts/pnr.sh`` printed, or the
flow's own for the steps of the route stage, and peak memory is the largest of any step of the
stage as the flow's logs give it.

.. list-table:: ``pbd_decsched`` by stage, three cores
   :header-rows: 1
   :widths: 18 14 12 56

   * - Stage
     - Wall time
     - Peak memory
     - Result
   * - Synthesis
     - 96 s
     - 318 MB
     - 13,150 cells, 1,731 um^2
   * - Floorplan
     - 99 s
     - 367 MB
     - Core of 4,312 um^2 at 40% utilization, no macros
   * - Placement
     - 377 s
     - 642 MB
     - 1,721 um^2 after resizing
   * - Clock tree
     - 164 s
     - 450 MB
     - No setup violation. 996 hold buffers for 1,445 endpoints with hold violations at BC
   * - Global route
     - 17 minutes
     - 672 MB
     - 1,856 um^2 (43%). Setup slack +268.5 ps at WC, hold slack +15.5 ps at BC, no antenna
       violation
   * - Detailed route
     - 55 minutes
     - 4,893 MB
     - Pin access in 10 minutes. 2,909, 204, 108 and 0 violations after the four iterations.
       Every net routed
   * - Final report
     - 135 s
     - 730 MB
     - Fill and the summary below

.. list-table:: ``pbd_decsched`` routed, from ``scripts/pnr_report.py``
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Area and utilization
     - 1,856 um^2, 43%
   * - Cells and macros
     - 13,854 cells, no macros
   * - Every net routed
     - Yes
   * - Setup at WC
     - Worst slack +283.0 ps (``i_job_valid`` into a queue slot), TNS 0
   * - Hold at BC
     - Worst slack +14.3 ps (between two scheduler node registers), TNS 0
   * - DRC violations
     - 0
   * - Antenna violations
     - 0

Most hold buffers sit on paths from the input ports (such as ``i_job_valid``), because the
minimum input delay of 20 ps is taken from the ideal clock edge while the flops see the clock
tree's insertion delay. The worst setup path after global route runs from ``i_job_valid``
through nine of them into a queue slot. The outputs that failed in the earlier layout on the
reset gate (``o_job_ready`` and both ``o_engine_job_valid`` bits) have +626 ps of setup slack at
WC after global route, and the worst path from ``i_rst_n`` +344 ps, from OpenSTA run by hand on
the global route database.

``make gates UNIT=pbd_decsched`` passed on the routed netlist (``6_final.v``, 1,822 flops) in
124 s: the reset check with all 5 checked outputs known in the 64 cycles after reset, and the
``reset`` and ``random`` tests. On a copy of the generated testbench that never asserts reset,
every one of the 5 outputs was unknown. Before the layout finished, ``scripts/gates.py
--netlist`` had also passed on the netlist written from the global route database, both with the
project's flop model and, before that model was added, with the PDK's.

``pbd_ingest`` has not been laid out. Its synthesized netlist (``NUM_CORES=2 scripts/synth.sh
pbd_ingest rtl/top/top.f``, 29,542 cells) passed ``scripts/gates.py --design pbd_ingest
--netlist`` in 131 s: the reset check with all 11 checked outputs known, and the ``reset``,
``rate_change`` and ``mismatch`` tests. On a copy of the testbench that never asserts reset, 6
of the 11 outputs were unknown. The other 5 (``o_stream_time``, ``o_time_valid``,
``o_frame_reference``, ``o_frame_mismatch`` and ``o_debug_carrier``) are also cleared while
``i_enable`` is low, as it is throughout the check. :doc:`known_issues` gives the timing of
the unit and the units too large for this machine.

``pbd_pool`` and ``pbd_timeplan`` were taken through synthesis and floorplan only, because both
are too large to route on this machine (see :doc:`known_issues`). The flow's ``synth`` and
``floorplan`` targets were run by hand in ``build/pnr/<module>`` with the variables that
``scripts/pnr.sh`` passes, one core each, on the RTL of commit 16d8b5a. The load average of the
shared machine read 14 to 22 during the runs. Both units took the default floorplan settings
(40% utilization, aspect ratio 1). The flow flattens modules under 40,000 NAND2 equivalents, as
``syn/asap7/config.mk`` sets, while the synthesis table of :doc:`known_issues` flattens
under 20,000. Wall times are those of the make targets, and
peak memory is the largest of any step of the stage as the flow's logs give it. The setup
slack comes from the floorplan's own report at WC with ideal clocks, after the flow's
floorplan repair.

.. list-table:: Synthesis and floorplan of ``pbd_pool`` and ``pbd_timeplan``, one core
   :header-rows: 1
   :widths: 22 13 12 53

   * - Stage
     - Wall time
     - Peak memory
     - Result
   * - ``pbd_pool`` synthesis
     - 439 s
     - 618 MB
     - 139,648 cells (21,513 flops) and 12 ``fakeram7_2048x39`` macros, 58,517 um^2 of which
       the macros take 40,246 um^2
   * - ``pbd_pool`` floorplan
     - 671 s
     - 967 MB
     - Die of 386 um square. The macro placer took 406 s and put all 12 macros against the
       die edges with their 2 um halos, five along the lower left, two at the upper left, two
       at the lower right and three at the upper right, which leaves the middle to the
       cells. Worst setup slack +125.7 ps, from ``i_debug_context`` into ``o_debug_pages``
   * - ``pbd_timeplan`` synthesis
     - 269 s
     - 462 MB
     - 73,619 cells (14,104 flops), 10,758 um^2, no macros
   * - ``pbd_timeplan`` floorplan
     - 188 s
     - 641 MB
     - Die of 166 um square. Worst setup slack -68.7 ps and TNS -184.6 ps on six endpoints
       of ``u_fetch``, the worst from ``i_report_size_log2`` into the report credit register

Make targets
------------

``make check`` runs the targets below and is what continuous integration runs. It starts
``lint``, ``elab`` and ``formal`` in the background, runs the tests with coverage, reports the
coverage, runs the mutants and then waits for the background targets. It prints the time at
which each part finished. ``make long``, ``make loss``, ``make synth``, ``make pnr`` and
``make gates`` are kept out of it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it runs
   * - ``lint``
     - Verilator ``-Wall`` and slang on ``pbd_top``, waivers in ``rtl/lint/waivers.vlt``.
   * - ``elab``
     - Yosys reads the whole design and rejects latches, loops, undriven and multiply driven
       nets (in the background during the check).
   * - ``test``
     - Every testbench under ``dv`` with its ``tests`` file. With ``COVERAGE=1`` the
       testbenches are built with line and user coverage and every simulation writes its own
       coverage file. ``make check`` runs the tests once this way.
   * - ``coverage``
     - ``make test`` with coverage, then ``scripts/coverage.sh``, which merges the files with
       ``verilator_coverage``, reports lines and branches over ``rtl/`` with ``lcov`` and lists
       every cover point hit or missed. ``make coverage-report`` reports the files of the last
       coverage run without running the tests again.
   * - ``formal``
     - Every ``.sby`` file under ``dv/formal`` with all its tasks, each with a time limit of
       900 s (``FORMAL_TIMEOUT``). ``make check`` runs one proof at a time (``FORMAL_JOBS``).
       A proof that fails, times out or ends undecided fails the target. A new proof joins
       the target by being placed in a folder of ``dv/formal``.
   * - ``mutants``
     - The mutant table, as described under Mutants below.

Check time
----------

``.ci/run`` is meant to finish within 75 minutes on a 2-core machine with 24 GB, because a
continuous integration run that takes longer than 120 minutes does not land. On two cores
every part of ``make check`` competes for the same cores, so the wall-clock time is about half
the CPU time of the whole check, plus the end of the run where fewer jobs than cores are left.
Most of the CPU time goes to Verilator's builds (one for each of the 20 testbenches), to the
top-level tests and, when their records do not match, to the mutants.

On a clean clone of commit db98c08 pinned to two cores (``taskset -c 0,1``) with an empty HOME,
``.ci/run`` took 44 minutes 38 seconds and 87 CPU-minutes, and ``make check`` 2,653 s of it.
The top-level build took 633 s of wall-clock time with two compile jobs, and the 44 top-level
tests about 1,700 s of CPU time.

``.ci/run`` took 28 minutes 54 seconds on a clean clone of commit 22ed545 on eight cores with an
empty HOME, as continuous integration runs it, while a ``make long`` run shared the machine, and
used 116 CPU-minutes. ``make check`` took 1,704 s of it: lint and elaboration clean, 277
simulation tests passed with 2 known failures, coverage and all six proofs passed, and the 34
mutant rows gave 27 killed and 5 proved equivalent from their committed records and 2 waived.
On two cores (``taskset -c 0,1``, otherwise the same) ``.ci/run`` took 54 minutes 41 seconds on a
clean clone of commit e0e56f5, which differs from 22ed545 only in documents, with ``make check``
at 3,249 s, 104 CPU-minutes and the same results.

The latest run was made on a clean clone of commit fd47514 on eight cores, with an empty HOME,
while a whole-design synthesis ran on the same machine. ``.ci/run`` took 14 minutes 41
seconds and ``make check`` 860 s of it: lint and elaboration clean, 315 simulation tests
passed with 8 known failures, line coverage 99.0%, branch coverage 97.7% and all 36 cover
properties hit, all six proofs passed, and the 34 mutant rows gave 27 killed and 5 proved
equivalent from their committed records and 2 waived.

The run before it was made on a clean clone of commit 3104f69, pinned to two cores with an empty
HOME while ``make loss`` used the other six. ``.ci/run`` took 54 minutes 2 seconds and
``make check`` 3,202 s of it: lint and elaboration clean, 301 simulation tests passed with 8
known failures, line coverage 99.1%, branch coverage 97.7% and all 36 cover properties hit,
all six proofs passed, and the 34 mutant rows gave 27 killed and 5 proved equivalent from their
committed records and 2 waived.

The figures below are CPU seconds (user and system) measured on a shared 8-core machine.
The wall-clock times of the same runs were 5 to 17 times longer because of other jobs on the
machine, so they are not given.

.. list-table::
   :header-rows: 1
   :widths: 44 24 32

   * - Part
     - CPU time
     - Measured with
   * - Verilator lint and slang on ``pbd_top``
     - 16 s
     - ``make lint``
   * - Yosys elaboration of ``pbd_top``
     - more than 196 s, not completed
     - ``make elab``
   * - Model self-checks
     - 44 s
     - ``pytest`` in ``dv/model/tests``
   * - Top-level case preparation, self-checks included
     - 68 s (``top``), 44 s (``top_selftest``)
     - ``make test`` (``cpu:`` lines)
   * - Unit testbench build
     - 42 s (``unit_decsched``), 62 s (``unit_coarse``), both with coverage, and 99 s
       (``unit_debug`` without coverage)
     - ``make test``
   * - Unit testbench build in ``.ci/run``, with ``ccache`` and coverage
     - 40 s (``unit_coarse``), 63 s (``unit_csr``)
     - ``make test``
   * - Build of ``dv/top`` in ``.ci/run``, with ``ccache``, coverage and one compile job
     - 954 s
     - ``make test``
   * - Build of ``dv/top/selftest`` with coverage
     - 96 s, and 80 s with ``ccache``
     - ``make test``
   * - The ten tests of ``unit_debug``
     - at most 10 s (each rounded up to a second)
     - ``make test``
   * - One simulated mutant row (M01, a build and 13 tests)
     - 105 s
     - ``scripts/mutants.sh run M01``
   * - All 34 mutant rows taken from their records
     - 11 s
     - ``make mutants``

The elaboration run was ended by the machine's out-of-memory killer at 2.7 GB while other jobs
held most of the memory. The compile steps of ``unit_debug`` take 95 s when timed one by one.
Of these, the simulator's runtime library takes 18 s and the two precompiled headers 10 s.
With ``ccache`` the runtime library is compiled once for the whole check. The same compile
with ``OPT_FAST=-O0 OPT_GLOBAL=-O0`` takes 54 s, but its simulation runs about 7 times slower,
so the runner keeps Verilator's default.

A mutant row or equivalence proof taken from its record costs only the hashing of its files.
A row that has to run costs about one testbench build and the tests up to the killing one.

Properties shared by proofs and simulations
-------------------------------------------

Each proof property is written once in a property module (``dv/formal/<unit>/*_props.sv``)
that sees only the ports of its unit. Under ``FORMAL`` the macros of
``dv/formal/pbd_formal_defs.svh`` turn every property into an immediate assertion at the clock
edge, which is the form that SymbiYosys takes through ``read_slang``. Otherwise they become
concurrent assertions, and the assumptions about the neighbouring units become assertions
too. ``dv/formal/checkers.txt`` binds each property module to its unit in every testbench
that holds the unit, so the same properties run in every unit and top-level simulation. The
cover points of the test plan are bound the same way from ``dv/coverage``.

The older harnesses of the decoder scheduler and of rate recovery keep their properties inside
the harness, so they are not bound into the simulations. Related rules are checked there by
the units' own assertions (``a_release_owned`` and ``a_progress`` in ``pbd_decsched``,
``a_one_buffer_per_burst`` and ``a_grant_buffer_owned`` in ``pbd_raterec_owner``), which are
close to the proved properties but not written from the same text.

Formal proofs
-------------

The proofs run at reduced sizes set through the units' parameters and, where a unit's size is
a package constant, through assumptions that keep the inputs within the reduced range. Every
proof in ``make formal`` is unbounded. The figures below come from ``make formal`` on a shared
8-core machine.

.. list-table::
   :header-rows: 1
   :widths: 20 34 18 14 14

   * - Proof
     - Properties
     - Size
     - Engine
     - Result, time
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
     - pass, 20 s (18 s CPU)
   * - ``debug/pbd_debug_net``
     - Every gate sees a stop, continue or step exactly ``EVENT_LATENCY`` cycles after its
       source cycle at the network's input, which is one cycle after the source cycle at the
       instance because every source is registered first. A stop wins over a continue or step of the same cycle. The step reaches
       only the chosen gate and is a continue at every other gate. The causes and
       ``o_debug_event`` follow one cycle after the source cycle.
     - all 33 gates
     - abc pdr
     - pass, 10 s (2 s CPU)
   * - ``decsched/pbd_decsched``
     - A payload buffer is never given to a job while another owns it. A job appears at an
       engine only when one was queued, and only one engine gets a new job in a cycle. A job
       leaves within 5 cycles once a job is queued, a buffer is free and an engine is idle.
     - 4 queue slots, 2 payload buffers
     - abc pdr
     - pass, 83 s (18 s CPU)
   * - ``output/pbd_output_order``
     - A report leaves only for an accepted burst that has its verdict and no report yet, and
       the unit is never idle while such a burst waits. A payload leaves only for a payload
       buffer that holds a passed burst. Reports and payloads of two bursts of one carrier
       leave in acceptance order.
     - 3 contexts, 2 carriers, 2 payload buffers, report queue of 2
     - k-induction over 3 cycles, smtbmc yices
     - pass, 39 s (9 s CPU)
   * - ``pool/pbd_pool_freelist``
     - A page is never handed out while it is owned. The free count always equals the pages
       not held, and while any page is not held one is available or on its way back. Ownership
       is followed for one arbitrary page, which stands for every page.
     - 8 pages, 2 prefetched
     - k-induction over 3 cycles, smtbmc yices
     - pass, 12 s (3 s CPU)
   * - ``raterec/pbd_raterec_owner``
     - No burst holds two LLR buffers before decoding. A grant names a buffer in write owned by
       its burst, and an offered job names a queued buffer owned by its burst.
     - 4 buffers, 4 contexts
     - k-induction over 4 cycles, smtbmc yices
     - pass, 20 s (6 s CPU)

Each result gives the wall-clock time of one ``make formal`` run, with the proofs in parallel
on a machine shared with other jobs, and in parentheses the CPU time (user and system) of the
proof run alone with ``scripts/formal.sh NAME`` on one core. The six proofs take about one
CPU-minute in all.

Each proof's environment assumes reset in its first cycle and only the contract of the
neighbouring units, which the simulations check as assertions where the properties are bound.
The read gate assumes a master that holds its read address until it is taken and a link that
finishes only issued reads. The event network assumes that the step gate setting does not
change in the second and third cycles after a step command, because the network reads it in
the third cycle. Which properties are not proved at all is listed in :doc:`known_issues`.

The output order, free list and LLR buffer owner proofs use k-induction, because abc pdr did not
finish on them. Each harness asserts strengthening invariants beside the properties, and the
induction proves the invariants and the properties together, so nothing in them is assumed.
The invariants say where every tracked item is:

- Output order: every pending burst is in exactly one place (its carrier list, the assembly
  stage or the report queue), the carrier lists are well formed, every owed payload buffer has
  exactly one holder (a passed burst not yet retired, or the payload queue), and the two
  watched bursts of one carrier stay in acceptance order in those places.
- Free list: the followed page is either owned or free in exactly one place (fresh, stored,
  in the read pipeline or prefetched), and the free pages and the pages held add up to the
  pool without wrapping.
- LLR buffer owner: every queued buffer is in exactly one place on the way to the decoder
  (the job queue, the job being read or the job offered), every entry names its buffer's
  owner, and only the buffer in setup is in the setup state.

The base case of an induction covers only its few cycles from reset, so probe runs, made once
by hand on copies of the harnesses with an extra assertion that an event never happens, checked
that the events the properties are about are reached from reset. They failed at cycle 9 for the
report and the payload of the second burst of a carrier, at cycle 10 for a returned page handed
out again, and at cycle 27 for the first job offered to the decoder. Faults put by hand into
copies of the RTL made each proof fail: a report retired before its verdict, a carrier list
whose head is not reloaded when it empties and refills in one cycle, a page handed out from the
wrong prefetch slot, an LLR grant that ignores an abort, an extra network stage, a stop that no
longer cancels a continue, and a read gate that reports quiet with one read in flight.

Coverage
--------

Line and branch coverage is measured with Verilator's line coverage, which counts every
statement block and both arms of every branch, over the files in ``rtl/``. Exclusions are
listed, each with its reason, in ``dv/coverage/exclusions.vlt``. The target is 90% of lines
and of branches.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lines in ``rtl/``
     - 90%
     - 99.0% (6,588 of 6,653)
     - ``make coverage``
   * - Branches in ``rtl/``
     - 90%
     - 96.8% (20,112 of 20,781)
     - ``make coverage``

The figures come from the run of every testbench with coverage in one ``make check`` over 86
design files. A simulation that stops on a failed assertion writes no coverage file, so the
known failures add nothing. ``scripts/coverage.sh`` writes the per-file list to
``build/coverage/files.txt``. Apart from the simulator's own library, nothing is excluded.

The cover points of the test plan are cover properties bound to the units, and
``scripts/coverage.sh`` reads their counts from the merged coverage database.

The results below come from the same run, over the unit and top-level tests (36 cover
properties, 35 hit). The ``c_status_*`` properties cover every report status, more than the
plan's statuses 5 to 8.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Cover point of the test plan
     - Cover properties
     - Result
   * - Zc from 8 to 192
     - ``c_zc_8, c_zc_192``
     - hit
   * - repetition in rate matching, E larger than N
     - ``c_repetition``
     - hit
   * - both UW lengths 32 and 128
     - ``c_uw_32, c_uw_128``
     - hit
   * - every carrier
     - ``c_carrier_0 to c_carrier_7``
     - hit
   * - every modulation
     - ``c_qpsk, c_8psk, c_16apsk``
     - hit
   * - both engines busy
     - ``c_both_engines_busy``
     - hit
   * - 16 bursts in flight
     - ``c_16_in_flight``
     - hit
   * - page reuse
     - ``c_page_reuse``
     - hit
   * - payload buffers full, decode jobs waiting
     - ``c_jobs_wait_for_payload_buffer, c_payload_backpressure``
     - hit (``payload_hold``)
   * - reset with AXI and stream transfers in flight
     - ``c_reset_with_read, c_reset_with_write, c_reset_with_samples``
     - hit (``c_reset_with_read`` once, by ``reset_on_read``)
   * - access in the first cycle after reset
     - ``c_access_after_reset``
     - hit
   * - every report status (statuses 5 to 8 among them)
     - ``c_status_crc_pass to c_status_rate_ack``
     - hit
   * - descriptor read error
     - ``c_descriptor_read_error``
     - hit
   * - report write error
     - ``c_report_write_error``
     - hit


These cover points of the test plan have no cover property yet, so they are not measured:
a rate change with a burst in flight, shared samples written to two bursts, a page table
wrapping within a long burst, mixed rates with gaps down to two symbols, sequence numbers
skipping rejections, every invalid rule, both rings wrapping, fetching paused on a full report
ring, and reports discarded after disable.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the one-line faults, each with its old and new text and the
test that catches it. ``make mutants`` applies each active row to a copy of the sources in
``build/mutants`` and runs its testbench until the first failing test. It tries the test that
killed the row last time first, and the whole testbench only when that test passes. A row
proved equivalent is not simulated but proved again with ``scripts/mutants_equiv.sh``, with a
limit of 1,800 s (``EQUIV_TIMEOUT``). At most two survivors are waived, each with its reason in
``dv/mutants/waived``.

Every row's outcome is recorded together with the SHA-256 hashes of the files it depends on,
and ``make mutants`` takes a row from its record instead of running it while every hash still
matches. It prints for each row whether it was run (and which file changed) or taken from its
record. The records are committed.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Row
     - Record
     - Hashed files
   * - killed or survived
     - ``dv/mutants/records/<row>.record``
     - The table row without its ``killed_by`` column, the simulator's version string, and
       every file that the testbench's build and preparation read
       (``scripts/run_tests.sh --list-inputs <testbench>``). These are its file lists and the
       files they name, the bound proof properties, the testbench folder and, for a testbench
       with a ``prepare`` script, the model, every case script and the register description.
   * - proved equivalent
     - ``dv/mutants/equiv/<row>/proof.record``
     - The table row, the proof files, the mutated file and the design sources the proof reads.

``scripts/mutants.sh fingerprint <row>`` prints the hashes that a record must match, and
``MUTANT_RERUN=1`` runs every row again. A row whose line no longer holds its old text is an
error in ``make mutants``, never a skip. When lines have moved, run ``make mutants-repoint``.
It looks for each such row's old text within 300 lines of its recorded line
(``REPOINT_WINDOW``) and updates the line number when exactly one line matches. It reports
every row that it cannot follow, leaves that row's line unchanged and fails. A re-pointed row
no longer matches its record, so the next ``make mutants`` runs it and writes a new record.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Outcome
     - Rows
     - Rows by id
   * - killed by a test
     - 27
     - M01, M04 to M07, M09, M10, M13 to M15, M18, M20 to M27, M29 to M32, M34 to M37
   * - proved equivalent
     - 5
     - M03 (sby, abc pdr on a miter at 16 pages), M08 and M16 (eqy), M11 and M12 (sby on
       the mutated statement, see :doc:`known_issues`)
   * - waived
     - 2
     - M02, M28

M17 left the table because its line is gone: the register it mutated fed only an assertion and
now lives in the assertion section of ``pbd_track_dd``. M31 was drawn in its place with
``scripts/mutants.sh draw symdp 1`` from the same unit. M19 left the table for the same
reason when the Es/N0 converter ``pbd_demap_esn0`` was rewritten, and M36 was drawn in its place
with ``scripts/mutants.sh draw demap 1``. M33 left the table when the stop gate's drain
condition was rewritten for the hold of waiting symbol gates, and M37 was drawn in its place
with ``scripts/mutants.sh draw debug 1`` (killed by ``unit_debug:stopped``).

Reference model
---------------

The model is the package ``pbd_model`` in ``dv/model``. Its random numbers come from
``numpy.random.default_rng`` with the seed of the case, so the files are identical on every
run.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``code``
     - ``code_params`` (K', Kb, Zc, K, F, N, E, rows, validity), CRC24A attach and check
       with py3gpp, base graph 2 encoding with py3gpp's row encoder, bit selection and the
       Qm-row interleaver (also for 8PSK), rate recovery and the floating-point decoder
       ``decode_float``.
   * - ``modem``
     - QPSK, 8PSK and 16APSK maps, the default 16APSK ring ratios and labels, the max-log
       demapper, UW tables and burst assembly with pilot blocks.
   * - ``channel``
     - Root-raised cosine pulse (roll-off 0.25, 2 samples a symbol, 24 symbols each side),
       pulse shaping at any fractional position, frequency offset and phase, AWGN and
       12-bit quantization.
   * - ``plan``
     - ``TimePlan``, the descriptor checks in the order of :doc:`interface`, with rate
       schedules, sequence numbers and burst times. The decode capacity rule of
       :doc:`units/timeplan` is decided only when it does not depend on which bursts still hold
       a context. A burst counts as live for certain while the stream has not reached its
       window start, every other accepted burst may or may not be live, and a case whose
       outcome depends on the difference is refused.
   * - ``case``, ``randomplan``
     - Case builder and random plans. ``python -m pbd_model.build`` writes the files below.
   * - ``receiver``
     - An ideal receiver with known timing and frequency, used by the self-checks to decode
       every generated burst from the quantized stream.
   * - ``regmap``
     - Reads register offsets and fields from ``sw/pbd_regs.h``.
   * - ``reenable``
     - The second part of a case that clears ``ENABLE`` and sets it again: its frame reference
       on the first part's grid after the first part's stream, its ring index, sequence and
       statistics bases, and the placement of a rate change left pending at the disable.
   * - ``capacity``
     - The decode cost of a burst, and the capacity rule as an upper bound that counts every
       earlier accepted burst as live. The self-checks keep the corner cases under its limit.
   * - ``pool``
     - Sample pool pages of bursts that keep every page until they are read: pages given out
       in tick order at the first word of each page, with the outcomes of :doc:`units/ingest`
       for a burst that finds no free page at its window start, later, or with 16 pages held.
       A shortage after the datapath has taken up a burst's last period is moot.
   * - ``floatref``
     - Floating-point chain of the loss comparison: the ideal receiver on a case's own
       samples, max-log LLRs and py3gpp's decoder, and the chains that attribute a loss.

A case definition is a JSON file in ``dv/tests/cases``. ``carriers`` gives each carrier's
rate plan as ``[first frame, k]`` pairs, and the model writes a rate-change descriptor for
each. ``bursts`` and ``rate_changes`` list descriptors with their frame, offset in samples,
modulation, code parameters, Es/N0, timing offset in samples, frequency offset in cycles a
symbol and phase in radians. A descriptor the case expects to be rejected carries
``rejected`` with the status name, and the model refuses to build a case whose checks give
another outcome or depend on when the instance fetches. ``settings`` overrides the defaults
in ``case.py`` (frame period, counter start, ring sizes, link latencies, back-pressure,
bounds, watchdog, error slots, link holds, ``early_stop_disable``, and 16APSK ring ratios
``apsk_ratio`` and label tables ``apsk_labels`` per rate index). With ``stream_only`` the
carriers stream samples but no rate change enables them. A listed rate change with
``replaces_plan`` takes the ring position given by its ``post`` instead of the automatic
descriptor of the same plan entry. A definition with ``after_enable`` holds a second part that
runs after ``ENABLE`` is cleared and set again. A rate change of the first part marked
``pending_at_end`` names its frame as ``frame_after_enable``, counted in the second part, and
does not lengthen the first part's stream. A burst with ``codeword`` set to false carries
random bits in place of its codeword, so that no decoder can converge, and ``iterations``
gives the exact iteration count that its report must show. ``probes`` sets up the register
probes described under Register probes.

A case with ``reset_at`` is reset at that cycle and then runs again from a later counter start.
With ``reset_on_read`` set to a number of cycles, the reset instead starts right after the first
clock edge from cycle ``reset_at`` on that ends a cycle with ``m_axi_arvalid`` or
``m_axi_rvalid`` high, and the case fails when none comes within that number of cycles.
With ``reset_on_read_data`` set as well, only a cycle with ``m_axi_rvalid`` high counts.
With ``reset_trigger`` set, ``reset_at`` is instead the last cycle by which the condition of
``reset_in_flight`` must be reached. ``after_reset`` gives the plan and settings of the run
after the reset when it differs from the first. The link holds are stimulus, not checks:
``read_hold`` delays the rest of the read burst that holds a descriptor (named by its tag) by
a number of cycles after its first beat, ``write_hold`` delays the write response of that
descriptor's report, which the memory finds by the descriptor index in the written data, and
``payload_hold`` holds ``tready`` low after a number of beats of one packet, or from enable
until the payload buffers are full (``until_full``, with its ``limit`` in cycles).

.. list-table::
   :header-rows: 1
   :widths: 22 78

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
     - ``R`` lines with a report's identity, allowed statuses, sequence number, payload
       size, bounds and watched ticks, and ``P`` lines with each expected payload
   * - ``config.txt``
     - time base, ring placement, link settings, counts and the watchdog
   * - ``probe.txt``
     - poll period, watched window samples and the probe checks, for a case with ``probes``

The self-checks compare the CRC with a bitwise reference, check every parity row of each
codeword, compare rate matching with py3gpp's for QPSK and 16QAM orders, check the
three-row interleaver, the constellations, the pulse and the Es/N0 calibration, every
descriptor rule, and decode every burst of a mixed case from its quantized samples with the
ideal receiver and the floating-point decoder.

Register slice
--------------

``pbd_skid``, the slice at the ports, has its own testbench (``dv/unit/skid``). It sends
numbered beats and checks that every beat leaves once, in order and unchanged, and that ready
is low only while two beats are held. The tests are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``random``
     - valid and ready each high in 60% of cycles, 20,000 beats
   * - ``full_rate``
     - valid and ready always high, one beat a cycle, each beat leaves one cycle after it was
       taken, and ready never low
   * - ``random_source``
     - valid high in 50% of cycles and ready always high, one cycle through the slice and
       ready never low
   * - ``stalls``
     - ready high in 30% of cycles lowers ready, which stays high once the consumer takes every
       beat again
   * - ``reset_mid_traffic``
     - 20 resets of one to three cycles in random traffic, with valid and ready low in every
       reset cycle and ready high in the first cycle after it

Limits
------

The gates and the event network also have their own testbench (``dv/unit/debug``). The
following are not covered by the tests above: the frame-pulse mismatch error, the
quiesce-then-reset sequence with the memory left running, the rule that a pool shortage is moot
once the datapath has taken up a burst's last period, and the implementation-loss comparison at
the instance. The latency target at the slowest
rate and the acquisition and Es/N0 targets are covered only by the long runs. ``make long`` as a whole was
run on the design at commit 22ed545 (see :doc:`known_issues`). ``eight_ends_ci`` checks the full-load latency at rate 3
only, where the filter tail is 16 times shorter than at rate 7.

Cover points of the test plan that have no cover property yet are listed under Coverage.
``enable_toggle`` follows the rule for clearing ``ENABLE`` in :doc:`interface`, and assumes
that sequence numbers, ring indices and statistics are kept, because only a reset is specified
to clear them.

py3gpp's encoder and decoder pick the lifting set from Kb, which is wrong for base graph 2
below K = 640. The model therefore calls py3gpp's row encoder with the right base graph,
and ``decode_float`` accepts only Zc of 13 or more.
