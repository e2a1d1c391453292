Preamble detector and coarse estimator
======================================

The preamble detector (``pbd_detect``) finds the unique word (UW) of a burst in its search
window, and the coarse estimator (``pbd_coarse``) measures the burst's timing phase, carrier
frequency, carrier phase and amplitude from that UW. Together they turn a complete window into
the datapath's initial state (``burst_init_t``) and the report's acquisition metrics
(``coarse_metrics_t``). Bursts whose UW is not found end here with status no-detect.

The files are listed in ``rtl/detect/detect.f``. Internal types and sizes are in
``pbd_detect_pkg``. Both units read the pool through their own copy of ``pbd_detect_reader``,
which keeps at most ``READ_OUTSTANDING`` (8) word requests in flight. A word is requested only
when a place for its response is free in the reader's queue, so every response is taken in the
cycle it arrives, whatever the pool's latency.

Detection
---------

When ``i_window_valid`` names a context, the detector looks up the burst's carrier, UW entry,
tag and descriptor index (stored from ``i_burst`` at acceptance) and reads the window. It
streams two samples a cycle through a filter with taps 1, 2, 1, which spans one symbol at two
samples per symbol, and correlates the result against the UW at every lag *l* from -64 to +64
at once. Lag *l* places the first UW symbol at burst sample ``S0 + l`` (``S0 = 76``).

The correlation works on coherent segments of 8 UW symbols. For lag *l* and segment *k*,

``S(l, k) = sum over n in segment k of conj(c_n) * f(S0 + l + 2n)``

where ``f`` is the filtered sample and ``c_n`` the UW symbol. Because the UW is QPSK, the
product is a quarter turn and a sign, so each of the 129 lag accumulators needs one complex
adder. The accumulators are built in banks of 9 lags (``pbd_detect_lag_bank``), and each bank
registers its own copy of the step controls, because one register could not drive the
accumulators of all 129 lags within a cycle. Each segment sum is cut to 14 bits and multiplied
by the conjugate of the previous segment of the same lag, and the products are summed.

``D(l) = sum over k >= 1 of S(l, k) * conj(S(l, k - 1))``

Eight symbols at 2.5% of the symbol rate turn the carrier by 72 degrees, which costs about
0.6 dB of segment energy, and the differential product removes the rest of the frequency
offset. Seventeen complex multipliers are shared by the 129 lags. Each finished segment is
handed to a bank that rotates one group of 17 lags a cycle through them, so all lags are done
before the next segment ends. Only whole segments are used, so a UW of ``uw_length`` symbols
contributes its first ``8 * floor(uw_length / 8)`` symbols, ``K`` segments in all. A setting
under 16 or over 128 symbols is treated as 16 or 128, so that the search always ends.

Level normalization
~~~~~~~~~~~~~~~~~~~

The same window also gives the energy of every segment. Each filtered sample's power
``p = (f_I^2 + f_Q^2) >> 8`` is summed over the segment, ``e(l, k)``, and the pair energy of a lag
is

``P(l) = sum over k >= 1 of (e(l, k) >> 2) * (e(l, k - 1) >> 2)``

so that each differential term ``S(l, k) * conj(S(l, k - 1))`` is set against the energies of
the two segments it multiplies. The normalized statistic is

``lambda(l) = 4 * |D(l)|^2 / P(l)``

which is ``K - 1`` times the squared correlation coefficient of the UW with the window. It does
not depend on the signal level. On noise alone it has nearly the same distribution for every UW
length, and a burst's value grows with the UW length. A neighbour's strong data in a few
segments raise ``P`` with the square of their energy and leave ``lambda`` at the level of noise,
so such a tail or head neither looks like a UW nor takes the peak from the burst. The detector
is specified for a neighbour of the same carrier up to 10 dB stronger than the burst searched,
or up to 10 dB above the acquisition operating point next to an empty slot. Stronger neighbours
are handled in the same way, and the residual rates are given below.

The filter output is registered before it is squared, and the squares go through the same
two-stage multipliers as the products. The filtered samples are delayed by four cycles, so that
they reach the window together with their powers.

Peak and decision
~~~~~~~~~~~~~~~~~

The peak is the lag with the largest ``lambda`` (the lower lag wins a tie). For the search,
``lambda`` is taken in the log domain, as twice the log of the magnitude ``max(|Re D|, |Im D|)
+ 3/8 min(|Re D|, |Im D|)`` less the log of ``P``, where each log is the leading-one position and
the eight bits below it. This needs no multiplier or divider per lag, and the log and magnitude
approximations together stay within about 1 dB of the exact ratio, which only matters when two
lags are that close.

At the peak lag the detector reads ``D`` and ``P`` back from the correlator's banks and forms
``lambda`` exactly. ``P`` is shifted by an even amount to 31 or 32 bits and ``D`` by half that
amount, and the test is ``4 * |D|^2 > T * (P >> 8)``, with both sides from two-stage
multipliers. The threshold ``T`` depends on whether the carrier has a noise estimate:

* A carrier without an estimate is detected when ``lambda > FIRST_THRESHOLD`` (0.30). This is
  the test of a carrier's first windows after reset.
* A carrier with an estimate is detected when ``256 * |D| > DETECT_THRESHOLD * noise`` and
  ``lambda > GUARD_THRESHOLD`` (0.25), where ``|D|`` is the magnitude above at the peak lag.

The detector keeps one running noise estimate per carrier, the mean magnitude over the 129 lags
(the sum is divided by 128) of windows without a detection:

* The first window without a detection sets the estimate to its mean.
* After that, each window without a detection moves it: ``noise += (mean - noise) >>>
  NOISE_SHIFT``. A window with a detection never sets or moves it, because a burst raises the
  mean magnitude, by about 1.65 times at -3 dB.

The estimate makes the test about 1.5 dB more sensitive than ``lambda`` alone at -3 dB, because
``P`` holds the burst's own energy while the estimate holds noise only. The guard keeps the
level independence, because a strong neighbour that passes the magnitude test still fails it.

A detected burst leaves on ``o_result`` with ``lag = peak lag``, ``metric = lambda`` in Q8.8
(saturated at 0xFFFF, computed with the reciprocal table) and ``noise`` (the carrier's estimate,
or the window's mean while it has none, saturated to 16 bits). A burst that is not detected
gets an outcome with status ``STATUS_NO_DETECT`` on ``o_outcome`` and a ``release_all`` of its
pages on ``o_release``. Both are presented together, and the next window is taken when every
output has been accepted.

Choice of the detector form
---------------------------

The form and its constants were chosen from the study in ``dv/unit/detect/detect_study.py``
(QPSK UW of 128 symbols, Es/N0 of -3 dB, root-raised cosine pulses with roll-off 0.25 at two
samples per symbol, timing uniform over the window, frequency uniform within 2.5% of the symbol
rate). Every form uses the filtered 8-symbol segments. A burst counts as missed when its peak is
under the threshold or more than one sample away from the true start.

Each row gives the rates at the lowest threshold of the study's grid with no false detection
among 1,000 empty slots. The tail scenarios are empty slots whose window holds the 16APSK data of
a previous burst at 7 dB or 20 dB (10 or 23 dB above the operating point) ending between 4
symbols after and 32 symbols before the nominal start. The neighbour scenario is a burst at
-3 dB between the tail and the head of bursts at 7 dB.

.. list-table:: Rates at -3 dB, UW of 128 symbols, 1,000 slots per scenario (``detect_study.py``)
   :header-rows: 1

   * - Form
     - Threshold
     - Burst miss
     - Tail 7 dB false
     - Tail 20 dB false
     - Neighbours miss
   * - Magnitude against a settled noise estimate
     - 5.4
     - 0
     - 0.278
     - 0.773
     - 0.013
   * - Magnitude against the window's own mean
     - 5.7
     - 0.004
     - 0.060
     - 0.737
     - 0.126
   * - ``|D|^2`` against the span energy squared
     - 1.10
     - 0
     - 0.017
     - 0.261
     - 0
   * - ``lambda``, ``|D|^2`` against the pair energy
     - 0.29
     - 0
     - 0.005
     - 0.009
     - 0
   * - As built, a carrier's first window (``lambda`` over 0.30)
     - 0.30
     - 0
     - 0.004
     - 0.008
     - 0.001
   * - As built, with a settled estimate (magnitude over 6.5 and ``lambda`` over 0.25)
     - 6.5, 0.25
     - 0
     - 0.008
     - 0.016
     - 0

No empty slot without a neighbour was detected in either as-built row.

The magnitude against a settled noise estimate is the most sensitive form, but a carrier has no
estimate until it has seen an empty slot, and a strong tail passes it. The window's own mean
misses about 1.7% of bursts. Normalizing by the span energy squared keeps most of the
sensitivity but lets a strong tail through, because the tail's energy in one or two segments
counts against the whole span. The pair energy rejects the tail and costs about 1.5 dB at -3 dB.
The design therefore uses the pair-energy statistic alone for a carrier's first windows and as
the guard, and the estimate for sensitivity once a carrier has one. ``FIRST_THRESHOLD`` (0.30)
balances misses and false detections of first windows, which are at most one per carrier after
reset. ``GUARD_THRESHOLD`` (0.25) is set low so that it costs almost no bursts at -3 dB, which
the acquisition target needs. It lets through some empty slots next to a strong neighbour, at
the rate given under Limitations. A guard of 0.30 would halve that rate and miss about 0.1%
more bursts, about two in the 2,000 of the acquisition test.

The acquisition test uses a UW of 128 symbols. Shorter UWs need a higher Es/N0.

Settings
--------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value used in the tests
     - Notes
   * - ``DETECT_THRESHOLD``
     - 0x0680 (6.5)
     - Magnitude over the carrier's estimate, unsigned Q8.8. Lower values raise false
       detections quickly. At 4.5 about 0.6% of empty slots are taken for bursts.
   * - ``NOISE_SHIFT``
     - 2
     - The estimate moves by a quarter of the difference per window without a detection.
   * - ``FIRST_THRESHOLD``, ``GUARD_THRESHOLD``
     - 0.30, 0.25
     - Constants in ``pbd_detect_pkg``, unsigned Q8.8 on ``lambda``.

Coarse estimation
-----------------

The estimator takes a detection and reads the UW again, from 9 or 10 samples before the first
symbol (the start is rounded down to an even sample). Its front half filters the samples with
the matched filter (``i_mf_taps``, 17 symmetric taps, two outputs a cycle, output ``(sum tap *
x) >>> 15`` as in the datapath) and forms, for each 8-symbol segment, the UW-stripped sums at
the sample before the nominal symbol, on it and after it (``Z-``, ``Z0`` and ``Z+``). Then it
runs these steps:

#. Timing. ``A`` is the sum over segments of the approximate magnitude of each of the three
   sums. The raw offset is ``r = (A+ - A-) / (2 * (2*A0 - A+ - A-))`` samples, clipped to
   -1..+1 and kept in 1/256 sample (rounded down). The division uses the reciprocal table.
   A parabola through three points of the matched pulse pulls the estimate toward the nearest
   sample, by up to 7/256 sample at a quarter sample. The offset is therefore
   ``d = r + sign(r) * B[|r|]`` for ``|r|`` up to 128/256, and ``d = r`` beyond, where ``B`` is
   the bias table described below.
#. Interpolation. Each segment is interpolated at ``d`` with quadratic weights ``d(d-1)/2``,
   ``1 - d^2`` and ``d(d+1)/2``.
#. Frequency. ``R1`` is the sum of the products of each interpolated segment with the conjugate
   of the previous one, and ``RL`` the same with the segment ``L = K/2`` back (``K`` segments).
   The angle of ``R1`` gives a coarse estimate without ambiguity up to 6.25% of the symbol rate.
   ``RL`` is rotated back by ``L`` times that angle, and its remaining angle refines it, so
   ``theta = L * angle(R1) + angle(RL * exp(-j L angle(R1)))`` and the frequency is ``theta /
   (2 pi 8 L)`` cycles per symbol. Each product is shifted right by ``max(0, 2 * lead - 24)``
   bits before it is summed, where ``lead`` is the leading one of the largest of the three
   amplitudes ``A``. This keeps both sums under 2^31 at full scale and drops no bit at the
   levels of the acquisition operating point.
#. Phase and amplitude. Each segment is rotated back by the estimated frequency and the results
   are summed. The angle of the sum, less pi/4 (the quarter-turn correlation adds it), is the
   carrier phase at the centre of the first segment, which is moved back to ``start_sample``.
   The magnitude divided by the number of symbols is the matched filter output ``A`` of a
   unit-energy symbol, and ``gain = 2^20 / A``.

The back half (``pbd_coarse_back``) holds the frequency, phase and gain steps, so that it works
on one burst while the front half streams the next. One pipelined CORDIC of 18 stages does all
angle and rotation work. Vectors are normalised to 26 bits before it so that small signals keep
their angle precision.

.. list-table:: Outputs of the coarse estimator
   :header-rows: 1

   * - Field
     - Value
   * - ``start_sample``
     - ``S0 + lag + floor(d)``
   * - ``timing_fraction``
     - ``d - floor(d)`` in 1/256 sample
   * - ``frequency``
     - Cycles per sample times 2^24 (half the per-symbol value)
   * - ``phase``
     - Carrier phase at ``start_sample``, 2 pi / 65536 units
   * - ``gain``
     - Unsigned Q8.8, saturated at 0xFFFF
   * - ``uw_metric``
     - The detector's ``metric``
   * - ``frequency_offset`` (metrics)
     - Cycles per symbol times 2^24
   * - ``timing_offset`` (metrics)
     - ``256 * lag + d`` in 1/256 sample, detected minus nominal start

The gain and phase assume that the datapath's interpolator reproduces the matched filter
output at the optimum instant. The quadratic interpolation used here loses amplitude between
samples, so the gain is high by 2.6% on average in the model and by up to about 8% when the
symbol instant falls half way between samples.

Timing bias table
~~~~~~~~~~~~~~~~~

``B`` is the constant function ``timing_bias`` in ``pbd_coarse_bias_pkg``, 129 entries of 3
bits indexed by ``|r|`` in 1/256 sample. The package is generated by
``rtl/detect/pbd_coarse_bias.py``, which passes the root-raised cosine pulse with roll-off
0.25 through the 17 taps that the tests load, fits the parabola at 4,001 pulse positions and
inverts the result. Edit the script and run it again (``python3 rtl/detect/pbd_coarse_bias.py``)
rather than the package. The table holds for those taps only. Other taps keep part of their
own bias. The estimator model (``coarse_model.py``) reads the same package, so the RTL and the
model always apply the same table.

The bias table was chosen with ``dv/unit/symdp/timing_study.py``. It draws bursts of the two
``make loss`` formats and of the acquisition run (frequency within ±2% of the symbol rate, or
±2.5% for the acquisition run), takes the estimator model's timing and frequency on the UW
with the lag at the sample nearest to the start, and runs the datapath model with its Gardner
loop (gain 16). It reports the timing error of every pilot period. Two ways of giving the first data period a
better timing were compared with the plain estimate:

* the bias table above, and
* the Gardner step of the UW applied from the first data period instead of the second, which
  stands for re-reading the first period from the pool once that step is known.

.. list-table:: Timing error in samples rms (``python3 timing_study.py --points NAME`` in ``dv/unit/symdp``, 400 bursts, or ``--bursts 160`` for QPSK)
   :header-rows: 1
   :widths: 32 17 17 17 17

   * - Format, Es/N0, data period
     - Plain estimate
     - UW step from the first period
     - Bias table
     - Bias table and UW step
   * - QPSK rate 1/2, 2.6 dB, first
     - 0.065
     - 0.063
     - 0.058
     - 0.057
   * - QPSK rate 1/2, 2.6 dB, fifth
     - 0.051
     - 0.051
     - 0.047
     - 0.047
   * - 16APSK rate 3/4, 11.4 dB, first
     - 0.035
     - 0.033
     - 0.025
     - 0.024
   * - 16APSK rate 3/4, 11.4 dB, second
     - 0.033
     - 0.033
     - 0.024
     - 0.024
   * - Acquisition run, -3 dB, first
     - 0.147
     - 0.144
     - 0.144
     - 0.141

The bias table removes a deterministic error that depends on the timing fraction, so it helps
most at high Es/N0. The UW's Gardner step carries little that the UW estimate does not, and
with the reset gain of 16 a single step moves the timing by a small part of the error, so
applying it to the first period gains under 0.003 sample. The estimator therefore uses the
bias table, and the datapath keeps its fixed two-period step delay.

Ports
-----

.. list-table:: ``pbd_detect``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_burst_valid``, ``i_burst``
     - in
     - Context broadcast at acceptance. Carrier, UW entry, tag and descriptor index are kept.
   * - ``i_uw_length``, ``i_uw_symbols``, ``i_threshold``, ``i_noise_shift``
     - in
     - Register settings, read when a window is taken.
   * - ``i_window_valid``, ``o_window_ready``, ``i_window``
     - in, out, in
     - Context whose search window and UW are in the pool (the window notice described under
       Notices in :doc:`ingest`). Ready only while idle. The estimator reads burst samples up to
       ``147 + 2U`` (words up to ``36 + U / 2``) for ``U`` used UW symbols without checking the
       fill level, and the notice covers them with at least two words to spare.
   * - ``o_read_valid``, ``i_read_ready``, ``o_read``
     - out, in, out
     - Word requests ``{ctx, word}``, words 2 to ``2 + ceil((134 + 2U) / 4) - 1`` for ``U``
       used UW symbols.
   * - ``i_data_valid``, ``i_data``
     - in
     - Responses in request order, always taken.
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - out, in, out
     - Detected burst (``detect_t``) to the estimator.
   * - ``o_release_valid``, ``i_release_ready``, ``o_release``
     - out, in, out
     - ``release_all`` of a missed burst's pages.
   * - ``o_outcome_valid``, ``i_outcome_ready``, ``o_outcome``
     - out, in, out
     - No-detect outcome of a missed burst.
   * - ``o_idle``
     - out
     - No burst in progress.

.. list-table:: ``pbd_coarse``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``i_burst_valid``, ``i_burst``
     - in
     - Context broadcast. The UW entry is kept.
   * - ``i_uw_length``, ``i_uw_symbols``, ``i_mf_taps``
     - in
     - Register settings.
   * - ``i_result_valid``, ``o_result_ready``, ``i_result``
     - in, out, in
     - Detected burst. Ready while the front half is idle.
   * - ``o_read_valid``, ``i_read_ready``, ``o_read``, ``i_data_valid``, ``i_data``
     - out, in, out, in, in
     - Pool reads of the UW, as for the detector.
   * - ``o_init_valid``, ``i_init_ready``, ``o_init``
     - out, in, out
     - Initial state of the burst for the datapath.
   * - ``o_metrics_valid``, ``i_metrics_ready``, ``o_metrics``
     - out, in, out
     - Acquisition metrics for the report. Presented with ``o_init``, and the back half waits
       until both are accepted.
   * - ``o_idle``
     - out
     - No burst in either half.

Every valid output is registered, holds its payload until accepted and is low from the second
cycle of a reset. A ready output follows the idle state, so it can be high in reset. Every sender
is reset in the same cycles, so a transfer at a reset edge is dropped on both sides. A reset in
the middle of a burst drops it without an outcome, as the rest of the instance is reset with it.

Throughput
----------

The minimum burst of 128 symbols allows one burst per 256 cycles on average over all carriers,
and a burst with a UW of ``U`` symbols is at least ``U + 2`` symbols long, which allows
``2U + 4`` cycles. The detector reads ``67 + U`` sample pairs at one pair a cycle and then needs
about 50 cycles for the last products, the log metric, the peak search and the decision. The
estimator's front half reads ``9 + U`` pairs and then spends about 40 cycles on timing and interpolation, while its
back half takes about 140 cycles and overlaps the next burst.

.. list-table:: Measured cycles per burst (no stalls, pool latency 2 to 3 cycles)
   :header-rows: 1

   * - Unit
     - UW of 128 symbols
     - Budget at the minimum burst
   * - Detector, window to next window
     - 248
     - 256 (260 with a 128-symbol UW)
   * - Estimator, detection to next detection
     - 201
     - 256

With 30% of cycles stalled on every handshake and pool latency up to 12 cycles, the detector's
mean over mixed UW lengths rose from 214 to 240 cycles and its worst burst took 285.

Implementation
--------------

Every multiply goes through ``pbd_detect_mult``, which multiplies by the two halves of its
second operand in one register stage and adds the shifted halves in the next, so no stage
holds a full multiply. The estimator's span products and its frequency multiply use
``pbd_coarse_mult``, which multiplies each half of its first operand with a ``pbd_detect_mult``
and adds the two products in a third stage, so that the first stage's carry chain is short.
Each CORDIC add is split into a lower half and an upper half formed for both carries, and the
CORDIC input is registered so that the operand select and the fold fall in separate cycles.
Register settings that feed arithmetic (``i_mf_taps``, ``i_threshold``,
``i_noise_shift``) are registered on entry. The reciprocal table has 128 entries of 17 bits, so
it stays under the size at which synthesis needs a RAM macro, and it overstates a reciprocal by
at most 0.8%. Large register banks are packed arrays for the same reason.

.. list-table:: Synthesis on ASAP7 before placement (slow corner, data pins only)
   :header-rows: 1

   * - Module
     - Cells
     - Area
     - Worst setup slack at 600 MHz
   * - ``pbd_detect``
     - 551,205
     - 73,222 um^2
     - +216 ps (segment bank into the product multipliers)
   * - ``pbd_coarse``
     - 166,945
     - 22,100 um^2
     - +210 ps (segment amplitudes in the front half), back half above +234 ps

The detector's row comes from ``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh MODULE
rtl/top/top.f``. The estimator's row comes from ``NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000
scripts/synth.sh pbd_coarse rtl/top/top.f`` at commit 5d9c537.
Most of the detector's area is the 129 lag accumulators and energy accumulators, the segment
banks and the 89 multipliers of the correlator. Layout has not been run.

Reduced size for layout
~~~~~~~~~~~~~~~~~~~~~~~

``pbd_detect`` has four size parameters, whose defaults are the full size that ``pbd_top``
uses: ``LAGS`` (lags searched, 129), ``CARRIERS`` (noise estimates, 8), ``CONTEXTS`` (context
entries, 32) and ``OUTSTANDING`` (reader queue entries, 8). ``LAGS`` must be ``2^k + 1``, so that
the edge lag stays even and the mean magnitude is divided by a power of two. ``CARRIERS`` and
``CONTEXTS`` must be powers of two from 2 and ``OUTSTANDING`` at least 2, and no count may exceed
its full size. Elaboration stops with an error on any other value. A smaller search is
centred on the same nominal start and keeps the eight groups of the segment banks, every
register stage and the decision pipeline. With ``LAGS`` of 9 it keeps one lag bank of 9
accumulators, as wide as every bank of the full size, and two lanes of five product multipliers.
With ``NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000 UNIT_PARAMS="LAGS 9 CARRIERS 2 CONTEXTS 4
OUTSTANDING 4" scripts/synth.sh pbd_detect rtl/top/top.f`` (commit 48b2dc6) the unit has 81,316
cells, 55,919 of them in the correlator, and meets 600 MHz before placement with +239.2 ps. Its
worst correlator path runs from the segment bank into a product multiplier (+242.3 ps), as at
the full size. Most of the remaining cells are the 19 multipliers that a search of any size
needs, so the reduced unit is still larger than a layout that fits in 24 GB, and it has not been
laid out. ``pbd_coarse`` has no size parameters, because most of its cells are in arithmetic
that a burst of any size needs, the CORDIC and the thirteen multipliers of the back half above
all.

Verification
------------

Both testbenches play bursts written by their own NumPy scripts (``prepare``), with a pool model
that answers in order with random latency and random ``i_read_ready``, and random back-pressure
on every output. The detector's expected values come from a bit-true model of the algorithm
above (``detect_model.py``) and from the impairments themselves. The estimator's come from a
floating-point model (``coarse_model.py``) and from the impairments.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Checks
     - Result
   * - ``detect: basic``
     - 56 slots, UW lengths 32 to 128, 4 to 9 dB: every verdict, lag, metric and noise equal to
       the model, lag within one sample of the true start
     - pass, no miss, no false detection
   * - ``detect: edge_lags``
     - UW starts at -64, +64, -63.7 and +63.6 samples
     - pass
   * - ``detect: backpressure``
     - as basic, 30% stalls, pool latency up to 12
     - pass
   * - ``detect: reset_mid_burst``
     - reset 120 cycles into a burst, then the whole run
     - pass
   * - ``detect: acquisition``
     - 2,000 bursts and 2,000 empty slots at -3 dB on eight carriers, UW of 128 symbols,
       frequency within 2.5%, timing over the window. The first slot of every carrier is a
       burst. At most 2 misses and 2 false detections
     - pass, 2 misses and 0 false detections. One miss is carrier 5's first burst (``lambda``
       of 0.29 against 0.30), the other a burst at -63 samples that fails the estimate's test
   * - ``detect: strong_then_weak``
     - 24 slots on carriers 2, 4 and 7, UW of 64 symbols. 16APSK bursts at 20 dB are followed by
       QPSK bursts at 12 and 6 dB on the same carrier, and by empty slots. The first window of
       carrier 7 after reset holds a strong burst, and its next burst is at 12 dB with -1.1
       samples and 0.012 cycles per symbol. Every burst must be detected and no empty slot, and
       every verdict must match the model
     - pass, no miss, no false detection
   * - ``detect: strong_tail``
     - 8 slots on one carrier, UW of 64 symbols. After three empty slots, the data of a 16APSK
       burst at 20 dB end 30, 20, 10 or 4 symbols before the nominal start of an empty slot or of
       a QPSK burst at 12 dB. Every burst must be detected and no empty slot
     - pass, no miss, no false detection
   * - ``detect: strong_neighbour``
     - 32 slots on one carrier, UW of 128 symbols. 24 QPSK bursts at 3 dB of 132 symbols, half of
       them early in the window, each between the tail of a 13 dB burst ending 2 to 12 symbols
       before it and the head of a 13 dB burst starting 2 to 12 symbols after it. 8 empty slots
       with a 7 dB tail and a 7 dB head at the window's far edge. Every burst must be found
       within one sample of its start and no empty slot detected
     - pass, no miss, no false detection
   * - ``detect: ties``
     - a silent window (never detected) and two constant windows with equal metrics on every
       lag, searched with a UW of one repeated symbol. Both constant windows are detected on
       their carrier's first window, and the lowest lag wins in each
     - pass
   * - ``coarse: basic``
     - 40 bursts at 3 to 15 dB, a quarter of them with the lag one sample off: timing within
       0.02 sample, frequency within 5e-5 cycles per symbol, phase within 2 degrees and gain
       within 2% of the model
     - pass
   * - ``coarse: truth_and_edges``
     - 24 bursts at 25 dB, starts at -64, +64 and anywhere: within 0.1 sample, 5e-4 cycles per
       symbol, 5 degrees and 8% of the impairments
     - pass
   * - ``coarse: backpressure``, ``coarse: reset_mid_burst``
     - as basic with stalls, or a reset 90 cycles into a burst
     - pass
   * - ``coarse: low_snr_frequency``
     - 300 bursts at -3 dB, UW of 128 symbols: frequency error rms at most 1.5 times the
       Cramer-Rao bound (5.7e-4 cycles per symbol)
     - pass, 4.9e-4 against a bound of 3.8e-4
   * - ``coarse: short_uw_frequency``
     - 200 bursts at 3 dB, UW of 32 symbols: frequency error rms at most 1.5 times the bound
       (2.3e-3 cycles per symbol)
     - pass, 1.8e-3 against a bound of 1.5e-3
   * - ``coarse: timing_truth``
     - 128 bursts at 25 dB, UW of 128 symbols, starts anywhere: timing error against the
       impairments at most 0.02 sample rms, and every field against the model as in basic
     - pass, 0.0105 sample (0.0256 without the bias table)
   * - ``coarse: edge_frequency``
     - 200 bursts at -3 dB, UW of 128 symbols, frequency between 2% and 2.5% of the symbol rate
       either way, starts over the whole window: as low_snr_frequency
     - pass, 4.8e-4
   * - ``coarse: low_level_frequency``
     - 200 bursts at -3 dB, UW of 128 symbols, frequency within 2.5%, noise of 40 LSB rms as at
       the top level: as low_snr_frequency, with the model held to 1e-4 cycles per symbol and 4
       degrees, because the integer segment sums keep fewer bits at this level
     - pass, 5.2e-4. Without the level-dependent product shift, 197 of the 200 bursts were
       off the model, most by about 1/64 cycle per symbol

The largest differences from the estimator model were 5/256 sample in timing, 2.0 degrees in
phase and 1.7% in gain, all in ``low_level_frequency``, and 2/256 sample, 0.3 degrees and 0.9%
in the other tests. At 25 dB the frequency error was 2.7e-5 cycles per symbol rms. The reader
asserts that no response arrives without room in its queue and that requests in flight plus
queued words never exceed ``READ_OUTSTANDING``. Every output carries a stability assertion, and
the estimator asserts that its product shift holds while the segments stream.

Limitations
-----------

* A carrier has no noise estimate until one of its windows holds no detection. Until then its
  windows take the normalized test alone, which misses about 0.1% of bursts at -3 dB. A
  carrier with a burst in every slot after reset stays in this state.
* A missed burst moves the estimate like an empty slot does, and raises it slightly. So does a
  strong neighbour in an empty slot's window, because the mean magnitude includes the lags that
  hold it. The following windows of that carrier are then less sensitive until the estimate
  settles again.
* The guard passes 0.8% of empty slots whose window holds the tail of a neighbour 10 dB above
  the acquisition operating point (1.6% at 23 dB), and the magnitude test passes such a tail,
  so those slots are taken for bursts. The level independence is therefore complete for the
  peak but not for empty slots next to a strong neighbour.
* The quadratic interpolation between matched filter outputs leaves the gain high, as given
  under Coarse estimation (``timing_truth`` found 8.5% in one burst at 25 dB).
* The timing fit assumes that the detector's lag is the sample nearest to the UW start. When
  the lag is the other neighbour of the start (about 10% of bursts at -3 dB in the detector
  model, none beyond), the three points lie off the peak and the fit is pulled toward the lag,
  by about 0.15 sample at 20 dB. A start more than a sample from the lag gives a raw offset of
  0, because the parabola then opens upward.
* The gain is Q8.8 and saturates at 0xFFFF, so a burst whose unit-energy symbol leaves the
  matched filter below 16 LSB gets too low a gain. With the unit tests' taps (centre tap
  16384) about 15% of bursts at -3 dB and a noise level of 40 LSB saturate in the model. The
  register reset taps give 1.5 times that output.
* The bias table is computed for the root-raised cosine taps with roll-off 0.25 that the tests
  and the register reset values use.
* Only whole 8-symbol segments of the UW are used.
