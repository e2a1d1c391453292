Interface specification
=======================

Petropolis-BDM is seen from outside through six port groups: the sample stream from the
channelizer, the system time inputs, an AXI4 memory master, the payload stream, an APB4
register slave with one interrupt, and two debug event wires. Everything you need to drive
and check an instance is on this page and in :doc:`registers`. All ports belong to one clock
domain, ``i_clk`` at 600 MHz, and one synchronous active-low reset, ``i_rst_n``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock, 600 MHz. One tick of system time is one cycle.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_axis_sample_tvalid``, ``tready``
     - in, out
     - 1
     - Sample stream handshake.
   * - ``s_axis_sample_tdata``
     - in
     - 24
     - One complex sample: I in bits 11:0, Q in bits 23:12, two's complement.
   * - ``s_axis_sample_tid``
     - in
     - 3
     - Carrier number.
   * - ``s_axis_sample_tuser``
     - in
     - 17
     - Bit 0 marks the carrier's first sample of a frame. Bits 16:1 carry that frame's
       number modulo 2^16 and are only read when bit 0 is set.
   * - ``i_sample_count``
     - in
     - 64
     - System sample counter, incremented once a cycle.
   * - ``i_frame_pulse``
     - in
     - 1
     - One-cycle pulse in the cycle in which ``i_sample_count`` equals a frame start.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels: 64-bit address, 128-bit data, 4-bit ID. Report writes.
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels: 64-bit address, 128-bit data, 4-bit ID. Descriptor reads.
   * - ``m_axis_payload_tvalid``, ``tready``
     - out, in
     - 1
     - Payload stream handshake.
   * - ``m_axis_payload_tdata``, ``tkeep``, ``tlast``
     - out
     - 64, 8, 1
     - Payload bytes, byte 0 in bits 7:0.
   * - ``m_axis_payload_tid``
     - out
     - 3
     - Carrier of the burst.
   * - ``m_axis_payload_tuser``
     - out
     - 32
     - Bits 15:0 the descriptor's tag, bits 31:16 the burst's sequence number.
   * - ``s_apb_*``
     - 
     - 
     - APB4 slave: ``psel``, ``penable``, ``pwrite``, ``paddr`` (16), ``pwdata`` (32),
       ``pstrb`` (4), ``pprot`` (3), ``pready``, ``prdata`` (32), ``pslverr``.
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.
   * - ``i_debug_event``, ``o_debug_event``
     - in, out
     - 1
     - Chip-level debug events between instances, see debug run control below.

Reset
-----

A reset clears the whole instance. All bursts, contexts, buffers, ring indices and
statistics are lost, and software must initialize the registers and rings again.

``i_rst_n`` is sampled at the rising edge of ``i_clk``. Below, edge A is the first edge at which
``i_rst_n`` is sampled low, and edge B the first later edge at which it is sampled high, so the
reset lasts B - A cycles. It must last at least two cycles.

``i_rst_n`` is used only as the synchronous reset of registers, and no valid, ready or RAM
enable is gated with it. It reaches the port registers and one reset pipeline register for each
unit, from which that unit's own reset tree starts with a whole cycle. A unit is therefore
cleared at edges A+1 to B and runs from edge B+1, while the port registers are cleared at edges
A to B-1 and run from edge B, so the ports are quiet from the first edge of the reset. The
outputs that carry a handshake or an event behave as follows. Every other output has no
meaning while its valid is low.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Output
     - Low
     - First high
   * - ``s_axis_sample_tready``
     - in every cycle after an edge at which ``i_rst_n`` is low (after edges A to B-1)
     - in the cycle after edge B, so a sample can first be accepted at edge B+1
   * - ``m_axi_rready``, ``m_axi_bready``
     - as above
     - in the cycle after edge B
   * - ``s_apb_pready``
     - as above
     - in the cycle after edge B
   * - ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axis_payload_tvalid``
     - as above, and in the cycle after edge B
     - not before the cycle after edge B+1, and in practice only after ``CTRL.ENABLE`` is set
   * - ``s_apb_pslverr``, ``o_irq``, ``o_debug_event``
     - as above
     - as in normal operation

In the cycle that ends at edge A every output still has its value from before the reset, so a
transfer that completes at edge A completes normally on every link, and whatever the instance
took in it is then cleared with the rest of its state. A transfer that has not completed by
edge A is abandoned.

The minimum of two cycles comes from the reset pipeline. After a reset of one cycle the units
would be cleared only at edge B, so in the cycle that ends there they would still hold their
state from before the reset while the port registers already run. A read with its setup phase
in that cycle would return a register value from before the reset, and ``o_irq`` or
``o_debug_event`` could rise for a cycle from that state. No unit needs a longer reset. Every free list,
owner table and valid bit is a register that one edge clears, the free page list hands out its
fresh pages from a counter before it uses its RAM, and no RAM is cleared or read before it is
written. The longest wait after release is in the time plan engine, which issues no descriptor
read in the first four cycles after it leaves reset while its sizing pipeline refills.

The AMBA AXI and ACE Protocol Specification (section A3.1.2, Reset) requires a master to drive
ARVALID, AWVALID and WVALID low during reset and lets it raise them only at a rising edge after
ARESETn is high. The AMBA 4 AXI4-Stream Protocol Specification requires TVALID low during reset
in the same way. The rule above meets both. APB sets no requirement on PREADY during reset, and
``pready`` is low so that no transfer completes while the register file is in reset.

The AXI, AXI4-Stream and APB links take the same reset as the instance, as AMBA requires of
an interface reset. To reset one instance while the interconnect keeps running, you first
clear ``CTRL.ENABLE`` and wait for ``STATUS.IDLE``. Idle means that no descriptor, burst, AXI
transaction or payload packet is in flight. While a carrier is enabled or has a rate change
pending, a sample in the ingest also keeps IDLE low, so IDLE can stay low for as long as the
channelizer streams. After a report write error, clearing the enable bit lets the bursts in
flight finish, discards and counts their reports, and releases their contexts, so idle is
still reached.

Port registers
--------------

The sample, time, AXI and payload ports enter through a register or leave one. The streaming
and AXI ports have a full register slice (``pbd_skid``), which registers valid, data and
ready. Its ready is low in reset and while it holds two beats that the logic behind it has not
taken. The slices, the time input register, the APB response registers and the registers of
``o_irq`` and ``o_debug_event`` take ``i_rst_n`` directly, as Reset above describes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Ports
     - Register
     - Cycles added
   * - ``s_axis_sample_*``
     - full slice behind the SAMPLE_IN gate
     - 1
   * - ``i_sample_count``, ``i_frame_pulse``
     - one register stage
     - 1
   * - ``m_axi_r*``, ``m_axi_b*``
     - full slice
     - 1
   * - ``m_axi_ar*``, ``m_axi_aw*``, ``m_axi_w*``
     - full slice outside the DESC_READ and REPORT_WRITE gates
     - 1
   * - ``m_axis_payload_*``
     - full slice ahead of the PAYLOAD_OUT gate
     - 1

The time inputs are delayed by the same cycle as the samples, so a frame pulse and the markers
keep their order as seen at the ports. The sample and payload streams keep their stop gates at
the port, so that a stop holds ``s_axis_sample_tready`` low at once (from the first marker
after the reference on, see Granularity) and a payload monitor sees the handshake at the port.
``s_axis_sample_tready`` and ``m_axis_payload_tvalid`` are therefore the slice's registers
gated by the gate's state. The sample slice takes one sample a cycle as long as the ingest does,
so it does not lower ``s_axis_sample_tready`` outside a debug stop.

The AXI write address and data channels have separate slices, so write data can reach the
ports before its address when ``m_axi_awready`` is low, as AXI4 allows. A monitor on the report
writes sees a data beat in the cycle in which it passes REPORT_WRITE, one or more cycles before
the beat leaves the port.

Time base
---------

Absolute time is ``i_sample_count`` in ticks of 1/600 MHz. Frames have a fixed period, set
in ``FRAME_PERIOD``, which must be a nonzero multiple of 128 ticks. Change it only while
``CTRL.ENABLE`` is clear.

Carrier ``c`` runs at rate ``k(c)`` from 2 to 7, or is disabled. Its samples are
``2^k`` ticks apart (600/2^k Msample/s) and it carries two samples a symbol, so its symbol
rate is 300/2^k Mbaud (75 to 2.34 Mbaud). The channelizer delivers at most one sample a cycle
in total, so the sum of ``2^-k`` over the enabled carriers must not exceed one.
The channelizer must send every sample of an enabled carrier. It may hold the stream, but it
must not skip samples.

The first frame pulse at the ports from the setup cycle of the write that sets ``CTRL.ENABLE``
on gives the reference time ``T_ref`` (``FRAME_REF``). The computed frame starts are
``T_ref + m * FRAME_PERIOD`` for every whole ``m``.

The first marker after the reference pulse is the first one that the sample port takes in a
later cycle than the pulse. Until that marker has been taken, the sample port takes every beat
in the cycle in which it is offered, also during a debug stop, and every one of those samples is
dropped, so the instance adds no delay of its own. The marker is placed in one of two ways:

* If the instance has kept the frame numbering from before ``CTRL.ENABLE`` was cleared (see
  Keeping the frame numbering), the marker's frame starts where its number puts it, as for every
  later marker.
* Otherwise it belongs to the latest computed frame start at or before its own cycle, ``S_1``,
  and the number ``N_1`` that it carries is the number of that frame. The channelizer's latency
  from a frame start to the cycle in which the port takes that marker must then be below one
  frame period. This latency includes any queue that the channelizer still holds, whatever left
  it, so after a reset of the instance, a change of ``FRAME_PERIOD`` or a new frame timing the
  channelizer must start with an empty queue.

Frame ``n`` then starts at ``S_1 + (n - N_1) * FRAME_PERIOD``, where ``n`` is unwrapped from
the 16-bit marker field. A carrier's sample ``i`` after its marker of frame ``n`` is stamped
with that frame start plus ``i * 2^k``. The channelizer may start any number of frames after the
reference.

Later frame pulses are only compared with the computed frame starts. A pulse that does not
fall on one sets the sticky frame-mismatch error and its interrupt, and a missing pulse sets
nothing. An extra pulse therefore gives one error and leaves the later pulses correct. After
the first marker, stamps follow the frame numbers alone. Holding the stream for any length
then changes no stamp.

The stream time of a carrier is the stamp of its latest ingested sample. A carrier that has
had no sample since enable takes the newest frame start seen on any carrier. Every decision
that depends on time uses the stream time of the carrier concerned and never the arrival
cycle of a sample, so a stall of the input changes no decision.

Descriptors are fetched only once a frame marker has been ingested after the reference pulse,
because every check needs a stream time. ``FRAME_REF`` holds the reference taken after the
latest enable and reads zero while the instance is disabled.

All carriers are disabled after enable. A rate-change descriptor enables, changes or
disables a carrier from a given frame start on. Samples of a disabled carrier, and samples
of a carrier before its first marker, are dropped and counted in ``DROPPED_SAMPLES``.

Keeping the frame numbering
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A debug stop holds the sample port and leaves a queue in the channelizer. At the full input
rate the channelizer can never send ahead of what it produces, so the queue stays for as long
as it streams, and a first marker placed by its own cycle would land whole frames late. The
instance therefore keeps the frame numbering, once it has one, when ``CTRL.ENABLE`` is cleared:
the frame starts ``S_1 + (n - N_1) * FRAME_PERIOD`` and the newest marker. While the bit is
clear, the ingest goes on following those frame starts and the markers of every carrier, and
after the bit is set again the first marker after the reference takes its frame start from its
number. Each carrier's first marker after the clear is unwrapped against the newest marker of
any carrier, as after a reset.

The numbering is dropped, and the next first marker is placed by its own cycle, when any of
these happens from the completing cycle of the APB write that clears ``CTRL.ENABLE`` until the
port takes the first marker after the next reference:

* a cycle passes in which the sample port is offered no beat;
* the stored value of ``FRAME_PERIOD`` changes;
* the reference pulse does not fall on a frame start of the kept numbering;
* the instance is reset.

The reference pulse is never checked against the old frame starts as a later pulse is, so an
off-grid reference pulse sets no frame-mismatch error, and pulses while the bit is clear are not
checked. With a kept numbering, the stream times after the new reference are the stamps of the
samples that the channelizer still had queued, which can lie before ``FRAME_REF``.

Between the clear and that first marker, a channelizer with samples waiting must offer one in
every cycle, so a cycle without a beat shows that it holds no queue. It must keep its frame
numbers running while it does so. It may start a new numbering only across a reset of the
instance, or while ``CTRL.ENABLE`` is clear and after a cycle without a beat, so reconfigure the
channelizer after clearing the bit, not before. A reset, a change of ``FRAME_PERIOD`` or an off-grid reference pulse drops the
numbering, and the first marker after the reference then carries the channelizer's whole queue
in its latency (see above).

Clearing enable
~~~~~~~~~~~~~~~

Clearing ``CTRL.ENABLE`` returns the time base and the carrier schedule to their state after
reset, in the ingest and in the time plan engine alike, except that the ingest can keep the
frame numbering (see Keeping the frame numbering). While the bit is clear:

* every carrier is disabled, and every pending rate change is discarded, including one that was
  acknowledged and whose effective frame start has not come yet;
* the frame reference is dropped, ``FRAME_REF`` reads zero, stream times are not valid and no
  descriptor is fetched;
* the engine forgets the last accepted burst of every carrier, so the order and overlap checks
  of the next schedule do not look at bursts of the old one;
* a descriptor that the engine decides (one fetched before the clear) is reported with status
  invalid, whatever its type, and no rate change reaches the ingest.

Samples keep being accepted and are dropped and counted, and they do not hold ``STATUS.IDLE``
low. Per-carrier sequence numbers are kept.

A burst that was accepted before the clear is settled by how much of its window the pool
holds. The window runs from the window start to 32 symbols and 12 samples after the burst's end
time. A burst whose window is stored in full carries on and is reported as usual. Every other
burst that still waits for samples is ended with exactly one report with status overrun and
bytes 12 to 27 zero, and its pages, its context and any LLR buffer it holds are released. This
holds whether the burst was still waiting for its first sample, partly stored, or already
detected. The one exception is a burst whose last pilot period the datapath has already taken
up, because every sample it needs is then stored. It is decoded and reported with its CRC
verdict, as after a page shortage (see Errors and their outcomes). Reports of a carrier stay in
sequence order, and the bursts of the carrier that are accepted after ``CTRL.ENABLE`` is set
again are reported normally.

``STATUS.IDLE`` is set once these reports are written and the bursts that carry on have been
decoded and reported. A burst that carries on has its last symbol before the clear, so its
verdict comes within the latency of Performance, and ``STATUS.IDLE`` follows once the write
responses of the report ring have returned. The time to IDLE therefore depends on the
interconnect, and no bound in cycles is given.

When you set ``CTRL.ENABLE`` again, the next frame pulse gives a new reference as described
above, and every carrier must be enabled again by a rate-change descriptor. Set the bit again
only once ``STATUS.IDLE`` is set, because a descriptor still under check would otherwise be
decided against the old schedule.

The schedule is cleared rather than kept because both units then agree on every carrier's
rate without exchanging state, and because a new reference can start a new frame timing.

Burst format
------------

A burst on one carrier is a sequence of symbols at two samples a symbol, shaped by a
root-raised cosine pulse with roll-off 0.25:

#. a unique word (UW) of 32 to 128 QPSK symbols, taken from entry ``UW index`` of the UW
   table (``UW_LENGTH`` and ``UW_SYMBOLS`` registers);
#. pilot periods, each of ``pilot pitch`` data symbols (1 to 256) followed by a pilot block of
   ``pilot block length`` symbols (1 to 15). The last period holds the remaining data
   symbols. A pilot block closes every burst.

The burst has ``Nd`` data symbols, ``P = ceil(Nd / pitch)`` pilot blocks and
``Ntot = UW length + Nd + P * pilot block length`` symbols. ``Ntot`` must be at least 128,
and ``P`` must not exceed 255. The pitch of a burst of ``Nd`` data symbols must therefore be at
least ``ceil(Nd / 255)`` (10 for 2,400 data symbols), and a pitch of 1 allows at most 255 data
symbols.
The pilot pitch must not exceed twice the UW length, because the frequency estimate from a
short UW leaves the first pilot's phase ambiguous beyond that distance at the lowest
operating points.

The descriptor's start time is the tick of the centre sample of the first UW symbol and
must lie on the carrier's sample grid. The burst may arrive up to 32 symbols early or late
and with a frequency offset of up to 2.5% of the symbol rate. The instance stores the
carrier's samples from 32 symbols and 12 samples before the start to 32 symbols and 12
samples after the nominal last symbol.

Symbol maps
~~~~~~~~~~~

All constellations have unit average energy. Bits are taken in the order of the bit
interleaver's output ``f`` (TS 38.212 section 5.4.2.2).

UW and pilot symbols
   UW symbol ``n`` is the 2-bit value ``s`` at bits ``2n+1:2n`` of the UW entry and maps to
   ``((1 - 2 s[0]) + j (1 - 2 s[1])) / sqrt(2)``. Every pilot symbol is
   ``(1 + j) / sqrt(2)``.

QPSK
   Bits ``(b0, b1)`` map to ``((1 - 2 b0) + j (1 - 2 b1)) / sqrt(2)``, as in NR.

8PSK
   Bits ``(b0, b1, b2)`` form ``v = 4 b0 + 2 b1 + b2``. The point is ``exp(j pi p / 4)`` with
   ``p`` the entry ``v`` of the Gray table 0, 1, 3, 2, 7, 6, 4, 5.

16APSK
   Four points on an inner ring at angles ``pi/4 + p pi/2`` (``p`` = 0 to 3) and twelve on an
   outer ring at ``pi/12 + (p - 4) pi/6`` (``p`` = 4 to 15). The ring ratio ``gamma`` is
   ``APSK_RATIO[rate index]`` (unsigned Q4.12), and the radii satisfy
   ``(4 R1^2 + 12 R2^2) / 16 = 1`` with ``R2 = gamma R1``. Bits ``(b0, b1, b2, b3)`` form
   ``v = 8 b0 + 4 b1 + 2 b2 + b3``, and the point index is the 4-bit field ``v`` of
   ``APSK_LABELS[rate index]``.

Forward error correction
~~~~~~~~~~~~~~~~~~~~~~~~

The code is the subset of NR LDPC base graph 2 defined in 3GPP TS 38.212 sections 5.1, 5.2.2,
5.3.2 and 5.4.2, with one code block a burst:

* CRC24A is attached to the ``A`` payload bits (24 to 1896), giving ``K' = A + 24``.
* ``Kb`` is 10 if ``K' > 640``, 9 if ``K' > 560``, 8 if ``K' > 192`` and 6 otherwise.
  ``Zc`` is the smallest lifting size of any set with ``Kb * Zc >= K'``, at most 192.
  ``K = 10 Zc``, and the ``F = K - K'`` filler bits take the information positions
  ``K'`` to ``K - 1``.
* The codeword has ``N = 50 Zc`` bits and the circular buffer is the whole codeword
  (no limited buffer rate matching).
* Rate matching uses redundancy version 0 (``k0 = 0``), skips filler positions, and repeats
  from the start of the buffer when ``E = Nd * Qm`` exceeds ``N - F``. The bit interleaver has
  ``Qm`` rows (2, 3 or 4). For 8PSK the same rule is applied with three rows.
* A burst is invalid unless ``10 K' <= 9 E``.

Descriptor ring
---------------

Descriptors are read from a ring of ``2^DESC_SIZE_LOG2`` slots of 32 bytes at ``DESC_BASE``,
which must be 32-byte aligned. ``DESC_PRODUCER`` is written by software and
``DESC_CONSUMER`` is kept by the instance. Both are free-running 32-bit counts, the slot of
index ``i`` is ``i mod 2^DESC_SIZE_LOG2``, and the ring is empty when they are equal. A
descriptor is read only after software has advanced the producer index past it, and the
consumer index advances when the descriptor has been read. Fields are little-endian.

Burst descriptor:

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - Type, 0x01
   * - 1
     - 1
     - Carrier (bits 2:0, other bits zero)
   * - 2
     - 2
     - Tag, returned in the report and the payload's ``tuser``
   * - 4
     - 1
     - Modulation: 0 QPSK, 1 8PSK, 2 16APSK
   * - 5
     - 1
     - Rate index (bits 3:0), selects the 16APSK ring ratio and labels
   * - 6
     - 1
     - UW index (bits 2:0)
   * - 7
     - 1
     - Pilot block length, 1 to 15 symbols
   * - 8
     - 2
     - Pilot pitch, 1 to 256 data symbols
   * - 10
     - 2
     - Payload bits ``A``, 24 to 1896
   * - 12
     - 2
     - Data symbols ``Nd``, 1 to 16383
   * - 14
     - 2
     - Zero
   * - 16
     - 8
     - Start time in ticks
   * - 24
     - 8
     - Zero

Rate-change descriptor:

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - Type, 0x02
   * - 1
     - 1
     - Carrier
   * - 2
     - 2
     - Tag
   * - 4
     - 1
     - New rate ``k`` from 2 to 7, or 0 to disable the carrier
   * - 5
     - 11
     - Zero
   * - 16
     - 8
     - Effective time, the start of the frame from which the new rate applies
   * - 24
     - 8
     - Zero

Descriptor checks
~~~~~~~~~~~~~~~~~

Each descriptor is checked in the order below, and the first rule that fails gives its
report status. A descriptor that passes every check is accepted.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Status
     - Rule
   * - invalid (5)
     - An unknown type, a field out of range, a non-zero reserved field, a UW entry of length
       0, a pilot pitch over twice the UW length, more than 255 pilot blocks, fewer than 128
       symbols, a code rate over 0.9, a start off the carrier's sample grid, a start more than
       2^30 ticks after the carrier's stream time, or a carrier that is disabled at the window
       start. A rate change is also invalid if its effective time is not ``FRAME_REF`` plus
       zero or more whole frame periods, which with a kept frame numbering can exclude frames
       that start after the carrier's stream time.
   * - late (6)
     - The window start (start time less 32 symbols and 12 samples) is not later than the
       carrier's stream time plus ``SETUP_MARGIN``. A rate change is late unless its
       effective time is later than the carrier's stream time plus ``SETUP_MARGIN``.
   * - overlap (7)
     - The burst starts at or before the end of the previous accepted burst of its carrier,
       or its stored samples cross a pending rate change of its carrier. A rate change is
       rejected when an accepted burst of its carrier still has stored samples at or after
       its effective time.
   * - over capacity (3)
     - The worst-case decode demand of accepted bursts that end near this burst's end
       exceeds the bound given in the specification.

Bursts of one carrier must appear in the ring in start-time order and must not overlap.
Their sample windows may overlap. A burst takes the rate of its carrier that is in force at
its window start. Every descriptor gets exactly one report.

Fetching pauses while no burst context (32) is free or while the report ring has no slot for
every descriptor in flight, so a full table never drops a descriptor. A burst's context is free
again once its report has been written and the sample pool has closed the burst, whichever unit
ended it. The pool closes a burst when it has walked the release that frees its last pages, and
that release can wait behind other releases after the report is written. An AXI read error halts
fetching, sets the sticky descriptor-read error and its interrupt, and nothing from the failed
beat is used. A read address can still leave the port up to two cycles after the beat with the
error response. Its data is discarded and not consumed. Fetching stays halted until reset.

Report ring
-----------

Reports are written to a ring of ``2^REPORT_SIZE_LOG2`` slots of 32 bytes at
``REPORT_BASE`` (32-byte aligned). ``REPORT_PRODUCER`` is kept by the instance and
``REPORT_CONSUMER`` is written by software, with the same index rules as the descriptor ring.
A report's two beats are written and their write response received before the producer index
advances past it and before the report interrupt is raised. A write error halts report
writing, sets the sticky report-write error and its interrupt, and leaves the producer index
where it was.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Byte
     - Size
     - Field
   * - 0
     - 1
     - Descriptor type (0x01 burst, 0x02 rate change)
   * - 1
     - 1
     - Status, see below
   * - 2
     - 1
     - Carrier, bits 2:0 of the descriptor's carrier byte
   * - 3
     - 1
     - LDPC iterations used (bits 3:0), 0 when not decoded
   * - 4
     - 2
     - Tag
   * - 6
     - 2
     - Sequence number of the burst on its carrier (accepted bursts only). The first accepted
       burst of each carrier after reset has sequence number 0.
   * - 8
     - 4
     - Descriptor index (the ring index the descriptor was read from)
   * - 12
     - 2
     - Es/N0 in dB, signed Q8.8 (see below)
   * - 14
     - 2
     - UW metric, unsigned Q8.8: the number of 8-symbol UW segment pairs times the squared
       correlation coefficient of the UW with the window at the detected lag. It does not
       depend on the signal level.
   * - 16
     - 4
     - Frequency offset, signed, in 2^-24 cycles per symbol
   * - 20
     - 4
     - Timing offset, signed, in 1/256 sample: detected minus nominal start
   * - 24
     - 4
     - Latency in cycles from the nominal centre of the burst's last symbol (its end time) to
       its CRC verdict, by ``i_sample_count``, clamped at zero
   * - 28
     - 2
     - Payload length in bytes, 0 when no payload was sent
   * - 30
     - 2
     - Zero

Bytes 12 to 27 are meaningful only for bursts that were detected (status 0 or 1, and 4 when
a page shortage ended the burst after detection). Other reports hold zero there. An overrun burst
reports Es/N0 as zero, because its estimate needs a decoder result.

The Es/N0 of a decoded burst whose codeword converged is fitted against the decoded symbols.
The decoded codeword gives every sent point, and the first 1,024 data symbols are fitted with one
complex gain in every segment of 32 data symbols, one for each ring of a segment for 16APSK, so
that neither a slow phase or gain error left by tracking nor a decision that such an error
turned counts as noise. This choice depends only on the decode, so a held stream or a debug
stop never changes it. The fit is reported as it is, for every modulation and
label table.

A converged burst with no more data symbols than fitted gains, which no accepted descriptor
gives, is decoder-aided instead: the correlation of
the data symbols is corrected with every channel LLR whose sign disagrees with the decoded
codeword, so that it is close to a data-aided estimate over all data symbols. For QPSK and 8PSK
bursts whose estimate reaches 6 dB, the signal is then fitted with its own complex gain in every
segment of 16 data symbols, so that a slow phase or gain error left by tracking does not lower
the report. Every other
decoded burst, CRC pass or fail, reports the combined estimate: a blind decision-directed
estimate over the data symbols and a data-aided estimate over the UW and pilot symbols,
averaged with weights that follow their expected spreads. A converged burst that is not fitted
and whose decoder-aided value lies more than 1 dB below its combined estimate reports the combined
estimate, because a tracking error large enough to move symbols across decision boundaries
adds to the disagreement as if it were noise. A 16APSK burst that is not fitted also reports the
combined estimate when the labels of its rate index do not match the reset labels, that is,
when they are not a permutation of the 16 points or some pair of points differs in another
number of bits than under the reset labels, because the decoder-aided correction holds only
for such labels. The demapper page gives every estimate exactly.

The accuracy target is within ±0.5 dB from 0 to 15 dB for bursts of 1,000 data symbols or
more. It covers every modulation and code rate, CRC pass and fail, ring ratios from 2.0 to 4.0
and every label table, with two statistics at each integer Es/N0, taken against the Es/N0 on
the channel: the mean error within ±0.5 dB, and the 95th percentile of the absolute error at
most 0.5 dB.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Code
     - Status
     - Meaning
   * - 0
     - CRC pass
     - Decoded, CRC24A passed, payload sent
   * - 1
     - CRC fail
     - Decoded at the iteration limit or with a failing CRC, no payload
   * - 2
     - no detect
     - The UW peak did not exceed the threshold
   * - 3
     - over capacity
     - Rejected by the capacity rule, or no free sample page at window open
   * - 4
     - overrun
     - No free page or page-table entry while the burst was being stored, or ``CTRL.ENABLE``
       cleared before the burst's window was stored (bytes 12 to 27 zero, pages released)
   * - 5
     - invalid
     - Malformed or unsupported descriptor
   * - 6
     - late
     - Window start or effective time already past
   * - 7
     - overlap
     - Out of order or overlapping, or in conflict with a rate change
   * - 8
     - rate change
     - Rate-change descriptor accepted

Ordering
~~~~~~~~

Reports of accepted bursts are written in sequence order per carrier, whatever their status.
Reports of rejected descriptors and rate-change acknowledgements are written in descriptor
order as the descriptors are checked. The order between carriers, and between a rejection and
the burst reports of other descriptors, is free. Every report field except the latency depends
only on the samples and the descriptors, so a run that is stopped and continued writes the
same reports apart from that field.

Payload stream
--------------

Every burst whose CRC passed sends one packet of ``ceil(A / 8)`` bytes. Payload bit ``a_0``
is bit 7 of byte 0, byte 0 is in ``tdata[7:0]``, and unused bits of the last byte are zero.
``tkeep`` is all ones except on the last beat, where it is contiguous from bit 0, and
``tlast`` marks the last beat. ``tid`` is the carrier and ``tuser`` carries the tag and the
sequence number. Packets of one carrier leave in sequence order, and the order between
carriers is free. Back-pressure on ``tready`` fills the payload buffers and then holds decode
jobs, and no data is lost.

The latency figures under Performance assume a stream that is never held. Beyond the eight
payload buffers, the output path holds up to seven beats. While ``tready`` is low and all eight
buffers hold payloads, the next decode job waits in the scheduler. After ``tready`` returns, a
buffer is free again within one packet, and the waiting jobs are dispatched in end-time order.
While no burst waits for an LLR buffer, a burst's verdict then comes at most 15,000 cycles plus
the number of cycles in which ``tready`` was low after the burst's last sample, after its last
symbol. A longer hold fills every LLR buffer with waiting jobs, so new bursts wait in the pool
for a buffer and can end overrun when the pool runs out of pages. No latency bound is given once
a burst has waited for an LLR buffer.

Errors and their outcomes
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Malformed, unsupported, far-ahead or disabled-carrier descriptor
     - Report with status invalid
   * - Window start or effective time already past
     - Report with status late
   * - Out of order or overlapping burst, or a rate change in conflict
     - The later descriptor is reported with status overlap
   * - Decode demand over the bound, or no free page at window open
     - Report with status over capacity, no sample stored
   * - No free page or page-table entry later
     - Burst aborted, report with status overrun, its pages and buffer released, unless the
       datapath has taken up the burst's last period (see below)
   * - ``CTRL.ENABLE`` cleared before a burst's window is stored
     - Burst ended, report with status overrun and bytes 12 to 27 zero, its pages, context and
       buffer released, unless the datapath has taken up the burst's last period (see below)
   * - UW not found
     - Report with status no detect
   * - Decoder not converged or CRC failed
     - Report with status CRC fail, no payload
   * - AXI error on a descriptor read
     - Fetching halts, sticky error and interrupt
   * - AXI error on a report write
     - Report writing halts, sticky error and interrupt, producer index not advanced
   * - Frame pulse off the computed frame start
     - Sticky error and interrupt, stamps unchanged
   * - Sample of a disabled carrier or before its first marker
     - Dropped and counted
   * - Payload back-pressure
     - Payload buffers fill, then decode jobs wait, nothing lost

A burst gets exactly one report. The symbol datapath alone decides whether a page failure or a
clear of ``CTRL.ENABLE`` after the window notice ends the burst, and it decides once, when it
takes up the burst's last pilot period (a chunk starts in that period, or a running chunk
carries on into it). The datapath does
that only when every sample word of the period is stored. A failure seen before that point ends
the burst with status overrun. A failure after it is moot, because every sample the burst needs
is stored, so the burst is decoded and reported with its CRC verdict. Either way the pages, the
LLR buffer, the payload buffer and the context are released once.

Shared resources
----------------

Requests that meet on one resource are resolved as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Resource
     - Outcome
   * - Report ring slot
     - Reserved when a descriptor is fetched, so every descriptor has its slot before it is
       checked. Per-carrier burst order as above, otherwise free.
   * - AXI master
     - Reads (descriptors) and writes (reports) use separate channels and never wait for each
       other.
   * - Register written by software and the instance in one cycle
     - Write-one-to-clear interrupt bits: a new event in the same cycle as the clear leaves the
       bit set. Counters: an increment in the same cycle as a software write is lost, and
       the written value stands.
   * - Two bursts ending together
     - Decoded in end-time order, ties broken by the lower carrier number.

Register access
---------------

The APB4 slave takes each request into registers in its setup phase and drives ``pready`` and
``pslverr`` from registers. A register that the instance changes (status, interrupt status,
counters and the values of other units) is sampled in the setup phase. Every other register
changes only by an APB write, so it still holds its value of the setup phase in the access
phase. ``prdata`` does not leave a register. In the access phase it is selected from those
samples and registers by the registered address and ORed with the read register of the debug
window, so a read returns the value of its setup phase. Registers outside the debug window
answer with no wait state. Registers in the debug window (0x0800 to 0x0FFF) answer with a fixed
number of wait states, because their address decode, their read multiplexers and the read value
are registered stages. The register map is given in
:doc:`registers`.

Cycle timing
~~~~~~~~~~~~

Cycles are counted from the setup phase of a transfer, cycle T, in which ``psel`` is high and
``penable`` is low. The access phase starts in cycle T+1 and ends in the completing cycle, in
which ``pready`` is high. The number of wait states depends only on the address:

.. list-table::
   :header-rows: 1
   :widths: 28 14 18 40

   * - Address
     - Wait states
     - Completing cycle
     - A read returns the value the register holds in
   * - 0x0800 to 0x0FFF
     - 4
     - T+5
     - cycle T+3
   * - Every other address
     - 0
     - T+1
     - cycle T

The rule covers reads and writes alike, and undefined and unaligned addresses take the wait
states of their address range. In the access phase of a debug window transfer, ``pready`` is low
in cycles T+1 to T+4 and high in cycle T+5.

In the completing cycle, ``prdata`` holds the read value of a read without error and zero for
a write or for a read that ends with ``pslverr``. ``pslverr`` is high in the completing cycle of
a transfer to an undefined or unaligned address, as :doc:`registers` lists, and low in every
other cycle. ``pready`` is high in every cycle that is neither a wait state nor a cycle after
an edge at which ``i_rst_n`` is low, so it is also high while no transfer is in progress. ``prdata`` has no meaning outside
a completing cycle.

Writes
~~~~~~

A write takes effect at the end of its completing cycle, in both address ranges, and the
register shows the new value from the next cycle on. The instance takes ``paddr``, ``pwrite``,
``pwdata`` and ``pstrb`` in the setup phase, so it ignores any change of them in the access
phase. ``pprot`` is ignored. For a command bit of ``DBG_CTRL`` the completing cycle is the
source cycle of the event (see Events below). A write that meets an update by the instance in
the same cycle is resolved as Shared resources above says.

Back-to-back transfers
~~~~~~~~~~~~~~~~~~~~~~

A new setup phase can follow the completing cycle directly, with ``psel`` kept high. A transfer
then takes two cycles outside the debug window and six inside it. Every read returns the effect
of every write that completed before its setup phase. This holds for a read of
``DBG_READ_DATA`` after a write of ``DBG_READ_SELECT`` as well, which returns the newly selected
object.

Reset
~~~~~

``pready`` is low in every cycle after an edge at which ``i_rst_n`` is low, which is from edge A
to edge B as Reset above names them. A transfer whose completing cycle ends at edge A or before
completes normally, and a write that completes at edge A takes effect before the reset clears
the register with all others. A transfer whose completing cycle has not been reached by edge A
is abandoned and has no effect, and the requester must start it again after reset. A setup
phase in the cycle that ends at edge B, the first cycle with ``i_rst_n`` high, is served with
the timing above, so it completes at edge B+1 outside the debug window. A read in it returns
the values after reset.

Debug run control
-----------------

You can stop the whole instance in a consistent state, read its state over APB, and then
continue or single-step it. The method is the communication-centric run/stop debug of the
CSAR debug chapter in *Multi-Core Embedded Systems* (section 5.6.2, Monitors, to section 5.6.5,
Event Distribution Interconnect). Monitors watch the streams between units and raise
events. An event network carries every event to every stop gate with one fixed latency. A stop
gate sits on every valid/ready stream between units and on the external ports, and stops the
stream by holding its handshake. Every unit keeps computing until it is idle or waits on a
closed gate, so a stopped instance holds still and its state can be read. The registers are
described in :doc:`registers` (debug registers).

Stop gates
~~~~~~~~~~

Each gate has a number, which selects it in ``DBG_GRANULARITY``, ``DBG_CTRL.STEP_GATE`` and
``DBG_GATE_STOPPED``.

.. list-table::
   :header-rows: 1
   :widths: 8 24 36 32

   * - Gate
     - Name
     - Stream
     - Burst and transaction
   * - 0
     - SAMPLE_IN
     - ``s_axis_sample`` into the ingest
     - element only
   * - 1
     - DESC_READ
     - AXI read channels (descriptor fetch)
     - transaction only
   * - 2
     - REPORT_WRITE
     - AXI write channels (report writes)
     - transaction only
   * - 3
     - PAYLOAD_OUT
     - ``m_axis_payload``
     - packet
   * - 4
     - RATE
     - rate changes, time plan to ingest
     - element
   * - 5
     - POOL_SAMPLE
     - stamped samples, ingest to pool
     - element
   * - 6
     - WINDOW
     - window notices, pool to detector
     - element
   * - 7
     - FILL
     - fill notices, pool to datapath
     - element
   * - 8
     - DETECT_READ
     - pool read requests of the detector
     - element
   * - 9
     - COARSE_READ
     - pool read requests of the coarse estimator
     - element
   * - 10
     - DATAPATH_READ
     - pool read requests of the datapath
     - element
   * - 11
     - DETECT_RELEASE
     - page releases, detector to pool
     - element
   * - 12
     - DATAPATH_RELEASE
     - page releases, datapath to pool
     - element
   * - 13
     - DETECT_RESULT
     - detector results, detector to coarse estimator
     - element
   * - 14
     - COARSE_INIT
     - initial burst state, coarse estimator to datapath
     - element
   * - 15
     - COARSE_METRICS
     - report metrics, coarse estimator to output
     - element
   * - 16
     - DATAPATH_SYMBOL
     - symbols, datapath to tracking
     - burst, chunk
   * - 17
     - TRACK_TIMING
     - timing updates, tracking to datapath
     - element
   * - 18
     - TRACK_SYMBOL
     - symbols, tracking to demapper
     - burst, chunk
   * - 19
     - DEMAP_LLR
     - LLRs, demapper to rate recovery
     - burst, chunk
   * - 20
     - DEMAP_ESN0
     - Es/N0 metrics, demapper to output
     - element
   * - 21
     - LLR_REQUEST
     - LLR buffer requests, datapath to rate recovery
     - element
   * - 22
     - DECODE_JOB
     - decode jobs, rate recovery to decoder scheduler
     - element
   * - 23, 24
     - ENGINE_JOB0, ENGINE_JOB1
     - jobs, decoder scheduler to engine 0 and 1
     - element
   * - 25, 26
     - HARD0, HARD1
     - hard decisions, engine 0 and 1 to output
     - burst (one decode), transaction the same
   * - 27, 28
     - RESULT0, RESULT1
     - decode results, engine 0 and 1 to output
     - element
   * - 29 to 32
     - OUTCOME_TIMEPLAN, OUTCOME_POOL, OUTCOME_DETECT, OUTCOME_DATAPATH
     - outcomes of the four sources to the output
     - element

Signals that answer a transfer already accepted are not gated, because holding them would cut
that transfer: pool read data, LLR buffer grants, chunk-done and abort notices, LLR buffer
reads and releases by the engines, payload buffer and context releases, and the burst context
broadcast of the time plan engine. They drain while the instance stops. The same holds for the
two streams toward the demapper that have no ready: the row starts that rate recovery sends at
the end of each buffer setup, and the decoded columns that each engine sends during its final
pass (see :doc:`units/demap` and :doc:`units/ldpc`). The result that follows an engine's
columns passes its RESULT gate.

Granularity
~~~~~~~~~~~

Each gate stops at the granularity set for it in ``DBG_GRANULARITY``:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Granularity
     - The gate closes
   * - element
     - before the next beat. A beat that the gate already presents and that has not been
       taken is still offered, unchanged, until it is taken, and the gate closes after it.
   * - burst
     - after the beat that ends the burst in progress (``burst_last`` on symbol and LLR
       streams, the engine's last hard-decision beat, ``tlast`` on the payload stream), or at
       once when no burst is in progress.
   * - transaction
     - after the chunk in progress on symbol and LLR streams (its ``chunk_last`` beat), after
       the packet on the payload stream, and after the AXI transaction on the AXI gates.

A gate whose stream has no burst or transaction structure treats those settings as element,
as the table of gates says. A closed gate holds the consumer's ready low and the producer's
valid low toward the consumer, so nothing passes. It never withdraws or changes a beat that it
has presented and that was not taken.

An AXI transaction is never cut between address, data and response. DESC_READ closes by
issuing no further read address; the data of every read already issued is still accepted.
REPORT_WRITE closes by issuing no further write address; the data and the response of a write
whose address was issued still complete. Write data passes REPORT_WRITE only beside its
presented address or after it, so no data beat leaves for an address that the gate holds.

DESC_READ and REPORT_WRITE sit on the instance side of the AXI port registers, so a read
address, write address or write data beat that passed its gate before it closed still leaves
the port register. While SAMPLE_IN is closed, ``s_axis_sample_tready`` is low, with one
exception. From reset or the clearing of ``CTRL.ENABLE`` until the first marker after the
reference pulse has been taken, the port keeps taking every offered sample past the closed gate,
and the ingest drops and counts each one as it does without a stop. The port can still take
samples in the two cycles after the one in which that marker is taken, and it is held from the
third. A held channelizer queues its samples, and a marker that waited behind them could not
be placed in its frame (see Time base). The gate still reads as closed, and these samples are
not counted by ``DBG_PASS_COUNT``. Frame pulses and ``i_sample_count`` keep running and are only
checked, as the time base requires, so a stop of any length changes no decision.

The symbol gates (DATAPATH_SYMBOL, TRACK_SYMBOL and DEMAP_LLR) can finish a burst or chunk
only while the datapath, tracking and the demapper still read the pool, take timing updates
and hand their results on. Three rules keep those streams moving while a stop waits for a
marker:

* While a symbol gate waits for the end of its burst or chunk after a stop, every gate listed
  as element or element only in the table of gates stays open. It closes in the first cycle
  in which no symbol gate waits.
* While DATAPATH_SYMBOL waits, TRACK_SYMBOL and DEMAP_LLR stay open, and while TRACK_SYMBOL
  waits, DEMAP_LLR stays open. A symbol gate kept open past its own marker closes after the
  next marker of its granularity once nothing keeps it open.
* DATAPATH_SYMBOL and TRACK_SYMBOL stop no finer than the symbol gates after them. Burst is
  taken as coarser than transaction, so DATAPATH_SYMBOL at transaction granularity with
  TRACK_SYMBOL at burst granularity stops at burst granularity. ``DBG_GRANULARITY`` still
  reads the value written.

A gate applies a new granularity from the cycle after the register changes.

A stop with a symbol gate at transaction granularity completes once the chunk in progress on
each symbol gate has passed DEMAP_LLR. A chunk starts only when the pool holds its samples, so
this takes no new samples and lasts at most one chunk through the datapath, tracking and the
demapper. The first chunk of a burst of two periods holds only the UW. It ends on
DATAPATH_SYMBOL with its look-ahead block and on TRACK_SYMBOL with its last UW symbol, and it
sends no beat to DEMAP_LLR. A stop or step at transaction granularity therefore ends at those
beats, and a gate that the chunk has not reached yet closes as it does between other chunks.
At burst granularity the stop completes once the first burst to end on the symbol streams has
passed DEMAP_LLR. Its samples must arrive first, so the stop can last for the rest
of that burst's air time plus the idle latency (8 µs, 4,800 cycles). The stopped state then
follows as for an element stop, after any decode that an engine has started and the quiet
cycles. ``DBG_STATUS.STOP_PENDING`` is set while the stop waits.

The step gate has already closed itself when the stop from the end of a single step arrives.
For the first stop that reaches it after the step it counts as open, so the rules above keep it
open while a symbol gate that holds it waits, and a stop after a step completes within the same
bound as any other stop. If no symbol gate holds it in the cycle that stop arrives, it stays
closed.

Events
~~~~~~

Events come from five kinds of source: a monitor hit, the APB stop command, the APB continue
and step commands, the end of a single step, and ``i_debug_event`` when
``DBG_CTRL.EXT_STOP_ENABLE`` is set. Every event reaches every gate exactly 5 cycles after its
source cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Source
     - Source cycle
   * - Monitor hit
     - The handshake cycle of the matching beat
   * - Stop, continue or step command
     - The completing cycle of the APB write to ``DBG_CTRL``
   * - End of a single step
     - The cycle in which the step's last beat passes its gate
   * - ``i_debug_event``
     - The cycle in which the input is high at the port

Each source is registered once inside the instance before it enters the event network, which
takes ``EVENT_LATENCY`` = 4 cycles, and the two make up the 5 cycles. A stop that reaches the
gates in cycle t lets no beat start through an element gate from cycle t on. A continue that
reaches the gates in cycle t opens every gate in cycle t, all in the same cycle. When a stop and
a continue reach the gates in the same cycle, the stop wins.

``o_debug_event`` is high for one cycle, 2 cycles after the source cycle of any event whose
source is selected in ``DBG_EVENT_OUT``. Every hit of a selected monitor drives it, whether or
not the monitor's STOP bit is set, and so does ``i_debug_event`` whether or not
``EXT_STOP_ENABLE`` is set. Wire it to ``i_debug_event`` of the other instances
(through an OR and any number of register stages) so that sixteen instances stop together.

Stopped state
~~~~~~~~~~~~~

``DBG_STATUS.STOPPED`` is set when a stop is in force, every gate is closed, and every unit is
idle or waits on a closed gate. An engine in the middle of a decode finishes it first and waits
on its HARD or RESULT gate. The instance decides this from what it sees between the units:
STOPPED is set after ``QUIET_CYCLES`` = 256 consecutive cycles in which a stop is in force,
every gate is closed or still offers a beat that its consumer does not take (that consumer waits
on another closed gate), no beat passes any gate, no AXI transaction is in flight, each engine
is idle or holds a beat at its HARD or RESULT gate, none of the ungated signals listed above
(with the AXI read data and write response channels) moves, and no unit's main state register
changes. The ingest's time base (frame reference, first marker and stream time valid) follows
the time inputs and does not count. No unit other than an engine works longer than that between
two of these signals. STOPPED is read from a register, so it rises one cycle after this rule is
met and falls in the cycle after any of this changes, at the latest in the cycle after a
continue or step reaches the gates.
``DBG_STATUS.CAUSE`` keeps, sticky, which sources stopped the instance, and
``IRQ_STATUS.DEBUG_STOPPED`` is set in the cycle after STOPPED rises. While stopped, you can read
the burst context table, every carrier's rate state and stream time, the pool page counts, the
owners of the LLR and payload buffers, the decoder scheduler's queue and each unit's state
through ``DBG_READ_SELECT`` and ``DBG_READ_DATA``. Reads have no side effect, and reading
while running returns a snapshot that may be inconsistent. A context that is not in use reads as
zero. A reference pulse or a first marker that arrives during a stop leaves STOPPED set, so
``IRQ_STATUS.DEBUG_STOPPED`` is set once for the stop. ``DROPPED_SAMPLES`` can grow while the
instance is stopped before the first marker.

A continue opens every gate. A single step is a continue with a one-time trigger armed on the
gate in ``DBG_CTRL.STEP_GATE``: when one more unit of that gate's granularity (a beat, a burst
or a transaction) has passed it, the gate closes at once and raises a step event, and the
network stops every other gate again. Exactly one unit therefore passes the step gate before the
stop that ends the step. If a symbol gate that holds the step gate still waits for its marker
when that stop arrives, the step gate is held open like the other gates (Granularity above), so
more beats pass it until the hold ends. A stop that arrives before the unit has passed cancels
the trigger. ``DBG_STEP_COUNT`` counts completed steps. ``DBG_PASS_COUNT`` counts every unit
of its granularity that passes the gate named in ``STEP_GATE``, running or stepping, until it
is cleared.

What a stop changes
~~~~~~~~~~~~~~~~~~~

A stopped and continued run writes the same payloads, bit for bit, and the same reports as a
run that is never stopped, with two exceptions. The latency field (bytes 24 to 27) grows by the
time the burst was held, and so can ``MAX_LATENCY``. At the full input rate the channelizer
never makes up the hold, so this holds for every later burst. The order between carriers,
which is free, can differ. Statistics other than ``MAX_LATENCY`` end with the same values. A
clear of ``CTRL.ENABLE`` settles bursts by what the pool holds at the clear (see Clearing
enable), so this holds only for runs in which ``CTRL.ENABLE`` stays set while a burst's window
is still queued in the channelizer.

A reset while stopped clears the debug state with everything else: every gate is open after
reset, no monitor is enabled, and an APB access in the first cycle after reset completes
normally. Clearing ``CTRL.ENABLE`` while stopped takes effect in the units, but the gates stay
closed, so ``STATUS.IDLE`` is reached only after a continue. While the bit is clear, the sample
port takes and drops every offered sample past SAMPLE_IN, as Granularity describes. Set the bit
again only after the continue, once ``STATUS.IDLE`` is set.

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Target
     - Figure
   * - CRC verdict after a burst's last symbol, full load (eight bursts ending in one symbol at
       the iteration limit)
     - at most 15,000 cycles (25 us)
   * - The same with idle decoders
     - at most 4,800 cycles (8 us)
   * - Implementation loss at 1% packet error rate, QPSK rate 1/2 and 16APSK rate 3/4
     - within 0.4 dB of the floating-point model
   * - Acquisition at the QPSK rate-1/5 operating point with a 128-symbol UW. Shorter UWs miss
       more bursts and take more empty slots for bursts at the same ``DETECT_THRESHOLD``.
     - at most 2 missed bursts in 2,000 and 2 false detections in 2,000 empty slots
   * - Es/N0 report from 0 to 15 dB, bursts of 1,000 symbols or more
     - within 0.5 dB, for the statistic stated in the specification
