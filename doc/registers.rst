Register map
============

You control the instance through an APB4 slave with a 16-bit byte address and 32-bit registers.
Every register is word aligned. The register file runs on the instance clock and takes the
instance reset, so every register returns to its reset value when ``i_rst_n`` is low. The C header
``sw/pbd_regs.h`` gives the same offsets, masks and shifts as macros.

Bus behaviour
-------------

Every access completes in its first access cycle. ``pready`` is low only while the instance is in
reset, and an access whose access phase falls in reset simply waits for the first cycle after it.
You can start a transfer in the first cycle after reset.

The outcome of each kind of access is fixed:

.. list-table::
   :header-rows: 1

   * - Access
     - Outcome
   * - Read of a defined register
     - ``prdata`` holds the value sampled in the setup phase, ``pslverr`` is low.
   * - Write to an RW field
     - Bytes whose ``pstrb`` bit is set are written and the other bytes keep their value. Bits
       outside the write mask read as zero. The clamps and alignments given with the fields
       below apply to the merged value.
   * - Write to an RO register or RO field
     - Ignored, ``pslverr`` is low.
   * - Write to a W1C field
     - A one in a byte with its ``pstrb`` bit set clears the bit. An event that sets the same bit
       in the same cycle wins, so the bit stays set.
   * - Access to an undefined or unaligned address, including the reserved debug window
     - ``pslverr`` is high, a read returns zero and a write changes nothing.

``pprot`` is ignored. A read never has a side effect. ``pslverr`` is low in every cycle that is
not the access phase of a transfer.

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
IRQ_STATUS          0x0010  1      4       0x00000000  W1C     0x0000000F
IRQ_ENABLE          0x0014  1      4       0x00000000  RW      0x0000000F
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

The window from 0x0800 to 0x0FFF is reserved for the debug registers. Until they are built, every
access to it gets ``pslverr``.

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
       pending rate changes and drops the frame reference (interface specification, section
       Clearing enable). Clear it and wait for STATUS.IDLE before you set it again, and before
       you reset the instance while the interconnect keeps running.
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
     - Every unit is idle: no descriptor, burst, AXI transaction or payload packet is in flight.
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
     - Sample counter value recorded at the first frame pulse after enable.
   * - SETUP_MARGIN
     - Ticks by which a window start must lie ahead of the carrier's stream time.
   * - DETECT
     - Bits 15:0 DETECT_THRESHOLD, bits 19:16 NOISE_SHIFT, as the detector defines them.
   * - ITERATION_LIMIT
     - Bits 3:0, the most LDPC iterations per decode, 1 to 10. A write of 0 stores 1 and a write
       of 11 to 15 stores 10.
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
     - Bits 15:0, outer to inner ring radius ratio for rate index r, unsigned Q4.12. Reset 2.85.
   * - APSK_LABELS_LO/HI[r]
     - 64-bit label table of rate index r, LO holding bits 31:0. Label v (4 bits at 4v+3:4v) is
       the point index of bit pattern v. The reset table is Gray coded across quadrants.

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
