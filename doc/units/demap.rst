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
stops accepting symbols for about 20 cycles and derives the LLR scale from the UW. A chunk that
ends with its last UW symbol (the first chunk of a burst of two periods) derives the scale before
it is saved, so that the next chunk starts without that step. This scale is used for every data
symbol of the burst. A 16APSK burst also derives its ring constants once, at
its first chunk (about 220 cycles), and keeps them in the context.

Only data symbols produce LLR beats. Because a chunk always ends on a pilot symbol, the unit holds
the latest data LLR beat back until the next symbol of the chunk is known, and sets ``chunk_last``
and ``burst_last`` on the last data beat of the chunk. When the burst's last chunk has drained,
its Es/N0 sums are stored and its combined estimate is formed at once. The report is presented
on ``o_esn0`` after the engine that decodes the burst has reported its result (see Es/N0
estimate).

Every multiply of the unit, in the symbol pipeline and in the Es/N0 estimate, is split in
``pbd_demap_multiply``: the partial products of the low and high halves of one operand are
registered, then added in the next stage. The squares of the walk's rounded gains use
``pbd_demap_square`` instead, which registers the squares of both halves of the operand and
their cross product, so that each partial product is a half-width multiply. The symbol
pipeline keeps its 12 stages.

Ports
~~~~~

=================  =========  ======================================================
Port               Direction  Description
=================  =========  ======================================================
``i_burst_valid``  in         burst broadcast, one cycle, always taken
``i_burst``        in         ``burst_t``; modulation, rate index, UW index and length,
                              and rate ``k`` used
``i_uw_symbols``   in         UW table, 8 entries of 128 2-bit symbols (``UW_SYMBOLS``)
``i_apsk_ratio``   in         16APSK ring ratio per rate index, unsigned Q4.12
``i_apsk_labels``  in         16APSK point of each bit value per rate index
``i_symbol_*``     in         ``symbol_beat_t`` stream from tracking (valid/ready)
``o_llr_*``        out        ``llr_beat_t`` stream to rate recovery (valid/ready)
``i_decoded_*``    in         per engine, ``engine_result_t`` (valid/ready with the output unit)
``i_start_*``      in         ``raterec_start_t`` from rate recovery at a burst's set-up, one
                              cycle, always taken
``i_column_*``     in         per engine, ``decoded_column_t`` of the final pass, one cycle,
                              always taken
``o_esn0_*``       out        ``esn0_metrics_t`` per burst, Es/N0 in dB, signed Q8.8
``o_saved_*``      out        context of each chunk saved, a one-cycle notice to the datapath
``o_idle``         out        no chunk, LLR beat, estimate, walk or parked report in flight
``o_debug_state``  out        chunk state (bits 3:0) and the count of the walk's store reads
                              modulo 16 (bits 7:4)
=================  =========  ======================================================

``o_symbol_ready`` is low in reset, between chunks, during the UW scale step and when the output
queue (32 beats) could not take every symbol already in the pipeline. ``o_decoded_ready`` of an
engine is low while the unit still holds that engine's previous result, and from the start of
the correction of a converged result of that engine to the end of its walk (see Fit over decoded
symbols). An engine result counts
as taken only when the output unit and the demapper are both ready, so the top level gives each
of them the other's ready. Every valid output leaves
a register that the reset clears, so it is low after the first edge of the unit's reset.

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

Every decoded burst reports one of three estimates. A burst whose codeword converged is walked
and reports the fit over its decoded symbols (see Fit over decoded symbols). The decoder-aided
value is formed for every converged burst as well, and it is reported only when the walk finds no
more data symbols than fits, which no accepted descriptor gives. For that value the engine tells
the demapper how far the channel LLRs disagree with the decoded codeword, and the demapper
corrects its blind sums to the correlation with the transmitted symbols. If that value lies more
than 1 dB below the burst's combined estimate, the combined estimate is reported instead (see
Tracking errors that turn decisions). Every burst without a converged codeword, CRC pass or fail,
reports the combined estimate: a blind estimate over the data symbols and a data-aided
estimate over the UW and pilot symbols, averaged with weights that follow their expected
spreads. A 16APSK burst whose labels do not match the reset labels also takes the combined
estimate, because the decoder-aided correction of 16APSK is built for those labels (see Ring
ratio and labels).

Blind sums. Each data symbol adds to three sums: the correlation with its decided point
``c = sqrt(2) Re(r conj(s))`` to ``C`` (32 bits), its power ``(I^2 + Q^2) >> 8`` to ``P`` (40
bits) and the decided point's energy ``|s|^2`` in Q.12 to ``E`` (28 bits). For QPSK
``c = |I| + |Q|``, for 8PSK ``c = 2 max(a, b, c, d, -a, -b, -c, -d)`` and ``|s|^2`` is 4096. For
16APSK the nearest point is the larger of the best inner and best outer metric, ``c`` is twice
that metric plus its ring's ``K``, and ``|s|^2`` is ``(R R) >> 12`` of its ring. The data
symbols are also counted in ``Nd`` (14 bits, saturating).

Known-symbol sums. Each UW and pilot symbol adds its correlation with the known point
``k = sqrt(2) Re(r conj(p))`` to ``Ck`` (32 bits, signed) and its power ``(I^2 + Q^2) >> 8`` to
``Pk`` (36 bits), and it is counted in ``K`` (12 bits, saturating). For UW symbol ``n`` with the
2-bit value ``s`` of the burst's UW entry (``i_uw_symbols``), ``k = (1 - 2 s[0]) I + (1 - 2 s[1]) Q``,
and for a pilot ``k = I + Q``.

Segment sums. The data symbols of a burst are also taken in segments of 16, in arrival order
and across chunks. Each data symbol adds its correlation ``c`` to ``Zr`` and its quadrature term
``q = sqrt(2) Im(r conj(s))`` to ``Zi`` (both 23 bits, signed), where ``s`` is the decided
point. For QPSK ``q = sI Q - sQ I``, where ``sI`` and ``sQ`` are the signs of I and Q (+1 for
zero). For 8PSK ``q`` is twice the projection onto the point a quarter turn ahead of the
decided one, ``2 p[(j + 2) mod 8]`` for the list ``p = (a, c, b, d, -a, -c, -b, -d)`` above,
where ``j`` is the lowest index of the largest entry. For 16APSK ``q`` is 0. At the sixteenth
symbol of a segment ``(Zr^2 >> 13) + (Zi^2 >> 13)`` is added to the fitted energy ``F`` (41
bits), and ``Zr``, ``Zi`` and the symbol count ``n`` (4 bits) start again from zero. Each term
of ``F`` is the energy of one complex gain fitted to the segment's symbols alone, in the units
of ``P``.

When the burst's last chunk has drained, all seven sums, ``F``, the open segment's ``Zr``,
``Zi`` and ``n``, the modulation, the LLR ``scale`` and ``shift``, the ring step (below) and
whether the labels match the reset labels are written to a 32-entry final-estimate memory
indexed by ``ctx``.

Disagreement sum. Each engine keeps a copy of the channel LLR columns that it loads (50 x
1152 bits, ``pbd_ram_sp``). After the last iteration it reads the hard decision ``x`` of every
codeword column together with the stored column and adds, over all lanes and columns,
``D = sum |L| for every position with (L < 0) != x``. Punctured, untransmitted and filler
positions hold 0 or +31 and add nothing to a converged codeword. ``D`` (19 bits) travels with
the engine result (``engine_result_t``).

Conversion to dB. Three sums ``(X, Y, Z)`` give the measured ratio
``X^2 / (512 Y Z / 4096 - X^2)``, computed with 16-bit mantissas, a 256-entry log2 table and a
multiplication by 10 log10(2), as ``m_dB``. A refitted ratio (below) arrives instead as two
32-bit mantissas with exponents, which take the places of ``X^2`` and ``512 Y Z / 4096``. A
blind conversion reads entry ``16 m_dB`` of a 512-entry table, and an aided conversion entry
``16 (m_dB + 8)``, both limited to 0 to 511.
Every table holds the Es/N0 in dB, signed Q8.8, for the middle of its entry.

Decoder-aided estimate. A bit metric ``M`` and its LLR are related by ``L = M scale / 2^shift``.
For a bit whose channel decision was wrong, the correlation with the sent point is lower than
that with the decided point by ``2 |M|`` (QPSK exactly, 8PSK and Gray-labelled 16APSK for an
error to a neighbouring point). The corrected correlation is therefore

``C' = max(C - D R(t) 2^(shift - m - 14), 1)``,

where ``m`` is the leading one of ``scale`` and ``t`` the 8 bits below it, and ``R`` is the
reciprocal table of the LLR scale. For 16APSK ``(C', P, E)`` takes an aided conversion through
the decoder-aided table of the modulation.

For QPSK and 8PSK the ratio is refitted over the segments when this whole-burst estimate is
6 dB or more, so that a slow phase or gain error that tracking leaves on the symbols is not
counted as noise. Below 6 dB such an error of a few degrees costs less than 0.07 dB, and the
whole-burst estimate is reported, because the refit adds spread there. With one complex gain per
segment, the residual ``P - F`` less the open segment's fitted energy holds the noise of
``Nd - J`` complex dimensions, where ``J = (Nd + 15) >> 4`` is the number of fits. The noise of
all data symbols is therefore that residual times ``Nd / (Nd - J)``, and the signal is ``P`` less
this noise. The disagreement lowers the correlation by the share ``D' / C``, where ``D'`` is the
amount subtracted above, so the signal is scaled by ``(1 - D' / C)^2``. The steps are:

#. The open segment adds ``L = ((((Zr^2 >> 20) + (Zi^2 >> 20)) V(n)) >> 4``, where
   ``V(n) = round(2^15 / n)`` and ``V(0) = 0``, and ``Rs = max(P - F - L, 1)``.
#. ``Rs`` and ``P`` are reduced to 24-bit mantissas ``r 2^a`` and ``p 2^b``, leading one at
   bit 23.
#. ``T = max((Nd - J) p, 1)``, and ``G = T - ((Nd r) >> (b - a))``, taking 0 for the shifted
   term when ``b - a`` is 40 or more, or ``G = 1`` if that is not positive.
#. ``D'`` is aligned to the leading one ``k`` of ``C`` as ``D'' = min(D' >> (k - 15), 2^17 - 1)``
   (a left shift for ``k`` below 15). With ``u`` the 8 bits of ``C`` below ``k``, the share is
   ``f = min((D'' R(u)) >> 14, 65535)`` in units of 2^-16 and the factor is
   ``h = max(((65536 - f)^2) >> 16, 1)``.
#. ``G`` is reduced to a 24-bit mantissa and multiplied by ``h``. That product and ``T`` are
   reduced to 32-bit mantissas and take a second aided conversion through the decoder-aided
   table of the modulation, which replaces the first.

The QPSK table is the identity, because the correction is exact there. The 8PSK and 16APSK
tables remove the bias of multi-bit errors and ring changes and come from a seeded NumPy
simulation (200,000 symbols a point) of the unsegmented correction with 6-bit saturation, for
16APSK at a ring ratio of 2.85 with the reset labels. For symbols without residual errors the
refit and the unsegmented 8PSK correction differ by less than 0.02 dB in the mean, so the 8PSK
table serves both (see Slow residual errors).

Fall-back. In the cycle in which the last aided conversion ends, its value ``a`` is compared
with the burst's combined estimate ``m``, which was read from its memory when the correction
of the result started. If ``a + 256 < m`` (both Q8.8), ``m`` is reported, otherwise ``a``. The
comparison adds no cycle. A walked burst reports its fit instead, which is never compared (see
Fit over decoded symbols).

Combined estimate. The report of every other burst is formed in six steps:

#. The blind value ``b`` is a blind conversion of ``(C, P, E)`` through the decision-directed
   table of the modulation. The QPSK table is the exact inverse of the blind curve of an
   infinite burst. The 8PSK table and the nine 16APSK tables come from a seeded NumPy
   simulation (100,000 symbols a point) of the blind sums. The 16APSK table is chosen by the
   ring step ``g = min(max((APSK_RATIO - 8192 + 512) >> 10, 0), 8)`` and is built for the ring
   ratio ``2.0 + 0.25 g``.
#. The known-symbol value ``k`` is an aided conversion of ``(max(Ck, 1), Pk, 4096 K)`` through
   the decoder-aided QPSK table, that is, a plain data-aided estimate.
#. The spread index ``v = min(max((b + 2048) >> 6, 0), 127)`` (quarter dB from -8 dB) reads
   ``H``, the log2 of the ratio of the per-symbol variances of the known-symbol and the blind
   value in units of 2^-12, from a 128-entry table of the modulation.
#. ``x = log2(Nd) - log2(K) + 16 H`` in units of 2^-16, where ``log2(n)`` is ``65536 m``
   plus the log2 table entry of the 8 bits below the leading one ``m`` of ``n``.
#. The weight index ``j = min(max((x + 2^19) >> 12, 0), 255)`` reads
   ``w = round(4096 / (1 + 2^((j + 0.5) / 16 - 8)))``.
#. The report is ``b + (((k - b) w + 2048) >> 12)``, an arithmetic shift, limited to 16 bits.

``w / 4096`` is ``1 / (1 + (Nd / K) (Vk / Vb))``, the inverse-variance weight of ``k``, because
``k`` and ``b`` come from different symbols and are independent. ``Vk`` is the per-symbol
variance of a data-aided estimate, ``(10 / ln 10)^2 (1 + 2 / rho)`` in dB^2. ``Vb`` is the mean
squared error of ``b`` times 1,000, from a seeded simulation of 400 bursts of 1,000 data symbols
at every integer Es/N0 from -6 to 26 dB, interpolated to the quarter dB, for 16APSK at ring
ratio 2.85. All tables are generated by ``rtl/demap/pbd_demap_tables.py``.

The combined estimate of every burst is formed as soon as its sums are written, before the
decoder's result is known, by its own conversion unit (``pbd_demap_combined``). It is kept in a
32-entry memory indexed by ``ctx``. The unit queues the ``ctx`` of every stored burst once, in
arrival order, and forms one estimate at a time, 41 cycles each. An estimate is therefore stored
43 cycles after its sums when no other estimate is queued, and 41 cycles later for every
estimate queued or being formed ahead of it. When the sums of several bursts are stored within a
few cycles, the last of ``n`` such bursts has its estimate about ``43 + 41 (n - 1)`` cycles after
its sums. A decoder-aided report reads it for the fall-back above.

An engine result must not arrive for a ``ctx`` before the burst's sums were written, which the
decode order guarantees. It can arrive while the combined estimate is still queued or being
formed, and it is then held until the estimate is stored. The unit holds one result per engine.
While it holds one, ``o_decoded_ready`` of that engine is low and the engine keeps its next result.
Results of the other engine are not held up by it, so reports of the two engines can leave in
another order than their results came. The report is presented on ``o_esn0`` at the following
times after the engine result, with ``i_esn0_ready`` high:

============================================  ===========================
Report                                        Cycles
============================================  ===========================
Combined, estimate already stored             4
Decoder-aided, whole burst                    about 45
Decoder-aided, refitted                       about 60
Fitted over decoded symbols, walk not queued  at most ``ceil(min(Nd, 1,024) / 32) + 56``
============================================  ===========================

The refit takes 22 of the decoder-aided cycles before the first conversion. A walked burst's
report follows the walk and one conversion, and the correction runs beside the walk. A walk that
waits behind the walk of the other engine's burst adds what is left of that walk. The walk's
cycles and the measured times are given under Fit over decoded symbols. The output unit waits for the report before it
retires a decoded burst. The LLR scale of every burst comes from the unique word as described
above, and nothing here changes it.

The moments of the saturated LLRs themselves, ``m = mean((1 - 2x) L)`` and ``q = mean(L^2)``
with ``m^2 / (q - m^2)``, were rejected in the model. The LLRs saturate at ±31 from about
2 dB for QPSK, so that form reads 0.6 dB high at 0 dB and more than 3 dB high from 6 dB on,
and for 8PSK and 16APSK the spread between the bit positions' means never vanishes. The
disagreement sum only uses the LLRs of wrong bits, which are small and rarely saturated.

Choice of the combined estimate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/demap/esn0_study.py`` compares candidate estimators for a burst whose codeword did
not converge, in floating point with the design's tables, over 500 bursts a point of 1,000
data symbols in the default burst format (a UW of 64 symbols and 4 pilots every 64 data
symbols, so ``K`` = 128), with gain errors up to ±10 %. The candidates are the blind estimate
``b`` alone, the moment estimate M2M4 over the data symbols (with the constellation's
kurtosis, ``(4 R1^4 + 12 R2^4) / 16`` for 16APSK), the known-symbol estimate ``k`` alone and the
combined estimate. The script also gives the Cramér-Rao bound of an unbiased estimate of
Es/N0 from the same symbols, with the data points unknown and the UW and pilots known, from
the Fisher information of the Gaussian mixture by Monte Carlo. For an unbiased estimate with
a normal error, the 95th percentile of the absolute error is 1.96 times its standard
deviation, so such an estimator cannot meet 0.5 dB where 1.96 times the bound exceeds it.

The table gives the 95th percentile of the absolute error in dB (``esn0_study.py --bursts
500``). Every mean error lies within ±0.12 dB, except M2M4 for 16APSK from 13 dB (up to
+0.55 dB).

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10 10 10

   * - Es/N0
     - QPSK blind
     - QPSK combined
     - QPSK bound
     - 8PSK blind
     - 8PSK combined
     - 8PSK bound
     - 16APSK blind
     - 16APSK combined
     - 16APSK bound
   * - 0 dB
     - 1.09
     - 0.78
     - 0.78
     - 1.36
     - 0.90
     - 0.88
     - 1.44
     - 1.01
     - 1.05
   * - 1 dB
     - 0.70
     - 0.62
     - 0.65
     - 1.00
     - 0.74
     - 0.76
     - 1.48
     - 1.01
     - 0.94
   * - 2 dB
     - 0.62
     - 0.58
     - 0.56
     - 0.88
     - 0.72
     - 0.67
     - 1.33
     - 0.99
     - 0.86
   * - 3 dB
     - 0.53
     - 0.48
     - 0.48
     - 0.75
     - 0.65
     - 0.59
     - 1.31
     - 0.87
     - 0.79
   * - 4 dB
     - 0.47
     - 0.44
     - 0.42
     - 0.66
     - 0.52
     - 0.53
     - 1.21
     - 0.88
     - 0.74
   * - 5 dB
     - 0.37
     - 0.34
     - 0.37
     - 0.59
     - 0.50
     - 0.48
     - 1.16
     - 0.77
     - 0.69
   * - 6 dB
     - 0.38
     - 0.35
     - 0.34
     - 0.48
     - 0.45
     - 0.44
     - 1.04
     - 0.69
     - 0.64
   * - 7 dB
     - 0.36
     - 0.32
     - 0.32
     - 0.43
     - 0.39
     - 0.40
     - 0.84
     - 0.65
     - 0.59
   * - 8 dB
     - 0.33
     - 0.30
     - 0.30
     - 0.40
     - 0.38
     - 0.38
     - 0.72
     - 0.57
     - 0.54
   * - 9 dB
     - 0.32
     - 0.28
     - 0.29
     - 0.37
     - 0.33
     - 0.35
     - 0.67
     - 0.50
     - 0.48
   * - 10 dB
     - 0.30
     - 0.29
     - 0.28
     - 0.37
     - 0.34
     - 0.32
     - 0.63
     - 0.48
     - 0.43
   * - 11 dB
     - 0.29
     - 0.27
     - 0.27
     - 0.32
     - 0.29
     - 0.30
     - 0.47
     - 0.40
     - 0.38
   * - 12 dB
     - 0.28
     - 0.27
     - 0.27
     - 0.32
     - 0.28
     - 0.28
     - 0.38
     - 0.35
     - 0.34
   * - 13 dB
     - 0.28
     - 0.27
     - 0.27
     - 0.30
     - 0.28
     - 0.27
     - 0.42
     - 0.35
     - 0.31
   * - 14 dB
     - 0.28
     - 0.28
     - 0.26
     - 0.31
     - 0.29
     - 0.27
     - 0.35
     - 0.34
     - 0.29
   * - 15 dB
     - 0.28
     - 0.26
     - 0.26
     - 0.28
     - 0.26
     - 0.26
     - 0.34
     - 0.30
     - 0.27

The other candidates do worse everywhere. M2M4 has a 95th percentile of 1.42, 0.65 and 0.37 dB
for QPSK at 0, 5 and 15 dB and of 1.03 to 3.23 dB for 16APSK, and the known-symbol estimate
alone 0.74 to 1.33 dB. The combined estimate lies within 0.06 dB of 1.96 times the bound at
every point for QPSK and 8PSK, and for 16APSK within 0.05 dB from 8 dB and 0.14 dB below, so
a better estimator over these symbols has little to gain. It meets both statistics from 3 dB
(QPSK), 6 dB (8PSK) and 10 dB (16APSK). The bound exceeds the target below 3 dB (QPSK), 5 dB
(8PSK) and 9 dB (16APSK), so no unbiased estimator over the symbols of such a burst meets it
there. At
8PSK 5 dB and 16APSK 9 dB the bound allows 0.48 dB and the combined estimate reaches 0.50 dB.
These points are listed in :doc:`../known_issues`. More known symbols lower the bound, and the
weights follow ``K`` and ``Nd``.

Ring ratio and labels
~~~~~~~~~~~~~~~~~~~~~

The blind and known-symbol estimates do not depend on the labels, because the blind sums use
the nearest point. The blind tables of 16APSK follow the ring ratio in steps of 0.25 from 2.0
to 4.0, which is the range that the Es/N0 report is specified for (``APSK_RATIO``, see
:doc:`../registers`). Half a step moves the blind curve by at most 0.04 dB from 5 to 15 dB
(2.125 against 2.0, 2.85 against 2.75 and 3.875 against 4.0), which is up to 0.1 dB of Es/N0
at 8 dB, where the curve is flattest.
The decoder-aided correction depends on both. Its bias for the reset labels moves by at most
0.07 dB between ring ratios 2.0 and 4.0 from 5 to 15 dB, so one table serves the range
(``esn0_study.py --rings --points 5 6 8 10 12 15``, 200,000 symbols a point). It depends on
the labels only through the number of bits in which the labels of every pair of points differ.
The labels match the reset labels when they are a permutation of the 16 points and every pair
of points differs in as many bits as under the reset labels (``APSK_LABELS`` =
``0x2310AF94CD76BE85``), which holds, for example, for any reordering or inversion of the bits.
With other labels an error to a neighbouring point changes several bits, the correction counts
each of them, and the estimate reads 0.9 to 1.4 dB low from 5 to 10 dB for the two other label
tables of the tests. Such bursts therefore take the combined estimate. The demapper checks the
labels of the burst's rate index at every chunk.

Slow residual errors
~~~~~~~~~~~~~~~~~~~~

Tracking leaves a slow phase and gain error on the symbols. A correlation over the whole burst
loses the part of the signal that this error turns away and counts it as noise, so an estimate
from ``C`` reads low by about ``10 log10(1 + rho e^2)``, where ``rho`` is the Es/N0 and ``e^2``
the mean square of the error (in radians for phase, as a fraction for gain). At 15 dB a phase
error of 3 degrees rms alone costs about 0.36 dB. Because the report must give the Es/N0 on the
channel, the decoder-aided estimate of QPSK and 8PSK is refitted over segments of 16 data
symbols from 6 dB, as described under Es/N0 estimate.

``dv/unit/demap/coherence_study.py`` compares the estimates in floating point with the design's
tables, over 400 bursts a point in the default burst format (1,000 data symbols, a UW of 64
symbols, 4 pilots every 64 data symbols, gain errors up to ±10 %). A random walk on the phase
(3 degrees rms over the burst) and one on the gain (2 % rms) act on signal and noise alike.
The refit takes the decided points and scales the signal by the disagreement as the design
does, and for 16APSK it fits each ring on its own. The table gives the mean error and the 95th
percentile of the absolute error of the decoder-aided estimate in dB, over the whole burst
(whole) and refitted (refit), from ``coherence_study.py``.

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - Es/N0
     - QPSK whole
     - QPSK refit
     - 8PSK whole
     - 8PSK refit
     - 16APSK whole
     - 16APSK refit
   * - 0 dB
     - -0.01, 0.47
     - -0.02, 0.47
     - -0.01, 0.53
     - -0.01, 0.53
     - -0.06, 0.51
     - -0.10, 0.55
   * - 3 dB
     - -0.02, 0.41
     - -0.02, 0.35
     - -0.03, 0.40
     - -0.02, 0.40
     - -0.07, 0.45
     - -0.11, 0.52
   * - 6 dB
     - -0.07, 0.41
     - -0.04, 0.41
     - -0.06, 0.35
     - -0.06, 0.35
     - -0.11, 0.45
     - -0.14, 0.45
   * - 9 dB
     - -0.10, 0.34
     - -0.00, 0.28
     - -0.11, 0.35
     - -0.09, 0.35
     - -0.16, 0.46
     - -0.17, 0.46
   * - 12 dB
     - -0.22, 0.47
     - -0.02, 0.28
     - -0.22, 0.46
     - -0.11, 0.34
     - -0.26, 0.54
     - -0.23, 0.54
   * - 15 dB
     - -0.40, 0.66
     - -0.01, 0.28
     - -0.40, 0.65
     - -0.05, 0.35
     - -0.43, 0.71
     - -0.23, 0.52

The refit removes the bias of the slow errors for QPSK (every mean within -0.04 to +0.01 dB)
and most of it for 8PSK (-0.11 dB at worst). The study applies it at every point, while the
design reports it from 6 dB, where the whole-burst estimate starts to read about 0.07 dB low. Without residual errors it changes the mean by at
most 0.01 dB for QPSK and 8PSK (``--phase 0 --gain 0``), because the noise that the fits take
is removed in closed form. For QPSK and 8PSK, segments of 8 and 32 symbols give the same
statistics within 0.06 dB at 0, 5, 10 and 15 dB (``--segment``). Sixteen was chosen because the fits then take 6 % of the
noise dimensions and a segment closes at most every 16 cycles.

The remaining bias of 8PSK and most of that of 16APSK comes from decisions. A phase error moves
symbols across decision boundaries, the disagreement sum counts those errors in the tracked
frame, and the refit over the decided points cannot restore them. A refit over the sent
points, which the design does not have, reads 0.00 dB (8PSK) and -0.01 dB (16APSK) at 15 dB
(``--sent``). This part grows
quickly with faster errors. With an independent phase error of 8 degrees rms at every pilot
block, interpolated between the blocks (``--phase 2 --jitter 8``), the refitted QPSK estimate
still reads within -0.16 to -0.02 dB at 0, 5, 10 and 15 dB, but 8PSK reads -0.57 dB at 10 dB
and -0.72 dB at 15 dB (whole burst -0.63 and -1.59 dB).

16APSK keeps the whole-burst correction. The ring-by-ring refit halves its bias at 15 dB but
reads up to 0.05 dB lower below 8 dB, and a fit per ring needs a division by the ring energy.
The combined estimate also keeps its whole-burst sums. With the refit of both its blind part
and its known-symbol part (segments of 4 known symbols), the study gives a 95th percentile of
0.54 dB at QPSK 3 dB and 0.56 dB at 8PSK 5 dB against 0.53 dB for both with the whole-burst
sums, because the margin at those points is spread, not bias. At high Es/N0 the refit would
remove the bias of the combined estimate too (QPSK at 15 dB -0.00 against -0.41 dB), which is
listed in :doc:`../known_issues`.

Tracking errors that turn decisions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With few pilot symbols the phase error that tracking leaves grows over each pilot period, and
in some bursts it reaches tens of degrees. For 16APSK (outer points 30 degrees apart), 8PSK and
at low Es/N0 also QPSK it then moves many symbols across a decision boundary, although the
codeword still converges. The disagreement sum counts each such bit as if noise had turned it,
so the decoder-aided value of such a burst reads 2 to 5 dB low.

A walked burst does not have this error. Its fit measures every stored symbol against its sent
point, and the gain of each segment of 32 data symbols follows the phase error, so a turned
decision costs no more than its noise. The fit is reported as it is, and every converged burst
is walked. The decoder-aided value, or the combined estimate where that value lies more than
1 dB below it (Fall-back under Es/N0 estimate), would not be enough. The fall-back keeps that
report within the spread bound of :doc:`../specification` (Es/N0 estimate spread) in the 16APSK
and 8PSK formats of 226 and 273 data symbols below, but not in every QPSK burst of 410 data
symbols, nor in every burst of 1,000 data symbols.

``decoded_study.py`` (see Choice of the fit) measures both reports in formats with a UW of 64
symbols and one pilot symbol after every 128 data symbols, every codeword taken as converged.
The table gives the mean error and the 95th percentile of the absolute error in dB, and the
number of bursts outside the spread bound (1.99 to 2.14 dB here), for 16APSK bursts of 226 data
symbols, 100 bursts a point:

``decoded_study.py --data 226 --uw 64 --pitch 128 --block 1 --bursts 100 --modulations 16apsk
--points 6 8 9.3 12 15``

The columns are the report of a walked burst (``fit`` in the output), the decoder-aided report
with its fall-back (``aided``) and the decoder-aided value without the fall-back
(``unbounded``). The bound is 1.96 times the Cramér-Rao bound over the data symbols
with every point known (``stored``).

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 10

   * - Es/N0
     - Walked
     - Decoder-aided
     - Without fall-back
     - Bound
   * - 6 dB
     - -0.04, 0.78, 0
     - -0.09, 1.14, 0
     - -0.64, 2.09, 5
     - 0.69
   * - 8 dB
     - -0.05, 0.72, 0
     - -0.14, 1.00, 0
     - -0.64, 2.38, 6
     - 0.65
   * - 9.3 dB
     - -0.03, 0.77, 0
     - -0.13, 1.02, 0
     - -0.61, 2.79, 7
     - 0.63
   * - 12 dB
     - -0.14, 0.60, 0
     - -0.34, 1.06, 0
     - -0.45, 1.35, 2
     - 0.60
   * - 15 dB
     - -0.20, 0.59, 0
     - -0.33, 1.27, 0
     - -0.36, 1.27, 1
     - 0.58

The same runs for 8PSK and QPSK (``--data 273 --modulations 8psk --points 4 5 6 7 8 9 10 11
12`` and ``--data 410 --modulations qpsk --points 1 2 3 4 5 6 7 8 9 10 11 12``, with the other
options as above) give the ranges below over their points. The decoder-aided report of QPSK
falls outside the bound at 3 to 7 dB, because the combined estimate that the fall-back reports
reads low there too (-0.18 to -0.30 dB at 2 to 5 dB).

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 16 32

   * - Format
     - Es/N0
     - Walked mean
     - Walked p95
     - Bursts outside the bound (walked, decoder-aided, without fall-back)
   * - 8PSK, 273 data symbols
     - 4 to 12 dB
     - -0.10 to +0.04
     - 0.53 to 0.78
     - 0, 0, up to 11 a point
   * - QPSK, 410 data symbols
     - 1 to 12 dB
     - -0.12 to +0.01
     - 0.41 to 0.72
     - 0, up to 3 a point, up to 29 a point

The accuracy target applies from 1,000 symbols. With 1,000 data symbols in the same pilot
pattern, 200 bursts a point (``--data 1000 --uw 64 --pitch 128 --block 1 --bursts 200``, with
``--modulations`` and ``--points`` as in the table), a walked burst meets both statistics at
every point measured, and no report of it leaves the spread bound. The decoder-aided report
misses the 95th percentile at every point and the mean at QPSK 3 dB.
The combined estimate, which a burst that does not converge reports, misses the 95th percentile
at every point. At QPSK 3 dB, 8PSK 5 dB and 16APSK 9 dB 1.96 times its own bound (UW and pilots
known) reaches the target (0.50 to 0.52 dB), but not at the other points (0.28 to 0.39 dB). The
bound in the table is that of the fit.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 10

   * - Point
     - Walked
     - Decoder-aided
     - Combined
     - Bound
   * - QPSK 3 dB
     - -0.02, 0.41, 0
     - -0.52, 1.41, 7
     - -0.34, 1.30, 3
     - 0.38
   * - QPSK 6 dB
     - -0.03, 0.34, 0
     - -0.22, 0.72, 3
     - -0.17, 0.72, 3
     - 0.33
   * - 8PSK 5 dB
     - -0.01, 0.34, 0
     - -0.29, 0.82, 0
     - +0.01, 0.56, 0
     - 0.34
   * - 8PSK 8 dB
     - -0.05, 0.34, 0
     - -0.42, 0.99, 1
     - -0.14, 0.53, 0
     - 0.31
   * - 8PSK 12 dB
     - -0.09, 0.41, 0
     - -0.17, 0.52, 0
     - -0.14, 0.54, 0
     - 0.29
   * - 16APSK 9 dB
     - -0.07, 0.34, 0
     - -0.34, 0.81, 0
     - -0.04, 0.58, 0
     - 0.30
   * - 16APSK 12 dB
     - -0.11, 0.41, 0
     - -0.40, 0.92, 2
     - -0.20, 0.71, 0
     - 0.29
   * - 16APSK 15 dB
     - -0.18, 0.47, 0
     - -0.29, 0.77, 2
     - -0.23, 0.63, 0
     - 0.28

The combined estimate reads low in this format because the phase error between the single
pilots is large for a correlation over the whole burst, and its blind part counts that error as
noise. A single gain fitted over the whole burst to the sent points (``refit0``) reads 0.75 dB
low at QPSK 3 dB and 0.28 dB low at 8PSK 8 dB. Note that the study takes every codeword as
converged, also in bursts in which tracking left such an error, so it does not say how many of
these bursts would decode.

In the unit testbench ``one_pilot_16apsk`` sends 144 bursts of the 226-symbol format at 8, 9.3 and
12 dB through the datapath and tracking models. Every one decodes in the engine's model and is
walked, and every report of the RTL lies within the spread bound, the closest 1.01 dB inside it at
commit d73a8da. ``fit_one_pilot_16apsk``, ``fit_one_pilot_8psk`` and ``fit_one_pilot_qpsk`` send 72
bursts each of the 226-, 273- and 410-symbol formats (at 8, 9.3 and 12 dB, at 4, 8 and 12 dB and at
3, 6 and 9 dB), every codeword taken as converged. Every report lies within the bound, the closest
1.17, 1.18 and 1.06 dB inside it at commit d73a8da.

Fit over decoded symbols
~~~~~~~~~~~~~~~~~~~~~~~~

Once a codeword has converged, every transmitted point of the burst is known, so the Es/N0 of a
converged burst is measured against the sent points instead of the decisions. The demapper keeps
the first 1,024 data symbols of every burst in a symbol store, each engine hands over the hard
decisions of its final pass, and after the engine result a walk over the stored symbols fits one
complex gain to every segment of 32 data symbols, for 16APSK one gain to each ring of the
segment. A slow phase or gain error that tracking leaves on the symbols is absorbed by the
gains, and a decision that such an error turned is measured against its sent point, so neither
counts as noise. The walk takes one segment a cycle and runs beside the normal correction, which
still forms the decoder-aided value described above. Every converged burst is walked, so whether
a burst is walked depends only on its decode, never on timing, and a debug stop or a held
stream changes no report (Determinism in :doc:`../specification`).

Symbol store. Each data symbol that leaves the symbol pipeline is rounded to
``v = min(max((x + 32) >>> 6, -255), 255)`` for ``x`` = I and Q, that is, 9 bits each in steps of
1/64 of ``SYMBOL_ONE``. Data symbol ``j`` of the burst in ``ctx`` is written to group
``j mod 32`` at entry ``(ctx, j >> 5)`` for ``j`` below 1,024, and later data symbols are not
stored. The store holds 1,024 symbols for each of the 32 contexts in 32 groups of 1,024 x 18
bits (``pbd_ram_1r1w``), one for each place in a segment, so one read of all groups returns the
32 symbols of a segment. Each group registers its own copy of every write and read, because one
register cannot drive the address pins of all the macros within the clock. A read therefore
answers two cycles after its address. A context's entries are written only by its own burst,
and the context is reused only after the burst's report, so no stored symbol of a burst is
overwritten before its walk.

Decoded bits. During the disagreement pass each engine sends the hard decisions of every buffer
column (``decoded_column_t``: the pass number, the buffer column 0 to 49, the job's lifting size
``Zc`` and 192 bits, lane ``l`` at bit ``l``). The pass number counts the engine's passes modulo
8, and the engine result carries the number of its pass. ``pbd_demap_decoded`` packs each column
into one of two banks per engine, bank ``pass mod 2``, in the order of the circular buffer:
position ``p = column Zc + lane`` goes to bit ``p mod 192`` of word ``p / 192``, so a bank holds
50 words of 192 bits. A bank is not written again before the walk that reads it has ended,
because the demapper takes an engine's next result only once that engine's previous walk has
ended, and an engine makes its next pass only after its result was taken.

For a walk, ``pbd_demap_decoded`` turns the first position of every row, the filler start and
the first parity position into such flat positions. Each row then collects runs of consecutive
positions into a window of up to 512 bits. A run ends at the end of a bank word, at the filler
start, from where the row goes on at the first parity position, or at the end of the buffer,
from where it goes on at position 0. One bank word is read a cycle and serves every row that
needs it, and a segment leaves when every row of the burst holds 32 bits.

Row positions. At the set-up of a burst, rate recovery sends the first codeword position of
every interleaver row with the buffer shape (``raterec_start_t``, see Offsets). The walk steps
each row through the circular buffer exactly as rate recovery writes it (Writing a burst): lane
by lane, from the filler start to column 8, and after column 49 to column 0. Bit ``i`` of data
symbol ``j`` is the decoded bit at row ``i``'s ``j``-th position.

Sent points. The bits ``b0 .. b(Qm-1)`` of a symbol select its point as at the transmitter
(Symbol maps in :doc:`../interface`), with the labels of the burst's rate index for 16APSK. The
walk uses unit points with 16-bit signed coefficients ``c = round(16384 cos a)`` and
``s = round(16384 sin a)`` for the point's angle ``a``. A gain is fitted to each group of points of
one magnitude, so the ring ratio is not needed: QPSK and 8PSK have one group, and 16APSK has the
inner ring (points 0 to 3) and the outer ring (points 4 to 15). Any label table works, also one
that is not a permutation, because the walk maps the bits exactly as the transmitter does.

Fit. Each stored data symbol ``(vi, vq)`` adds ``vi^2 + vq^2`` to ``P`` and is counted in ``N``.
Its terms ``tr = vi c + vq s`` and ``ti = vq c - vi s`` are added to ``Zr`` and ``Zi`` of its
segment (``j >> 5``) and group, and the group's count ``n`` is raised by one. When a segment
closes (after its 32nd symbol, or at the end of the walk), every group with ``n > 0`` gives
``a = (Zr + 128) >>> 8`` and ``b = (Zi + 128) >>> 8`` and adds
``((a^2 + b^2) V(n) + 2^26) >> 27`` to ``F``, where ``V(n) = round(2^15 / n)``, and each such
group counts as one fit in ``J``. ``F`` is the energy of the fitted signal in the units of ``P``.

The walk closes one segment a cycle. The 32 stored symbols of the segment meet their points in
32 lanes, each with four point products and two squares (``pbd_demap_multiply``, two register
stages), and five stages of adder trees sum the lanes by group, two terms to one in each
stage. Two copies of the fit, one for each group, each round the group's fit into a sum of their
own in the same cycle, with the rounding bit as the carry of the add, and the next stage adds
the two sums into ``F``. All sums are integers, so the order in which a segment's symbols are
added does not change them.

Ratio. With ``N = min(Nd, 1,024)`` data symbols and ``J`` fits, the noise of one symbol is
``(P - F) / (N - J)`` and the signal is ``F`` less the noise that the fits took, so

When ``N`` is not larger than ``J``, the ratio has no noise term, and the walk returns no fit.
The burst then reports the record of its correction: the decoder-aided value with its fall-back,
or the combined estimate for 16APSK labels other than the reset labels. No accepted descriptor
gives such a burst. ``A >= 24`` and ``10 K' <= 9 E`` (Forward error correction in
:doc:`../interface`) leave at least 14 data symbols, and a walk of up to 32 symbols has at most
two fits.

Which bursts are walked. Every converged burst is walked, whatever its rate, modulation, labels
and number of data symbols. The walk covers ``N = min(Nd, 1,024)`` data symbols in
``S = ceil(N / 32)`` segments, the last of which holds the remaining ``N - 32 (S - 1)`` symbols.
A walk whose ``ctx`` had no row positions since the reset reads nothing and returns no fit.
Walks are made one at a time in the order of their results. A walked burst's correction parks
its report until its walk ends, and the next result of the other engine is not held up by it.
The next result of the same engine waits until the walk has ended.

Parked report. The walk of every converged result is requested in the first step of its
correction, when the burst's sums have been read, whatever the modulation and labels. The
request joins a queue of two, one place per engine, which the walk takes one at a time. The
correction of a walked burst runs to its end as for any other burst, and its finished record
then waits in its engine's slot instead of going to the report, so the correction takes the next
result at once. When the walk's result comes, the fitted ratio replaces the record's refitted
ratio and takes one aided conversion through the QPSK table, without the 6 dB threshold of the
refit and without the fall-back. A parked record and a record of the correction that are ready
in the same cycle go to the report in that order. A parked record comes at most once a walk, so
the correction waits for one report at most. The engine of every converged result is held from
the start of its correction to the end of its walk.

Walk timing. Counted from the cycle in which the correction launches a converged result, the
request reaches an idle walk in the next cycle, and the decoded bits are loaded in the cycle
after that. From the load the walk reads the store up to four segments ahead of the bits into a
queue, so the store's two-cycle latency is hidden and a segment is taken as soon as its bits
leave ``pbd_demap_decoded``. That unit delivers the last of ``S`` segments at most ``S + 16``
cycles after the load, a bound that its testbench measures (``walk_cycles`` in
``dv/unit/decoded``, see :doc:`../known_issues`). A taken segment is registered with its points, its
lane terms are ready 4 cycles after it was taken, its rounded gains after 9, its fits are in the
group sums after 15 and in ``F`` after 16, and the walk's result leaves 21 cycles after its last
segment was taken. The report follows one conversion, 16 cycles, later. A walk that is not queued therefore reports at
most ``S + 56`` cycles after its engine result, as ``fit_step_*`` check. The table gives the
fewest and most cycles from the engine result to the report over the 6 bursts of each test (QPSK, 8PSK and 16APSK, codes drawn at
random), measured with ``scripts/run_tests.sh --jobs 2 --only dv/unit/demap`` at commit e371349.

==============  ========  =========  =====
Data symbols    Segments  Cycles     Limit
==============  ========  =========  =====
32              1         51 to 52   57
256             8         58 to 61   64
512             16        66 to 69   72
1,024           32        82 to 84   88
2,000           32        82 to 85   88
==============  ========  =========  =====

================================  ===================================================
Cost                              Amount
================================  ===================================================
Symbol store                      32 x 1,024 x 18 bits, ``pbd_ram_1r1w``
Decoded bits                      2 engines x 2 banks x 50 x 192 bits, 4 rows of up to
                                  512 bits
Row positions                     32 x 86 bits
Fit                               32 lanes of 4 point products and 2 squares, adder
                                  trees of 5 stages, 2 group fits
Walk                              at most ``S + 39`` cycles from the start of the
                                  correction to its result
Parked records                    2 x ``esn0_final_t``, walk queue of 2 requests
================================  ===================================================

Choice of the fit
~~~~~~~~~~~~~~~~~

``dv/unit/demap/decoded_study.py`` sends bursts of the top-level sweeps (1,000 data symbols,
a UW of 128 symbols, 4 pilots after every 200 data symbols, random bits, frequency within ±2 %
of the symbol rate, timing and phase drawn as in ``make loss``) through the datapath, tracking
and 16APSK loop models with the reset gains (Gardner 16, 16APSK loop 32) and through the
demapper model, and takes every codeword as converged with its sent bits. The ``fit`` column
of its output is the report of a walked burst, from the walk of the demapper model
(``fit_sums`` and ``fit_ratio`` in ``demap_model.py``), which the RTL matches exactly in
``esn0_sweep_*``. It fits the first 1,024 data symbols, as the symbol store rounds them, to the
points of their sent bits with one gain for each segment of 32 and, for 16APSK, each ring, and
it has no fall-back. A burst with no more data symbols than fits keeps the decoder-aided
report. ``fitfloat`` is the same fit in floating point with exact unit points.

The table gives the mean error and the 95th percentile of the absolute error in dB over 200
bursts a point (``decoded_study.py --bursts 200 --known-lengths 0 24``), for a walked burst
(``fit`` in the output) and for the decoder-aided report with its fall-back (``aided``). The bound is
1.96 times the Cramér-Rao bound over the 1,000 data symbols with every point known
(``stored``).

.. list-table::
   :header-rows: 1
   :widths: 10 13 13 13 13 13 13 12

   * - Es/N0
     - QPSK walked
     - QPSK aided
     - 8PSK walked
     - 8PSK aided
     - 16APSK walked
     - 16APSK aided
     - Bound
   * - 0 dB
     - -0.06, 0.53
     - -0.19, 0.86
     - -0.03, 0.47
     - -0.14, 0.91
     - -0.04, 0.53
     - -0.16, 0.79
     - 0.47
   * - 1 dB
     - -0.02, 0.47
     - -0.19, 0.85
     - -0.03, 0.41
     - -0.17, 0.71
     - -0.01, 0.47
     - -0.14, 0.77
     - 0.43
   * - 2 dB
     - -0.01, 0.41
     - -0.14, 0.53
     - -0.03, 0.41
     - -0.16, 0.72
     - -0.02, 0.41
     - -0.16, 0.80
     - 0.40
   * - 3 dB
     - -0.01, 0.35
     - -0.10, 0.47
     - -0.01, 0.41
     - -0.18, 0.59
     - -0.01, 0.41
     - -0.14, 0.57
     - 0.38
   * - 4 dB
     - -0.02, 0.34
     - -0.08, 0.47
     - -0.03, 0.34
     - -0.21, 0.61
     - -0.04, 0.41
     - -0.18, 0.70
     - 0.36
   * - 5 dB
     - -0.04, 0.34
     - -0.07, 0.41
     - -0.04, 0.34
     - -0.18, 0.57
     - -0.04, 0.41
     - -0.19, 0.70
     - 0.34
   * - 6 dB
     - -0.03, 0.35
     - -0.04, 0.41
     - -0.01, 0.34
     - -0.13, 0.49
     - -0.04, 0.34
     - -0.13, 0.61
     - 0.33
   * - 7 dB
     - -0.04, 0.34
     - -0.04, 0.34
     - -0.04, 0.34
     - -0.17, 0.54
     - -0.01, 0.34
     - -0.12, 0.48
     - 0.32
   * - 8 dB
     - -0.04, 0.34
     - -0.04, 0.34
     - -0.03, 0.28
     - -0.14, 0.48
     - -0.04, 0.34
     - -0.17, 0.58
     - 0.31
   * - 9 dB
     - -0.07, 0.34
     - -0.06, 0.34
     - -0.05, 0.34
     - -0.12, 0.47
     - -0.06, 0.34
     - -0.17, 0.52
     - 0.30
   * - 10 dB
     - -0.07, 0.28
     - -0.06, 0.34
     - -0.05, 0.28
     - -0.10, 0.35
     - -0.04, 0.28
     - -0.12, 0.47
     - 0.29
   * - 11 dB
     - -0.07, 0.34
     - -0.07, 0.35
     - -0.08, 0.34
     - -0.12, 0.40
     - -0.07, 0.34
     - -0.16, 0.47
     - 0.29
   * - 12 dB
     - -0.08, 0.34
     - -0.07, 0.34
     - -0.09, 0.35
     - -0.11, 0.40
     - -0.12, 0.34
     - -0.16, 0.49
     - 0.29
   * - 13 dB
     - -0.11, 0.41
     - -0.10, 0.41
     - -0.12, 0.41
     - -0.12, 0.42
     - -0.07, 0.34
     - -0.09, 0.39
     - 0.28
   * - 14 dB
     - -0.14, 0.41
     - -0.14, 0.41
     - -0.14, 0.47
     - -0.15, 0.48
     - -0.14, 0.47
     - -0.15, 0.46
     - 0.28
   * - 15 dB
     - -0.19, 0.47
     - -0.17, 0.47
     - -0.17, 0.47
     - -0.17, 0.48
     - -0.17, 0.47
     - -0.16, 0.47
     - 0.28

A walked burst meets both statistics at every point at which the report of a converged burst is
judged (see Accuracy), except at QPSK 0 dB, where its 95th percentile is 0.53 dB. The conversion table's entries are 1/16 dB apart, so at an integer Es/N0
the error of a report is an odd multiple of 1/32 dB, and a 95th percentile above 0.47 dB is at
least 0.53 dB.

At QPSK 0 dB the fit has no margin to spare. It uses only the data symbols, 87 % of the symbols
of this format, so 1.96 times its bound is 0.47 dB, and the same fit in floating point reaches
0.54 dB (``fitfloat``). A fit over segments that also take the UW and pilot symbols reaches
0.50 dB (``sentseg32``). At 8PSK and 16APSK 0 dB, which are not judged, the walked burst
reaches 0.47 and 0.53 dB.

From 13 dB every estimate reads 0.06 to 0.22 dB low, the walked burst 0.07 to 0.19 dB, within
0.03 dB of a fit over the whole burst to the sent points (``refit0``). That part is no slow error
that a gain per segment can remove, but the floor of the symbols that the datapath delivers (see
16APSK loss study), so it is left to the datapath. The walk itself adds at most 0.01 dB there
(``fit`` against ``fitfloat``), because its 16-bit point coefficients lie within 4 x 10^-5 of
unit energy. With
42 bursts a point, as in ``make long``, the 95th percentile of a point whose study figure lies
within about 0.05 dB of the target can still miss.

Segments of 16, 32 and 64 data symbols (``sentseg16`` to ``sentseg64``) give figures within
0.04 dB of each other at every point, also at 0 dB, where the fits' own error is largest (QPSK
0.53, 0.50 and 0.49 dB). Any of these lengths follows the tracking error, and the design uses
32.

The fit needs the received value of every symbol whose decision was wrong. A refit that keeps
the per-segment correlation against the decisions and corrects its real part by the segment's
disagreement, which the engine could return per segment, reads low and spreads as much as the
whole-burst estimate (QPSK 0 dB -0.30 and 0.91 dB, 8PSK 3 dB -0.16 and 0.65 dB, 16APSK 8 dB -0.27
and 0.63 dB, ``llr32`` in the study). A wrong decision moves the correlation in both parts, and
the imaginary part needs the received value, which the 6-bit saturated LLR copy in the engine does
not hold. The design therefore stores the symbols.

Bursts whose codeword does not converge keep the combined estimate. Refitting its known-symbol
part over the whole burst or over segments of 24 known symbols changes the 95th percentile by
at most 0.04 dB at the points where the bound allows the target (QPSK 3 dB 0.54 and 0.55 dB
against 0.53 dB, 8PSK 6 dB 0.40 and 0.40 dB against 0.39 dB), so that refit is not made. The
table gives the combined estimate as built on the same tracked bursts, and 1.96 times the
Cramér-Rao bound with only the UW and pilot symbols known. The bound exceeds the target at QPSK
0 to 2 dB, 8PSK 0 to 4 dB and 16APSK 0 to 8 dB. Of the other points, only QPSK at 3 dB misses
(0.53 dB against a bound of 0.47 dB).

.. list-table::
   :header-rows: 1
   :widths: 10 15 15 15 15 15 15

   * - Es/N0
     - QPSK
     - QPSK bound
     - 8PSK
     - 8PSK bound
     - 16APSK
     - 16APSK bound
   * - 0 dB
     - -0.03, 0.86
     - 0.76
     - +0.06, 0.91
     - 0.85
     - -0.01, 0.75
     - 0.99
   * - 1 dB
     - -0.06, 0.72
     - 0.64
     - +0.03, 0.67
     - 0.74
     - +0.06, 0.72
     - 0.90
   * - 2 dB
     - -0.07, 0.63
     - 0.54
     - +0.05, 0.72
     - 0.65
     - +0.05, 0.68
     - 0.82
   * - 3 dB
     - -0.02, 0.53
     - 0.47
     - +0.05, 0.55
     - 0.57
     - +0.00, 0.63
     - 0.76
   * - 4 dB
     - -0.04, 0.45
     - 0.41
     - -0.01, 0.64
     - 0.52
     - -0.01, 0.62
     - 0.71
   * - 5 dB
     - -0.04, 0.38
     - 0.37
     - -0.03, 0.48
     - 0.47
     - -0.02, 0.66
     - 0.66
   * - 6 dB
     - -0.02, 0.35
     - 0.34
     - +0.01, 0.39
     - 0.43
     - -0.00, 0.57
     - 0.61
   * - 7 dB
     - -0.03, 0.30
     - 0.31
     - -0.04, 0.43
     - 0.40
     - +0.04, 0.55
     - 0.57
   * - 8 dB
     - -0.04, 0.32
     - 0.29
     - -0.05, 0.40
     - 0.37
     - +0.01, 0.56
     - 0.52
   * - 9 dB
     - -0.05, 0.31
     - 0.28
     - -0.04, 0.38
     - 0.34
     - -0.03, 0.48
     - 0.47
   * - 10 dB
     - -0.05, 0.28
     - 0.28
     - -0.05, 0.33
     - 0.32
     - -0.02, 0.46
     - 0.42
   * - 11 dB
     - -0.06, 0.33
     - 0.27
     - -0.08, 0.38
     - 0.30
     - -0.07, 0.43
     - 0.37
   * - 12 dB
     - -0.06, 0.33
     - 0.27
     - -0.10, 0.40
     - 0.28
     - -0.10, 0.40
     - 0.33
   * - 13 dB
     - -0.09, 0.35
     - 0.26
     - -0.11, 0.36
     - 0.27
     - -0.07, 0.41
     - 0.30
   * - 14 dB
     - -0.13, 0.43
     - 0.26
     - -0.15, 0.47
     - 0.26
     - -0.13, 0.42
     - 0.28
   * - 15 dB
     - -0.17, 0.48
     - 0.26
     - -0.16, 0.46
     - 0.26
     - -0.15, 0.47
     - 0.27

Accuracy
~~~~~~~~

The requirement's ±0.5 dB is evaluated with two statistics at every integer Es/N0 from 0 to
15 dB, against the Es/N0 on the channel, over bursts of 1,000 data symbols with gain errors up
to ±10 %:

* the mean error must lie within ±0.5 dB, and
* the 95th percentile of the absolute error must not exceed 0.5 dB.

The target covers every modulation and code rate, CRC pass and fail. A burst reports the fit
over its decoded symbols or the decoder-aided estimate only if its codeword converged, and the
combined estimate otherwise, so each estimate is judged where it is reported. The report of a
converged burst is judged from the lowest integer Es/N0 at which code rate 1/5, the lowest rate,
decodes in the floating-point model with at most 1 failed packet in 100
(``python -m pbd_model.floatref``). That is 2 dB for 8PSK (3 failures at 1 dB, 0 at 2 dB) and
5 dB for 16APSK (7 at 4 dB, 0 at 5 dB), with 1,000 data symbols, and 0 dB for QPSK. Below those
points almost no codeword converges, and the combined estimate is reported. In the unit testbench every bit of a converged burst is decoded
as sent, so ``D`` comes from the sent bits. The combined estimate is judged at every point at
which 1.96 times the Cramér-Rao bound of the burst's symbols meets the target (see Choice of
the combined estimate), in the default burst format.

The first table gives the RTL's figures for converged bursts from ``make test``
(``esn0_accuracy_*`` in ``dv/unit/demap``), 40 bursts a point, in dB. Every burst is walked,
so these are the figures of the fit over decoded symbols. They were
measured with ``scripts/run_tests.sh --jobs 2 --only dv/unit/demap``. Figures marked (*) are not
judged, because no codeword of rate 1/5 or higher converges there. Every judged point meets both
statistics.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Es/N0
     - QPSK mean
     - QPSK p95
     - 8PSK mean
     - 8PSK p95
     - 16APSK mean
     - 16APSK p95
   * - 0 dB
     - -0.04
     - 0.47
     - -0.01
     - 0.41 (*)
     - +0.05
     - 0.34 (*)
   * - 1 dB
     - -0.02
     - 0.34
     - -0.05
     - 0.41 (*)
     - -0.01
     - 0.47 (*)
   * - 2 dB
     - +0.03
     - 0.34
     - -0.02
     - 0.41
     - +0.03
     - 0.53 (*)
   * - 3 dB
     - -0.02
     - 0.47
     - +0.01
     - 0.28
     - +0.01
     - 0.47 (*)
   * - 4 dB
     - +0.06
     - 0.28
     - -0.03
     - 0.34
     - +0.01
     - 0.28 (*)
   * - 5 dB
     - +0.01
     - 0.34
     - +0.00
     - 0.28
     - +0.03
     - 0.41
   * - 6 dB
     - -0.02
     - 0.34
     - +0.03
     - 0.28
     - +0.03
     - 0.34
   * - 7 dB
     - +0.04
     - 0.28
     - +0.03
     - 0.28
     - -0.02
     - 0.28
   * - 8 dB
     - +0.03
     - 0.28
     - +0.02
     - 0.34
     - -0.02
     - 0.34
   * - 9 dB
     - +0.01
     - 0.22
     - -0.01
     - 0.28
     - +0.01
     - 0.28
   * - 10 dB
     - -0.02
     - 0.28
     - -0.01
     - 0.34
     - -0.05
     - 0.28
   * - 11 dB
     - -0.04
     - 0.34
     - +0.00
     - 0.28
     - +0.01
     - 0.28
   * - 12 dB
     - +0.02
     - 0.28
     - +0.01
     - 0.28
     - -0.02
     - 0.34
   * - 13 dB
     - -0.01
     - 0.28
     - +0.03
     - 0.28
     - -0.05
     - 0.34
   * - 14 dB
     - -0.03
     - 0.28
     - +0.00
     - 0.22
     - -0.03
     - 0.28
   * - 15 dB
     - +0.02
     - 0.28
     - +0.00
     - 0.28
     - -0.03
     - 0.34

The second table gives the same figures for symbols with the slow residual errors described
under Slow residual errors (``residual_accuracy_*``), 40 bursts a point, all walked. Every
modulation meets both statistics at every judged point, because the gain of each segment of 32
symbols follows the residual error.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Es/N0
     - QPSK mean
     - QPSK p95
     - 8PSK mean
     - 8PSK p95
     - 16APSK mean
     - 16APSK p95
   * - 0 dB
     - -0.05
     - 0.41
     - +0.00
     - 0.34 (*)
     - +0.02
     - 0.47 (*)
   * - 1 dB
     - -0.03
     - 0.47
     - +0.05
     - 0.47 (*)
     - +0.00
     - 0.41 (*)
   * - 2 dB
     - -0.01
     - 0.41
     - +0.03
     - 0.34
     - +0.04
     - 0.47 (*)
   * - 3 dB
     - +0.03
     - 0.34
     - +0.04
     - 0.34
     - -0.03
     - 0.34 (*)
   * - 4 dB
     - -0.03
     - 0.34
     - +0.02
     - 0.28
     - +0.02
     - 0.34 (*)
   * - 5 dB
     - -0.02
     - 0.41
     - +0.04
     - 0.34
     - +0.04
     - 0.41
   * - 6 dB
     - -0.01
     - 0.28
     - +0.03
     - 0.28
     - +0.02
     - 0.34
   * - 7 dB
     - +0.01
     - 0.28
     - -0.03
     - 0.28
     - +0.00
     - 0.34
   * - 8 dB
     - -0.05
     - 0.22
     - +0.01
     - 0.34
     - -0.01
     - 0.34
   * - 9 dB
     - -0.01
     - 0.34
     - -0.02
     - 0.34
     - +0.03
     - 0.28
   * - 10 dB
     - -0.01
     - 0.22
     - -0.01
     - 0.22
     - -0.02
     - 0.34
   * - 11 dB
     - +0.03
     - 0.28
     - +0.00
     - 0.22
     - -0.04
     - 0.34
   * - 12 dB
     - -0.04
     - 0.34
     - -0.03
     - 0.28
     - -0.01
     - 0.22
   * - 13 dB
     - -0.01
     - 0.28
     - -0.02
     - 0.28
     - -0.01
     - 0.28
   * - 14 dB
     - -0.03
     - 0.34
     - -0.03
     - 0.28
     - -0.04
     - 0.34
   * - 15 dB
     - +0.02
     - 0.22
     - -0.08
     - 0.34
     - -0.07
     - 0.28

The third table gives the RTL's combined figures (``esn0_combined_accuracy_*``), 96 bursts a
point of the default burst format. Figures marked (*) lie where 1.96 times the bound exceeds
0.5 dB, so no unbiased estimator over these symbols meets the target, and they are not judged. The
figure marked (x) is judged by ``esn0_combined_accuracy_8psk_5db``, which fails and is marked
``xfail``. Every other judged point meets both statistics. The 16APSK figure at 9 dB (0.44 dB)
meets the target in this test, while the study's 500 bursts give 0.50 dB against a bound of
0.48 dB, so the margin there lies within the spread of a 96-burst statistic.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 14 14 14 14

   * - Es/N0
     - QPSK mean
     - QPSK p95
     - 8PSK mean
     - 8PSK p95
     - 16APSK mean
     - 16APSK p95
   * - 0 dB
     - +0.02
     - 0.75 (*)
     - +0.13
     - 0.91 (*)
     - +0.07
     - 1.20 (*)
   * - 1 dB
     - +0.01
     - 0.64 (*)
     - +0.05
     - 0.67 (*)
     - -0.10
     - 1.21 (*)
   * - 2 dB
     - +0.04
     - 0.63 (*)
     - +0.03
     - 0.63 (*)
     - -0.04
     - 1.00 (*)
   * - 3 dB
     - +0.06
     - 0.47
     - +0.06
     - 0.66 (*)
     - -0.04
     - 0.88 (*)
   * - 4 dB
     - +0.02
     - 0.44
     - +0.03
     - 0.51 (*)
     - +0.00
     - 0.84 (*)
   * - 5 dB
     - +0.04
     - 0.38
     - +0.03
     - 0.61 (x)
     - +0.03
     - 0.75 (*)
   * - 6 dB
     - -0.01
     - 0.36
     - +0.01
     - 0.43
     - -0.03
     - 0.63 (*)
   * - 7 dB
     - +0.03
     - 0.29
     - +0.03
     - 0.42
     - +0.02
     - 0.65 (*)
   * - 8 dB
     - +0.03
     - 0.28
     - -0.01
     - 0.38
     - +0.01
     - 0.52 (*)
   * - 9 dB
     - +0.01
     - 0.27
     - +0.00
     - 0.37
     - +0.01
     - 0.44
   * - 10 dB
     - -0.01
     - 0.29
     - +0.02
     - 0.38
     - -0.04
     - 0.40
   * - 11 dB
     - -0.00
     - 0.27
     - +0.01
     - 0.28
     - +0.00
     - 0.33
   * - 12 dB
     - +0.02
     - 0.28
     - +0.01
     - 0.32
     - +0.01
     - 0.40
   * - 13 dB
     - +0.01
     - 0.28
     - +0.02
     - 0.25
     - -0.02
     - 0.32
   * - 14 dB
     - +0.02
     - 0.28
     - +0.01
     - 0.25
     - -0.01
     - 0.27
   * - 15 dB
     - -0.01
     - 0.25
     - +0.01
     - 0.27
     - +0.05
     - 0.31

``esn0_combined_accuracy_rings`` sends 96 16APSK bursts a point, a quarter each at ring ratios
2.0 and 4.0 with the reset labels and at 2.4 and 3.3 with other labels. From 10 to 15 dB the
mean error lies within ±0.05 dB and the 95th percentile between 0.31 and 0.42 dB, and at 9 dB
(not judged) they are -0.07 and 0.54 dB.

At the top level (``make long``, ``esn0_sweep_*`` at commit 89e04e0, 42 bursts a point at rate
3, so every converged burst is walked) every mean lies within ±0.5 dB, and every point whose
codewords converge meets the 95th percentile except 16APSK rate 1/5 at 14 dB (0.53 dB). The
points without a codeword miss where the Cramér-Rao bound of their UW and pilot symbols allows
no better. The figures are in :doc:`../known_issues`. In the study the walked report misses the
95th percentile only at QPSK 0 dB (0.53 dB, see Choice of the fit), which the top-level sweep
meets (0.41 dB over its 42 bursts).

The correction adds the pass over all codeword columns to every decode: about 42 cycles for the
extra columns and 12 for the lane tree at ``Zc = 192``, before the engine presents its result.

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
queued       decoder scheduler, job offered   the ``o_job`` handshake, or an abort first
decode       an LDPC engine                   ``i_release_*`` from that engine
===========  ===============================  ============================================

``o_llr_request_ready`` is high while a buffer is free and no setup is running. The accepted
request takes the lowest free buffer, and ``o_llr_grant`` follows about 90 (Qm 2) to 170 (Qm 4) cycles later,
when the offsets below are known. ``o_chunk_done`` pulses when the last LLR of a chunk is in its
buffer. After the burst's last chunk the buffer is offered on ``o_job`` with the burst's end time,
carrier and code. An abort frees the burst's buffer at once if none of its chunks is in the unit,
or at the end of the chunk in flight (an abort in the cycle in which that chunk ends frees it at
once). An abort during setup, up to and including the grant cycle, frees the buffer and suppresses
the grant. An abort after the burst's last chunk, up to the cycle before its job is offered,
frees the buffer and drops the job, so no job is offered for it (``a_no_job_for_aborted``). An
abort in the cycle of the marker that ends the burst is taken the same way. Once the job is on
``o_job`` it is not withdrawn, and a later abort is ignored. The datapath never aborts a burst
after its last chunk (a later pool abort is moot there), so this drop only guards the
ownership rule. A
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
``o_start_*``            out        ``raterec_start_t`` pulse at the end of each setup
``i_read_*``             in         per engine: buffer and column request
``o_read_data``          out        per engine: column word, two cycles after the request
``i_release_*``          in         per engine: buffer released
``o_idle``               out        no setup, chunk, write or job in flight
=======================  =========  ====================================================

Every valid output and ``o_llr_ready`` are low from the second cycle of a reset.
``o_llr_request_ready`` is high in reset, because every buffer is free. This is harmless, because
the datapath that sends the requests is reset in the same cycles.

Offsets
~~~~~~~

At setup a sequential 16-bit divider derives, from ``K'``, ``Zc``, ``F``, ``Ncb`` and the number
of data symbols ``D``, the filler start ``p0 = K' - 2 Zc`` as column and lane, and for every
interleaver row ``i`` its first codeword position: ``q = (i D) mod (Ncb - F)``, plus ``F`` when
``q >= p0``, split into column and lane. A setup takes at most ``(1 + 2 Qm) * 17`` cycles plus a
few.

Once the offsets are known, in the cycle before the grant, rate recovery asserts
``o_start_valid`` for one cycle. ``o_start`` (``raterec_start_t``) carries the ``ctx`` and the
context that the writes start from: the buffer, ``Qm``, the shape (``Zc``, whether the code has
fillers, and the filler start as column and lane) and the first column and lane of every row.
Rows from ``Qm`` up are zero. The demapper keeps the beat for the fit over decoded symbols. It
has no ready and is not gated by the debug gates. Every setup sends exactly one, including a
setup that an abort cuts short and whose grant is therefore suppressed.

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
Demapper context                  32 x 313         ``pbd_ram_1r1w``
Es/N0 final-estimate sums         32 x 228         ``pbd_ram_1r1w``
Combined Es/N0 estimates          32 x 16          ``pbd_ram_1r1w``
Symbol store, even and odd        2 x 16,384 x 18  ``pbd_ram_1r1w``
LLR copy in each LDPC engine      50 x 1152        ``pbd_ram_sp``
================================  ===============  ==========================================

The LLR buffers and the two Es/N0 memories can be written at the first edge of a reset. None
relies on its contents after a reset. A buffer column is read only when its written bit, which the
reset clears, is set. The sums of a burst are written when its last chunk is saved, long before
the decoder can return its result, and a result is taken only once the combined estimate of its
``ctx``, started by those sums, is stored. The walk uses only symbol store entries that its own
burst has written.

Throughput
~~~~~~~~~~

Both units take one symbol a cycle inside a chunk. Each chunk costs about 16 extra cycles in the
demapper (context load and pipeline drain) and about 10 in rate recovery (flush, marker, save).
Rate recovery also holds a beat for a cycle when more than one row finishes a column at once. In
the unit tests this added 6 % to 10 % for chunks of 40 to 300 symbols and Zc from 72 to 160.

Synthesis
~~~~~~~~~

Rate recovery was synthesized alone with ``NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000
scripts/synth.sh pbd_raterec rtl/top/top.f`` at commit 42aa94e (the OpenROAD flow on ASAP7, LLR
buffers on ``fakeram7_64x256`` macros) and timed on data pins at the slow corner before
placement, against the SDC clock (Implementation rules in :doc:`../specification`). Its ports take
the SDC's default delays for a unit synthesized alone. The unit has 251,351 cells and 152,654
um^2, of which the 80 buffer macros take 121,393 um^2.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Paths
     - Worst setup slack
   * - Whole unit
     - +11.1 ps, engine read buffer input to the macro address
   * - Register to output
     - +376.6 ps, row positions to ``o_llr_ready``
   * - Register to register
     - +672.2 ps, write merge into the merged word
   * - Engine read multiplexer (16 to 1) into the output register
     - +1,056.7 ps

The read multiplexer therefore needs no extra register stage.

The unit is laid out at a reduced size, set with ``UNIT_PARAMS="BUFFERS 4 CONTEXTS 4
COLUMN_LANES 16"`` on the command above. ``BUFFERS`` (16 at full size) sets the number of LLR
buffers with their macros, states, written bitmaps, shapes and job queue entries. ``CONTEXTS``
(32) sets the depth of the context memory and of the code and job tables. ``COLUMN_LANES`` (192)
sets the lanes of a column word, which is the width of the gather, hold and merge registers, of
the engine read port and of each buffer. Each defaults to the full size, which ``pbd_top`` uses.
``BUFFERS`` and ``CONTEXTS`` must be powers of two from 2 and ``COLUMN_LANES`` at least 2, and no
count may exceed its full size. Elaboration stops with an error on any other value.
The reduced unit keeps the four interleaver rows, both engine ports, every pipeline stage, the
divider and both state machines. At commit 2927b48 it has 21,547 cells and 4 buffer macros
(9,094 um^2) and meets the clock with +370.8 ps on the path from the row positions to
``o_llr_ready``, which keeps its full-size length. The paths whose length comes from the lane
and buffer counts are shorter, because no configuration near 25,000 cells keeps them. The engine
read buffer reaches the macro address with +388.3 ps (one macro a buffer instead of five), the
write merge has +796.4 ps and the engine read multiplexer (4 to 1) +1,215.6 ps. A layout of the
reduced unit therefore does not show these three paths at full size. The unit bench runs the
full size only.

The Es/N0 estimator and demapper (``pbd_demap``) synthesized alone with
``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh pbd_demap rtl/top/top.f`` (commit d73a8da)
has 514,629 cells, 280 macros and 143,166 um^2, and meets the clock with +43.3 ps of slack at
the slow corner before placement, on data pins, on a path of the decoded-bit row fill
(``reserved_r`` of ``pbd_demap_decoded``). The decoded-bit set-up of commit 1491624, which saves
one cycle of every walk, was not synthesized. The walk holds the 32 lanes of the fit, 128
point products and 64 squares, which take most of its cells. The table gives the kept modules.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Module
     - Cells
     - Macros
     - Area (um^2)
   * - Final estimate (``u_final``: correction, refit, combined estimate, report)
     - 87,107
     - 5
     - 11,796
   * - Symbol pipeline (``u_symbol``)
     - 63,669
     - 0
     - 8,236
   * - Symbol store (``u_store``)
     - 8,608
     - 256
     - 71,331
   * - Walk (``u_walk``: decoded banks, row windows, store queue and fit)
     - 284,735
     - 12
     - 40,834
   * - Rest of the unit
     - 70,510
     - 7
     - 10,969

In the whole design at commit 8225b9c, before the store registered its reads in groups, the
walk's read address drove the address pins of all 256 store macros and missed the clock by
1,932 ps (:doc:`../known_issues`).

The walk was also synthesized alone with ``NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000
scripts/synth.sh pbd_demap_walk rtl/top/top.f``, which gives about 301,000 cells and 43,400
um^2. Its ports take the SDC's default delays for a unit synthesized alone, so its worst paths
end at ``o_result`` and are not paths of the whole design. The table gives the worst
register-to-register setup slack, at the slow corner before placement, of the paths that
missed the clock in the whole design at commit c7ee4ea. The first column is commit 42aa94e and
the second commit c1e8c3b, which squares the rounded gains in halves, splits the fit sums by
group, registers the symbols left after the fits and chooses the row in a tree. Paths that did
not change moved too (the lane terms from +334 to +408 ps), so part of each gain is the spread
between runs of the flow.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Paths
     - 42aa94e
     - c1e8c3b
   * - Rounded gains into the first stage of their squares
     - +50.7 ps
     - +362.7 ps
   * - Fit sums (``fitted_r``, and ``group_fitted_r`` after the split)
     - +24.7 ps
     - +420.6 ps
   * - Symbols left after the fits into the total's multiply
     - +43.8 ps
     - +356.0 ps
   * - Row choice into ``reserved_r`` of ``pbd_demap_decoded``
     - +55.2 ps
     - +532.3 ps
   * - Worst of the walk
     - +24.7 ps, ``fitted_r``
     - +291.4 ps, the scaled energy's multiply

Verification
------------

Both testbenches read cases written by their ``prepare`` scripts, which use NumPy and py3gpp.

Demapper (``dv/unit/demap``). A fixed-point model written from this section gives every expected
LLR and Es/N0. ``prepare`` first checks the model against a floating-point max-log demapper and
stops if any LLR differs by more than 2 units or fewer than 99 % are within 1 unit. The testbench
matches each Es/N0 report with the expected reports of its ``ctx``, in order within a ``ctx``,
because results of the two engines can be reported in either order.

Every burst of the cases has code parameters (``Zc``, ``K'`` and ``F`` for a code rate drawn
per burst) and random decoded bits at every buffer position. The bits of each data symbol are
taken by stepping the rows from the starts of Offsets, which is checked against the bit
selection and interleaver of the reference model (``pbd_model.code``) for every burst. The
testbench sends the row starts after the burst broadcast and, before each engine result, the
decoded columns of that engine's pass, one a cycle. Whether a burst is walked follows from its
decode, so the expected report of every burst is fixed when the case is written. ``prepare`` also checks the fit itself: without noise it reads the top of the
QPSK table, and with noise alone it lies within 0.1 dB of the same fit in floating point on the
stored symbols, burst by burst, and its mean over 100 bursts at 0, 5, 10 and 15 dB lies within
three standard errors (and 0.04 dB for the table steps) of the channel's Es/N0.

The testbench also times the walks. A walked report must not leave before its walk can have
ended, counting one segment of 32 stored symbols a cycle and one walk at a time in the order of
the results,
and a result that a test marks as held must not be taken before the walk of its engine's
previous result can have ended.

==================================  ===============================================================
Test                                Checks
==================================  ===============================================================
``qpsk_llr``                        every LLR and flag of four QPSK bursts, chunks of two interleaved
``qpsk_backpressure``               the same with input gaps and output backpressure
``qpsk_low_esn0``                   QPSK at -2 and 1 dB, heavy output backpressure
``psk8_mixed``                      8PSK and QPSK bursts interleaved
``apsk16_mixed``                    16APSK with two rate-index tables, 8PSK and QPSK interleaved
``reset_mid_burst``                 reset after 2,500 symbols, then the whole case again
``blind_fallback``                  bursts reported as not converged get the combined estimate,
                                    exactly as the model, with output backpressure
``esn0_sweep_*``                    640 converged bursts for each order at rates 2 to 6, all
                                    walked: every report equals the model exactly
``esn0_accuracy_*``                 the two statistics of the converged sweeps against truth, from
                                    0 to 15 dB
``esn0_combined_*``                 1,536 bursts for each order that did not converge, 96 a point in
                                    the default burst format, and 672 16APSK bursts at ring ratios
                                    2.0, 4.0, 2.4 and 3.3 with two other label tables from 9 to
                                    15 dB (``rings``): every report equals the model exactly
``esn0_combined_accuracy_*``        the two statistics of those sweeps against truth at the points
                                    where the bound allows the target (see Accuracy)
``residual_sweep_*``                640 converged bursts for each order with a slow residual phase
                                    (3 degrees rms) and gain (2 % rms) error, all walked: every
                                    report equals the model exactly
``residual_accuracy_*``             the two statistics of those sweeps against truth, from the same
                                    points as ``esn0_accuracy_*``
``residual_combined_*``             768 bursts for each order that did not converge, 48 a point in the
                                    default burst format, with the same residual errors: every report
                                    equals the model exactly
``residual_combined_accuracy_*``    the two statistics of those sweeps against truth, from the same
                                    points as ``esn0_combined_accuracy_*``
``esn0_combined_latency``           the bursts of ``blind_fallback`` with their results 200 cycles
                                    after the last LLR: every combined report leaves at most 4
                                    cycles after its engine result, as the table under Es/N0
                                    estimate states
``esn0_combined_early_result``      the same bursts with their results right after the last LLR and
                                    output backpressure: results arrive while the estimate is being
                                    formed, wait for it, and every report equals the model
``esn0_back_to_back``               two groups of short bursts (48 data symbols, a pilot block every
                                    4) whose last chunks follow each other, so their sums are stored
                                    a few cycles apart, with every engine result right after the
                                    group: results wait for queued estimates, an engine waits to
                                    hand over its next result, and every report equals the model
``esn0_back_to_back_stalls``        the same bursts with input and output backpressure
``one_pilot_16apsk``                144 16APSK bursts with one pilot symbol every 128 data symbols
                                    through the datapath and tracking models, decoded by the
                                    engine's model: every report equals the model and lies within
                                    the spread bound
``fit_one_pilot_*``                 72 converged bursts for each order in the same format (226, 273
                                    and 410 data symbols for 16APSK, 8PSK and QPSK), all walked:
                                    every report equals the model and lies within the spread bound
``fit_labels``                      40 walked 16APSK bursts with residual errors, half of them with
                                    other labels than the reset labels, one table not a
                                    permutation: every report equals the model exactly
``fit_rate7``                       96 converged bursts with residual errors, half at rate 7, half
                                    at rate 6, all walked: every report equals the model exactly
``fit_short``                       21 converged bursts of 40 to 128 data symbols, all walked
``fit_tiny``                        32 converged bursts of 1 to 33 data symbols, all walked: the
                                    bursts of one symbol and the 16APSK bursts of two symbols on
                                    both rings have no more symbols than fits and report the
                                    decoder-aided value, the others their fit
``fit_small_lifting``               21 walked bursts of 1,024 to 1,100 data symbols with ``Zc`` 2
                                    to 8, without fillers and with fillers from lane 0 and from
                                    another lane, whose rows wrap the buffer many times
``fit_filler_jump``                 18 walked bursts of 700 data symbols whose first row crosses
                                    the filler jump inside a segment, the filler start at lane 0
                                    and at another lane, for each order
``fit_step_*``                      6 walked bursts of 32, 256, 512, 1,024 or 2,000 data symbols:
                                    each report leaves within ``ceil(min(Nd, 1,024) / 32) + 56``
                                    cycles of its engine result
``fit_reset_mid_walk``              the bursts of ``fit_store_limit`` with a reset 20 cycles after
                                    the third result, during its walk, then the whole case again
``fit_store_limit``                 walked bursts of 1,023 to 4,000 data symbols, 6 dB noisier from
                                    data symbol 1,024 on: only the stored symbols are fitted
``fit_all_contexts``                bursts in all 32 contexts with interleaved chunks at every rate,
                                    converged or not, each result right after its burst while the
                                    others still write the store
``fit_back_to_back``                results that arrive during a walk: a result of the other engine
                                    is taken within 4 cycles of its offer, while a result of the
                                    same engine is held until the walk can have ended
==================================  ===============================================================

The cases of ``qpsk_llr`` to ``reset_mid_burst`` in the table draw each burst's rate from 2 to
7, so their stalls and the reset meet walks at every rate.

Rate recovery (``dv/unit/raterec``). Codewords come from py3gpp's LDPC encoder (base graph 2) and
the transmitted bits from py3gpp's rate matcher for Qm 2 and 4. For Qm 3 the script applies the
interleaver for three rows itself, after checking that interleaver against py3gpp for Qm 2 and 4.
The expected buffers come from an index map of the bit selection, which is checked against
py3gpp's output for every burst. py3gpp's encoder only handles K above 640, so the small lifting
sizes use random parity bits. Each burst is read back through the engine port, all 50 columns,
and the job fields and chunk-done count are checked. Each ``o_start`` beat is compared with the
row starts taken from that index map (the map's entry for bit ``i`` of symbol 0, that is
e-position ``i D``) and with the first filler position of py3gpp's codeword, or ``K' - 2 Zc``
for a code without fillers. Every grant must follow exactly one such beat for its ``ctx``,
naming the granted buffer. Breaking lane bit 0 of row 1 in the beat, on a copy of the RTL, made
``qpsk_clean`` fail.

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
``abort_sweep``         aborts at each of 140 delays around the grant and 24 around a chunk end,
                        exactly one ``o_start`` beat for every setup
``abort_after_last``    aborts at each of 40 delays after a burst's last beat while its job waits
                        behind another job: never offered, buffer returned
``no_filler``           a Qm 2 and a Qm 4 burst whose codes have no filler bits
======================  ======================================================================

Every rate recovery test ends by requesting all 16 buffers again and checking that a seventeenth
is not offered, which shows that every release and abort returned its buffer.

The ownership rules are also proved on ``pbd_raterec_owner`` with 4 buffers and 4 contexts
(``dv/formal/raterec``). The environment requests a buffer only for a ``ctx`` that holds none,
releases only buffers in decode, and sends markers only for buffers it writes. The properties say
that no ``ctx`` holds two buffers before decoding, that a grant names a buffer in write owned by
its ``ctx``, and that an offered job names a buffer in queued owned by its ``ctx``.
``make formal`` checks them with smtbmc and yices to a depth of 36 cycles from reset. An
unbounded proof with abc pdr did not finish within the target's 15-minute limit, so it is not
part of the target.

16APSK loss study
-----------------

``dv/unit/demap/apsk_study.py`` decodes 16APSK rate-3/4 packets of the loss measurement (976
payload bits, 334 data symbols, rate index 7, a UW of 128 symbols, 4 pilots every 200) through
chains that share the channel model and differ in one step at a time. Every fixed-point step
is a unit's bit-exact model: the demapper model above, rate recovery's saturation to ±31 and
the LDPC engine model (``dv/unit/ldpc/ldpc_model.py``, normalized min-sum with factor 0.75, 10
iterations, early stop). The chains are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Chain
     - Steps
   * - ``float``
     - Exact symbols, floating-point max-log LLRs with the true noise, py3gpp's decoder (the
       reference of ``make loss``)
   * - ``float6``
     - The same LLRs in quarter natural-log units, clipped to 6 bits, engine model
   * - ``fixed g``
     - Exact symbols times the gain ``g``, demapper model, engine model
   * - ``symdp g``
     - Samples with a random lag, timing fraction, phase and a frequency offset within ±2%
       through the datapath, tracking and 16APSK loop models, with the coarse gain ``g`` times
       the exact one, then the demapper and engine models

The table was measured with the script as it stood at commit e124236. Its options and
chains have changed since, and the current chains and the split of the loss by cause are on the
datapath page (Loss by cause). The table gives failed packets out of 360. The ``float`` to
``fixed`` columns come from
``apsk_study.py --points 11.0 11.4 --packets 360 --split 3 --jobs 3 --gains 1.0 1.05``,
which at that time ran the ``symdp`` chains with the unit testbench's loop gains (Gardner 64,
16APSK loop 48). The ``symdp`` rows with the reset gains (Gardner 16, 16APSK loop 32) come from
``apsk_study.py --points 11.4 12.0 --packets 240 --split 3 --jobs 3 --no-float --gains``, out
of 240.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Chain
     - 11.0 dB
     - 11.4 dB
     - 12.0 dB
   * - ``float``
     - 53
     - 5
     -
   * - ``float6``
     - 11
     - 2
     -
   * - ``fixed 1.000``
     - 11
     - 1
     -
   * - ``fixed 1.050``
     - 16
     - 1
     -
   * - ``symdp 1.000`` (gains 64, 48)
     - 105
     - 35
     -
   * - ``symdp 1.050`` (gains 64, 48)
     - 102
     - 29
     -
   * - ``symdp 1.000`` (gains 16, 32), of 240
     -
     - 22
     - 5
   * - ``symdp 1.050`` (gains 16, 32), of 240
     -
     - 21
     - 1

The demapper, its LLR scale, the 6-bit LLRs, rate recovery and the engine with factor 0.75 lose
nothing measurable against floating-point max-log LLRs decoded by the same engine model, and a
coarse gain 5% high costs at most a few packets in 360. Interpolated in the log of the packet error
rate as ``make loss`` does, exact symbols through the demapper and engine models reach 1% near 11.2
dB, while the tracked symbols still fail 2.1% at 12.0 dB, so tracking alone costs more than 0.8 dB
at this format. Note that py3gpp's decoder fails about five times as many packets as the engine
model on the same LLRs, so the reference curve of ``make loss`` lies to the right of what the
engine can reach. Almost all of the loss comes from the symbols that tracking delivers. Amplitude
plays no part in it, and phase explains about half. In one-off runs of a copy of the study (150
packets at 11.0 dB, no make target), dividing the tracked data symbols of each burst by their true
complex gain left 25 of the 45 failures, the phase of that gain alone left 26 and its magnitude
alone 49, a gain per 200-symbol period left 15, and the 16APSK loop gain (0, 16, 32, 48) changed
nothing (51, 47, 49, 51 of 150). In the dozen bursts inspected at 11.4 dB the tracked symbols
carried a common phase error of up to about 5 degrees, which the pilot blocks of 4 symbols (about 5
degrees rms each at this Es/N0) and the per-period correction leave. The error vector magnitude
understates this, because the error is common to the burst and costs the outer ring far more than
the average. Phase is not the whole loss, though. In further one-off runs (120 packets at 11.0 dB)
the tracked chain failed 49 packets, 33 after removing each burst's true phase line, 26 after
removing a true phase line per period, and 3 when its data symbols were replaced by exact points
with fresh noise of the channel's level. Three bursts at 40 dB showed an error vector magnitude
floor of -23 to -32 dB and ring radii 0.5% to 4.5% low, so timing and interpolation errors of the
datapath are the next suspects, and they were not examined.

Limitations
-----------

* The combined estimate misses the 95th-percentile statistic below 3 dB (QPSK), 6 dB (8PSK)
  and 9 dB (16APSK) in the default burst format, and 16APSK at 9 dB lies on the edge. At all
  these points except 8PSK 5 dB the Cramér-Rao bound over the burst's symbols exceeds the
  target, and at 8PSK 5 dB the bound lies 0.02 dB inside it (see Accuracy).
* The decoder-aided estimate of 16APSK and the combined estimate of every modulation are formed
  over the whole burst, so a slow residual phase or gain error of the symbols lowers them (see
  Slow residual errors). The refit of QPSK and 8PSK removes the part of that error that does
  not change decisions.
* Only the first 1,024 data symbols of a burst are fitted.
* On tracked symbols of the sweep format a walked report misses the 95th percentile at QPSK
  0 dB, where the fit over the data symbols alone has no margin, and at QPSK 15 dB and 16APSK
  14 dB, where the walk's point coefficients, about 2 x 10^-4 short of unit energy, add up to
  0.04 dB to the floor of the datapath (see Choice of the fit).
* The Es/N0 of 16APSK is specified for ring ratios from 2.0 to 4.0. The register accepts other
  values, and the demapper then uses the nearest blind table.
* Repeated positions (``E > N - F``) hold the sum of two LLRs, so a disagreement there is
  counted once with the sum. The measurement conditions have no repetition.
* The UW symbols are not known to the demapper, so the LLR scale is decision-directed and is
  biased upward at low Es/N0. Min-sum decoding is insensitive to the scale, but saturation at ±31
  is reached earlier.
