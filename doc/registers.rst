Register map
============

You control the instance through an APB4 slave with a 16-bit byte address and 32-bit registers.
Every register is word aligned. The register file runs on the instance clock and takes the
instance reset, so every register returns to its reset value when ``i_rst_n`` is low. The C header
``sw/pbd_regs.h`` gives the same offsets, masks and shifts as macros.

Bus behaviour
-------------

Registers outside the debug window answer with no wait state and registers inside it with a
fixed number of wait states. The cycle timing, the moment at which a write takes effect and the
behaviour in reset are given in :doc:`interface` (register access).

The outcome of each kind of access is fixed:

.. list-table::
   :header-rows: 1

   * - Access
     - Outcome
   * - Read of a defined register
     - ``prdata`` holds the register's value, ``pslverr`` is low.
   * - Write to an RW field
     - Bytes whose ``pstrb`` bit is set are written and the other bytes keep their value. Bits
       outside the write mask read as zero. The clamps and alignments given with the fields
       below apply to the merged value.
   * - Write to an RO register or RO field
     - Ignored, ``pslverr`` is low.
   * - Write to a W1C field
     - A one in a byte with its ``pstrb`` bit set clears the bit. An event that sets the same bit
       in the same cycle wins, so the bit stays set.
   * - Access to an undefined or unaligned address
     - ``pslverr`` is high, a read returns zero and a write changes nothing.

A read never has a side effect.

Register summary
----------------

The table lists every register. A row with a count stands for that many registers placed
``stride`` bytes apart from the given offset. A reset value of ``input`` means the register shows
an input of the register file (see the field descriptions). Writes to bits outside the write mask
are ignored.

==================  ======  =====  ======  ==========  ======  ==========
Register            Offset  Count  Stride  Reset       Access  Write mask
==================  ======  =====  ======  ==========  ======  ==========
ID                  0x0000  1      4       0x5042444D  RO      0x00000000
VERSION             0x0004  1      4       0x00010000  RO      0x00000000
CTRL                0x0008  1      4       0x00000000  RW      0x00000003
STATUS              0x000C  1      4       input       W1C     0x0000000E
IRQ_STATUS          0x0010  1      4       0x00000000  W1C     0x0000001F
IRQ_ENABLE          0x0014  1      4       0x00000000  RW      0x0000001F
FRAME_PERIOD        0x0018  1      4       0x00092800  RW      0xFFFFFF80
FRAME_REF_LO        0x0020  1      4       input       RO      0x00000000
FRAME_REF_HI        0x0024  1      4       input       RO      0x00000000
DESC_BASE_LO        0x0030  1      4       0x00000000  RW      0xFFFFFFE0
DESC_BASE_HI        0x0034  1      4       0x00000000  RW      0xFFFFFFFF
DESC_SIZE_LOG2      0x0038  1      4       0x00000008  RW      0x0000001F
DESC_PRODUCER       0x003C  1      4       0x00000000  RW      0xFFFFFFFF
DESC_CONSUMER       0x0040  1      4       input       RO      0x00000000
REPORT_BASE_LO      0x0050  1      4       0x00000000  RW      0xFFFFFFE0
REPORT_BASE_HI      0x0054  1      4       0x00000000  RW      0xFFFFFFFF
REPORT_SIZE_LOG2    0x0058  1      4       0x00000008  RW      0x0000001F
REPORT_PRODUCER     0x005C  1      4       input       RO      0x00000000
REPORT_CONSUMER     0x0060  1      4       0x00000000  RW      0xFFFFFFFF
SETUP_MARGIN        0x0070  1      4       0x00001770  RW      0xFFFFFFFF
DETECT              0x0074  1      4       0x00020680  RW      0x000FFFFF
ITERATION_LIMIT     0x0078  1      4       0x0000000A  RW      0x0000000F
LOOP_GAINS          0x007C  1      4       0x00002010  RW      0x0000FFFF
UW_LENGTH           0x0080  8      4       0x00000000  RW      0x000000FF
MF_TAP0             0x00A0  1      4       0x000060B5  RW      0x0000FFFF
MF_TAP1             0x00A4  1      4       0x0000384A  RW      0x0000FFFF
MF_TAP2             0x00A8  1      4       0x0000FA2F  RW      0x0000FFFF
MF_TAP3             0x00AC  1      4       0x0000F095  RW      0x0000FFFF
MF_TAP4             0x00B0  1      4       0x000004CD  RW      0x0000FFFF
MF_TAP5             0x00B4  1      4       0x000005E9  RW      0x0000FFFF
MF_TAP6             0x00B8  1      4       0x0000FC9B  RW      0x0000FFFF
MF_TAP7             0x00BC  1      4       0x0000FE58  RW      0x0000FFFF
MF_TAP8             0x00C0  1      4       0x000001EC  RW      0x0000FFFF
UW_SYMBOLS          0x0100  64     4       0x00000000  RW      0xFFFFFFFF
APSK_RATIO          0x0200  16     4       0x00002D9A  RW      0x0000FFFF
APSK_LABELS_LO      0x0280  16     8       0xCD76BE85  RW      0xFFFFFFFF
APSK_LABELS_HI      0x0284  16     8       0x2310AF94  RW      0xFFFFFFFF
REPORT_COUNT        0x0300  9      4       0x00000000  RO      0x00000000
REPORTS_DISCARDED   0x0340  1      4       0x00000000  RO      0x00000000
DROPPED_SAMPLES     0x0344  1      4       0x00000000  RO      0x00000000
MAX_LATENCY         0x0348  1      4       0x00000000  RO      0x00000000
PAGES_IN_USE        0x034C  1      4       input       RO      0x00000000
==================  ======  =====  ======  ==========  ======  ==========

The debug registers from 0x0800 to 0x0FFF are listed under debug registers below.

Control and status
------------------

.. list-table:: CTRL
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ENABLE
     - Fetch descriptors and process bursts. Clearing it disables every carrier, discards the
       pending rate changes, drops the frame reference and ends every burst that still waits
       for samples with status overrun (interface specification, section Clearing enable).
       Clear it and wait for STATUS.IDLE before you set it again, and before you reset the
       instance while the interconnect keeps running.
   * - 1
     - EARLY_STOP_DISABLE
     - Run every decode to ITERATION_LIMIT instead of stopping on a zero syndrome.

.. list-table:: STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Description
   * - 0
     - IDLE
     - RO
     - Every unit is idle: no descriptor, burst, AXI transaction or payload packet is in flight,
       and no sample is in the ingest while a carrier is enabled or has a rate change pending
       (Reset in the interface specification).
   * - 1
     - DESC_READ_ERROR
     - W1C
     - A descriptor read returned an error response. Set until you clear it.
   * - 2
     - REPORT_WRITE_ERROR
     - W1C
     - A report write returned an error response. Report writing stays halted until reset.
   * - 3
     - FRAME_MISMATCH
     - W1C
     - A frame pulse disagreed with the computed frame start.
   * - 28:16
     - UNIT_IDLE
     - RO
     - Idle flag of each unit, in the order ingest, pool, time plan, detector, coarse estimator,
       datapath, tracking, demapper, rate recovery, decoder scheduler, output, engine 0, engine 1.

IRQ_STATUS and IRQ_ENABLE share one layout. ``o_irq`` is high while any bit is set in both,
one cycle after the bits change.

.. list-table:: IRQ_STATUS and IRQ_ENABLE
   :header-rows: 1

   * - Bit
     - Event
   * - 0
     - REPORT_WRITTEN: a report was written and its producer index published.
   * - 1
     - DESC_READ_ERROR
   * - 2
     - REPORT_WRITE_ERROR
   * - 3
     - FRAME_MISMATCH
   * - 4
     - DEBUG_STOPPED: the instance reached the stopped state (``DBG_STATUS.STOPPED`` rose).

Rings
-----

The descriptor and report rings each hold 2^SIZE_LOG2 slots of 32 bytes at BASE, which is
32-byte aligned: bits 4:0 of BASE_LO always read as zero. A write of a SIZE_LOG2 above 16 stores
16. Producer and consumer indices run free over 32 bits, and a slot is the index modulo the ring
size.

* DESC_PRODUCER is written by you after you place descriptors. DESC_CONSUMER shows how many
  descriptors the instance has fetched.
* REPORT_PRODUCER shows how many reports have been written and acknowledged. You write
  REPORT_CONSUMER after you have read reports. The instance fetches a descriptor only while the
  report ring has a free slot for it, so the report ring never overflows.

Processing settings
-------------------

.. list-table::
   :header-rows: 1

   * - Register
     - Fields
   * - FRAME_PERIOD
     - Frame period in ticks of the 600 MHz clock, a multiple of 128. Bits 6:0 read as zero.
       The reset value, 600,064, is the multiple nearest 1 ms.
   * - FRAME_REF_LO/HI
     - Sample counter value at the frame pulse that gives the reference time (interface
       specification, section Time base).
   * - SETUP_MARGIN
     - Ticks by which a window start must lie ahead of the carrier's stream time. At least ten
       samples of every enabled carrier, 10 x 2^k ticks (1,280 at k = 7); smaller values are not
       supported.
   * - DETECT
     - Bits 15:0 DETECT_THRESHOLD, bits 19:16 NOISE_SHIFT, as the detector defines them.
   * - ITERATION_LIMIT
     - Bits 3:0, the most LDPC iterations per decode, 1 to 10. A write of 0 stores 1 and a write
       of 11 to 15 stores 10. A decode takes the values of ITERATION_LIMIT and
       CTRL.EARLY_STOP_DISABLE in force when it is dispatched to an engine.
   * - LOOP_GAINS
     - Bits 7:0 GARDNER_GAIN, bits 15:8 DD_GAIN.
   * - UW_LENGTH[n]
     - Bits 7:0, length in symbols of unique word n (32 to 128). A length of zero marks an entry
       that is not set.
   * - UW_SYMBOLS[n]
     - Unique word e occupies words 8e to 8e+7. Symbol s of the word is bits 2s+1:2s of the
       256-bit entry, word 8e+k holding entry bits 32k+31:32k.
   * - MF_TAPm
     - Bits 15:0, signed Q1.15 matched filter tap m, tap 0 at the centre. The reset values are a
       root-raised cosine with roll-off 0.25 at 2 samples per symbol, scaled to unit energy.
   * - APSK_RATIO[r]
     - Bits 15:0, outer to inner ring radius ratio for rate index r, unsigned Q4.12, from 2.0 to
       4.0 (0x2000 to 0x4000). Reset 2.85. A write below 0x2000 stores 0x2000 and a write above
       0x4000 stores 0x4000.
   * - APSK_LABELS_LO/HI[r]
     - 64-bit label table of rate index r, LO holding bits 31:0. Label v (4 bits at 4v+3:4v) is
       the point index of bit pattern v. The reset table is Gray coded across quadrants. Tables
       that do not match it in the bit distance of every pair of points make converged 16APSK
       bursts report the combined Es/N0 estimate (see the interface specification).

Statistics
----------

Every counter wraps at 2^32 and clears only at reset.

.. list-table::
   :header-rows: 1

   * - Register
     - Counts
   * - REPORT_COUNT[s]
     - Reports written with status code s (0 CRC pass, 1 CRC fail, 2 no-detect, 3 over capacity,
       4 overrun, 5 invalid, 6 late, 7 overlap, 8 rate-change acknowledgement).
   * - REPORTS_DISCARDED
     - Reports dropped after a report write error once ENABLE was cleared.
   * - DROPPED_SAMPLES
     - Samples of a disabled carrier or before its first frame marker.
   * - MAX_LATENCY
     - Largest latency field of a written report, in cycles.
   * - PAGES_IN_USE
     - Sample pool pages currently owned by bursts.

Debug registers
---------------

The debug registers sit in the window from 0x0800 to 0x0FFF. Their behaviour is described in
:doc:`interface` (debug run control). Every access to an undefined address in the window gets
``pslverr``. The command bits of ``DBG_CTRL`` read as zero and act once per write.

==================  ======  =====  ======  ==========  ======  ==========
Register            Offset  Count  Stride  Reset       Access  Write mask
==================  ======  =====  ======  ==========  ======  ==========
DBG_CTRL            0x0800  1      4       0x00000000  RW      0x003F0107
DBG_STATUS          0x0804  1      4       0x00000000  W1C     0x00007F00
DBG_EVENT_OUT       0x0808  1      4       0x00000000  RW      0x0000007F
DBG_STEP_COUNT      0x080C  1      4       0x00000000  RO      0x00000000
DBG_PASS_COUNT      0x0810  1      4       0x00000000  RO      0x00000000
DBG_GATE_STOPPED    0x0820  2      4       0x00000000  RO      0x00000000
DBG_GRANULARITY     0x0830  3      4       0x00000000  RW      0xFFFFFFFF
MON_CTRL            0x0900  4      32      0x00000000  RW      0x00001371
MON_MATCH           0x0904  4      32      0x00000000  RW      0x0000FF77
MON_TAG             0x0908  4      32      0x00000000  RW      0xFFFFFFFF
MON_THRESHOLD       0x090C  4      32      0x00000000  RW      0xFFFFFFFF
MON_HITS            0x0910  4      32      0x00000000  RO      0x00000000
DBG_READ_SELECT     0x0A00  1      4       0x00000000  RW      0x00001F07
DBG_READ_DATA       0x0A20  8      4       0x00000000  RO      0x00000000
==================  ======  =====  ======  ==========  ======  ==========

A write of any value to ``DBG_STEP_COUNT``, ``DBG_PASS_COUNT`` or ``MON_HITS[m]`` clears it, and
the write completes without ``pslverr``.

Run control
~~~~~~~~~~~

.. list-table:: DBG_CTRL
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - STOP
     - Write 1 to raise a stop event. Reads as zero.
   * - 1
     - CONTINUE
     - Write 1 to open every gate. Reads as zero. Ignored when STOP or STEP is written as 1 in
       the same write.
   * - 2
     - STEP
     - Write 1 to continue with a one-time trigger on STEP_GATE. Reads as zero. Ignored when
       STOP is written as 1 in the same write.
   * - 8
     - EXT_STOP_ENABLE
     - ``i_debug_event`` raises a stop event.
   * - 21:16
     - STEP_GATE
     - Gate number of the single-step trigger, 0 to 32. A write of a larger value stores 32.

.. list-table:: DBG_STATUS
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Description
   * - 0
     - STOPPED
     - RO
     - Every gate is closed and every unit is idle or waits on a closed gate, as decided by the
       rule in the interface specification.
   * - 1
     - STOP_PENDING
     - RO
     - A stop is in force and the instance has not reached the stopped state yet.
   * - 11:8
     - CAUSE_MONITOR
     - W1C
     - Monitor m raised a stop event (bit 8+m).
   * - 12
     - CAUSE_COMMAND
     - W1C
     - The APB stop command raised a stop event.
   * - 13
     - CAUSE_EXTERNAL
     - W1C
     - ``i_debug_event`` raised a stop event.
   * - 14
     - CAUSE_STEP
     - W1C
     - A single step ended.

``DBG_EVENT_OUT`` selects the sources that drive ``o_debug_event``, with the same bit order as
CAUSE moved down to bit 0: bits 3:0 monitors 0 to 3, bit 4 the APB stop command, bit 5
``i_debug_event`` (to pass an event on), and bit 6 the end of a single step.

``DBG_GATE_STOPPED[n]`` bit b is set while gate 32n+b is closed. SAMPLE_IN reads as closed also
while the sample port still takes samples ahead of the first marker after the reference
(Granularity in :doc:`interface`). ``DBG_GRANULARITY[n]`` holds two bits for each gate, gate g
in register g/16 at bits 2(g mod 16)+1:2(g mod 16), with 0 for element, 1 for burst and 2 for
transaction. A write of 3 stores 0. The fields of gates 33 to 47 do not exist and read as zero.

Monitors
~~~~~~~~

Four monitors, m = 0 to 3, each at 0x0900 + 32m, watch one source each. A monitor hits on a
beat of its source when every enabled comparison matches. A hit increments ``MON_HITS[m]`` and,
when STOP is set, raises a stop event.

.. list-table:: MON_CTRL
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - ENABLE
     - The monitor watches its source.
   * - 6:4
     - SOURCE
     - Source, see the table of sources.
   * - 9:8
     - METRIC_MODE
     - 0 ignores the metric, 1 hits when metric >= MON_THRESHOLD, 2 hits when metric <
       MON_THRESHOLD (both signed). A write of 3 stores 0.
   * - 12
     - STOP
     - A hit raises a stop event.

.. list-table:: MON_MATCH and MON_TAG
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - MON_MATCH
     - 2:0, 6:4
     - CARRIER and CARRIER_MASK
   * - MON_MATCH
     - 11:8, 15:12
     - STATUS and STATUS_MASK
   * - MON_TAG
     - 15:0, 31:16
     - TAG and TAG_MASK

A mask bit of 1 compares that bit, so a zero mask matches every value.

.. list-table:: Monitor sources
   :header-rows: 1
   :widths: 8 22 30 12 28

   * - Source
     - Name
     - Beats
     - Status
     - Metric
   * - 0
     - DETECT
     - every detector verdict: a detection (DETECT_RESULT) or a no-detect outcome
     - 0 detected, 2 no detect
     - the UW metric of the report (lambda at the peak lag), unsigned Q8.8 (0 for no detect)
   * - 1
     - COARSE
     - coarse estimator report metrics (COARSE_METRICS)
     - 0
     - frequency offset in 2^-24 cycles per symbol, as in the report
   * - 2
     - ESN0
     - Es/N0 metrics (DEMAP_ESN0)
     - 0
     - Es/N0 in dB, signed Q8.8, as in the report
   * - 3
     - DECODE_JOB
     - decode jobs (DECODE_JOB)
     - 0
     - E, the number of rate-matched bits
   * - 4
     - RESULT
     - decode results of both engines (RESULT0, RESULT1)
     - 0 converged, 1 not converged
     - LDPC iterations used
   * - 5
     - REPORT
     - every report written (its write response received)
     - report status code
     - latency field
   * - 6
     - PAYLOAD
     - the last beat of every payload packet
     - 0
     - payload length in bytes, counted over the packet's ``tkeep``

Carrier, tag and status are compared on every source. For sources that carry only a burst
context, the monitor takes carrier and tag from its own copy of the context's descriptor,
recorded when the burst was accepted. The REPORT source takes carrier, tag, status and latency
from the report's own bytes, for rejections as well, and counts only an OKAY response.

State readout
~~~~~~~~~~~~~

Write an object and an index to ``DBG_READ_SELECT`` (bits 2:0 OBJECT, bits 12:8 INDEX) and read
the object's 256 bits from ``DBG_READ_DATA[0]`` (bits 31:0) to ``DBG_READ_DATA[7]`` (bits
255:224). A read that starts after the write has completed returns the selected object. Bits that
the layout below does not name read as zero.

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 66

   * - Object
     - Name
     - Index
     - Content
   * - 0
     - CONTEXT
     - context
     - The burst context as accepted: bit 0 valid (the context is in use), bits 3:1 carrier,
       bits 19:4 sequence number, bits 35:20 tag, bits 67:36 descriptor index, bits 70:68
       rate k, bits 72:71 modulation, bits 76:73 rate index, bits 108:77 start time, bits
       140:109 end time (low 32 bits), bits 148:141 lifting size Zc, bits 162:149 K', bits
       178:163 E.
   * - 1
     - CARRIER
     - carrier
     - Bit 0 enabled in the time plan engine, bits 3:1 its rate k, bits 5:4 pending rate
       changes, bit 6 enabled in the ingest, bits 9:7 its rate k, bits 127:64 the carrier's
       stream time.
   * - 2
     - POOL
     - context
     - Bits 7:0 pages in use in the pool, bits 15:8 free pages, bits 23:16 pages held by the
       indexed context.
   * - 3
     - BUFFERS
     - none
     - LLR buffer b: bit 8b valid, bits 8b+5:8b+1 owning context, for b = 0 to 15 (bits
       127:0). Payload buffer p: bit 128+8p valid, bits 128+8p+5:128+8p+1 owning context, for
       p = 0 to 7 (bits 191:128).
   * - 4
     - QUEUE
     - none
     - Bits 4:0 jobs waiting in the decoder scheduler, and waiting job j in bits 8+8j+5:8+8j
       (its context, bit 8+8j+7 valid), j = 0 to 15 in queue slot order.
   * - 5
     - UNITS
     - none
     - Bits 12:0 the idle flags in the order of STATUS.UNIT_IDLE. Bits 13+8u+7:13+8u, the main
       state register of unit u in the same order, as each unit page lists its states.
   * - 6
     - ENGINE
     - engine
     - Bit 0 busy, bits 5:1 context, bits 8:6 payload buffer, bits 12:9 iteration, bits
       15:13 state.
