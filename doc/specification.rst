Design specification
====================

Petropolis-BDM demodulates and decodes the return-link bursts of up to eight MF-TDMA
carriers. Samples of every carrier land in one shared sample pool, in pages that belong to
one burst at a time. A burst is found in its search window, estimated, demodulated by one
shared symbol datapath that runs at twice the aggregate input rate, and turned into 6-bit
LLRs in an LLR buffer. Two LDPC engines decode the buffers in earliest-deadline-first order.
The output unit checks CRC24A, releases payloads and reports in sequence order per carrier,
and writes the reports to a ring in memory.

You will find what is seen at the ports and registers in :doc:`interface` and
:doc:`registers`, and the detail of every unit on its own page under ``doc/units``.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 6 30 24 40

   * - #
     - Unit
     - Modules
     - Owns
   * - 1
     - Sample ingest and buffer manager
     - ``pbd_ingest``, ``pbd_pool``
     - sample stamps, 128 pages of 256 samples, page tables, bank arbitration
   * - 2
     - Time plan engine
     - ``pbd_timeplan``
     - descriptor fetch, checks, burst contexts, carrier rate schedule
   * - 3
     - Preamble detector
     - ``pbd_detect``
     - UW correlator, per-carrier noise estimate
   * - 4
     - Coarse estimator
     - ``pbd_coarse``
     - timing phase, frequency, phase and amplitude from the UW
   * - 5
     - Symbol datapath
     - ``pbd_symdp``
     - chunk scheduler, NCO, matched filter, Farrow interpolator
   * - 6
     - Tracking
     - ``pbd_track``
     - Gardner loop, pilot phase tracker and period refinement, 16APSK decision-directed loop
   * - 7
     - Es/N0 estimator and demapper
     - ``pbd_demap``
     - Es/N0 accumulators, LLR scale, max-log demapper
   * - 8
     - Rate recovery and LLR buffers
     - ``pbd_raterec``
     - bit de-interleaving, de-rate-matching, 16 LLR buffers and their owner tokens
   * - 9
     - LDPC engines (two)
     - ``pbd_ldpc``
     - BG2 schedule, cyclic shifter, APP and check-message memories
   * - 10
     - Decoder scheduler and output
     - ``pbd_decsched``, ``pbd_output``
     - EDF job queue, CRC24A, 8 payload buffers, per-carrier order, report writer
   * - 11
     - Register file and debug run control
     - ``pbd_csr``, ``pbd_debug``
     - APB registers, interrupt, monitors, event network, stop gates

``pbd_top`` holds the instances, the stop gates, the wires between them and the port
registers. Every unit output that crosses to another unit is registered. The sample stream,
the AXI channels and the payload stream pass through a full register slice (``pbd_skid``) at
the ports, and the time inputs through one register stage, as :doc:`interface` describes under
Port registers. Shared records and sizes are in ``pbd_pkg``.

Inter-unit records
------------------

Streams use valid and ready. A beat moves in a cycle in which both are high, valid never
waits for ready, and a presented beat holds until it is taken. Notices without a ready are
one-cycle pulses that the receiver always takes.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Record
     - From, to
     - Content
   * - ``burst_t`` (notice)
     - time plan to all units
     - Every parameter of an accepted burst: context, carrier, sequence number, tag, rate,
       start, window and end times, modulation, UW, pilots and the derived code parameters
       (``code_t``). Each unit keeps what it needs in its own context memory.
   * - ``rate_change_t``
     - time plan to ingest
     - Carrier, new rate or disable, effective frame start.
   * - ``stamped_sample_t``
     - ingest to pool
     - Carrier, low 32 bits of the stamp, sample.
   * - window (``ctx_t``)
     - pool to detector
     - The burst's search window and UW at the latest lag have arrived.
   * - ``pool_read_t`` and data
     - detector, estimator, datapath to pool
     - Word index within the burst. The 96-bit word of four samples returns in request order
       with variable latency, and the requester takes every response.
   * - ``pool_fill_t``
     - pool to datapath
     - Samples of the burst stored so far, and whether the burst is complete.
   * - ``pool_release_t``
     - detector, datapath to pool
     - Pages wholly below a word index are consumed, or every page of the burst is.
   * - ``detect_t``
     - detector to estimator
     - Peak lag in samples (-64 to 64), metric and noise.
   * - ``burst_init_t``
     - estimator to datapath
     - Start sample, fractional timing, frequency, phase and gain.
   * - ``symbol_beat_t``
     - datapath to tracking to demapper
     - One symbol with its kind (UW, data, pilot, and between the datapath and tracking also
       look-ahead pilot), half-symbol sample, chunk and burst end.
   * - ``timing_update_t``
     - tracking to datapath
     - A Gardner correction for a later pilot period of the same burst.
   * - ``llr_beat_t``
     - demapper to rate recovery
     - The ``Qm`` LLRs of one data symbol.
   * - ``llr_grant_t``
     - rate recovery to datapath
     - The LLR buffer reserved for a burst.
   * - ``decode_job_t``
     - rate recovery to decoder scheduler
     - A complete LLR buffer with the burst's end time and code.
   * - ``engine_job_t``
     - decoder scheduler to engine
     - Buffer, reserved payload buffer, lifting size and set, rows, iteration limit, early stop.
   * - ``hard_beat_t``, ``engine_result_t``
     - engine to output
     - Hard decisions of the ten information columns, then iterations, convergence and the
       disagreement sum for the Es/N0 estimate.
   * - ``outcome_t``
     - time plan, pool, detector, datapath to output
     - A rejection, acknowledgement or early end of a burst with its status.
   * - ``coarse_metrics_t``, ``esn0_metrics_t``
     - estimator, demapper to output
     - Report fields of a burst.

Numeric conventions
~~~~~~~~~~~~~~~~~~~

Burst sample index
   A burst's stored samples start at ``window_start = start_time - (64 + 12) * 2^k`` and end at
   ``sample_end = end_time + (64 + 12) * 2^k``, where ``end_time`` is the centre of the last
   symbol. Sample ``s`` of the burst is at ``window_start + s * 2^k``, and pool word ``w`` of the
   burst holds samples ``4w`` to ``4w + 3`` with sample ``j`` at bits ``24j + 23:24j``. The nominal
   first UW symbol is at ``S0 = 76``, and a detector lag ``l`` places it at ``S0 + l``.

Initial state
   The datapath derotates burst sample ``s`` by
   ``exp(-j (phase + 2 pi frequency 2^-24 (s - start_sample)))``, with ``phase`` in units of
   ``2 pi / 65536`` and ``frequency`` in cycles per sample times 2^24. Symbol ``n`` is sampled at
   ``start_sample + timing_fraction / 256 + 2n``.

Matched filter and gain
   The matched filter has seventeen symmetric real taps at two samples a symbol, in signed
   Q1.15 with tap 0 at the centre. The filter output is the tap sum shifted right by 15 bits, the interpolator has unity
   gain at DC, and the symbol is the interpolated value times ``gain`` (unsigned Q8.8), so a
   unit-energy symbol has magnitude ``SYMBOL_ONE`` (4096).

LLRs
   An LLR is a six-bit two's complement value saturated to ±31, positive for a zero bit. An LLR buffer word
   holds one circulant column, lane ``l`` at bits ``6l + 5:6l``, lanes from ``Zc`` up zero. Buffer
   column ``c`` is codeword column ``c + 2``, so the two punctured columns are not stored. Filler
   positions hold +31 and columns never written read as zero. An engine's read returns its word
   exactly two cycles after the request.

Hard decisions
   Bit ``l`` of the beat for information column ``c`` is codeword bit ``c Zc + l``. The first
   ``K'`` bits are the payload ``a_0`` to ``a_(A-1)`` and then the 24 CRC bits.

Rows decoded
   An engine decodes the number of base graph 2 rows that the time plan engine derives from
   the last transmitted column (Region and code parameters in :doc:`units/timeplan`).

Ownership
---------

Four kinds of resource have one owner at a time and are handed over by token.

.. list-table::
   :header-rows: 1
   :widths: 22 8 35 35

   * - Resource
     - Count
     - Acquired
     - Released
   * - Sample page (256 samples)
     - 128
     - by the pool for a burst, at window open and then as the burst fills its last page
     - when the datapath has consumed every sample of it, or by the unit that holds the burst
       when it ends early
   * - LLR buffer
     - 16
     - by the chunk scheduler, before the burst's first data chunk
     - when an engine has loaded it, or at an abort after the burst's last chunk has left rate
       recovery
   * - Payload buffer
     - 8
     - by the decoder scheduler, before a job is dispatched
     - when the payload has left, or at once for a CRC failure
   * - Burst context
     - 32
     - by the time plan engine at acceptance
     - when the burst's report has been written, or discarded after a report write error

A burst is held by exactly one unit at a time. The pool holds it until its window is
complete, the detector and estimator hold it while they read it, and the datapath holds it
after that. Only the holder ends a burst
early and releases its pages. When the pool cannot give a burst its next page after the
window notice, it stops storing the burst and raises the burst's abort flag. The datapath then
dispatches no further chunk of it, and when the last dispatched chunk has left rate recovery it
releases the pages and the LLR buffer and reports the overrun. Releasing at once would let
another burst take a page that a chunk in flight still reads.

No shortage of a resource stalls a shared path. A burst without an LLR buffer is not
dispatched and its samples wait in its pages. A job without a payload buffer waits in the
queue. Jobs reach the engines in end-time order, which is sequence order within a carrier, so
the oldest burst of every carrier always holds a payload buffer and can finish.

Determinism
-----------

Report fields and payloads depend only on the samples and the descriptors. Holding any
stream, which a debug stop does, changes when things happen but never what is computed. Two
rules make this hold across chunks. Every unit from the datapath to rate recovery saves its
per-burst state when the chunk's end marker passes it, and a burst is not dispatched again
until its previous chunk has left rate recovery. The first chunk of a burst of two periods holds
only the UW and never reaches rate recovery, so its burst waits until tracking and the demapper
have both saved it. A Gardner timing correction measured on pilot
period ``p`` is applied at a fixed later period of the same burst, and corrections still pending
at a chunk end are saved with the burst, so the result does not depend on where chunks are cut.
The demapper fits every converged burst over its decoded symbols, and a busy walk delays the
report instead of changing it.

Budgets
-------

Latency is counted from the input cycle of a burst's last symbol to its CRC verdict, as the
targets under Performance in :doc:`interface` are. The input cycle of the last symbol is the
cycle in which the first sample at or after the centre of that symbol, as sent, is taken at
the sample port. The worst case is eight bursts of QPSK rate 1/5 with ``Zc = 192`` at the
slowest rate (2.34 Mbaud, 256 cycles a symbol), ending together and decoded at the limit of ten
iterations.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Last sample that the datapath needs (10 samples of 128 cycles) and its fill notice
     - 1,302
   * - Last chunk of one burst through the datapath and tracking, the last two periods
       rotated after the closing block (``eight_worst`` in ``dv/unit/symdp``, longest period)
     - 1,003
   * - One worst-case decode: load, 10 iterations of 197 circulants plus at most 20 hazard
       cycles each, CRC
     - at most 2,400
   * - Es/N0 estimate and report write, decoder-aided (about 15 when the codeword does not
       converge, because the combined estimate is formed before the result)
     - about 80
   * - Eight bursts. The datapath releases the jobs of the last chunks about 660 cycles apart,
       the engines start at about 2,600 and 3,300 and each runs four decodes back to back, so
       the last verdict comes at 3,300 + 4 x 2,400 and its report about 80 cycles later
     - about 13,000 against 15,000

The Es/N0 step of a converged burst is longer, because every converged burst is walked (Fit over
decoded symbols in :doc:`units/demap`). The walk takes one segment of 32 stored data symbols a
cycle and the report one conversion after it, so the step takes at most
``ceil(min(Nd, 1,024) / 32) + 56`` cycles, 88 for a burst of 1,024 data symbols or more, where
the decoder-aided estimate takes about 60. The engine result is taken at once and its record
parked, so the engine starts its next decode while the walk runs. Only the engine's next result
waits for the walk, and a walk can also wait for the walk of the other engine's burst. The idle
worst case at rate 7 converges and is walked over 1,024 stored symbols, so its Es/N0 step grows
from 60 to 88 cycles (the table below). Under full load every walk but the last of
each engine runs beside a longer decode, so the last report comes after about
13,000 - 60 + 88 = 13,028 cycles, and up to 88 cycles later where the last two results come less
than a walk apart.

These cases were run on the design of commit d73a8da, whose walk took one cycle more than the
design as it is, with ``TESTS_FILE=long_tests scripts/run_tests.sh --only dv/top:NAME``. At rate
7 the idle worst case took 4,659 cycles in ``idle_latency_worst``, 83 of them from the result to
the estimate, split under Measured idle latency below. ``full_load_latency_rate6`` (eight
converged bursts of 4,864 data symbols at rate 6, ending together, 10 iterations of 42 rows),
run at commit 38960fd, gave its last verdict after 11,289 cycles and its first after 4,001. The
full load at rate 7 (``full_load_latency``) was not run again. In ``eight_ends_ci``
(``dv/top/tests``, eight QPSK bursts of 4,800 data symbols at rate 3 decoded at the iteration
limit) the largest latency was 10,778 cycles at commit d73a8da.

The idle case is given step by step under Worst case with idle decoders below.

Worst case with idle decoders
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The idle target is tightest at rate 7 (2.34 Mbaud). A burst of three periods or more is
slowest when its last period is the longest that a descriptor allows (256 data symbols and a
pilot block of 15) and its final parity check runs over all 42 rows. That happens when the
codeword is found in the tenth iteration, and the report then takes the fit over the first
1,024 decoded data symbols (at most 88 cycles). It also happens when a decode ends without a
codeword and only the last row checked fails, and the report then takes the combined estimate (4 cycles).
The burst is QPSK rate 1/5 with ``A = 1,896`` and ``Zc = 192``. The table below gives every step from the input cycle of the
last symbol to the report write. The second column is the step in the design as it is, with
the open-word writes of the pool (Open words in :doc:`units/ingest`) already counted. The
third column is the saving expected from work on the step that is not yet in the design.

.. list-table:: Idle worst case at rate 7 (cycles)
   :header-rows: 1
   :widths: 52 16 16 16

   * - Step
     - Now
     - Expected saving
     - Budget
   * - Last sample that the datapath needs, 10 samples of 128 cycles after the last symbol,
       written as an open word, and its fill notice (about 22)
     - 1,302
     - 0
     - 1,302
   * - Chunk dispatch and pass set-up, to the first symbol of the last chunk
     - 79
     - 0
     - 79
   * - Look-ahead block of 15 symbols, restart and the last two periods of 271 symbols through
       the datapath and tracking
     - 941
     - 50
     - 891
   * - Demapper, rate recovery and decoder scheduler, to the engine's acceptance
     - 34
     - 0
     - 34
   * - Decode, 10 iterations of 42 rows and the final parity check over every row
       (``zc192_full_rows`` in ``dv/unit/ldpc``)
     - 2,344
     - 0
     - 2,344
   * - Result to the Es/N0 estimate, walked over 1,024 stored data symbols (at most 88), or a
       combined estimate formed before the result (4)
     - 88
     - 0
     - 88
   * - Report written, the longest measured (``idle_latency_limit_long_period``)
     - 28
     - 0
     - 28
   * - Total, against 4,800
     - 4,816
     - 50
     - 4,766

The last symbol ``n`` uses samples up to ``m + 10``, where ``m`` is the integer part of its
position (timing fraction and timing offset of the last period included), and the datapath
waits for exactly that sample once the steps of the last period are stored (Chunks in
:doc:`units/symdp`). The sample then lies at most 10 samples after the input cycle of the
last symbol, and 9 when the symbol centre lies between two samples, as in the measured runs
below. A step that is still on its way counts as the largest step, half a sample, which can
cost one more sample. At rate 7 the steps of the last two periods come from segments that left
rate recovery long before, so no step is on its way in this case. The open-word write removes
the wait of up to three more samples (384 cycles) for the rest of the pool word.

The restart after the look-ahead block costs a pass set-up of about 50 cycles (Performance in
:doc:`units/symdp`), although it is set up while the block is read. Overlapping the restart with
the block is expected to save about 48 of them and is not built. The combined
Es/N0 estimate of a burst without a codeword is formed as soon as the burst's sums are stored,
so its report follows the engine result within 4 cycles (``esn0_combined_latency`` in
``dv/unit/demap``). The step therefore takes the walk of a converged burst, at most
``ceil(1,024 / 32) + 56 = 88`` cycles (``fit_step_1024`` in ``dv/unit/demap``).

With every step at its longest figure the design as it is takes 4,816 cycles in this case, 16
more than the target, and with the restart overlapped the budget is 4,766, a margin of 34
cycles. The sum combines the longest figure of each step and was not run as one case. The
report write depends on how soon memory takes the write (``m_axi_awready`` and ``m_axi_wready``),
and with a write of 10 cycles the sum is 4,798. The measured idle runs are listed under
Measured idle latency below, where this burst took 4,659 cycles.

The latency field of a report is defined differently in :doc:`interface`. It counts by
``i_sample_count`` from the burst's end time, the nominal centre of the last symbol. It
therefore exceeds the count used here by the channelizer's delay from a sample's stamp to its
input cycle (``channel_delay``, 24 cycles by default in the top-level testbench), and it differs
by the burst's timing offset, which can have either sign. The top-level testbench measures the
count used here and checks only that the field is no larger than the cycles from the end time
to the report write.

The large memories are organised as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Memory
     - Organisation
     - Bits
   * - Sample pool
     - 8,192 x 96, four banks
     - 786,432
   * - LLR buffers
     - 16 x 50 columns x 192 x 6
     - 921,600
   * - APP memory (each engine)
     - 52 x 192 x 8
     - 79,872
   * - Check messages (each engine)
     - 42 rows x 192 lanes, compressed min-sum state
     - about 200,000

The pool serves at most about two word accesses a cycle. The ingest writes up to about 0.53
(0.5 for one sample a cycle shared by two overlapping windows, and the open-word writes at the
end of slow windows), the datapath reads 0.5, and the detector
and estimator read up to 1. The datapath runs at twice the input rate less its chunk
overhead. The minimum burst of 128 symbols bounds the aggregate burst rate to one burst per 256
cycles, and every per-burst cost (detection, estimation, context switch) is checked against
that figure in the unit pages.

Bursts of one and two periods
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst of two periods reads its UW in a first chunk of its own. That chunk ends with the
closing block of the first period as its look-ahead block and is dispatched as soon as that block
is stored, more than a period before the burst ends. It holds no data symbol, so rate recovery
never sees it, and the datapath takes the burst up again once tracking and the demapper have
both saved the chunk. The demapper forms the UW scale before it saves that chunk. The
last chunk then starts in the first period and reads the second block first, as the last chunk of
a longer burst does, so its steps are those of the table above. The UW's timing step is measured
in the first chunk and stored long before the end, so the last chunk waits for the exact need.

A burst of one period is read in one chunk, dispatched on the exact need of its last symbol. The
chunk reads the UW, then the closing block of the period as a look-ahead block, and restarts at
the first symbol of the period. Tracking takes the block into the fit before the period arrives,
so the segment refinement follows the writes of the period and the readout follows the
refinement, as for the last period of a longer burst.

A burst of 512 data symbols or fewer uses all 42 rows only up to ``Zc = 44``, and its decode is
no longer than in the table above. A converged burst is walked, and the bound of its Es/N0 step
is ``ceil(Nd / 32) + 56`` cycles, 72 for two periods of 256 data symbols and 64 for one.

The table gives the steps of ``idle_latency_two_periods`` and ``idle_latency_one_period`` of
``dv/top/tests``, QPSK at rate 7 with a UW of 128 symbols, pitch 256 with 15-symbol pilot
blocks, ``A = 24`` (``Zc = 8``), 20 dB and ``CTRL.EARLY_STOP_DISABLE`` set, so that the decode
runs 10 iterations over all 42 rows. The first has two periods (512 data symbols) and a timing
fraction above 128. The second has one period (256 data symbols) with the centre of its last
symbol on a sample, where the exact wait is 10 samples. Both converge and are walked. They were
run with ``scripts/run_tests.sh --only dv/top:NAME`` (``+timeline``) on the design of commit
3045adb.

.. list-table:: Idle latency of bursts of one and two periods (cycles)
   :header-rows: 1
   :widths: 52 24 24

   * - Step
     - ``idle_latency_two_periods``
     - ``idle_latency_one_period``
   * - Samples until the pool notices the last sample that the datapath needs
     - 1,174
     - 1,302
   * - Chunk dispatch and pass set-up, to the first symbol of the last chunk
     - 70
     - 71
   * - Last chunk through the datapath and tracking
     - 935
     - 886
   * - Demapper, rate recovery and decoder scheduler, to the engine's acceptance
     - 34
     - 34
   * - Decode, acceptance to result
     - 2,276
     - 2,276
   * - Result to the Es/N0 estimate taken by the output unit, the walk included
     - 66
     - 58
   * - Report written
     - 11
     - 21
   * - Total, against 4,800
     - 4,566
     - 4,648

The worst case of a burst of two periods adds to the steps of the first column the longest
decode (2,344 cycles, codeword found in the tenth iteration) and the longest report write seen in
the idle runs (28 cycles). The worst case of one period adds the same to the second column.
With the wait of 1,302 cycles, the dispatch of 79 cycles of the idle worst case and the bound
of the walked Es/N0 step, a burst of two periods comes to 1,302 + 79 + 935 + 34 + 2,344 + 72 + 28
= 4,794 cycles, a margin of 6 cycles, and a burst of one period to 1,302 + 71 + 886 + 34 + 2,344
+ 64 + 28 = 4,729 cycles, a margin of 71. These sums combine the longest figure of each step and
were not run as one case.

The largest lifting size with which a one-period burst uses all 42 rows is 16 for 8PSK and 22 for
16APSK, and for QPSK it is 11. Each is run at rate 7 with the centre of the last symbol on a
sample, and on commit 3045adb ``idle_latency_one_period_8psk_zc16`` (``A = 72``) took 4,524
cycles, ``idle_latency_one_period_16apsk_zc22`` (``A = 104``) 4,624, ``idle_latency_one_period_zc11``
4,636 and ``idle_latency_one_period_zc8`` 4,640. The burst of two periods at ``Zc = 22``
(``idle_latency_two_periods_zc22``) took 4,582 cycles. The last three cases run with every AXI
ready high in one cycle of five at random.

Measured idle latency
~~~~~~~~~~~~~~~~~~~~~

The idle-decoder runs of ``make long`` print the timeline of their burst, because
``dv/top/long_tests`` gives them ``+timeline``. The table below splits the latency of three of
them. Each step is counted from the end of the step above it, and the first from the input cycle
of the last symbol as defined under Budgets. All three bursts are QPSK at rate 7 with A = 1,896.
The decode of ``idle_latency_worst`` converges in its tenth iteration, and the two others run 10
iterations of 42 rows and end with CRC fail, so their reports take the combined Es/N0 estimate
4 cycles after the result. The runs were made with
``TESTS_FILE=long_tests scripts/run_tests.sh --only dv/top:NAME``, ``idle_latency_worst`` on the
design of commit d73a8da, where it is walked, and the two others on that of commit 18d3a7c.

.. list-table:: Measured idle latency (cycles)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step
     - ``idle_latency_worst``
     - ``idle_latency_limit_word_edge``
     - ``idle_latency_limit_long_period``
   * - Samples until the pool notices the last sample that the datapath needs
     - 1,174
     - 1,174
     - 1,174
   * - Chunk dispatch and pass set-up, to the first symbol of the last chunk
     - 70
     - 71
     - 70
   * - Look-ahead block and last two periods through the datapath and tracking
     - 935
     - 838
     - 935
   * - Demapper, rate recovery and decoder scheduler, to the engine's acceptance
     - 34
     - 34
     - 34
   * - Decode, acceptance to result
     - 2,344
     - 2,286
     - 2,286
   * - Result to the Es/N0 estimate taken by the output unit, the walk included
     - 83
     - 4
     - 4
   * - Report written
     - 19
     - 7
     - 28
   * - Total, against 4,800
     - 4,659
     - 4,414
     - 4,531

The walked bursts at rate 6 are split in the same way in the table below. All three are QPSK
with a UW of 128 symbols, pitch 256 and 15-symbol pilot blocks. ``idle_latency_rate6_worst`` and
``idle_latency_rate6`` carry the burst of ``idle_latency_worst`` (A = 1,896, 4,864 data symbols)
and are walked over 1,024 stored data symbols. The decode of ``idle_latency_rate6_worst`` finds
its codeword in the tenth iteration, so the final parity check covers every row, and its Es/N0
(-2.72 dB) was chosen for that. ``idle_latency_rate6`` runs at 20 dB with
``CTRL.EARLY_STOP_DISABLE`` set and settles on its codeword, so its decode takes 68 cycles less.
``idle_latency_rate6_two_periods`` is ``idle_latency_two_periods`` at rate 6 (A = 24, 512 data
symbols), whose UW is read in a chunk of its own. The first two were run with
``TESTS_FILE=long_tests scripts/run_tests.sh --only dv/top:NAME`` on the design of commit
d73a8da, and the third with ``scripts/run_tests.sh --only dv/top:idle_latency_rate6_two_periods``
on that of commit 3045adb.

.. list-table:: Measured idle latency of walked bursts at rate 6 (cycles)
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step
     - ``idle_latency_rate6_worst``
     - ``idle_latency_rate6``
     - ``idle_latency_rate6_two_periods``
   * - Samples until the pool notices the last sample that the datapath needs
     - 598
     - 598
     - 598
   * - Chunk dispatch and pass set-up, to the first symbol of the last chunk
     - 70
     - 70
     - 70
   * - Last chunk through the datapath and tracking
     - 935
     - 935
     - 935
   * - Demapper, rate recovery and decoder scheduler, to the engine's acceptance
     - 34
     - 34
     - 34
   * - Decode, acceptance to result
     - 2,344
     - 2,276
     - 2,276
   * - Result to the Es/N0 estimate taken by the output unit, the walk included
     - 83
     - 83
     - 66
   * - Report written
     - 11
     - 18
     - 15
   * - Total, against 4,800
     - 4,075
     - 4,014
     - 3,994


Es/N0 estimate spread
---------------------

The reported Es/N0 is an estimate over the data symbols of one burst (see :doc:`units/demap`),
so its spread grows as the burst gets shorter. This is why the accuracy target of
:doc:`interface` applies only to bursts of 1,000 symbols or more. For ``N`` data symbols and a
true Es/N0 of ``rho`` (as a ratio), the standard deviation of the estimate in dB is

``sigma(N, rho) = (10 / ln 10) sqrt((1 + 2 / rho + kappa) / N)``,

where ``kappa`` is the variance of the point energy of the constellation over equally likely
points. It is 0 for QPSK and 8PSK and 0.237 for 16APSK at the ring ratio of 2.85. The first term
comes from the noise power estimate, the second from the signal amplitude estimate and the
third from the energy of the points actually sent. The reference model compares the formula
with a data-aided estimate over 1,000 simulated bursts at 28 and 1,000 data symbols, at 0, 8
and 17 dB, for each modulation, and requires agreement within 8%.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Data symbols
     - 0 dB
     - 5 dB
     - 10 dB
     - 15 dB
   * - 28
     - 1.42 dB
     - 1.05 dB
     - 0.90 dB
     - 0.85 dB
   * - 128
     - 0.67 dB
     - 0.49 dB
     - 0.42 dB
     - 0.40 dB
   * - 400
     - 0.38 dB
     - 0.28 dB
     - 0.24 dB
     - 0.22 dB
   * - 1,000
     - 0.24 dB
     - 0.18 dB
     - 0.15 dB
     - 0.14 dB
   * - 4,000
     - 0.12 dB
     - 0.09 dB
     - 0.08 dB
     - 0.07 dB

The table holds for QPSK and 8PSK. ``python -m pbd_model.esn0`` in ``dv/model`` prints it
beside the simulated spread.

Every top-level test checks each Es/N0 report of a detected burst against a sanity bound of
the true Es/N0 ± (1.0 dB + 3 sigma(N, rho)), with ``N`` the number of data symbols. For a
burst whose codeword does not converge, which reports the combined estimate (see
:doc:`units/demap`), ``N`` is the number of its UW and pilot symbols and ``kappa`` is 0. The
testbench applies this bound to every report with status CRC fail. The fixed 1.0 dB covers the
bias that the chain may leave without failing a functional test, and the deviation term keeps
short bursts from failing by chance. Above 15 dB the lower limit is taken from 15 dB, and below
0 dB only the upper limit is checked, taken from 0 dB.

At 1,000 data symbols the bound of a converged burst is ±1.71 dB at 0 dB and ±1.42 dB at 15 dB
for QPSK and 8PSK (±1.74 dB and ±1.47 dB for 16APSK), so an error of 2 dB in a converged burst
fails anywhere in the target range. The same burst with a 128-symbol UW and 4-symbol pilot
blocks at a pitch of 256 has 144 known symbols, so if it does not converge its bound is
±2.88 dB at 0 dB and ±2.12 dB at 15 dB, and only an error of 3 dB fails everywhere. At 28 data
symbols and 17 dB the bound of a converged burst is ±3.51 dB. The bound catches a wrong scale,
sign or table. The accuracy target itself is judged only by the statistics of
:doc:`interface`, in the runs that :doc:`verification` lists.

Implementation loss conditions
------------------------------

The implementation loss is the distance in Es/N0 between the 1% packet error points of the
instance and of the floating-point receiver, measured on the bursts below. Both curves use a
payload of 976 bits, so ``K' = 1,000`` with CRC24A and ``Zc = 104``, a 128-symbol unique word
and a 4-symbol pilot block after every 200 data symbols, with a block closing the burst.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Item
     - QPSK rate 1/2
     - 16APSK rate 3/4
   * - Data symbols, rate-matched bits ``E``
     - 1,000, 2,000 (rate 0.500)
     - 334, 1,336 (rate 0.749)
   * - Burst length with UW and pilots
     - 1,148 symbols
     - 470 symbols
   * - Rows decoded
     - 12
     - 6
   * - Ring ratio and labels
     - 
     - 2.85 (rate index 7), default labels

Every burst is sent on one of six carriers at 37.5 Mbaud (``k = 3``) with its own draws:
frequency offset uniform over ±2% of the symbol rate, timing uniform over ±64 samples (the
whole ±32-symbol search window) and phase uniform over a full turn. The noise is 40 LSB rms
on each 12-bit sample, and the burst amplitude sets Es/N0. The decoder runs at most 10
iterations with early termination. A packet error is any burst that does not end with CRC
pass, so a missed detection counts as one.

The floating-point receiver takes the same samples, derotates them with the true frequency
and phase, applies the matched filter at the true timing, computes max-log LLRs with the true
noise variance and decodes with py3gpp's layered decoder at the same limit of 10 iterations.
Each 1% point is given with a 95% interval, and the target (0.4 dB for both curves) applies
to the difference of the two points. :doc:`verification` describes how the points and
intervals are found.

Frequency and timing report accuracy
------------------------------------

Every report carries the coarse estimator's frequency offset (cycles per symbol times 2^24)
and timing offset (1/256 sample, detected minus nominal start), both measured on the UW
alone. The datapath starts each burst at that timing and corrects it with the Gardner loop
from the second data period on. The table gives the errors of the estimator model
(``coarse_model.py``, with the bias table that the RTL uses) for one 128-symbol UW, frequency
uniform within ±2.5% of the symbol rate and timing uniform over ±64 samples, with the lag
found by the detector model (``acquisition_study.py``, 2,000 bursts at -3 dB and 1,000 at the
other levels). The unit tests of :doc:`units/detect` hold the RTL to that model. The residual timing error is that of the first data
period in the datapath model, for the acquisition run and the two ``make loss`` formats with
the Gardner gain at its reset value of 16 (``timing_study.py``, 400 bursts, or 160 at 2.6 dB).
The two report columns hold for the UW that ``acquisition_study.py`` draws with its default
seed, the 256-bit ``UW_SYMBOLS`` entry
0x00cfcb18_e0b4bd10_9b0dfa54_16209811_5874b321_8bb4ac3f_24ae2c34_fb2b88c7 with ``UW_LENGTH``
128, and the residual column draws a new UW for every burst. Other UWs of the same length can
spread more.

.. list-table:: Report and residual timing errors, root mean square and 99th percentile of the absolute error
   :header-rows: 1
   :widths: 16 28 28 28

   * - Es/N0
     - Frequency report (cycles per symbol)
     - Timing report (samples)
     - Residual timing, first data period (samples)
   * - -3 dB
     - 4.8e-4, 1.3e-3
     - 0.129, 0.33
     - 0.144, 0.46
   * - 2.6 dB
     - 2.4e-4, 6.3e-4
     - 0.059, 0.15
     - 0.058, 0.18
   * - 11.4 dB
     - 8.7e-5, 2.2e-4
     - 0.023, 0.058
     - 0.025, 0.067

The frequency error stays within 1.3 times the Cramér-Rao bound of a data-aided estimate over
128 symbols at each level, and no estimate among those bursts was off by more than 0.0016
cycles per symbol. A report that is off by more than 0.004 cycles per symbol therefore points
to a fault rather than to the estimator's spread. The timing report does not include the
Gardner loop's later corrections. In the 16APSK format the second data period keeps the same
error as the first, and in the QPSK format the fifth period reaches 0.047 sample rms.

The modified Cramér-Rao bound of a data-aided timing estimate over 128 known symbols, for the
raised-cosine pulse with roll-off 0.25 (normalized mean-square bandwidth 0.0863), is 0.096,
0.050 and 0.018 sample rms at -3, 2.6 and 11.4 dB. The timing report lies within 1.18 to 1.35
times that bound, so no estimate over the UW alone can bring the first data period of the QPSK
format down to the 0.047 sample of the fifth, which the Gardner loop reaches because it also
averages over data symbols. Estimates over shorter UWs spread more, the frequency error
roughly with the 3/2 power of the length and the timing error with its square root.

Implementation rules
--------------------

Every multiply has two register stages. No pipeline stage holds more than one 32-bit add or
the equivalent in compares and multiplexers, and adder and comparator trees are pipelined. RAM
outputs are registered before use. RAMs sit behind ``pbd_ram_sp`` and ``pbd_ram_1r1w``, whose
read data arrives after ``READ_LATENCY`` cycles (two by default, one for the macro and one
for its output register). There is no loop over RAM contents, no divide or modulo operator on signals, and no
one-request-at-a-time state machine on a path with a stated throughput. Parameters allow
reduced sizes for proofs and layout, and the full size is the default.

Timing is checked against a clock period of 1,666 ps (``syn/asap7/constraint.sdc``), which is
600 MHz rounded down so that no check is looser than the specified clock. The synthesis figures
on the unit pages use this period.
