Decoder scheduler and output
============================

Two modules sit between rate recovery and the outside world. ``pbd_decsched`` holds the decode
jobs that rate recovery hands over and gives each free LDPC engine the waiting job with the
earliest burst end time. ``pbd_output`` takes the hard decisions and results of both engines,
checks CRC24A, keeps every burst in sequence order per carrier, streams the payloads of passing
bursts and writes one 32-byte report per descriptor to the report ring. Both files and their
submodules are listed in ``rtl/output/output.f``.

Decoder scheduler
-----------------

Operation
~~~~~~~~~

A job (``decode_job_t``) is stored in one of 16 queue slots, one for each LLR buffer, so
``o_job_ready`` only drops if a seventeenth job arrives, which rate recovery cannot produce. A
binary tree of comparators over the slot registers picks the earliest job, one tree level per
cycle. A job wins if its end time is earlier by the signed 32-bit difference, so the order stays
correct across the wrap of the low 32 bits of time, and on equal end times the lower carrier
wins.

A job leaves in a cycle in which the root of the tree holds a valid job, one of the eight
payload buffers is free and an engine is idle. An engine counts as idle
when its ``i_engine_job_ready`` was high in the previous cycle and no job waits at its port. The
lowest free payload buffer is reserved for the job and written into ``engine_job_t`` together with
``i_iteration_limit`` and ``early_stop = !i_early_stop_disable``. The job stays at the engine port
until the engine takes it.

Because a payload buffer is reserved before dispatch and jobs leave in end-time order, which is
sequence order within a carrier, the oldest undecoded burst of a carrier never waits for a buffer
held by a later burst of the same carrier. This removes the stall in which a long decode finds
every buffer held by later short bursts of its own carrier.

Timing
~~~~~~

After a dispatch the scheduler waits until the tree has been refilled from the updated queue,
so the root never names a slot that has already left. The numbers that verification relies on
are these:

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
   * - Job handshake to the first cycle in which it can win the tree
     - 6
   * - Shortest interval between two dispatches
     - 5
   * - Engine ready to job at its port, with a job waiting and a buffer free
     - 2

A job that arrives less than 6 cycles before a dispatch can lose to an earlier-queued job with a
later end time. Decodes take hundreds of cycles, so this costs nothing measurable.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - in
     - Decode job from rate recovery.
   * - ``o_engine_job_valid[e]``, ``i_engine_job_ready[e]``, ``o_engine_job[e]``
     - out
     - Job for engine e. The engine must hold ready high while it is idle, because the scheduler
       only places a job at an engine that showed ready.
   * - ``i_paybuf_release_valid``, ``i_paybuf_release``
     - in
     - Payload buffer returned by the output unit.
   * - ``i_iteration_limit``, ``i_early_stop_disable``
     - in
     - From the register file, copied into each job at dispatch.
   * - ``o_idle``
     - out
     - No job queued or waiting at an engine, and every payload buffer free.

Output unit
-----------

Hard decisions and CRC
~~~~~~~~~~~~~~~~~~~~~~

Each engine's hard beats pass through a two-entry buffer. One engine at a time owns the intake
for a whole job, and the intake alternates between engines when both wait. At the first beat
of a job the intake reads Zc and K' of the context, then packs lanes 0 to Zc-1 of columns 0 to 9
into a continuous bit stream, dropping every bit past K'. A gearbox turns the stream into 64-bit
words, each written to the job's payload buffer and fed to a 64-bit CRC24A step. The last word is
padded with zeros. Trailing zeros do not change a zero remainder, so the burst passes when the
remainder over all K' bits is zero. Noise in lanes at or above Zc and at filler positions is
ignored.

The CRC verdict is joined with the engine result of the same engine. The burst gets status CRC
pass only if the CRC remainder is zero and the engine reports ``converged``. On a failure the
payload buffer is released at once.

Order and reports
~~~~~~~~~~~~~~~~~

Each burst broadcast (``i_burst``) appends the context to a list for its carrier, so the list is
in sequence order. A burst leaves its list only from the head, once its verdict is known, whether
that verdict came from a decode or from an early outcome (``has_ctx`` set, from the pool, the
detector or the datapath). Carriers are served in turn. Outcomes without a context (rejections
and rate-change acknowledgements) are reported in the order they arrive, interleaved with the
bursts.

The report is assembled from the burst broadcast, the coarse metrics, the Es/N0 metric, the
verdict and, for rejections, the outcome itself. Bytes 12 to 27 are filled only for bursts that
were detected, which means CRC pass, CRC fail, or an overrun that came after the coarse metrics.
They are zero in every other report, and a metric that never arrived also reads as zero.
A burst that the pool ended after its window notice because ENABLE was cleared
(``i_cleared[ctx]``, read when the burst leaves its list) is reported with status overrun and
bytes 12 to 27 zero, whatever its early outcome was. A decoded burst keeps its verdict, because
its samples were all stored before the clear.
The coarse metrics must arrive before the burst's outcome or result. The Es/N0 metric of a
decoded burst is computed after its engine result, so a report with status CRC pass or CRC
fail is held until that burst's Es/N0 has arrived. Every decoded burst must therefore get
one.

.. list-table:: Report layout, little-endian, byte 0 in bits 7:0 of the first beat
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - Descriptor type (1 burst, 2 rate change)
   * - 1
     - Status code
   * - 2
     - Carrier
   * - 3
     - Iterations used, bits 3:0 (zero for bursts that were not decoded)
   * - 4-5
     - Tag
   * - 6-7
     - Sequence number (bursts only)
   * - 8-11
     - Descriptor index
   * - 12-13
     - Es/N0 in dB, signed Q8.8
   * - 14-15
     - UW metric, Q8.8
   * - 16-19
     - Frequency offset, signed, 2^-24 cycles per symbol
   * - 20-23
     - Timing offset, signed, 1/256 sample
   * - 24-27
     - Latency in cycles
   * - 28-29
     - Payload length in bytes, zero without a payload
   * - 30-31
     - Zero

The latency is the low 32 bits of ``i_sample_count`` when the verdict is settled, less the
burst's ``end_time``, so it counts from the nominal centre of the burst's last symbol. It is
clamped at zero if the verdict comes before that time. The latency budgets and measurements
count from the input cycle of the last symbol instead, and Budgets in :doc:`../specification`
gives how the two counts relate. The latency is the only report field that depends on timing
rather than on the data, so a run that was stopped and continued writes the same reports except
for this field.

Report ring
~~~~~~~~~~~

Reports are written as one AXI burst of two 16-byte beats (``awlen`` 1, ``awsize`` 4, INCR,
``awcache`` 0b0010, ID 0) to ``base + 32 * (index mod 2^size)``. The address is added in two
pipeline stages while the previous report's data beats go out. Up to four writes are
outstanding. Each accepted write response is registered before it is used, because it arrives
late in the cycle from the interconnect. In the cycle after the response, in order, the
producer index ``o_report_producer`` advances, ``o_report_valid`` pulses with the status and
latency, and ``o_ctx_release`` returns the burst's context. The producer index therefore never
names a report that memory has not acknowledged. The time plan gives the context to a new burst
only once the pool has also closed it (:doc:`timeplan`).

A response other than OKAY halts report writing. ``o_write_error`` pulses once, the producer index
stays where it was, and no new write is started. Contexts are held from then on. Bursts keep
leaving their carrier lists until the four-entry report queue is full, and their payloads still
stream. After that, bursts wait with their payload buffers held, so decoding stops too. When
you then clear ENABLE, every held report is discarded with a pulse on ``o_report_discarded`` and
its context is released, the waiting bursts finish the same way, and the instance reaches idle
so that you can reset it safely. Reports already in flight at the error are discarded too,
whatever their own responses. Report writing resumes only after reset.

Payload stream
~~~~~~~~~~~~~~

Every burst with status CRC pass yields one packet of ceil(A/8) bytes, and packets of one
carrier leave in sequence order.

.. list-table:: Payload packet format
   :header-rows: 1

   * - Item
     - Value
   * - Bit order
     - Payload bit a_0 is bit 7 of byte 0, and bits after a_(A-1) in the last byte are zero.
   * - ``tdata``
     - Byte 0 is ``tdata[7:0]``.
   * - ``tkeep``
     - Contiguous from bit 0, partial only on the last beat.
   * - ``tid``
     - Carrier.
   * - ``tuser[15:0]``
     - Tag.
   * - ``tuser[31:16]``
     - Sequence number.

The payload buffer is released once its last word has been read. Back-pressure on the stream
fills the payload buffers, which then holds decode jobs in the scheduler, and nothing is lost.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_burst_valid``, ``i_burst``
     - in
     - Burst broadcast at acceptance, taken every cycle.
   * - ``i_cleared``
     - in
     - Per context, the burst was ended by the pool's sweep after a clear of ENABLE.
   * - ``i_outcome_valid[s]``, ``o_outcome_ready[s]``, ``i_outcome[s]``
     - in
     - Outcomes from the time plan engine (0), pool (1), detector (2) and datapath (3).
   * - ``i_coarse_*``, ``i_esn0_*``
     - in
     - Report metrics. Ready is low after every clock edge in reset and high otherwise.
   * - ``i_hard_*[e]``, ``i_result_*[e]``
     - in
     - Hard beats and result of engine e.
   * - ``o_paybuf_release_*``, ``o_ctx_release_*``
     - out
     - Single-cycle returns of a payload buffer and a context.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out
     - Report writes.
   * - ``m_axis_payload_*``
     - out
     - Payload packets.
   * - ``i_sample_count``
     - in
     - System sample counter for the latency field.
   * - ``o_report_valid``, ``o_report_status``, ``o_report_latency``
     - out
     - Pulse per acknowledged report, for statistics and the report interrupt.
   * - ``o_report_discarded``
     - out
     - Pulse per discarded report.
   * - ``o_write_error``, ``o_idle``
     - out
     - Report write error pulse, and idle (nothing held, in flight or queued).

Every valid at the unit's boundary leaves a register that the reset clears, so it is low after
the first edge of the unit's reset. No valid or ready is gated with ``i_rst_n``. A ready can be
high in reset, because every unit that sends to it is reset at the same edges.

Verification
------------

Three testbenches cover the two modules and the register file. Each test prints ``TEST PASSED``
only after its own checks. Expected CRC results and payload bytes come from py3gpp
(``nrCRCEncode`` and ``nrCRCDecode``) through ``dv/unit/output/prepare``, and the register list
comes from the summary table of the register map through ``dv/unit/csr/prepare``.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
   * - decsched ``edf``
     - Two batches of 16 jobs with ties and end times across the 32-bit wrap, held until all
       are queued, leave in exactly the order of an independent sort.
   * - decsched ``long_burst``
     - A 2,400-cycle job and four later 120-cycle jobs of the same carrier, plus twelve jobs of
       other carriers, with buffers released in sequence order: all finish and nothing stalls.
   * - decsched ``random``
     - 2,000 jobs across the wrap at about 80% engine load with random release delays: earliest
       end time among jobs queued for 6 cycles, end-time order per carrier, buffer ownership,
       job fields.
   * - decsched ``random_stall``
     - The ``random`` test with every idle engine withholding ready on 60% of cycles, so that
       dispatched jobs wait on their engine and ``a_job_stable`` is exercised in both engines.
       The test fails if no dispatched job waited.
   * - output ``layout``
     - A burst and a rate-change acknowledgement against hand-written report bytes.
   * - output ``crc``
     - 128 py3gpp cases (A from 24 to 1896, half with one flipped bit): status, payload bytes
       and packet format.
   * - output ``order``
     - 600 mixed descriptors with decodes finishing out of order on two engines, early outcomes
       from three sources and rejections: per-carrier sequence order of reports and payloads,
       rejection order, every report field.
   * - output ``cleared``
     - The ``order`` mix with 30% of the bursts flagged in ``i_cleared`` after their broadcast:
       every flagged burst that was not decoded must report overrun with bytes 12 to 27 zero,
       and every flagged decoded burst its verdict and metrics.
   * - output ``backpressure``
     - Stream ready 3% of the time: payload buffers fill, jobs wait, nothing is lost.
   * - output ``axi_random``
     - Ready at 25% and responses delayed up to 120 cycles on a four-slot ring: addresses,
       producer index never ahead of the responses.
   * - output ``write_error``
     - An error on the twelfth response: one error pulse, no later write, producer held, then
       ENABLE cleared: every remaining report discarded, contexts and buffers freed, idle.
   * - output ``reset``
     - Reset in mid-traffic with the link models reset too, then a fresh run checked in full.
   * - decsched ``reset``
     - Reset in mid-traffic, no handshake offered after a clock edge in reset, a job offered in
       the first cycle after reset, then an ordered batch.
   * - csr tests
     - Reset values and access types of every register read from the summary table of the
       register map, strobes, ``pslverr``, write-one-to-clear, statistics, and a reset in
       mid-traffic followed by an access in the first cycle. The prepare step also checks every
       offset of ``sw/pbd_regs.h`` against the table.

A SymbiYosys proof (``dv/formal/decsched/pbd_decsched.sby``, task ``prove``, engine ``abc pdr``,
unbounded) covers the scheduler at 4 queue slots and 2 payload buffers. It shows that a payload
buffer is never given to a job while another owns it, that a job appears at an engine only when
one was queued, that only one engine gets a new job in a cycle, and that a job leaves within 5
cycles once a job is queued, a buffer is free and an engine is idle. The environment only
assumes reset in the first cycle and that released buffers are owned. The 5-cycle bound is the
dispatch bound that verification holds the scheduler to at that size, counted from the first
cycle in which a job, a free payload buffer and an idle engine meet. ``make formal`` runs the
proof with the others (see :doc:`../verification`).

A second proof (``dv/formal/output/pbd_output_order.sby``) covers ``pbd_output_order`` at 3
contexts, 2 carriers, 2 payload buffers and a report queue of 2. It shows that a report leaves
only for an accepted burst that has its verdict and has not been reported, that the unit is
never idle while an accepted burst waits for its report, that a payload leaves only for a
payload buffer that holds a passed burst, and that the reports and payloads of two bursts of one
carrier leave in the order in which the bursts were accepted. The environment assumes that a
context is reused only after its report, that every burst gets one verdict, and that a payload
buffer holds one payload at a time. The same properties run as concurrent assertions, bound to
the unit, in every simulation that holds it.

Concurrent assertions in the RTL check handshake stability, buffer ownership, single verdicts,
queue room and dispatch progress within 6 cycles of it becoming possible. Two of them watch the
order across units. One checks that each report of a carrier carries the sequence number after
the previous one, and the other that each dispatched job of a carrier ends later than the one
before. The second assumes
that rate recovery hands over the jobs of a carrier in end-time order. They are on in every
test.

Synthesis
---------

Each module was synthesized alone with ``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh MODULE
rtl/top/top.f`` (the OpenROAD flow on ASAP7, RAM wrappers mapped to macros) and timed on data
pins at the slow corner before placement, against the SDC clock (Implementation rules in
:doc:`../specification`). No layout has been run. The ``pbd_csr`` path ends at a port that
feeds ``pbd_debug`` at the top, and it is listed in the known issues.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Worst setup slack
     - Worst path
   * - ``pbd_decsched``
     - 13,363
     - +620 ps
     - job input into the queue slot registers
   * - ``pbd_output``
     - 75,742
     - +170 ps
     - report base port into the report address adder
   * - ``pbd_csr``
     - 27,536
     - -110 ps
     - ``s_apb_paddr`` to ``o_debug_write``, through the unit from input to output

About half of the output unit's area is the per-context report fields, held in flops because
each array is below the macro threshold of the RAM wrappers.


For layout, ``pbd_output`` is built at a reduced size through its count parameters, each of
which defaults to the full size that ``pbd_top`` uses. ``CONTEXTS`` (32) sets the per-context
report fields, end times and code parameters, ``CARRIERS`` (8) the carrier lists,
``OUTCOME_SOURCES`` (4) the outcome inputs, and ``REPORT_DEPTH``, ``OUTSTANDING`` and
``BEAT_DEPTH`` (4 each) the report queue, the report writes in flight and the payload beat
queue. ``CONTEXTS`` and ``CARRIERS`` must be powers of two from 2 and the other counts at
least 1. No count may exceed its full size, and elaboration stops with an error on any other
value. With ``UNIT_PARAMS="OUTCOME_SOURCES 2 CONTEXTS 4 REPORT_DEPTH 2 OUTSTANDING 2 BEAT_DEPTH
2" NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000 scripts/synth.sh pbd_output rtl/top/top.f`` the
unit has 28,131 cells and both payload macros, with +229.3 ps before placement (commit
c74a31c), against 73,881 cells and +155.7 ps at full size (commit 42aa94e). Both worst paths
start at input ports. Note that the worst path between registers, from the carrier
pick of the report order through the context reads, is shorter in the reduced unit (+726.2 ps
against +567.6 ps), because its read multiplexers select among four contexts instead of 32.
Eight contexts alone, with every other count at full size, keep more of that path but take
39,505 cells.
