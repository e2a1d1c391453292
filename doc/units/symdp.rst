Symbol datapath and tracking
============================

One symbol datapath (``pbd_symdp``) serves every burst. It reads a burst's
samples from the pool a chunk at a time, derotates them with an NCO, filters
them with the matched filter, interpolates one symbol and its half-symbol sample
a cycle with a cubic Farrow interpolator and scales them by the burst gain.
Tracking (``pbd_track``) follows it. It closes the Gardner timing loop back to
the datapath and removes the residual carrier phase along a straight line
fitted to the phases of the unique word (UW) and the pilot blocks up to the
closing block of the next period. Both units keep their own per-burst state indexed by the burst context,
so a burst can be cut into chunks anywhere between pilot periods and its
symbols are bit-identical whatever the cuts.

The unit files are listed in ``rtl/symdp/symdp.f``. Internal types are in
``pbd_symdp_pkg``.

Chunks
------

A burst is divided into segments. Segment 0 is the UW. Segment *g* (1 and up)
is one pilot period: up to ``pilot_pitch`` data symbols followed by the
``pilot_length`` pilot symbols that close them. A chunk is one or more whole
segments. The first chunk of a burst holds the UW and the first period, except in a burst of
two periods, whose first chunk holds the UW alone. Every other chunk contains data symbols, and
every chunk ends on a pilot symbol.

The chunk scheduler dispatches the burst with the earliest ``end_time``
(wrap-safe, lower context first on a tie) among the bursts that are ready. A
burst is ready when all of these hold:

* its initial state (``burst_init_t``) has been accepted,
* it holds an LLR buffer (``o_llr_request`` was sent after the initial state
  and ``i_llr_grant`` answered it),
* its previous chunk has left rate recovery (``i_chunk_done`` for that context), or both
  tracking (``i_track_saved``) and the demapper (``i_demap_saved``) have saved it when it was
  the UW chunk of a burst of two periods,
* it has not been aborted,
* the fill holds the samples of its next segment and of the segment after it,
  when there is one, because a period is rotated with the closing block of the
  next (see Look-ahead read).

The samples needed by segment *g* end at sample
``start_sample + 2*n_last + 11``, where ``n_last`` is the last symbol of
the segment. The 11 samples cover one sample of timing offset, two of
interpolation and eight of filter. The segment is in the pool when the fill
holds ``start_sample + 2*n_last + 12`` samples. The scheduler compares this
count for segment ``g + 1``, or for *g* when it is the last, with the last
``pool_fill_t`` for the context. A notice whose generation differs from the one in the burst's broadcast belongs
to an earlier burst of the context and is ignored. ``samples`` is taken as the number of samples of the burst
stored so far (samples ``0 .. samples-1`` can be read, and a word can be read
when it holds one of them), and ``complete`` as all ``sample_count`` samples
stored. The word that holds the last needed sample can be open, so the reader
reads it with zeros or later samples above the count. The datapath uses no
sample past ``m + 10`` for a symbol at integer position ``m`` (``m = P >> 16``, see Datapath
arithmetic), and every pass reads its samples afresh, so an open word never changes a symbol.

The last segment *L* of a burst is waited for exactly once its timing offset is known. Its last
symbol uses samples up to ``m + 10``, where ``m = P(n_last) >> 16``, so the segment is in the
pool when the fill holds ``m + 11`` samples. This is one sample fewer
than the fixed bound when the timing fraction and the offset of the segment add up to less than
one sample, and two fewer when they add up to less than zero. The offset of *L* is the offset
saved at the end of the chunk before, with the stored steps of the periods from the next one up
to *L* applied and clamped as the generator does. Those steps come from segments up to ``L - d``,
so they have all been measured once the chunk before has left rate recovery, but a step can
still be on its way from tracking when that chunk is saved. The datapath therefore keeps the
saved offset, the timing fraction and the fixed count of a context whose next chunk starts in
period ``L - 1`` or *L*, and visits one such context a cycle. A step that is not stored yet is
counted as the largest step (32,767), so about six cycles after the save the scheduler's count
is lowered by what that bound allows, and to ``m + 11`` once the steps are stored.

A burst of one period is read in its first chunk, which starts from offset 0 and the coarse
timing fraction. Its context enters the same pipeline when its initial state is accepted, and it
takes no step, so its count is lowered to ``m + 11``, one sample below the fixed bound. A burst
of two periods reads its UW in a first chunk of its own, which waits for the closing block of the
first period by the fixed bound and measures the step of the second period. Its last chunk then
starts in the first period and waits like the last chunk of a longer burst.

A chunk dispatched on a lowered count reads the words of *L* only up to the word that holds its
last needed sample.

After the dispatch, the reader extends the chunk segment by
segment, as long as the samples of the segment after the next are in the pool
(or the next is the last) when it finishes reading the current one. The reader compares the
fill with the fixed bound of a segment, and with the lowered count for the last segment only in
a chunk that was dispatched on it. A chunk that starts before period ``L - 1`` can measure
the step of *L* itself, so it keeps the fixed bound when it runs on into *L*. The UW carries on
into the first period except in a burst of one or two periods, where the layout alone decides the
chunk. In a burst of two periods the UW ends the chunk, with the closing block of the first
period as its look-ahead block. In a burst of one period the UW is followed by the closing block
of the period as a look-ahead block, and the chunk then restarts at the period, as a chunk that
runs into the last period does. A chunk that stops before
a period of pitch 32 or less reads on to that period's closing block (see Look-ahead read).
The selection is a five-level pipelined tree, so a burst that becomes ready is seen about six
cycles later.

A burst that has no LLR buffer is never dispatched. Its samples wait in its
pages and the other bursts go on. Requests leave one at a time. Each names the
burst with the earliest ``end_time`` (wrap-safe, lower context first on a tie)
among the bursts that wait for a buffer, and it is held until rate recovery
takes it. A burst waits from the acceptance of its initial state. The choice is
made by a second five-level pipelined tree, and a request is sent only once the
tree has seen the current set of waiting bursts, six cycles after the set last
changed. Note that a held request also holds back a burst that starts to wait
later with an earlier end time.

The bursts of a carrier are given their initial states in sequence order, and
rate recovery grants buffers in the order in which it takes the requests, so a
carrier's bursts get their buffers in sequence order whatever their context
numbers. Once both hold a buffer, an earlier burst is dispatched ahead of a
later burst of its carrier whenever both are ready, and its samples are stored
first, so its last chunk, and with it its decode job, leaves ahead. Three
assertions in ``pbd_symdp_sched`` check these steps in every simulation:
``a_request_earliest``, ``a_carrier_grant_order`` and
``a_carrier_finish_order``.

Pages are released with ``o_release`` at the end of each chunk. ``word_limit``
is the first word that the next chunk of the burst will read,
``(start_sample + 2*n_next - 12) >> 2``. After the burst's last chunk has been
read, ``release_all`` is sent instead.

Aborts
~~~~~~

The datapath owns a burst from the acceptance of its initial state until its
last chunk has been read. When ``i_aborted[ctx]`` is seen for an owned burst
before the burst's last period is taken up, no further chunk is dispatched and
a running chunk of that burst ends with the segment that is being read. The
last period is taken up when a chunk that starts in it or in the period before it is
dispatched, or when the reader carries a running chunk on into it after the look-ahead
block of the period before it. A chunk that ends early because of an abort still sends its
look-ahead block. Each of these needs every sample that the last period reads stored, and from
then on the burst completes whatever ``i_aborted`` does. Once no chunk of the burst is in flight (its last
``i_chunk_done`` has arrived) and no LLR request of it is waiting for a grant,
the datapath starts, in the same cycle, ``release_all`` for the burst, an
``o_outcome`` with ``STATUS_OVERRUN`` (with the carrier, tag and descriptor
index of the burst) and, if the burst held a buffer, an ``o_llr_abort`` pulse.
``i_aborted`` is sampled as a level. The UW chunk of a burst of two periods counts as in flight
until both tracking and the demapper have saved it. Tracking saves that chunk with its
look-ahead block, when UW symbols can still wait in tracking or at a stopped gate, and the
demapper can save the UW before tracking has taken the block, so either notice alone could free
the context while a symbol of the burst is still on its way (``abort_uw_hold``). An abort of a burst whose initial state
has not been accepted is left to the unit that owns the burst at that time,
and an abort that arrives after the last period was taken up is ignored, since the
burst then completes normally. An abort offer that is already registered when
the burst's last chunk is saved is withdrawn, so a finished burst never gets an
``o_llr_abort``, an overrun outcome or a second ``release_all``.

Aborted bursts are offered to the chunk sequencer one at a time, lowest context first. An offer
is held until the sequencer has closed its burst or the offer is withdrawn, even when a lower
context is aborted in the meantime, because the sequencer keeps the context that it took. A
latched abort is cleared when the context is given a new burst.

Datapath arithmetic
-------------------

All arithmetic is exact integer arithmetic. ``>>`` is an arithmetic shift that
rounds towards minus infinity, and ``sat16`` saturates to 16 bits.

.. list-table:: Datapath steps
   :header-rows: 1
   :widths: 20 80

   * - Step
     - Definition
   * - Phase table
     - ``T[k] = floor(16384*cos(2*pi*k/1024) + 0.5)`` for k = 0..256. The
       rotation by a 24-bit phase *p* (2^-24 cycles) uses index
       ``i = ((p + 8192) >> 14) & 1023``, quadrant ``i >> 8`` and offset
       ``r = i & 255`` to give (cos, sin) = (T[r], T[256-r]),
       (-T[256-r], T[r]), (-T[r], -T[256-r]) or (T[256-r], -T[r]).
   * - Derotation
     - ``x' = ((xi*c + xq*s + 8192) >> 14) + j((xq*c - xi*s + 8192) >> 14)``
       with ``p = ((phase << 8) + frequency*(s - start_sample)) mod 2^24``
       for burst sample *s*.
   * - Matched filter
     - ``y[m] = sat16((sum over k = -8..8 of tap[|k|]*x'[m+k]) >> 15)``.
   * - Symbol position
     - ``P(n) = (start_sample << 16) + (timing_fraction << 8) + (n << 17) + O``
       in 2^-16 samples, where *O* is the timing offset of the segment.
       ``m = P >> 16`` and ``mu = (P >> 8) & 255``.
   * - Interpolation
     - Cubic Farrow on ``y[m-1..m+2]`` with coefficients in 1/64:
       ``a3 = -14y[m-1] + 41y[m] - 42y[m+1] + 15y[m+2]``,
       ``a2 = 43y[m-1] - 84y[m] + 40y[m+1] + y[m+2]``,
       ``a1 = -29y[m-1] - 21y[m] + 65y[m+1] - 15y[m+2]``,
       ``v = ((a1 + ((a2 + ((a3*mu) >> 8))*mu >> 8))*mu) >> 8``,
       ``z = y[m] + (v >> 6)``. The half sample uses ``y[m-2..m+1]``
       with the same ``mu`` (position ``P - 65536``).
   * - Gain
     - ``symbol = sat16((z*gain) >> 8)``, and the same for the half sample.

The timing offset *O* starts at 0 and is clamped to -65536..65535 (one sample
either way). This is what the 12 history and 12 tail samples of a burst allow.
A burst found at the first lag can have a ``start_sample`` of 11, one sample
before the window start, when its estimated timing lies just before that lag.
Its first chunk then reads from burst sample 0, which still holds the 11
samples that the filter and interpolator need before the first symbol.

Timing loop
~~~~~~~~~~~

For each segment *g*, tracking sums the Gardner error over the pairs of
consecutive symbols inside the segment,
``e(n) = ((yi(n) - yi(n-1))*hi(n) + (yq(n) - yq(n-1))*hq(n)) >> 12``, where *h*
is the half sample carried with symbol *n*. The step
``sat16(-((S*gardner_gain) >> 10))`` applies at the first segment that starts 30 symbols or
more after the end of segment *g*. The periods after the UW all have
``P = pilot_pitch + pilot_length`` symbols (only the last one can be shorter, and it never
measures a step that is used), so that segment is ``g + d`` for every *g*, with the delay

``d = 1 + ceil(30 / P)``, which is 2 for ``P`` of 30 or more and at most 16 (``P = 2``).

The step is sent as ``timing_update_t`` with ``period = g + d`` (8 bits), unless ``g + d`` is
past the last segment. The datapath adds the step to *O* at the start of segment ``g + d`` of the
same burst, and waits there until the step has arrived. Segments below *d* take no step. The
datapath keeps 16 steps per context, indexed by ``period mod 16``, so a step that arrives after
its burst's chunk has ended is applied in the burst's next chunk. Tracking sends the step of
``g + d`` only after it has taken segment *g*, by which time the datapath has taken the step of
``g + d - 16`` or earlier, so a slot is never written twice before it is read. Because each
correction is tied to a segment of its own burst, the symbols do not depend on the chunk cuts or
on other bursts.

The 30 symbols cover the loop from the datapath's last symbol of segment *g* through tracking
and back, which takes about 31 cycles, so that at short periods the datapath does not wait at
segment starts. A delay of two segments, as for long periods, would hold every segment start
of a pitch-1 burst for about 27 cycles.

Pilot phase
~~~~~~~~~~~

Tracking correlates the UW and each pilot block with their known symbols (the
UW entry selected by ``uw_index`` and ``(1+j)/sqrt(2)`` for pilots, both with
±1 arithmetic), and measures the angle of the sum with a 16-step vectoring
CORDIC. Angles are in 2^-20 cycles inside the CORDIC (step *i* uses
``floor(atan(2^-i)/(2*pi)*2^20 + 0.5)``, and a negative real part first adds
half a cycle) and the result is rounded to 2^-16 cycles.

Block centres *c* are counted in half symbols: ``uw_length - 1`` for the UW and
``2*s + pilot_length - 1`` for a pilot block starting at symbol *s*. UW symbols
are derotated by the UW phase alone. Every pilot period is derotated along the
line of the phase smoother below, which passes through the UW and the pilot
blocks up to the closing block of the next period.

Segment refinement
~~~~~~~~~~~~~~~~~~

Each held segment is then corrected by its own decisions before it is read out.
A first pass reads the segment from a second copy of the symbol buffer, derotates
every symbol by ``theta(n)`` (not saturated) and measures its angle *a* with the
CORDIC above. Every data symbol gives the folded error
``wrap16(order*a - offset)``, which is the angle to the nearest decision direction
times the order. With ``S`` the sum of the errors and ``D`` the number of data
symbols of the segment, the correction is

* ``mean = wrap24((S*R(D)) >> 16)`` with ``R(D) = (2^25 + D) div (2*D)`` and
  ``R(D) = 0`` for ``D`` below 16,
* ``corr = (mean*order_gain) >> 16`` in 2^-24 cycles,

and the readout rotates symbol *n* by ``(theta(n) + corr) mod 2^24``. The UW
segment has no data symbols, so its correction is 0.

A segment of fewer than 16 data symbols keeps the smoother's line alone. A mean taken over
``D`` symbols also removes ``1/D`` of their own quadrature noise, which is half of the noise
power of a circular constellation. At a pilot pitch of 1 the single data symbol of a period is
turned exactly onto its decision direction, so its LLRs lose their angle and the demapper's
Es/N0 reads about 3 dB high. At such pitches the pilots hold the line closely, and the
correction gains nothing (see Short pilot periods).

.. list-table:: Decision directions
   :header-rows: 1
   :widths: 20 15 15 20 30

   * - Modulation
     - ``order``
     - ``offset``
     - ``order_gain``
     - Directions
   * - QPSK
     - 4
     - 32768
     - 16384
     - 45 + 90k degrees
   * - 8PSK
     - 8
     - 0
     - 8192
     - 45k degrees
   * - 16APSK
     - 12
     - 32768
     - 5461
     - 15 + 30k degrees, both rings

The pass runs while earlier segments are read out, and it takes the next segment in the cycle of
its last read, so it costs no throughput. It adds about one period plus 36 cycles to the latency
of a burst's last segment. Up to 16 segments wait between the phase estimator and the readout
for their corrections, which covers the 36 cycles at the shortest periods.

16APSK loop
~~~~~~~~~~~

For 16APSK bursts a decision-directed loop then refines the phase of the
symbols that leave the readout. Both rings share the twelve directions at 15 + 30k degrees, so
the decision takes the angle alone and needs neither the ring ratio nor the
labels. Within each pilot period, symbol *q* (counted from 0 at the start of
the period) is derotated by ``acc(q)``, the sum of the updates of symbols
``0 .. q-32``, and saturated to 16 bits. For every 16APSK data symbol the
angle *a* of the refined symbol is measured with the CORDIC above and the
update is ``(wrap16(12*a - 32768)*dd_gain) >> 8`` in 2^-24 cycles. Other
symbols give an update of 0. The loop therefore has a fixed delay of 32
symbols, which covers its pipeline, and it restarts at every pilot period, so
the result does not depend on the chunk cuts. For other modulations the
rotation is by 0 and the symbols pass unchanged.

Phase smoother
~~~~~~~~~~~~~~

For period *g* the smoother fits a straight line by weighted least squares through the UW phase
and the phases of pilot blocks 1 to ``g + 1``. The last period of a burst has no next block and
uses the same line as the period before it, through blocks 1 to *g*. A burst of one period uses
the line through the UW and its own block. Each block is weighted by its number of symbols
(``uw_length`` for the UW, ``pilot_length`` for a pilot block).

The fit is kept as a line through the last block taken in and is updated one block at a time,
so that it equals the batch fit. Its phase ``a`` at the block centre ``c_a`` is in 2^-32 cycles
(32 bits, modulo one cycle) and its slope ``b`` in 2^-32 cycles a half symbol (32 bits signed).
The UW sets ``a = m_uw << 16`` and ``b = 0``. Four layout sums are taken about the centre of the
last block taken in: the weight ``W``, the first moment ``X`` (never positive), the second moment
``Q`` and ``D = W*Q - X^2``. After the UW they are ``W = uw_length`` and ``X = Q = D = 0``. For a
pilot block of weight ``w = pilot_length`` at distance ``L = c - c_a`` with measured phase *m*
(2^-16 cycles):

* ``X' = X - W*L`` and ``Q' = Q - 2*L*X + W*L^2`` move the sums to the new centre,
* ``D' = D + w*Q'``, because the determinant does not change when the centre moves,
* ``s = bitlength(D') - 23``, and ``n(v)`` is ``v >> s`` for ``s >= 0`` and ``v << -s`` otherwise,
* ``R = floor(2^47 / n(D'))``, between 2^24 and 2^25 because ``n(D')`` has exactly 23 bits,
* ``Ka = (n(w*Q')*R + 2^22) >> 23``, the phase gain in 2^-24,
* ``Kb = (n(-w*X')*R + 2^14) >> 15``, the slope gain in 2^-32 per half symbol,
* ``pred = (a + b*L) mod 2^32``,
* ``e = wrap24((m << 8) - (pred >> 8))``, the innovation in 2^-24 cycles,
* ``a' = (pred + ((e*Ka + 2^15) >> 16)) mod 2^32``,
* ``b' = clamp32(b + ((e*Kb + 2^23) >> 24))``,

and ``W' = W + w``, ``X'``, ``Q'``, ``D'``, ``a'``, ``b'`` and ``c_a' = c`` become the state. The
gains ``w*Q'/D'`` and ``-w*X'/D'`` are those of the batch fit for the newest block, so the update
reproduces the batch fit to within the rounding. Against a floating-point fit over 12,329 fits
of random layouts with up to 255 blocks, the phase differed by at most 0.00013 cycles. The first
pilot block gets ``Ka = 2^24`` and ``Kb = 2^32/L`` up to rounding, which is the line through the
UW and that block. Each block phase is unwrapped against the line's prediction ``pred``.

Every symbol *n* of the period is rotated, before the segment refinement and the 16APSK loop, by

``theta(n) = (p0 + (n - n0)*((2*b) >> 8)) mod 2^24`` with ``p0 = ((a + b*(2*n0 - c_a)) >> 8) mod 2^24``,

where *n0* is the first symbol of the period, which is the stepped form that the readout uses.

The sums depend on the layout alone, so the gains of the blocks are formed (``pbd_track_gains``)
ahead of the fit as a stream, and only the innovation waits for the block measurement. With
``sample_count`` below 2^16 the half-symbol span of a burst is below 2^16 and ``W`` below 2^12,
so the state needs these widths:

.. list-table:: Smoother state per burst
   :header-rows: 1
   :widths: 25 25 50

   * - Value
     - Bits
     - Bound
   * - ``W``
     - 12, unsigned
     - 128 + 255*15
   * - ``-X``
     - 28, unsigned
     - ``W`` times the span
   * - ``Q``
     - 44, unsigned
     - ``W`` times the span squared
   * - ``D``
     - 56, unsigned
     - ``W*Q``
   * - ``a``, ``b``
     - 32 and 32 signed
     - modulo one cycle, clamped to ±2^31
   * - ``c_a``
     - 17, unsigned
     - the centre of the last block taken in

The gains are not formed by the recursion above but from plain moments about the UW centre,
which give the same integers. With *c* the block centre counted from the UW centre and the
moments ``W``, ``S1 = sum w*c`` and ``S2 = sum w*c^2`` of the blocks before it (the UW adds only
its weight), the moved sums are

* ``-X' = W*c - S1``,
* ``Q' = S2 - 2*c*S1 + W*c^2``,
* ``D' = (W + w)*Q' - X'^2``,

each taken modulo 2^28, 2^44 and 2^56, where it fits exactly. The moments are sums of layout
constants, so the only loop is the accumulation of ``W``, ``S1`` and ``S2`` (modulo 2^44), one
block a cycle. A walk steps through the block centres, each at ``2*(d + pilot_length)`` after
the one before it for a period of *d* data symbols, and the first at ``uw_length + 2*d +
pilot_length``. Behind it the moved sums, the normalization (a leading-one search over 56 bits
and a left shift by ``55 - lead`` in two stages, whose top 23 bits are ``n(v)``), the reciprocal
and the gains form a pipeline that takes a block every cycle. ``R`` comes from an unrolled
restoring divider with a 24-bit remainder that starts at 2^21, 13 stages of two quotient bits,
each comparing the shifted remainder with one, two and three times the divisor side by side,
which gives the same 26 bits as one bit a stage. Every product is a two-stage multiply, and a
block's gains leave 31 cycles after the walk issues it.

The gains wait in a queue of 16 blocks in layout order, and the walk issues a block only while
the queue has a slot for it. Each entry also holds the walk and the moments after its block.
When a block is taken into the fit, the burst keeps that walk, and the burst state saved at a
chunk end holds it. The next chunk of the burst restarts the walk there and drops whatever the
queue held. A chunk therefore waits up to 31 cycles for the gains of its first new block, which
overlaps with the arrival of its first period, and from then on the queue runs ahead of the
blocks.

The phase estimator (``pbd_track_closer``) queues up to 16 blocks. Each block enters the
CORDIC when it is queued, so the measurements are in flight together, and the line update takes
the blocks in order, four cycles for a block taken into the fit and one for the UW or a block
that only releases a period. The four cycles hold the recursion above exactly:

* the product ``b*L`` is added to ``a`` for ``pred`` and taken from ``m*2^16 + 255 - a``, whose
  bits 31:8 are then the innovation *e* (the 255 turns the truncation of ``pred >> 8`` into that
  of the difference),
* the products ``e*Ka`` and ``e*Kb`` are added to ``pred*2^16 + 2^15`` and ``b*2^24 + 2^23``,
  whose top bits are ``a'`` and, after the clamp, ``b'``,

each product a two-stage multiply whose second stage also takes the sum or difference. The new
line goes straight into the next block's prediction. The rotations of the released periods are
then set up behind the update, one a cycle, and wait in a queue of eight toward the segment
refinement. The line saved at a chunk end is that of the chunk's last job, and it is written
before any symbol of that job leaves tracking, so the next chunk of the burst always loads it.

Look-ahead read
~~~~~~~~~~~~~~~

A period may not wait for the next chunk of its burst, so the next block must reach tracking
within the period's own chunk. Inside a chunk, tracking keeps period *g* in the symbol buffer
until the closing block of period ``g + 1`` has been measured. At the end of a chunk that does
not end the burst, the datapath reads the closing pilot block of the next period once more on
its own, a look-ahead block. It restarts the reader and the filter at the block, interpolates
the block with the timing offset of the next period (whose step is already stored, because it
comes from segment ``g + 1 - d``, at the latest ``g - 1``, and is left in place for the pass that reads that period) and
sends its ``pilot_length`` symbols right after the period, with ``chunk_last`` on the last of
them. Since the look-ahead block has the same samples and timing offset as the block read in
its own period, its symbols are bit-identical to those, so the fit does not depend on the cuts
and the model needs no look-ahead path.

When ``pilot_pitch`` is 32 or less, a restart would cost more than the period itself, so the
chunk reads on instead. The reader carries on through the words of the next period, the filter
runs through its samples, and the generator skips its data symbols without sending them and
sends the closing block as the look-ahead block. The generator applies the period's timing step
without taking it, as a look-ahead pass does, and the burst state saved at the chunk end is the
one at the end of the period before. The filter takes the skipped samples at two a cycle, so a
chunk that ends before a short period spends about one cycle for each of its data symbols
rather than a pass set-up.

The last two periods of a burst are read in the order that keeps the tail short. A chunk that
starts in period ``L - 1`` of a burst of *L* periods (``L`` at least 2, so that the UW has been
read in an earlier chunk) reads the closing block of period *L* first, with the timing offset of period *L*,
which applies the stored steps of periods ``L - 1`` and *L* without taking them. It then
restarts at the first symbol of period ``L - 1`` and reads both periods in one pass. The
restart is set up from the saved state while the block is read, so the reader starts again
two cycles after the block has drained. Tracking
takes the block into the fit and releases both periods before their symbols arrive, so that the
segment refinement reads each period behind its writes and the readout follows one period
later. A chunk that starts earlier and runs into the last period reads period ``L - 1``, then
the look-ahead block of period *L*, and restarts at the first symbol of period *L* within the
same chunk, unless the burst was aborted before that. Tracking releases the held period
``L - 1`` and period *L* at that block, so the refinement reads period *L* behind its writes.
The periods that a look-ahead block releases are marked as released when the block's job is
built, which keeps period ``L - 1`` held even when a one-symbol block is taken in the cycle
after its last symbol. A burst of one period is read the same way after its UW. The UW releases
itself, so that block releases the period alone, with the length ``data_symbols + pilot_length``.

Tracking measures a look-ahead block, takes it into the fit and drops the block's symbols.
They go neither into the symbol buffer nor into the Gardner sums. A block that the fit has
already taken in is not measured again when it arrives in its own period. The last period of a
burst is released with the line of the period before it. No period waits across the end of a
chunk, so the burst state saved at a chunk end holds the line, the layout sums, the gains of
the next block, the number of blocks taken in and the centre of the last one.

A period is ready when the samples of the next period's closing block are in the pool. The
scheduler and the reader therefore compare the fill with the sample count that ends period
``g + 1``, ``start_sample + 2*n_last(g + 1) + 12`` or the exact count when ``g + 1`` is the last
(see Chunks), and with the end of period *g* only when *g* is the last. The reader still reads only up to the end of the period it is in, and the look-ahead
pass reads the block's own words. In the middle of a burst this delays each period by one
period. At the end of a burst the last two periods become ready together when the last samples
arrive, and the unit testbench measures a tail of 1,002 cycles at 2.34 Mbaud, against 977
cycles before the smoother and 1,361 cycles with the look-ahead block between the last two
periods (``latency``, see Performance). Tracking waits for the phase of the block before it
releases the first period, so setting up the restart during the block shortened the tail by
only 2 cycles.

Symbol buffer
~~~~~~~~~~~~~

Symbols wait in the symbol buffer until their period's line is known and the
segment has been refined. The buffer is a 2,048-entry ring of segments rather
than fixed halves, so that many short periods can wait at once. It holds
at least four periods of 271 symbols: one in the readout, one in the refinement
pass, one waiting for the next block and one filling. It is kept twice (two
``pbd_ram_1r1w`` instances written together), one copy for the refinement pass
and one for the readout, so that both passes read a symbol a cycle. Look-ahead
blocks are not written to it. A period released before its symbols arrive is marked, and the
refinement pass then reads only entries already written. The chunk end of a look-ahead block
is moved onto the last buffered symbol of the period before it with a second write of that
entry, which no pass has read yet because the period waits for the block. The UW does not wait,
so the last UW symbol of the UW chunk of a burst of two periods is written with the chunk end at
once.

Stream conventions
------------------

Between the datapath and tracking, ``chunk_last`` is on the last symbol of a burst or on the
last symbol of a look-ahead block that ends a chunk, and never on any other symbol. A
look-ahead block has the kind ``SYM_AHEAD`` and never carries ``burst_last``. One follows
every period that ends a chunk before the end of the burst and, within a chunk that runs into
the last period, the period before the last. A chunk that starts in the period before the
last begins with one. Tracking drops these symbols, so they never reach the demapper.

After tracking, ``chunk_last`` is on the last symbol of the period that a chunk's look-ahead
block released, on the last symbol of the burst, or on the last UW symbol of the UW chunk of a
burst of two periods. Every chunk but that UW chunk has at least one data symbol. The demapper
attaches the chunk end to the last data symbol it sees before the marker, and it ends the UW
chunk with no LLR, so rate recovery never reports that chunk. The demapper forms the UW scale of
that chunk before it saves it, so that the last chunk of the burst does not wait for the scale. The datapath's ``half`` is the half-symbol
sample before tracking. Tracking outputs ``half`` as zero.

Because a chunk's end marker on either stream follows every symbol that the chunk needs, a
stop gate at transaction granularity on the datapath or tracking symbols closes after a whole
chunk and never holds back a symbol that the other side waits for (``gate_stop_ahead``). The UW
chunk of a burst of two periods ends on the datapath stream after its look-ahead block and on
the tracking stream after its last UW symbol, and it sends no LLR beat.

Ports
-----

The port lists are fixed by ``rtl/top/pbd_top.sv``. The table names only what
each unit does with its ports.

.. list-table:: ``pbd_symdp``
   :header-rows: 1
   :widths: 30 70

   * - Port group
     - Use
   * - ``i_burst_valid``, ``i_burst``
     - layout, end time, carrier, tag and descriptor index of the burst
   * - ``i_init_*``
     - initial state, one beat per burst; ``uw_metric`` is not used
   * - ``i_fill_*``
     - always ready one cycle after reset
   * - ``i_aborted``
     - level per context
   * - ``o_read_*``, ``i_data_*``
     - in-order reads, at most 16 words in flight or buffered
   * - ``o_release_*``
     - one release per chunk, ``release_all`` at the end or after an abort
   * - ``o_llr_request_*``, ``i_llr_grant_*``, ``o_llr_abort_*``,
       ``i_chunk_done_*``
     - LLR buffer ownership as described above
   * - ``i_track_saved_*``, ``i_demap_saved_*``
     - context of a chunk whose line tracking has saved, and of a chunk that the demapper has
       saved, one-cycle notices. Together they end the UW chunk of a burst of two periods, and
       they are ignored otherwise.
   * - ``i_timing_*``
     - always ready one cycle after reset
   * - ``o_symbol_*``
     - symbols with half samples
   * - ``o_outcome_*``
     - overrun outcomes

.. list-table:: ``pbd_track``
   :header-rows: 1
   :widths: 30 70

   * - Port group
     - Use
   * - ``i_burst_*``
     - UW index and length, pilot pitch and length, data symbols, pilot block
       count and modulation
   * - ``i_uw_symbols``, ``i_gardner_gain``
     - UW table and loop gain (unsigned, 8 bits)
   * - ``i_dd_gain``
     - 16APSK refinement gain (unsigned, 8 bits)
   * - ``i_apsk_*``
     - not used (the angle decision needs no ring tables)
   * - ``i_symbol_*``, ``o_timing_*``, ``o_symbol_*``
     - as above
   * - ``o_saved_*``
     - context of a chunk, a one-cycle notice from a register once the line of the chunk's last
       job is saved, which is after the chunk's input state

Every valid output, and every ready output of ``pbd_symdp``, comes from a
register that the reset clears, so it is low from the second cycle of a reset.
The ready outputs of ``pbd_symdp`` rise in the second cycle after reset ends,
so a transfer offered in the first cycle waits one cycle. The symbol input of
``pbd_track`` is ready in the first cycle, and it can be high in reset, which is
harmless because the sender is reset in the same cycles. A reset drops every
burst, chunk and symbol in the unit.

Performance
-----------

The figures below were measured by the unit testbench (``measure:`` lines of the tests named).
A busy cycle is one in which the chunk sequencer of ``pbd_symdp`` is not idle, and rates count
the symbols that the datapath sends to tracking, without look-ahead blocks. The catch-up rate
is the rate at which a burst whose samples are all in the pool is read, in symbols a busy
cycle. It must exceed the input's 0.5 symbols a cycle, or the datapath never catches up with
a burst after its acquisition.

.. list-table:: Measured figures
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Cycles
   * - Chunk overhead, dispatch to first symbol issued (``throughput``)
     - 41.5 (50 before the set-up was shortened)
   * - Chunk overhead, last symbol issued to the next dispatch (``throughput``)
     - 5 (8 before)
   * - Phase estimator, line update per block taken into the fit
     - 4
   * - Smoother gains, walk issue to the gains in the queue (one block a cycle)
     - 31
   * - Refinement pass, last symbol of the segment to its correction
     - about 36
   * - Last needed sample of a burst (last periods of 256 data and 15 pilot
       symbols, 2.34 Mbaud) to its last symbol out of tracking (``latency``)
     - 1,002
   * - The same with the fill counted by sample, from the last sample that the model's last
       symbol uses (``latency_exact_need``)
     - 1,002
   * - The same from sample ``start_sample + 2*n_last + 11``, the fixed bound
       (``latency_sample_fill``)
     - 875 (1,003 with the fixed bound)
   * - Last sample that the model's last symbol uses to the last symbol out of tracking, for a
       burst of a UW of 64 and two periods of 256 data and 15 pilot symbols, whose UW is read in a
       chunk of its own (``first_chunk_two_periods``)
     - 1,001
   * - The same for one period, read in one chunk (``first_chunk_one_period``)
     - 828
   * - Eight bursts whose samples ``start_sample + 2*n_last + 11`` arrive in the same cycle at
       2.34 Mbaud (last periods of 2 to 271 symbols), worst of the eight from that sample to the
       last tracked symbol (``eight_ends``)
     - 2,249 (2,718 with the fixed bound, because the exact need moves some last chunks a pool
       word earlier)
   * - Eight bursts whose last periods of 271 symbols end in the same cycle at
       2.34 Mbaud, first and last of the eight from last sample to last tracked
       symbol (``eight_worst``)
     - 1,003 and 5,484
   * - Two long bursts back to back (2,050 symbols, pitch 256, ``throughput``)
     - 0.89 symbols per cycle
   * - One burst of 304 symbols with pitch 32, including its chunk overhead
       (``throughput_pitch32``)
     - 0.69 symbols per cycle
   * - One burst of 208 symbols with pitch 1, including its chunk overhead
       (``throughput_pitch1``)
     - 0.47 symbols per cycle
   * - Catch-up rate, pitch 16 and 256 (``catchup_pitch16``, ``catchup_pitch256``)
     - 0.891 and 0.908 symbols per busy cycle
   * - Transaction stop of both symbol gates at look-ahead blocks, longest stop to both gates
       closed (``gate_stop_ahead``)
     - 813

Samples at the full input rate give the following rates, in symbols per busy cycle against the
input's 0.5 (``throughput_full_pitch1`` and the others, pilot blocks as in the Tests table).

.. list-table:: Full input rate
   :header-rows: 1
   :widths: 40 30 30

   * - Pitch, pilot symbols
     - Test
     - Symbols per busy cycle
   * - 1, 2
     - ``throughput_full_pitch1``
     - 0.601
   * - 1, 1
     - ``throughput_full_pitch1_pilot1``
     - 0.503
   * - 4, 2
     - ``throughput_full_pitch4``
     - 0.664
   * - 16, 2
     - ``throughput_full_pitch16``
     - 0.741
   * - 24, 4
     - ``throughput_full_pitch24``
     - 0.732
   * - 32, 2
     - ``throughput_full_pitch32``
     - 0.588
   * - 256, 2
     - ``throughput_full_pitch256``
     - 0.856

Inside a chunk the datapath issues one symbol a cycle. Each segment start
costs one cycle in the datapath, in which it applies the segment's timing step and sets up its
symbol runs. The timing delay *d* keeps the step ahead of the segment at every pitch. A pass
set-up, from the dispatch or the restart to the first symbol issued, takes about 41 cycles: 6
to load the burst state and find the first word, about 4 for the first read to return, 15
through the derotator and the filter, and about 12 to fill the interpolator window with the
filter history. The first words are read before the reader has planned the first segment, and
the phase of the first sample is worked out while they are read. A chunk that ends before the
last period costs one more set-up for its look-ahead block when the pitch is above 32, and
about one cycle for each data symbol of the next period otherwise. The last chunk of a burst
costs two set-ups, of which the restart is prepared while the block is read. The save at the
end of a chunk follows the last symbol by 5 cycles.

Tracking takes a symbol a cycle. It holds its input only while eight blocks wait to be handed to
the phase estimator and 16 more wait in it. The estimator takes a block every four cycles, which
is the input's rate for periods of two symbols, so at that length tracking keeps up with the input
but not with a datapath that catches up. In ``throughput_full_pitch1_pilot1`` it held the datapath
for 441 of the 1,142 busy cycles, which leaves 0.503 symbols a busy cycle, just above the 0.5 that
the test requires. The queues let tracking fall behind the datapath while it catches up on a
chunk, and tracking then catches up while the datapath waits for samples.

With idle decoders at 2.34 Mbaud the latency budget becomes:

.. list-table:: Latency with idle decoders
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Samples after the last symbol (10 samples of 128 cycles, the pool writing the
       open word that holds the last of them)
     - 1,280
   * - Last chunk through the datapath and tracking
     - 1,002

The tail is counted here as the 10 samples that the datapath waits for after
the sample that holds the last symbol, which the exact need of the last segment gives for every
timing. The fixed bound waited for 11 whenever the timing fraction and offset of the last period
added up to less than one sample, which the bursts of the unit testbench all do, and
``latency_sample_fill`` gains 128 cycles from it. The last chunk reads the last block, then
the last two periods in one pass, and the segment refinement follows each period as it is
written. The specification (Worst case with idle decoders, under Budgets) adds the fill
notice, the steps after tracking and the decode, and gives the steps measured at the top
level. The top-level test ``idle_latency_limit`` of ``make long``, run on its own on
this design before the chunk set-up was shortened, measured 4,592 cycles from the last
symbol to the verdict at the iteration limit, against 4,449 before the smoother. When eight
bursts end together with last periods of 271 symbols each, a burst leaves tracking every 639
to 641 cycles, against 264 in the plan, because each last chunk holds 542 symbols and two pass
set-ups. Counted with a tail of 11 samples, as ``eight_worst`` measures it, the first one is out
after 1,408 + 1,003 = 2,411 cycles and the last after 1,408 + 5,484 = 6,892 cycles. The time plan's latency bound (Decode capacity in
:doc:`timeplan`) takes the release of the first job and the spacing of the others from
these figures (see Limitations). ``full_load_latency`` of
``make long``, run on its own before the chunk set-up was shortened, measured the verdicts of the eight-burst
plan at the top level within 4,589 to 11,734 cycles of their last symbols, against
4,441 to 11,424 before the smoother.

A burst of two periods reads its UW early in a chunk of its own, so its last chunk is that of a
longer burst, and ``first_chunk_two_periods`` measures a tail of 1,002 cycles. A burst of one
period reads its UW, the closing block and then the period in one chunk. The period is released
before it arrives, so the readout follows its writes by the refinement pass alone, and
``first_chunk_one_period`` measures 828 cycles. The specification gives both at the top level
(Bursts of one and two periods, under Budgets).

Synthesis
---------

The datapath (``pbd_symdp``) synthesized alone with
``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh pbd_symdp rtl/top/top.f`` has
267,308 cells and 36,046 um^2. Timed before placement (slow corner, data pins
only), every path from a register to a register meets 600 MHz with at least
+161 ps, in the matched filter multipliers. Only paths from the
``i_mf_taps`` and ``i_init`` ports fail (-397 ps and -37 ps), because the run
gives those ports 40% of the cycle as input delay, while at the top they come
from registers of ``pbd_csr`` and ``pbd_coarse``. That run predates the
look-ahead read and was not repeated.

Tracking (``pbd_track``) synthesized alone with ``SYNTH_MINIMUM_KEEP_SIZE=20000 NUM_CORES=1
scripts/synth.sh pbd_track rtl/top/top.f`` has 173,996 cells, 37 macros and 32,834 um^2, of which
the phase estimator (``pbd_track_closer``) takes 27,794 cells and the smoother gains
(``pbd_track_gains``) 23,515. Timed before placement (slow corner, data pins only), every endpoint
meets 600 MHz. OpenSTA's ``report_checks`` on the netlist, run by hand with the port paths in
groups of their own, puts the worst path from a register to a register at +198.6 ps, into the
first stage of the phase estimator's slope-gain multiplier, and the gains' own multipliers have at
least +320.1 ps. The worst paths of the run start at the ``i_dd_gain`` (+54.6 ps) and
``i_gardner_gain`` (+124.3 ps) ports, which the run gives 40% of the cycle as input delay. At the
top level both come from the configuration register of ``pbd_csr``. At the default keep size of
``syn/asap7/config.mk`` (40,000 gate equivalents) the multipliers are flattened into their units,
and the same design then has 162,117 cells and fails by up to -145.4 ps (TNS -1,883.4 ps) on 20
endpoints from ``i_gardner_gain`` into the first stage of the Gardner loop's gain multiplier,
while every path from a register to a register meets with at least +158.9 ps. A first run of the
smoother build failed by up to -631.8 ps because the input buffer's read select drove the symbol
bits into the write pins of every macro of both symbol buffer copies, which is why the buffer
writes are registered. These figures predate the streamed gains and the pipelined phase
estimator.

With them, the same run gives 261,488 cells, 36 macros and 45,166 um^2, of which the gains take
67,452 cells, and every endpoint meets 600 MHz. The worst path starts at the ``i_dd_gain`` port
(+57.1 ps with 40% of the cycle as input delay), and the worst path from a register to a register,
timed by hand as below, has +201.9 ps, into the phase estimator's slope product.

The two rebuilt units were also synthesized on their own in the same way (``SYNTH_MINIMUM_KEEP_SIZE=20000
NUM_CORES=1 scripts/synth.sh pbd_track_closer rtl/top/top.f``, and the same for
``pbd_track_gains``), and the paths from a register to a register were timed by hand with
OpenSTA's ``report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins]`` on
the netlist (slow corner, before placement, data pins only).

.. list-table:: Rebuilt tracking units
   :header-rows: 1
   :widths: 28 18 18 36

   * - Unit
     - Cells
     - Area (um^2)
     - Worst slack at 600 MHz
   * - ``pbd_track_closer``
     - 61,270
     - 8,185
     - +196.5 ps register to register, into the slope product of the line update, and +148.3 ps
       from a port
   * - ``pbd_track_gains``
     - 68,081
     - 9,446
     - +242.0 ps register to register, into the first stage of ``X'^2``

The phase estimator grew from 27,794 to 61,270 cells, mostly in its queues of jobs, finished
jobs and rotations (the job queue's logic alone takes 3,629 cells, besides the flops of 16 jobs).
The gains grew from 23,515 to 68,081 cells for the unrolled divider, the queue of 16
entries and the moment products. In the gains run, eight paths from the ``i_pilot_pitch`` port into
the walk fail by up to -62.8 ps, because the run gives the port 40% of the cycle as input delay.
Inside ``pbd_track`` the port is driven by the register of the burst's static fields. A first
run of the phase estimator failed by -16.7 ps from the read select of its job queue into the
line update, which is why the next job is held in a register of its own.

Verification
------------

The testbench in ``dv/unit/symdp`` chains ``pbd_symdp`` and ``pbd_track`` with
models of the pool, rate recovery and the LLR buffer owner. Its ``prepare``
script generates bursts with ``make_bursts.py`` (root-raised cosine with
roll-off 0.25 at two samples per symbol, frequency, timing and phase offsets
and AWGN, quantized to 12 bits) and runs the reference chain in
``symdp_model.py``, written from the definitions above. Datapath symbols,
half samples and kinds must match the model exactly. Tracked symbols are
compared with a tolerance of 0 LSB. ``prepare`` also prints the error vector
magnitude of the model's output against the transmitted symbols, so you can see
that the chain demodulates (for example -19.4 dB at an Es/N0 of 20 dB).

The phase estimate was chosen with the floating-point study in
``dv/unit/symdp/phase_study.py`` (run it with ``python3 phase_study.py`` in that
folder, seed 7). It draws bursts of the top-level formats with a frequency offset up to
±2.5% of the symbol rate, removes the offset estimated on the UW, and measures
how much worse the data symbols derotated by each estimate are than those
derotated by the true phase. "Linear" is the former interpolation between block
phases, "alpha-beta" the former tracker alone, "refined" the former tracker with the segment
refinement, "lookahead" a line fit over the blocks up to the next one, each block weighted by
its length, "smoother" the same fit followed by the segment refinement (the phase smoother
above, which the unit now uses) and "whole burst" a line fit over every block.

.. list-table:: Error vector magnitude loss against the true phase, dB (``phase_study.py``, 300 bursts a point)
   :header-rows: 1
   :widths: 30 9 10 10 10 10 10 11

   * - Format
     - Es/N0
     - Linear
     - Alpha-beta
     - Refined
     - Lookahead
     - Smoother
     - Whole burst
   * - QPSK rate 1/2 of ``make loss`` (UW 128, pitch 200, 1,000 data symbols)
     - 2.7
     - 0.34
     - 0.25
     - 0.16
     - 0.13
     - 0.07
     - 0.08
   * - 16APSK rate 3/4 of ``make loss`` (UW 128, pitch 200, 334 data symbols)
     - 11.3
     - 0.27
     - 0.25
     - 0.19
     - 0.16
     - 0.12
     - 0.16
   * - 16APSK rate 0.9 of ``apsk_operating_points`` (UW 64, pitch 64, 340 data symbols)
     - 15.5
     - 0.33
     - 0.24
     - 0.04
     - 0.12
     - 0.01
     - 0.07
   * - QPSK of ``esn0_sweep_qpsk`` (UW 128, pitch 200, 1,000 data symbols)
     - 0.0
     - 0.40
     - 0.30
     - 0.27
     - 0.16
     - 0.14
     - 0.12
   * - The same
     - 5.0
     - 0.32
     - 0.23
     - 0.08
     - 0.12
     - 0.03
     - 0.09
   * - 8PSK of ``esn0_sweep_8psk`` (UW 128, pitch 200, 1,000 data symbols)
     - 4.0
     - 0.32
     - 0.23
     - 0.23
     - 0.12
     - 0.12
     - 0.10
   * - The same
     - 8.0
     - 0.32
     - 0.23
     - 0.17
     - 0.12
     - 0.09
     - 0.08
   * - Short burst of ``long_then_short`` (UW 32, pitch 50, pilots of 2, 100 data symbols)
     - 14.0
     - 0.61
     - 0.52
     - -0.01
     - 0.34
     - -0.04
     - 0.34

The smoother gives the lowest loss of the causal and one-block look-ahead estimates on every
format. The same script measures how much of a common phase offset the segment refinement
removes. It rotates 200 data symbols by 4 degrees, adds noise and takes the mean folded error as
the refinement does. A hard decision on a noisy symbol folds the error back toward zero, so the
correction falls well short of the offset at the loss operating points:

.. list-table:: Segment refinement, correction as a fraction of a 4-degree offset (``phase_study.py``)
   :header-rows: 1
   :widths: 40 30 30

   * - Modulation
     - Es/N0 (dB)
     - Fraction
   * - QPSK
     - 2.7
     - 0.28
   * - 8PSK
     - 6.0
     - 0.07
   * - 16APSK
     - 11.3
     - 0.17
   * - 16APSK
     - 15.5
     - 0.56

The refinement therefore helps at high Es/N0 (16APSK rate 0.9, short bursts) but leaves most
of the pilot error in place at the loss operating point of 16APSK rate 3/4. For the same reason
a decision-directed correction of 8PSK would gain little below about 8 dB, and the 16APSK loop
run over every symbol of the burst gave no gain in the loss study below.

The error vector magnitude floor of the datapath and tracking was traced with
``dv/unit/symdp/floor_study.py`` (run it with ``python3 floor_study.py`` in that folder). It
sends 16APSK and QPSK bursts of the ``make loss`` 16APSK format (UW 128, 4 pilots every 200,
334 data symbols) through a copy of the model's datapath and the tracking models, with
frequency offsets of -2%, 0 and +2% of the symbol rate and timing fractions of 0, 0.25, 0.5
and 0.75 sample (Gardner gain 16, 16APSK loop gain 32). It replaces one mechanism at a time by
its exact version: the true timing fraction with the Gardner loop off, a 49-tap windowed-sinc
interpolator instead of the Farrow, the true residual phase instead of tracking, and a
least-squares gain. The coarse timing fraction is either exact or 0.08 sample late, the largest
error that ``make_bursts.py`` and the loss study draw. The table gives the range of the error
vector magnitude of the data symbols over the 12 bursts of a row and the lowest outer-ring
radius, for 16APSK at an Es/N0 of 40 dB. These figures were taken with the former alpha-beta
tracker and were not taken again with the smoother, which ``floor_study.py`` now runs.

.. list-table:: 16APSK error vector magnitude floor at 40 dB, dB (``floor_study.py``)
   :header-rows: 1
   :widths: 40 30 30

   * - Chain
     - Coarse timing exact
     - Coarse timing 0.08 sample late
   * - Model with Lagrange interpolation
     - -38.8 to -26.9 (radius -2.6%)
     - -24.5 to -22.9 (radius -2.7%)
   * - True timing
     - -38.8 to -26.9
     - -38.8 to -26.9
   * - Exact interpolation
     - -39.4 to -38.5
     - -25.1 to -24.4
   * - True phase
     - -39.0 to -26.9
     - -24.5 to -22.9
   * - True gain
     - -38.8 to -28.4
     - -24.5 to -23.3
   * - Everything true
     - -39.6 to -38.7
     - -39.6 to -38.7
   * - Model with the fitted interpolation
     - -38.8 to -33.3 (radius -0.3%)
     - -24.6 to -24.1 (radius -0.6%)

Two mechanisms set the floor, and phase and gain do not. Cubic Lagrange interpolation at two
samples per symbol droops over the upper part of the raised-cosine band, so the floor depended
on the timing fraction (-27 dB and a radius 2.6% low at mu = 0.5, none at mu = 0, where the
interpolator passes ``y[m]`` through). QPSK showed the same (-26.4 dB and 2.8% at 40 dB), and
without noise 16APSK reached -27.2 dB. The interpolator now uses the coefficients in the
datapath table, which were fitted to the raised-cosine spectrum with unity gain at DC. They
give -33.3 dB at mu = 0.5 at 40 dB and -34.4 dB without noise. The second mechanism is the
coarse timing error. The first Gardner step reaches the datapath two periods after the segment
that measured it, so in this format it corrects only the last 138 data symbols, and 0.08
sample of error leaves -24 dB. At +2% a Gardner gain of 255, the register's largest, gives
-26.1 to -25.2 dB (``--gardner-gain 255``), close to the -26 dB that an exact correction of the
last period alone would leave. The coarse estimator leaves far less than 0.08 sample, though
(its residual is given in the specification), and a fixed error of 0.025 sample gives -33.6 to
-31.6 dB here (``--coarse-error 0.025``).

The timing error of each period was measured with ``dv/unit/symdp/timing_study.py`` (run it
with ``python3 timing_study.py --points NAME`` in that folder), which feeds the datapath model
with the coarse estimator model's timing. With the Gardner gain of 16 the loop moves the
timing little within a burst of this length, so the first and the second period of the 16APSK
format keep nearly the same error. The study also measures the error vector magnitude of the
data symbols after removing the true residual phase and fitting one gain per burst, against
the same bursts at the true timing. The table gives that loss for 400 bursts a point (160 for
QPSK). It is the timing share of the datapath's loss in the model chain. Note that a loss in
error vector magnitude understates what a common error costs the outer 16APSK ring, and that
``apsk_study.py`` does not yet take the estimator model's timing, so no packet counts with it
have been run.

.. list-table:: Error vector magnitude loss of the first data period against the true timing, dB (``timing_study.py``)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Coarse timing
     - 16APSK rate 3/4, 11.4 dB
     - QPSK rate 1/2, 2.6 dB
     - Acquisition run, -3 dB
   * - True timing with a uniform error within ±0.08 sample
     - 0.072
     - not run
     - not run
   * - Estimate without the bias table
     - 0.037
     - 0.025
     - 0.032
   * - Estimate with the bias table (as built)
     - 0.018
     - 0.020
     - 0.030

Short pilot periods
~~~~~~~~~~~~~~~~~~~

The segment refinement was first applied to every segment with data symbols. At a pilot pitch
of 1 a top-level QPSK burst at 12 dB then reported 15.78 dB (``pitch_throughput_short_255``).
``dv/unit/symdp/pitch_study.py`` (run it with ``python3 pitch_study.py --minimum 1 16 --pitch 1
2 4 8 16 --esn0 3 6 12 15`` in that folder) sends QPSK bursts of 255 data symbols with a UW of
64 and pilot blocks of one symbol through the datapath and tracking models and then through the
demapper model of ``dv/unit/demap``, as a converged codeword. ``--minimum``
sets the fewest data symbols of a refined segment, 1 for the former rule and 16 as built. The
table gives the mean over 16 bursts a point of the decoder-aided report and of the phase error
of the rotation applied to each data symbol against the true residual phase. That error
includes the part of the correction that follows the symbol's own noise.

.. list-table:: QPSK, decoder-aided report (dB) and phase error (degrees rms), refined from 1 and from 16 data symbols (``pitch_study.py``)
   :header-rows: 1
   :widths: 12 12 19 19 19 19

   * - Pitch
     - Es/N0 (dB)
     - Report, from 1
     - Report, from 16
     - Phase, from 1
     - Phase, from 16
   * - 1
     - 6
     - 7.48
     - 5.89
     - 19.95
     - 4.41
   * - 1
     - 12
     - 15.09
     - 11.93
     - 10.36
     - 1.97
   * - 1
     - 15
     - 17.93
     - 14.88
     - 7.31
     - 1.40
   * - 2
     - 12
     - 12.90
     - 11.73
     - 7.46
     - 2.42
   * - 4
     - 12
     - 12.53
     - 12.05
     - 5.11
     - 3.32
   * - 8
     - 12
     - 12.04
     - 11.86
     - 3.59
     - 3.79
   * - 16
     - 12
     - 11.97
     - 11.97
     - 2.64
     - 2.76

At pitch 1 the data symbols measured against the transmitted points had a signal-to-noise ratio
of 15.06 dB at 12 dB with the former rule, and their noise lay almost wholly along the points
(a share of 1.00 to two places, against 0.51 as built). The demapper's blind sums followed the
symbols, and its known-symbol estimate read 1.9 dB low, because the pilot of each period was
turned by the correction of its data symbol. As built, the blind, known-symbol and
decoder-aided values at pitch 1 and 12 dB are 11.89, 11.67 and 11.93 dB, so the demapper counts
and sums the symbols of such bursts correctly. Below 6 dB the report is the whole-burst
estimate, and wrong decisions shrink the correction, so the error there is smaller (pitch 1 at
3 dB read 3.07 dB with the former rule and 2.87 dB as built). At pitch 16 the burst's last period holds
15 data symbols and is no longer refined, which accounts for the small change in phase error.

For 16APSK with the same layout, the phase error at 11.3 dB fell from 8.43 to 1.86 degrees rms
at pitch 1, from 6.29 to 2.57 at pitch 2, from 4.99 to 3.16 at pitch 4 and from 4.06 to 3.44 at
pitch 8, and stayed at 4.1 at pitch 16 (``pitch_study.py --apsk --esn0 11.3 --minimum 1 16
--pitch 1 2 4 8 16``). No packet error rates were run for these pitches.

Loss by cause
~~~~~~~~~~~~~

The 16APSK rate-3/4 loss was split by cause with ``dv/unit/demap/apsk_study.py``, which sends
the packets of the ``make loss`` format (976 payload bits, 334 data symbols, UW 128, 4 pilots
every 200) through chains of the bit-exact unit models. Every chain decodes the same packets,
drawn from seed 700 and the packet number, and differs from the next in one step. The
impairments are those of the loss measurement: frequency uniform within ±2% of the symbol
rate, any timing fraction and lag, a coarse frequency error up to 1e-4 cycles a sample and a
coarse timing error up to 0.08 sample. The engine model is the LDPC page's normalized min-sum
with 10 iterations.

.. list-table:: Chains of the loss study
   :header-rows: 1
   :widths: 22 78

   * - Chain
     - Steps
   * - ``float``
     - Exact symbols, floating-point max-log LLRs with the true noise, py3gpp's decoder (the reference of ``make loss``)
   * - ``float6``
     - The same LLRs in quarter natural-log units, clipped to 6 bits, engine model
   * - ``fixed``
     - Exact symbols with the channel noise, demapper model, rate recovery and engine model
   * - ``symdp``
     - Samples through the datapath, the former alpha-beta tracker (kept in ``apsk_study.py``) and the 16APSK loop models, then as ``fixed``
   * - ``symdp-timing``
     - As ``symdp`` with the exact coarse timing fraction, which is the bound for a first period without timing error
   * - ``symdp-timing-phase``
     - As ``symdp-timing`` with tracking replaced by the true residual phase
   * - ``symdp-smoother``
     - As ``symdp`` with the phase smoother in place of the alpha-beta line, as a floating-point line fit
   * - ``symdp-timing-smoother``
     - Both changes
   * - ``symdp-smoother-exact``
     - As ``symdp`` with tracking as built, the bit-exact phase smoother of ``symdp_model.py``

The table gives the failed packets of each point and the 1% point found as ``make loss``
finds it (log interpolation between the bracketing points, a point without failures taken as
half an error). The upper end of each 95% interval lies beyond the highest point run, so only
the lower end is given. The counts were gathered in several runs of ``apsk_study.py --split 2
--jobs 4 --points ... --chains ...`` over subsets of the points and chains, with ``--packets 240``
for packets 0 to 239 and ``--first 240 --packets 240`` for packets 240 to 479. Because each
packet is drawn from the seed and its number alone, a single run with all points and chains
gives the same counts.

.. list-table:: 16APSK rate 3/4, failed packets and 1% point (``apsk_study.py``)
   :header-rows: 1
   :widths: 22 8 8 8 8 8 8 8 8 8 8 14

   * - Chain, Es/N0 (dB)
     - 10.8
     - 11.1
     - 11.2
     - 11.4
     - 11.5
     - 11.6
     - 11.8
     - 12.0
     - 12.2
     - 12.6
     - 1% point (dB), lower 95% bound
   * - ``float``
     - 81/240
     - 
     - 14/240
     - 6/480
     - 4/240
     - 0/240
     - 0/240
     - 0/240
     - 
     - 
     - 11.52, 11.32
   * - ``float6``
     - 42/240
     - 
     - 1/240
     - 0/240
     - 0/240
     - 0/240
     - 
     - 0/240
     - 
     - 
     - 11.11, 11.05
   * - ``fixed``
     - 42/240
     - 
     - 1/240
     - 0/240
     - 0/240
     - 0/240
     - 
     - 0/240
     - 
     - 
     - 11.11, 11.05
   * - ``symdp``
     - 
     - 
     - 
     - 35/480
     - 
     - 
     - 10/480
     - 
     - 2/240
     - 2/240
     - 12.12, 11.80
   * - ``symdp-timing``
     - 
     - 
     - 
     - 26/480
     - 
     - 
     - 6/480
     - 
     - 2/240
     - 1/240
     - 12.02, 11.65
   * - ``symdp-timing-phase``
     - 33/240
     - 4/240
     - 
     - 0/240
     - 
     - 
     - 0/240
     - 
     - 0/240
     - 0/240
     - 11.17, 11.02
   * - ``symdp-smoother``
     - 85/240
     - 29/240
     - 
     - 17/480
     - 
     - 
     - 4/480
     - 
     - 0/240
     - 0/240
     - 11.75, 11.53
   * - ``symdp-timing-smoother``
     - 66/240
     - 20/240
     - 
     - 11/480
     - 
     - 
     - 2/480
     - 
     - 0/240
     - 0/240
     - 11.59, 11.42
   * - ``symdp-smoother-exact``
     - 85/240
     - 29/240
     - 
     - 17/480
     - 
     - 
     - 4/480
     - 
     - 0/240
     - 0/240
     - 11.75, 11.53

Taking the differences between chains gives the split below. Each 1% point is uncertain by
about 0.1 to 0.2 dB, so the rows are rough. The timing rows moved most when packets 240 to 479
were added (the former tracker gave 0.39 dB on the first 240 packets alone). Their sum agrees
with ``make loss``, which measured 0.68 dB on the RTL with the former tracker against the
0.60 dB of ``symdp`` here. With the phase smoother ``make loss`` measured 0.37 dB on the RTL
(commit c6c08a5) against the 0.23 dB of the smoother chain.

.. list-table:: 16APSK rate 3/4 loss split at 1% packet error rate
   :header-rows: 1
   :widths: 44 28 28

   * - Cause
     - Chains
     - dB
   * - Engine with 6-bit LLRs against py3gpp's decoder
     - ``float6`` - ``float``
     - -0.42
   * - Demapper, LLR scale and rate recovery
     - ``fixed`` - ``float6``
     - 0.00
   * - Datapath floor (filter, interpolator, gain, quantization)
     - ``symdp-timing-phase`` - ``fixed``
     - +0.07
   * - Phase, the former tracker
     - ``symdp-timing`` - ``symdp-timing-phase``
     - +0.85
   * - Timing of the first period, the former tracker
     - ``symdp`` - ``symdp-timing``
     - +0.10
   * - Phase with the smoother
     - ``symdp-timing-smoother`` - ``symdp-timing-phase``
     - +0.42
   * - Timing of the first period with the smoother
     - ``symdp-smoother`` - ``symdp-timing-smoother``
     - +0.16

Against the ``float`` reference the chains reach 1% 0.60 dB late with the former tracker, 0.50 dB
late with exact first-period timing alone, 0.23 dB late with the smoother alone and 0.07 dB late
with both. The engine's 0.42 dB advantage over py3gpp's decoder hides part of what tracking
costs, as noted under known issues. Phase is the largest cause, first-period timing comes next,
and the datapath floor and the demapper are small.

The bit-exact smoother as built (``symdp-smoother-exact``) failed as many packets as the
floating-point fit at every point, on the same packets, so it keeps the whole gain and reaches
1% 0.23 dB after the reference. Its counts came from three runs: ``apsk_study.py --points 10.8
11.1 11.4 11.8 --packets 240 --split 4 --jobs 4 --chains symdp-smoother symdp-smoother-exact``,
which gave both chains the same counts side by side, then ``--points 12.2 12.6 --packets 240
--split 2 --jobs 2`` and ``--points 11.4 11.8 --first 240 --packets 240 --split 2 --jobs 2``,
both with ``--chains symdp-smoother-exact``. The exact chain was not run with the exact coarse
timing or for QPSK, and ``make loss`` was not run on the RTL.

The phase estimate was chosen from a screening run at 11.4 dB (``apsk_study.py --points 11.4
--packets 240 --split 5 --jobs 5 --chains ...``, the same packets as above). The 16APSK loop
run over every symbol of the burst and a second decision-directed pass over each period did not
help, because at this Es/N0 a decision-directed estimate removes only a small part of a common
phase error (see the refinement table above). A weighted fit without the next block did not
help either, and the look-ahead fit did. A chain is named ``symdp``, then ``-timing`` for the
exact coarse timing, then the name of the estimate given in parentheses.

.. list-table:: Candidate phase estimates, failed packets of 240 at 11.4 dB (``apsk_study.py``)
   :header-rows: 1
   :widths: 50 25 25

   * - Phase estimate
     - Drawn coarse timing
     - Exact coarse timing
   * - The former tracker (``symdp``)
     - 16
     - 10
   * - True residual phase
     - 0
     - 0
   * - Phase smoother, weighted fit with one block of look-ahead (``smoother``)
     - 7
     - 4
   * - Weighted fit up to the period's own block (``wls``)
     - 18
     - 13
   * - The same with the 16APSK loop run over every symbol (``wls-burstdd``)
     - 16
     - 
   * - The former tracker with the 16APSK loop run over every symbol (``burstdd``)
     - 
     - 12
   * - The former tracker with a second decision-directed pass fitting a slope (``slope``)
     - 
     - 12
   * - The former tracker with a second pass deciding each ring on its own directions (``ring``)
     - 
     - 9
   * - The UW phase alone, without pilots (``uw``)
     - 
     - 143
   * - ``float`` reference
     - 4
     - 

QPSK rate 1/2 must not lose by the change. With 160 packets a point (``apsk_study.py
--format qpsk --points 2.2 2.6 3.0 --packets 160 --chains symdp symdp-smoother``, gathered in
two runs) the former tracker failed 6, 2 and 1 packets at 2.2, 2.6 and 3.0 dB, which puts its 1%
point near 2.73 dB, and the smoother failed 1, 1 and 0, so its 1% point lies below 2.2 dB. These
counts are small, but they agree with ``phase_study.py`` above, where the smoother also has the
lower error vector magnitude loss on the QPSK formats.

The bit-exact chain was then run for QPSK rate 1/2 with 240 packets a point
(``apsk_study.py --format qpsk --points 2.2 2.6 3.0 --packets 240 --split 2 --jobs 2 --chains
float symdp-smoother-exact``).

.. list-table:: QPSK rate 1/2, failed packets of 240 and 1% point (``apsk_study.py``)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Chain, Es/N0 (dB)
     - 2.2
     - 2.6
     - 3.0
     - 1% point (dB)
   * - ``float``
     - 30
     - 2
     - 0
     - 2.57 (lower 95% bound 2.43)
   * - ``symdp-smoother-exact``
     - 2
     - 1
     - 0
     - below 2.2

The exact chain stays below 1% at every point, so its 1% point lies below 2.2 dB, more than
0.37 dB ahead of the reference. The engine's advantage over py3gpp's decoder accounts for that,
as for 16APSK above, so these figures do not show the loss that tracking adds for QPSK.

The reading order of the last two periods, the gains formed a block ahead and the divider that
takes two quotient bits a cycle change when the datapath and tracking compute, not what they
compute. The unit tests compare every symbol bit for bit with ``symdp_model.py``, which did not
change, so the 16APSK counts of the exact chain above stand and were not run again.

.. list-table:: Tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Checks
   * - ``basic``
     - Seven QPSK layouts (pitch 1 to 256, UW 32 to 128, pilots 1 to 15, one
       burst at an Es/N0 of 6 dB) in one chunk each.
   * - ``cuts``, ``cuts_stall``
     - The same bursts again with slow sample arrival (many chunk cuts), other
       contexts and random stalls, compared bit for bit with the first run.
   * - ``short_cuts``
     - The pitch-1 bursts of ``throughput_full_pitch1`` and ``throughput_full_pitch1_pilot1``
       (periods of three and two symbols, timing delays of 11 and 16 segments), each read in
       one chunk and then with slow sample arrival and random stalls in many chunks, compared
       bit for bit with the first run.
   * - ``r3``, ``r3_stall``
     - Two pitch-32 bursts alone, then together with real-time arrival so that
       their chunks alternate, compared bit for bit with the single runs.
   * - ``abort_in_flight``
     - An abort while a chunk of the burst is in flight: one overrun outcome,
       one ``release_all`` and one LLR abort, all after the chunk has left
       rate recovery, and no further read of the burst.
   * - ``abort_reuse``
     - An abort while a chunk of the burst is in flight, then a new burst in the same context
       once the overrun outcome and the ``release_all`` have left. The new burst must be read in
       full with no outcome.
   * - ``abort_uw_hold``, ``abort_uw_hold_nostall``
     - A burst of two periods is aborted once its UW has passed the datapath, while tracking's
       output has been stopped since the burst was accepted, and continued 1,500 cycles after the
       abort. The bench's demapper saves each chunk a few cycles after its last symbol. No
       ``release_all`` or overrun outcome may come before both tracking and that demapper have
       saved the UW chunk, tracking must have saved it while its output was stopped, and a new
       burst in the same context must be tracked as the model gives it.
   * - ``abort_order``, ``abort_order_stall``
     - Two bursts that hold a buffer and wait for samples are aborted two cycles apart, the
       higher context first, so that the lower one is aborted while the higher one is closed.
       Each must get one overrun outcome, one ``release_all`` and one LLR abort.
   * - ``abort_end_*``
     - An abort of a burst with slow sample arrival, ``abort_delay`` cycles after the fill
       reaches four words before its last needed sample: every delay from 40 to 72 (across the
       notice of the last words and the dispatch of the last chunk), every 50th from 100 to 600
       (through the last chunk), and ten delays with random stalls. No abort is sent once the
       fill is complete. An abort before the notice of the last words must end the burst with
       one overrun outcome, one ``release_all`` and one LLR abort, no chunk may be dispatched
       after the abort is seen, and a burst that sends its last symbol must get no outcome, no
       LLR abort and one ``release_all``.
   * - ``stale_fill``
     - The second burst of a context gets a complete fill notice of the first one, with the
       first one's generation, after its initial state. It must not read past its own fill.
   * - ``backpressure``
     - Random ready on every output.
   * - ``reset_mid_chunk``
     - Reset in the middle of a chunk, no valid output and no ready of
       ``pbd_symdp`` from the second cycle of reset, then every burst again,
       the first one accepted in the first cycle after reset.
   * - ``no_buffer``
     - A burst whose LLR grant is held back until all others have finished.
   * - ``edf``
     - Four bursts become ready while a long chunk runs, and must then start
       in end-time order, one end time lying across the 32-bit wrap.
   * - ``buffer_order``, ``buffer_order_stall``
     - Two bursts take the only two buffers and finish. Seven bursts of four carriers then
       wait with no buffer free, on contexts reused out of order, the later bursts of three
       carriers on lower contexts than the earlier ones, with one end time across the 32-bit
       wrap and one tie between carriers. Buffers are then freed one and then two at a time.
       The grants must follow end-time order, ties to the lower context, and every carrier's
       bursts must be granted and must finish in sequence order.
   * - ``apsk_refinement``
     - Two 16APSK bursts with the segment refinement and the loop, in one chunk
       and in several chunks with stalls.
   * - ``psk8_refinement``
     - One 8PSK burst (Es/N0 14 dB) with the segment refinement, in one chunk and
       in several chunks with stalls.
   * - ``one_period``
     - A 16APSK burst of one pilot period, alone and with slow sample arrival
       and stalls, compared bit for bit. Each run must be one chunk with one look-ahead block.
   * - ``order_*``
     - A burst read with every sample stored, then with slow sample arrival, random stalls and a
       stop of the datapath gate alone at element granularity for 300 cycles before every
       look-ahead block, compared bit for bit. Bursts of two periods (pitch 256, 200, 16 with
       one-symbol blocks, 32 and 1) must be read as a UW chunk and a last chunk that starts with
       the second block. Bursts of one period (pitch 256 and 8) must be one chunk with one
       look-ahead block. Bursts of three periods (pitch 24 and 64) must end with a chunk that
       starts with the last block when the samples arrive slowly.
   * - ``last_period``
     - A burst whose last period is shorter than the pitch, read in one chunk.
       It must get exactly one look-ahead block, after the period before the
       last, and none after the last.
   * - ``last_period_cuts``
     - The same burst again with slow sample arrival and stalls, compared bit
       for bit with the first run.
   * - ``throughput_full_pitch1``, ``throughput_full_pitch1_pilot1``,
       ``throughput_full_pitch4``, ``throughput_full_pitch16``, ``throughput_full_pitch24``,
       ``throughput_full_pitch32``, ``throughput_full_pitch256``
     - One burst with pilot pitch 1, 1, 4, 16, 24, 32 or 256 (200, 255, 800, 1,600, 1,440, 256
       and 1,200 data symbols, pilot blocks of 2, 1, 2, 2, 4, 2 and 2 symbols) whose samples
       arrive at the full input rate, one pool word of four samples every four cycles. The
       datapath must issue at least 0.5 symbols a busy cycle, the input's symbol rate, because
       a datapath that keeps up is idle for the rest.
   * - ``catchup_pitch16``, ``catchup_pitch256``
     - The bursts of ``throughput_full_pitch16`` and ``throughput_full_pitch256`` with every
       sample stored before the start, so that the datapath and tracking run at their own
       rate, which must exceed 0.5 symbols a busy cycle.
   * - ``through_pitch16``, ``through_pitch4``, ``through_pitch64``
     - A burst with pitch 16, 4 or 64 read in one chunk, then with slow sample arrival and
       random stalls in many chunks, compared bit for bit with the first run. At pitch 16 and
       4 at least three chunks must end with a look-ahead block read on from its period, and no
       look-ahead pass may be run except in a chunk that runs into the last period. At pitch 64
       no block may be read on, and at least three look-ahead passes must be run.
   * - ``noise_balance``
     - A QPSK burst with a pilot block of one symbol after every data symbol (255 data
       symbols, 12 dB). The error of each tracked data symbol against its transmitted point is
       split along and across the point, and the variance across it must lie within 0.6 to 1.6
       times the variance along it, as white noise leaves it. A segment correction fitted to
       the one data symbol of each period gave a ratio of 0.000.
   * - ``gate_stop_ahead``
     - The testbench's own stop gates (``pbd_debug_gate``, as at the top level) on the
       datapath and tracking symbol streams at transaction granularity. A burst of five
       periods with slow sample arrival is stopped whenever the datapath offers a look-ahead
       block, so the stops fall in mid-chunk before a look-ahead block, right after one that
       ends a chunk, and before one that starts a chunk. Both gates must close within 4,000
       cycles, nothing may pass while they are closed (300 cycles), and the symbols after the
       continue must equal those of the same burst without stops, bit for bit. At least three
       stops are required, one of them closing behind a look-ahead block that ends a chunk.
   * - ``resume_stop``, ``resume_stop_back2``, ``resume_stop_pitch1_long``
     - A burst with a one-symbol pilot block after every data symbol (``throughput_pitch1``,
       and ``noise_balance`` for the last test) is read in one chunk, then read again with both
       stop gates stopped at element granularity 0, 2 or 1 symbols before the closing block of
       the period before the last and continued 200 cycles later. Tracking must take the
       look-ahead block of the last period in the cycle after that closing block at least
       once, and the second run must match the first bit for bit.
   * - ``throughput``, ``throughput_pitch32``, ``throughput_pitch1``,
       ``latency``, ``eight_ends``, ``eight_worst``
     - The figures in the performance table.
   * - ``cuts_sample_fill``, ``latency_sample_fill``, ``abort_sample_fill``
     - The pool model counts its fill in single samples, as the pool does at the end of a slow
       burst, and every read returns only the samples stored when it arrives, zeros above. The
       symbols must still match the model bit for bit, and at least one read must find an open
       word (84, 1 and 1 reads). ``abort_sample_fill`` adds a fourth burst, whose last needed
       sample opens its word, because the exact need of the other bursts ends on a closed word.
   * - ``latency_exact_need``
     - ``latency_sample_fill``, with the last chunk of the burst required to be dispatched at a
       fill of exactly one sample past the last sample that the model's last symbol uses (its
       ``exact_need`` field from ``make_bursts.py``), which lies below the fixed bound.
   * - ``first_chunk_two_periods``, ``first_chunk_one_period``
     - A burst of two periods and one of one period (timing 0.25 and 0, the last symbol centre
       on a sample) are filled sample by sample. The last chunk must be dispatched at exactly the
       model's exact need, and the bursts must take two chunks and one.

Every test also checks reads against the fill and against released words,
``burst_last`` and ``chunk_last`` placement on both streams, monotonic releases and the
assertions in the RTL (among them the dispatch rule: a chunk goes only to a
burst that owns a buffer, is not aborted and has no chunk in flight). The
testbench expects a look-ahead block where the stream conventions place one, and
checks its symbols bit for bit against the model's symbols of that block. Each
``chunk_last`` after tracking must fall on the last symbol that the datapath sent before the
matching chunk end.

Limitations
-----------

* 8PSK bursts get the pilot-aided phase and the segment refinement, but not the
  decision-directed loop.
* The 16APSK decisions take the angle only, so noise on the inner ring is judged
  against 15-degree rather than 45-degree margins.
* The segment refinement removes a constant phase error over each segment, not
  an error in the slope. Near 0 dB (QPSK) wrong decisions pull the correction
  toward the pilot estimate, so it gains little there.
* A period waits for the samples of the next period's closing block, so the last
  two periods of a burst are read after its last samples arrive. Reading the last
  block first keeps the tail within 37 cycles of the figure before the smoother at
  2.34 Mbaud, but a burst's last chunk still holds the datapath and the readout for
  both periods, so eight bursts that end together leave tracking about 640 cycles
  apart (see Performance). The last of eight such bursts at 2.34 Mbaud leaves
  tracking 6,892 cycles after its last symbol, before the demapper and rate recovery.
  Rotating both periods after the last block takes at least 542 readout cycles a burst,
  so no read order releases eight such jobs much closer together. The time plan's
  latency bound (Decode capacity in :doc:`timeplan`) counts on this release sequence,
  one job every 669 cycles at most in a run of at most eight, and the datapath must keep
  it for every accepted plan.
* The phase smoother assumes that the residual phase stays within a straight line
  over the burst. It has no fading memory, so a residual frequency drift within a
  burst is averaged over the whole burst.
* The segment refinement removes only a fraction of a period's common phase error
  at low Es/N0 (17% for 16APSK at 11.3 dB, see Verification).
* A refined segment of ``D`` data symbols loses ``1/(2D)`` of its noise power to the
  correction, so the Es/N0 of a burst whose periods hold 16 data symbols reads up to
  0.14 dB high. The last period of a burst is refined only if it holds 16 data symbols or
  more, whatever the pitch.
* The first timing step reaches the datapath *d* periods after the UW (two for periods of 30
  symbols or more), so the first pilot period keeps the coarse timing error (0.025 sample rms at 11.4 dB for the 16APSK rate-3/4
  format of ``make loss``, see Verification).
* Segment counters are 9 bits wide and ``pilot_blocks`` is 8 bits wide, so a
  burst may have at most 255 pilot blocks.
* The line update takes four cycles a block, because each block needs two dependent two-stage
  multiplies. At pitch 1 with pilot blocks of one symbol this is exactly the input's rate, and
  ``throughput_full_pitch1_pilot1`` passes with 0.503 symbols a busy cycle only because the
  queues absorb the datapath's catch-up. A burst of that layout with a longer catch-up than in
  this test was not measured (see Performance).
* At periods shorter than 30 symbols the timing loop waits longer than two periods for each
  step, up to 15 periods of two symbols at pitch 1. Its steps still come about 30 symbols after
  the measurement, as they do at long periods.
* The datapath waits for the samples up to 11 past the last symbol of a
  segment, although the last of them is needed only when the timing offset
  has reached +1 sample. This adds up to one sample (128 cycles at the slowest
  rate) to the latency.
