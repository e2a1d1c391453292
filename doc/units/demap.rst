Es/N0 estimator, demapper and rate recovery
===========================================

Two units turn the phase-corrected symbols of a burst into a codeword-ordered LLR buffer.
``pbd_demap`` (unit 7) estimates Es/N0 and computes 6-bit max-log LLRs, one symbol a cycle.
``pbd_raterec`` (unit 8) undoes the NR bit interleaver and bit selection and writes each burst
into one of 16 LLR buffers, which it then hands to the decoder scheduler. Both units keep
per-burst state in their own context memory indexed by ``ctx``, so chunks of different bursts
can follow each other in any order. The files of both units are listed in ``rtl/demap/demap.f``.

Demapper
--------

Operation
~~~~~~~~~

The demapper works chunk by chunk. When the first symbol of a chunk is presented, the unit
reads the burst's context (two cycles), then accepts one symbol a cycle until the symbol marked
``chunk_last``. It then drains its 12-stage pipeline, writes the context back and waits for the
next chunk. The first chunk of a burst starts from a cleared context, because the burst
broadcast (``i_burst_valid``) marks the context as fresh.

After the last unique-word (UW) symbol (the count is ``uw_length`` of the burst record), the unit
stops accepting symbols for about 20 cycles and derives the LLR scale from the UW. This scale is
used for every data symbol of the burst. A 16APSK burst also derives its ring constants once, at
its first chunk (about 220 cycles), and keeps them in the context.

Only data symbols produce LLR beats. Because a chunk always ends on a pilot symbol, the unit holds
the latest data LLR beat back until the next symbol of the chunk is known, and sets ``chunk_last``
and ``burst_last`` on the last data beat of the chunk. When the burst's last chunk has drained,
the Es/N0 estimate is computed (12 cycles) and presented on ``o_esn0``.

Ports
~~~~~

=================  =========  ======================================================
Port               Direction  Description
=================  =========  ======================================================
``i_burst_valid``  in         burst broadcast, one cycle, always taken
``i_burst``        in         ``burst_t``; modulation, rate index and UW length used
``i_apsk_ratio``   in         16APSK ring ratio per rate index, unsigned Q4.12
``i_apsk_labels``  in         16APSK point of each bit value per rate index
``i_symbol_*``     in         ``symbol_beat_t`` stream from tracking (valid/ready)
``o_llr_*``        out        ``llr_beat_t`` stream to rate recovery (valid/ready)
``o_esn0_*``       out        ``esn0_metrics_t`` per burst, Es/N0 in dB, signed Q8.8
``o_idle``         out        no chunk, LLR beat or estimate in flight
=================  =========  ======================================================

``o_symbol_ready`` is low in reset, between chunks, during the UW scale step and when the output
queue (32 beats) could not take every symbol already in the pipeline. Every valid output is low
from the first cycle of a reset.

LLR scale
~~~~~~~~~

For every UW symbol (I, Q in units of ``SYMBOL_ONE`` = 4096) the unit adds the squared distance to
the nearest nominal QPSK point, ``e = min(((|I| - 2896)^2 + (|Q| - 2896)^2) >> 8, 65535)``, to a
24-bit saturating sum ``U`` and counts the symbols in ``n`` (at most 255). The noise estimate is
``N0 = 256 U / n`` in squared symbol units. The scale is formed without a divider:

1. ``U`` is clamped to at least 512, its leading one is found at bit ``m`` and the 8 bits below
   it form the index ``t``.
2. The reciprocal table gives ``R(t) = round(2^23 / (256 + t))``.
3. ``scale = min((181 n R(t)) >> 15, 65535)`` and ``shift = m``.

An LLR is then ``clamp((M * scale + 2^(shift-1)) >> shift, -31, 31)``, where ``M`` is the bit's
metric below and ``>>`` is an arithmetic shift. One LLR unit is a quarter of a natural-log unit,
so a metric ``M`` corresponds to ``M * 181 n / U`` LLR units.

Bit metrics
~~~~~~~~~~~

Every metric is the max-log difference between the best point with the bit at 0 and the best point
with the bit at 1, expressed in units that share the QPSK scale.

* QPSK: ``M0 = I``, ``M1 = Q``.
* 8PSK: the projections ``a = (2896 I) >> 12``, ``c = (I + Q) >> 1``, ``b = (2896 Q) >> 12``,
  ``d = (Q - I) >> 1`` belong to points 0 to 3 and their negatives to points 4 to 7. Bit 0 is 0 on
  points {0, 1, 2, 3}, bit 1 on {0, 1, 6, 7} and bit 2 on {0, 3, 4, 7}.
* 16APSK: the ring constants come from the ratio ``g`` (Q4.12). The inner radius ``R1`` (Q.12,
  13 bits) is the largest value, found bit by bit from the top, for which
  ``12 R2^2 + 4 R1^2 <= 16 * 2^24`` with ``R2 = (g R1) >> 12``. Then ``H1 = R1 >> 1``,
  ``C = R2 >> 1``, ``A = (2798 R2) >> 12``, ``B = (750 R2) >> 12``,
  ``K1 = (((R1 R1) >> 12) * 1448) >> 12`` and ``K2`` likewise from ``R2``.
  With ``s = I + Q`` and ``d = Q - I``, the inner points 0 to 3 have metrics
  ``u - K1, w - K1, -u - K1, -w - K1`` where ``u = (H1 s) >> 12`` and ``w = (H1 d) >> 12``. The
  outer terms are ``(A I + B Q) >> 12``, ``(C s) >> 12``, ``(B I + A Q) >> 12``,
  ``(A Q - B I) >> 12``, ``(C d) >> 12`` and ``(B Q - A I) >> 12`` for points 4 to 9, and their
  negatives less ``K2`` for points 10 to 15. Bit ``b`` of the symbol is 0 on the points
  ``labels[v]`` for which bit ``3 - b`` of ``v`` is 0.

Lanes above the modulation order are zero. These fixed-point metrics agree with a floating-point
max-log demapper using the same noise estimate to within 0.64 LLR units for all three orders
(13,200 to 16,000 LLRs each).

Es/N0 estimate
~~~~~~~~~~~~~~

The estimate is decision-directed over the data symbols. Each data symbol adds to three sums:
the correlation with its decided point ``c = sqrt(2) Re(r conj(s))`` to ``C`` (32 bits), its
power ``(I^2 + Q^2) >> 8`` to ``P`` (40 bits) and the decided point's energy ``|s|^2`` in Q.12 to
``E`` (28 bits). For QPSK ``c = |I| + |Q|``, for 8PSK ``c = 2 max(a, b, c, d, -a, -b, -c, -d)``
and ``|s|^2`` is 4096. For 16APSK the nearest point is the larger of the best inner and best outer
metric, ``c`` is twice that metric plus its ring's ``K``, and ``|s|^2`` is ``(R R) >> 12`` of its
ring. The measured ratio is ``C^2 / (512 P E / 4096 - C^2)``, which is exact for a noise-free
burst of any constellation.

The ratio is computed with 16-bit mantissas, a 256-entry log2 table and a multiplication by
10 log10(2). The measured value in 1/16 dB steps then indexes a 512-entry correction table per
modulation, which removes the decision-directed bias. The QPSK table is the exact inverse of the
curve for an infinite burst. The 8PSK and 16APSK curves have no closed form, so their tables come
from a seeded NumPy simulation (100,000 symbols a point). The 16APSK table is built for a ring
ratio of 2.85, so at other ratios the low Es/N0 end is less accurate. All tables are written by
``rtl/demap/pbd_demap_tables.py`` into ``pbd_demap_tables_pkg.sv`` (run it with a Python that has
NumPy).

The requirement's ±0.5 dB is evaluated with two statistics at every integer Es/N0 from 0 to 15 dB,
over bursts of 1,000 data symbols with gain errors up to ±10 %:

* the mean error must lie within ±0.5 dB, and
* the 95th percentile of the absolute error must not exceed 0.5 dB.

The table gives, for QPSK and 8PSK, the NumPy model of the fixed-point estimator over 200 bursts a
point, and for 16APSK (ratio 2.85) the RTL over 40 bursts a point. The RTL reproduces the model on
40 bursts a point for all three orders (tests ``esn0_sweep_*``). The mean meets the target
everywhere. The 95th percentile misses it below about 5 dB for QPSK, 7 dB for 8PSK and 9 dB for
16APSK, because a blind decision-directed estimate over 1,000 symbols is too noisy there.

========  ==========  ==========  ==========  ==========  ==========  ==========
Es/N0     QPSK mean   QPSK p95    8PSK mean   8PSK p95    16APSK      16APSK
                                                          mean        p95
========  ==========  ==========  ==========  ==========  ==========  ==========
0 dB      -0.01       1.09        -0.06       1.52        0.27        1.50
2 dB      -0.01       0.63        0.00        0.92        0.00        1.31
4 dB      0.01        0.47        0.03        0.64        0.01        1.15
6 dB      -0.01       0.30        -0.01       0.53        0.12        0.96
8 dB      0.01        0.28        0.02        0.37        0.03        0.81
10 dB     0.00        0.30        -0.02       0.38        -0.08       0.48
12 dB     0.01        0.28        -0.01       0.33        0.01        0.46
15 dB     0.00        0.28        -0.02       0.25        0.02        0.40
========  ==========  ==========  ==========  ==========  ==========  ==========

Rate recovery
-------------

Buffer ownership
~~~~~~~~~~~~~~~~

Each of the 16 LLR buffers has exactly one owner, recorded in its state.

===========  ===============================  ============================================
State        Owner                            Left by
===========  ===============================  ============================================
free         nobody                           an accepted ``i_llr_request``
setup        rate recovery, deriving offsets  the grant (or an abort during setup)
write        rate recovery, writing LLRs      the burst's last write, or ``i_llr_abort``
queued       decoder scheduler, job offered   the ``o_job`` handshake
decode       an LDPC engine                   ``i_release_*`` from that engine
===========  ===============================  ============================================

``o_llr_request_ready`` is high while a buffer is free and no setup is running. The accepted
request takes the lowest free buffer, and ``o_llr_grant`` follows about 90 (Qm 2) to 170 (Qm 4) cycles later,
when the offsets below are known. ``o_chunk_done`` pulses when the last LLR of a chunk is in its
buffer. After the burst's last chunk the buffer is offered on ``o_job`` with the burst's end time,
carrier and code. An abort frees the burst's buffer at once if none of its chunks is in the unit,
or at the end of the chunk in flight (an abort in the cycle in which that chunk ends frees it at
once). An abort during setup, up to and including the grant cycle, frees the buffer and suppresses
the grant. An abort after the burst's last chunk is ignored, and the job is still offered. A
``ctx`` must not be accepted again before its job has been taken, because the job fields are read
from a table indexed by ``ctx`` when the job is offered.

Ports
~~~~~

=======================  =========  ====================================================
Port                     Direction  Description
=======================  =========  ====================================================
``i_burst_valid``        in         burst broadcast; code, carrier and end time are kept
``i_llr_request_*``      in         ``ctx`` asking for a buffer (valid/ready)
``o_llr_grant_*``        out        ``llr_grant_t`` pulse
``i_llr_abort_*``        in         ``ctx`` pulse
``o_chunk_done_*``       out        ``ctx`` pulse when a chunk's LLRs are written
``i_llr_*``              in         ``llr_beat_t`` stream from the demapper
``o_job_*``              out        ``decode_job_t`` to the decoder scheduler
``i_read_*``             in         per engine: buffer and column request
``o_read_data``          out        per engine: column word, two cycles after the request
``i_release_*``          in         per engine: buffer released
``o_idle``               out        no setup, chunk, write or job in flight
=======================  =========  ====================================================

Offsets
~~~~~~~

At setup a sequential 16-bit divider derives, from ``K'``, ``Zc``, ``F``, ``Ncb`` and the number
of data symbols ``D``, the filler start ``p0 = K' - 2 Zc`` as column and lane, and for every
interleaver row ``i`` its first codeword position: ``q = (i D) mod (Ncb - F)``, plus ``F`` when
``q >= p0``, split into column and lane. A setup takes at most ``(1 + 2 Qm) * 17`` cycles plus a
few.

Writing a burst
~~~~~~~~~~~~~~~

Bit ``i`` of symbol ``j`` is e-position ``i D + j``, so each row is one sequential stream through
the circular buffer. A beat therefore advances all ``Qm`` rows by one position. Each row gathers
its LLRs into a full column word with a lane mask, skipping the filler positions and wrapping
after column 49. When a row leaves a column, its word moves to a hold register and from there to
the bank, one word a cycle. At the end of a chunk the partial words are flushed, the row
positions are saved in the context memory and a marker passes through the bank behind the last
word. The marker produces ``o_chunk_done`` and, at a burst end, the job.

The fakeram macros have no write mask, so the bank merges every word into its column by
read-modify-write: read the column (skipped when the column has not been written in this burst),
add the new lanes with saturation to ±31, write the whole column back. The merge is pipelined over
four stages and forwards the two newest merged words, so consecutive words to one column never
read stale data. A read that meets a write to the same buffer in the same cycle waits one cycle.
Partial columns at row and chunk boundaries and repeated bits (E > Ncb - F) are merged the same
way.

A written-column bitmap per buffer is cleared at setup. Reads of unwritten columns return 0, and
filler lanes (``p0`` to ``8 Zc - 1`` in buffer order) return +31 whatever the memory holds. Note
that the order in which repeated values are added is not specified, so sums that saturate in
between can differ from a sum in e-order when the values have mixed signs.

Engine read port
~~~~~~~~~~~~~~~~

An engine presents ``i_read_valid`` with a buffer it owns and a column (0 to 49). The column word
is on ``o_read_data`` exactly two cycles later: the buffer macro registers the read in the first
cycle and the bank registers the selected, filler-corrected word in the second. Each engine can
read one column every cycle.

Memories
~~~~~~~~

================================  ===============  ==========================================
Memory                            Organisation     Wrapper
================================  ===============  ==========================================
LLR buffers                       16 x 50 x 1152   ``pbd_ram_sp``, one per buffer
Rate recovery context             32 x 86          ``pbd_ram_1r1w``
Code parameters, job fields       32 x 61, 118     ``pbd_ram_1r1w``
Demapper context                  32 x 219         ``pbd_ram_1r1w``
================================  ===============  ==========================================

Throughput
~~~~~~~~~~

Both units take one symbol a cycle inside a chunk. Each chunk costs about 16 extra cycles in the
demapper (context load and pipeline drain) and about 10 in rate recovery (flush, marker, save).
Rate recovery also holds a beat for a cycle when more than one row finishes a column at once. In
the unit tests this added 6 % to 10 % for chunks of 40 to 300 symbols and Zc from 72 to 160.

Synthesis
~~~~~~~~~

Rate recovery was synthesized alone with ``scripts/synth.sh pbd_raterec`` (the OpenROAD flow on
ASAP7, LLR buffers on ``fakeram7_64x256`` macros) and timed on data pins at the slow corner
before placement, against the 1.666 ns clock. Its ports take the SDC's default delays for a unit
synthesized alone. The unit has 254,558 cells and 153,256 um^2, of which the 80 buffer macros
take 121,393 um^2.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Paths
     - Worst setup slack
   * - Whole unit
     - +40 ps, engine read buffer input to the macro address
   * - Register to register
     - +665 ps, write merge into the buffer word
   * - Engine read multiplexer (16 to 1) into the output register
     - +1,057 ps

The read multiplexer therefore needs no extra register stage.

Verification
------------

Both testbenches read cases written by their ``prepare`` scripts, which use NumPy and py3gpp.

Demapper (``dv/unit/demap``). A fixed-point model written from this section gives every expected
LLR and Es/N0. ``prepare`` first checks the model against a floating-point max-log demapper and
stops if any LLR differs by more than 2 units or fewer than 99 % are within 1 unit.

============================  ===============================================================
Test                          Checks
============================  ===============================================================
``qpsk_llr``                  every LLR and flag of four QPSK bursts, chunks of two interleaved
``qpsk_backpressure``         the same with input gaps and output backpressure
``qpsk_low_esn0``             QPSK at -2 and 1 dB, heavy output backpressure
``psk8_mixed``                8PSK and QPSK bursts interleaved
``apsk16_mixed``              16APSK with two rate-index tables, 8PSK and QPSK interleaved
``reset_mid_burst``           reset after 2,500 symbols, then the whole case again
``esn0_sweep_*``              640 bursts for each order: RTL estimate equals the model
``esn0_accuracy_*``           the two statistics above against truth (fail, see above)
============================  ===============================================================

Rate recovery (``dv/unit/raterec``). Codewords come from py3gpp's LDPC encoder (base graph 2) and
the transmitted bits from py3gpp's rate matcher for Qm 2 and 4. For Qm 3 the script applies the
interleaver for three rows itself, after checking that interleaver against py3gpp for Qm 2 and 4.
The expected buffers come from an index map of the bit selection, which is checked against
py3gpp's output for every burst. py3gpp's encoder only handles K above 640, so the small lifting
sizes use random parity bits. Each burst is read back through the engine port, all 50 columns,
and the job fields and chunk-done count are checked.

======================  ======================================================================
Test                    Checks
======================  ======================================================================
``qpsk_clean``          two QPSK bursts, noise-free LLRs, fillers and unwritten columns
``qpsk_noisy_*``        noisy LLRs with input gaps and job backpressure
``qam16_repeat``        Qm 4 with repetition, saturated (±31) and unsaturated sums
``apsk8_rows``          Qm 3 rows
``small_lifting``       Zc 8, 22 and 44, chunks of 5 to 40 symbols, repetition at Zc 8
``abort``               a burst aborted after two chunks; it never reaches the decoder
``reset_mid_burst``     reset after 700 beats, then the whole case again
``reset_after_abort``   reset after an abort, then the whole case again
``abort_sweep``         aborts at each of 140 delays around the grant and 24 around a chunk end
======================  ======================================================================

Every rate recovery test ends by requesting all 16 buffers again and checking that a seventeenth
is not offered, which shows that every release and abort returned its buffer.

The ownership rules are also proved on ``pbd_raterec_owner`` with 4 buffers and 4 contexts
(``dv/formal/raterec``). The environment requests a buffer only for a ``ctx`` that holds none,
releases only buffers in decode, and sends markers only for buffers it writes. The properties say
that no ``ctx`` holds two buffers before decoding, that a grant names a buffer in write owned by
its ``ctx``, and that an offered job names a buffer in queued owned by its ``ctx``.
The ``prove`` task (abc pdr) proves all of them without a bound in about 26 minutes of CPU time.
The ``bmc`` task (smtbmc with yices) checks them to a depth of 40 cycles in about 3 minutes.

Limitations
-----------

* The Es/N0 95th percentile misses ±0.5 dB at low Es/N0 (see above).
* The 16APSK correction table assumes a ring ratio of 2.85.
* The UW symbols are not known to the demapper, so the LLR scale is decision-directed and is
  biased upward at low Es/N0. Min-sum decoding is insensitive to the scale, but saturation at ±31
  is reached earlier.
