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
       An address range can be set to answer with SLVERR.
   * - ``ApbDriver``
     - APB4 requester. It plays ``apb.txt`` and serves the ring index accesses. A semaphore
       keeps accesses from different processes apart.
   * - ``PayloadSink``
     - Takes packets with random ``tready`` (the case's back-pressure percentage). It checks
       ``tkeep``, ``tid`` and ``tuser`` within a packet.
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
   * - Registers
     - ``ID`` reads its value and an undefined address answers with ``pslverr``. Every
       access completes without wait states. After the run, ``FRAME_REFERENCE`` equals the
       first frame pulse after enable, the error bits of ``STATUS`` are as the case expects,
       ``PAGES_IN_USE`` and ``REPORTS_DISCARDED`` are zero, ``REPORT_COUNT`` matches the
       statuses (where every status is exact), ``SAMPLES_DROPPED`` equals the samples that
       the model's rate schedule leaves disabled, and ``MAX_LATENCY`` equals the largest
       latency field.
   * - Interrupt
     - ``IRQ_STATUS`` holds exactly the expected events, ``o_irq`` follows it, and it falls
       after the bits are cleared.
   * - Sample stream
     - ``tready`` is never low outside reset once the stream has started.
   * - Protocols
     - Assertions on every AXI and AXI4-Stream output: valid holds and the payload is
       stable until accepted. No valid, ready, ``pready`` or ``o_irq`` is high in reset.
       Every test allows the old value in the first cycle of a reset, because a registered
       output keeps it until the first clock edge in reset. ``reset_mid_traffic`` applies
       the rule of :doc:`interface` exactly, from the first cycle of its mid-traffic reset.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Report field
     - Bound
   * - Es/N0
     - true value ±1.5 dB from 0 to 15 dB, where the accuracy target applies. Above 15 dB
       only the floor of 13.5 dB is checked, and below 0 dB only the ceiling of 1.5 dB.
   * - Frequency offset
     - true value ±0.004 cycles a symbol
   * - Timing offset
     - true value ±0.5 sample
   * - Latency, idle decoders
     - 4,800 cycles
   * - Latency, other cases
     - 15,000 cycles (1,000,000 with heavy payload back-pressure)

The bounds are per burst and deliberately loose. They catch a wrong sign, unit or scale,
not the accuracy targets, which need the statistical runs listed under Long runs.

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
     - Three bursts of 42, 42 and 43 pages, then a burst with a 128-symbol UW, so that the
       fourth burst's UW falls where the pool's pages are reused.
     - page reuse, page table wrap within a long burst, E larger than N
   * - ``payload_backpressure``
     - Six long bursts on two carriers with ``tready`` high in 8% of cycles.
     - payload buffers full, decode jobs waiting
   * - ``reset_mid_traffic``, ``reset_mid_bursts``
     - Reset in the middle of a burst with the AXI, APB and stream models reset too. An APB
       read of ``ID`` starts in the first cycle after reset, ``DESC_CONSUMER`` and
       ``REPORT_PRODUCER`` read 0, then the whole case runs again and is checked in full.
       The first applies the reset rule strictly, the second with the one-cycle allowance.
     - reset with AXI and stream transfers in flight, access in the first cycle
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
     - every invalid rule the model knows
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
   * - ``desc_write_error``, ``write_error_rejections``
     - The third (sixth) report's slot answers with SLVERR. The producer index stops before
       it, ``STATUS.REPORT_WRITE_ERROR`` and its interrupt are set, and after ``ENABLE`` is
       cleared the instance goes idle with every later report discarded and counted.
     - report write error, discarding after disable

Long runs
---------

``dv/top/long_tests`` lists the runs that are too long for CI. Build their cases with
``dv/top/prepare OUTPUT dv/top/long_tests`` and run them like the others.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Purpose
   * - ``full_load_latency``
     - Eight QPSK rate-0.2 bursts with Zc = 192 at rate 7 (2.34 Mbaud) that end in the same
       symbol, near their threshold, checked against 15,000 cycles.
   * - ``idle_latency_slowest``
     - One such burst alone, checked against 4,800 cycles.
   * - ``acquisition_run``
     - 2,000 bursts and 2,000 empty slots on eight carriers at Es/N0 of -3 dB with a 128-symbol
       UW, timing uniform over the whole ±32-symbol window and frequency over ±2.5% of the
       symbol rate. Every carrier's first slot holds a burst. Slot ends are spread 1,520 ticks
       apart over all carriers, so that the plan meets the capacity rule. At most 2 missed
       bursts and 2 false detections.
   * - ``esn0_sweep_qpsk``
     - 192 QPSK bursts of 1,000 data symbols from 0 to 15 dB. The log's ``STAT`` lines give
       every reported Es/N0 against the true value for the statistic of the specification.

In these runs the testbench counts missed bursts, false detections and values outside the
bounds instead of failing on the first one, and compares the counts with the case's limits.
Their descriptors are posted 40,000 ticks ahead of each burst, so that fetching never waits
for a free burst context long enough to make a descriptor late.
The floating-point reference for the implementation-loss target comes from
``python -m pbd_model.floatref``, which runs exact symbols with AWGN through the max-log
demapper and py3gpp's layered decoder and prints the packet error rate at each Es/N0.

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
       schedules, sequence numbers and burst times.
   * - ``case``, ``randomplan``
     - Case builder and random plans. ``python -m pbd_model.build`` writes the files below.
   * - ``receiver``
     - An ideal receiver with known timing and frequency, used by the self-checks to decode
       every generated burst from the quantized stream.
   * - ``regmap``
     - Reads register offsets and fields from ``sw/pbd_regs.h``.
   * - ``floatref``
     - Packet error rate of the floating-point chain for the loss comparison.

A case definition is a JSON file in ``dv/tests/cases``. ``carriers`` gives each carrier's
rate plan as ``[first frame, k]`` pairs, and the model writes a rate-change descriptor for
each. ``bursts`` and ``rate_changes`` list descriptors with their frame, offset in samples,
modulation, code parameters, Es/N0, timing offset in samples, frequency offset in cycles a
symbol and phase in radians. A descriptor the case expects to be rejected carries
``rejected`` with the status name, and the model refuses to build a case whose checks give
another outcome or depend on when the instance fetches. ``settings`` overrides the defaults
in ``case.py`` (frame period, counter start, ring sizes, link latencies, back-pressure,
bounds, watchdog, error slots, strict reset). With ``stream_only`` the carriers stream
samples but no rate change enables them.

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

The self-checks compare the CRC with a bitwise reference, check every parity row of each
codeword, compare rate matching with py3gpp's for QPSK and 16QAM orders, check the
three-row interleaver, the constellations, the pulse and the Es/N0 calibration, every
descriptor rule, and decode every burst of a mixed case from its quantized samples with the
ideal receiver and the floating-point decoder.

Limits
------

The following are not covered by the tests above: debug stop, continue and single step,
the frame-pulse mismatch error, the quiesce-then-reset sequence with the memory left
running, the R12 buffer plan, the over-capacity rule, the overrun outcome and the
implementation-loss comparison at the instance. The latency, acquisition and Es/N0 targets
are covered only by the long runs, which have not been run to completion on the design.

The cover points in the test plan are reached by the construction of each case. The
testbench does not yet collect functional coverage, so none of them is measured. The
pool-wrap case assumes that free pages are handed out in page order, which the ports cannot
show.

py3gpp's encoder and decoder pick the lifting set from Kb, which is wrong for base graph 2
below K = 640. The model therefore calls py3gpp's row encoder with the right base graph,
and ``decode_float`` accepts only Zc of 13 or more.
