Known issues
============

This list holds every failing test, missed target, feature not yet built and weakness found so
far, one line and a reason each. A test marked ``xfail`` in a ``tests`` file runs in every
``make test`` and is reported as a known failure, and it must be removed from this list when
it passes.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Reason
   * - ``dv/unit/symdp`` ``throughput_full_pitch1``, ``throughput_full_pitch4``
     - With samples at the full input rate, the datapath issues 0.103 symbols a busy cycle at
       pilot pitch 1 and 0.199 at pitch 4, against the input's 0.5, so such bursts fall behind
       the input. Every pilot block costs about 30 cycles in tracking (the smoother gains take 29
       cycles and the phase estimator takes one block at a time), and every segment start waits
       for the timing step of segment ``g - 2``. Pitch 16 (0.537) and pitch 24 (0.649) keep up.
   * - ``dv/unit/demap`` ``esn0_combined_accuracy_8psk_5db``
     - The combined Es/N0 estimate of 8PSK bursts that do not converge has a 95th percentile of
       the absolute error of 0.61 dB at 5 dB over 96 bursts (0.50 dB over 500 bursts in
       ``esn0_study.py``), against the target of 0.5 dB. The Cramér-Rao bound of the burst's
       1,000 data and 128 UW and pilot symbols allows 0.48 dB there, so an estimator would
       have to come within 0.02 dB of the bound. See the Es/N0 target below.

   * - ``dv/unit/demap`` ``residual_accuracy_16apsk``
     - Converged 16APSK bursts with a slow residual phase error of 3 degrees rms and gain error of
       2 % rms read low from 7 dB (mean -0.10 to -0.44 dB), and the 95th percentile misses at
       11, 13, 14 and 15 dB (0.53 to 0.72 dB), in the RTL over 40 bursts a point. The
       decoder-aided estimate of 16APSK is still formed over the whole burst. A ring-by-ring
       refit halves this bias in ``coherence_study.py`` but needs a division by the ring energy
       and was not built, and the part of the bias that comes from decisions turned wrong by the
       phase error is not removed by any refit over decided points.
   * - ``dv/unit/demap`` ``residual_combined_accuracy_*`` (three tests)
     - Bursts that do not converge, with the same residual errors, read low at high Es/N0,
       because the combined estimate keeps its whole-burst sums. The RTL, which matches the
       model exactly, gives mean errors down to -0.41 dB (QPSK and 8PSK) and -0.35 dB (16APSK)
       at 15 dB, and the 95th percentile misses at QPSK 3, 13 and 15 dB (0.52 to 0.63 dB), 8PSK
       6 and 13 to 15 dB (0.52 to 0.63 dB) and 16APSK 9 and 13 to 15 dB (0.53 to 0.62 dB), over
       48 bursts a point. The misses at QPSK 3 dB, 8PSK 6 dB and 16APSK 9 dB lie at the edge
       that the Cramér-Rao bound leaves and come from spread rather than from the residual
       errors. In ``coherence_study.py`` a refit of the blind part removes this bias for
       QPSK and 8PSK (15 dB: -0.00 against -0.41 dB) but adds spread at the low points, where
       the combined estimate already lies at the Cramér-Rao bound, so it would have to be
       switched on by the Es/N0 as the decoder-aided refit is.
   * - ``dv/top`` ``pitch_throughput_short_255``
     - The verdict of the third pitch-1 burst of carrier 3 (tag 0x3432, 255 data symbols) comes
       15,752 cycles after its last symbol, against the limit of 15,000. Pitch-1 periods fall
       below the input's symbol rate in tracking (datapath row under Weaknesses). Every Es/N0
       report of the run before it lies within 11.59 to 12.09 dB at 12 dB.
   * - ``dv/top`` ``idle_latency_limit_long_period`` (``make long``)
     - The verdict of its burst comes 5,102 cycles after the last symbol on the design at commits
       329582b and 16d8b5a (5,046 at commit afd7197), against the idle target of 4,800 cycles. The burst is
       QPSK at rate 7 with a 128-symbol UW and 19 pilot periods of the longest kind (256 data
       symbols and a block of 15), A = 1,896 and E = 9,728, with bits that are not a codeword,
       so the decode runs 10 iterations of 42 rows and ends with CRC fail (report latency field
       5,308). Against ``idle_latency_limit`` (4,610 cycles) it loses 384 cycles because the last
       sample that the datapath needs opens its pool word, and 110 cycles because its last chunk
       holds 97 symbols more (see Budgets in :doc:`specification`).
   * - ``dv/top`` ``idle_latency_limit_word_edge`` (``make long``)
     - The burst of ``idle_latency_limit`` with its timing one sample later (-0.3 sample), so
       that the last sample the datapath needs opens its pool word. Its verdict comes 4,996
       cycles after the last symbol, 386 more than ``idle_latency_limit``, against 4,800. The
       idle target is therefore met at a last period of 196 symbols only when that sample falls
       late in its word.

Long runs (``make long``)
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Reason
   * - Every long run
     - The figures in the README come from one run of ``make long`` on the design at commit
       16d8b5a, its fourteen long tests six at a time on eight cores, which took 44 minutes, and
       from ``idle_latency_limit_short_pitch`` run alone at commit 8af997a after its case
       changed. ``make long`` ends with an error because the Es/N0 sweeps miss the target.
   * - ``dv/top`` ``full_load_latency``
     - Passes with 11,737 cycles for the last of the eight verdicts (the first 4,618). All
       eight bursts (QPSK rate 0.2 at -2.5 dB) reach the iteration limit, and four of them end
       with CRC pass in their tenth iteration, so the case measures the worst-case decode time
       with four payloads under full load. It gave 11,424 cycles at commit 22ed545, before the
       phase smoother, with every burst CRC fail.
   * - ``dv/top`` ``full_load_latency_long_period``
     - Passes with 12,125 cycles for the last of the eight verdicts (the first 4,980), run on
       its own on the design of commit f675752 (``TESTS_FILE=long_tests scripts/run_tests.sh
       --jobs 1 --only dv/top:full_load_latency_long_period``, 510 s of CPU). Every last
       period holds 271 symbols and every decode runs 10 iterations of 42 rows to CRC fail.
       The jobs were released 2,605 to 6,897 cycles after their last symbols, 669 cycles
       apart.
   * - ``dv/top`` ``idle_latency_slowest``
     - Passes with 3,935 cycles (3,982 at commit 22ed545). Its burst (QPSK rate 0.2 at -2 dB)
       decodes before the iteration limit, so it does not show the idle target there. ``idle_latency_limit``
       sends the same burst with bits that are not a codeword, at 10 dB, so the decode runs all
       10 iterations and ends with CRC fail. It passed with 4,449 cycles at commit 22ed545 and
       with 4,610 cycles at commits 329582b (run on its own) and 16d8b5a.
   * - ``dv/top`` ``idle_latency_limit_pitch10``
     - Passes with 4,320 cycles (16APSK at 14 dB, a block of 1 after every 10 data symbols,
       10 iterations of 42 rows, CRC fail). ``idle_latency_limit_short_pitch`` passes with
       4,176 cycles (16APSK, 255 data symbols at pitch 1, Zc 22).
   * - ``dv/top`` ``esn0_sweep_*`` (six sweeps)
     - All six pass as tests, because a statistics run counts values outside the model's
       bounds rather than failing on them. No burst was missed and every frequency and timing
       report was within its bound. ``scripts/esn0_stats.py`` then reports the misses listed
       under the Es/N0 target below.
   * - ``dv/top`` ``acquisition_run``
     - Passes with 1 missed burst in 2,000 and 0 false detections in 2,000 empty slots, and no
       report outside the model's bounds among the detected bursts of 160 data symbols at
       -3 dB. The run simulates about 6.1 million cycles, because the capacity rule admits at
       most 12 rate-1/5 burst ends in any 18,200 ticks. An earlier run, before the coarse
       estimator's product shift followed the burst level, counted 45 frequency reports off by
       more than 0.004 cycles a symbol. That fault is fixed, and the unit test
       ``low_level_frequency`` failed 197 of its 200 bursts against the model before the fix.

Targets not met or not yet measured
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Target
     - State
   * - Es/N0 within ±0.5 dB from 0 to 15 dB (bursts of 1,000 symbols or more)
     - In the demapper's testbench (``make test``) the decoder-aided estimate of converged
       bursts meets both statistics (``esn0_accuracy_*``, 40 bursts a point) from the lowest
       points at which code rate 1/5 decodes, QPSK from 0 dB, 8PSK from 2 dB and 16APSK from
       5 dB. Below them the bursts do not converge and report the combined estimate.
       The combined estimate of bursts that do not converge (``esn0_combined_accuracy_*``, 96
       bursts a point in the default burst format, 1,000 data symbols and 128 UW and pilot
       symbols) misses the 95th percentile at the points below. The figures are the RTL's,
       then the study's over 500 bursts (``esn0_study.py --bursts 500``), then 1.96 times the
       Cramér-Rao bound of the burst's symbols, in dB. Every mean error lies within ±0.13 dB.

       * QPSK 0, 1 and 2 dB: 0.75, 0.64 and 0.63, study 0.78, 0.62 and 0.58, bound 0.78, 0.65
         and 0.56.
       * 8PSK 0 to 4 dB: 0.91, 0.67, 0.63, 0.66 and 0.51, study 0.90, 0.74, 0.72, 0.65 and
         0.52, bound 0.88, 0.76, 0.67, 0.59 and 0.53.
       * 8PSK 5 dB: 0.61, study 0.50, bound 0.48. The bound allows the target here, and the
         estimate misses it by about the bound's margin (``esn0_combined_accuracy_8psk_5db``).
       * 16APSK 0 to 8 dB: 1.20, 1.21, 1.00, 0.88, 0.84, 0.75, 0.63, 0.65 and 0.52, study
         1.01, 1.01, 0.99, 0.87, 0.88, 0.77, 0.69, 0.65 and 0.57, bound 1.05, 0.94, 0.86,
         0.79, 0.74, 0.69, 0.64, 0.59 and 0.54.

       Except at 8PSK 5 dB, the bound itself exceeds 0.5 dB at every one of these points, so
       no unbiased estimator over these symbols can meet the target there. More UW or pilot
       symbols lower the bound.

       At the top level all six sweeps of ``make long`` (``esn0_sweep_*``, read with
       ``scripts/esn0_stats.py``) miss on the design at commit 16d8b5a, with the phase smoother
       and the decoder-aided refit. Each sweep sends 42 bursts of 1,000 data symbols at every
       integer Es/N0 from 0 to 15 dB, for QPSK, 8PSK and 16APSK at code rate 1/5 and at a high
       rate (3/4 for QPSK, and the largest payload for 8PSK and 16APSK, which gives rates 0.64
       and 0.48). Every burst counts, CRC pass and fail alike. Every mean now lies within
       ±0.5 dB (-0.32 to +0.04 dB), so the misses are all of the 95th percentile. The figures of
       every point are under Es/N0 sweeps in :doc:`verification`.

       Where every burst fails CRC, the combined estimate misses at QPSK 0 to 3 dB (0.54 to
       0.88 dB), 8PSK 0 to 3 dB and 6 dB (0.51 to 0.79 dB) and 16APSK 0 to 6 dB (0.58 to
       1.36 dB). All of these lie where 1.96 times the bound exceeds 0.5 dB except QPSK at 3 dB
       (0.54 dB) and 8PSK at 6 dB (0.56 dB), which miss by more than in the demapper's
       testbench, because the tracked symbols carry more error than the channel.

       Where every burst converges, the decoder-aided estimate misses for QPSK at 0 to 3 dB
       (0.53 to 1.09 dB, mean down to -0.32 dB), for 8PSK at 1 to 5 dB and at 7 and 8 dB (0.53
       to 0.91 dB), all at rate 1/5, and for 16APSK at 3, 4, 6, 7, 9, 11 and 14 dB at rate 1/5 and
       at 9 and 12 dB at rate 0.48 (0.52 to 0.74 dB). A data-aided estimate over the 1,128 known
       symbols of a decoded burst has 1.96 times its Cramér-Rao bound at 0.43 dB at 0 dB and at
       most 0.35 dB from 3 dB, so these misses come from the receiver's own error on the tracked
       symbols, not from the bound. The refit over segments of 16 data symbols from 6 dB (demapper
       page, Slow residual errors) removes slow residual phase and gain errors for QPSK and 8PSK
       but cannot restore decisions that a phase error has turned wrong, and 16APSK and the
       combined estimate keep their whole-burst sums (``residual_accuracy_16apsk`` and
       ``residual_combined_accuracy_*`` under Failing tests). At the QPSK low points the pilot
       estimate at 0 dB leaves about 0.3 dB of error vector magnitude loss even after the
       refinement, whose decisions are unreliable there (``phase_study.py``). Before the phase
       smoother and the refit (commit 22ed545) converged bursts read as low as -0.57 dB and
       missed at more points, up to 1.59 dB.
   * - Verdict within 4,800 cycles of the last symbol with idle decoders
     - Missed at the longest pilot period (5,102 cycles in ``idle_latency_limit_long_period``)
       and whenever the last sample that the datapath needs opens its pool word (4,996 cycles in
       ``idle_latency_limit_word_edge``), both in ``make long`` on the design at commits 329582b and 16d8b5a.
       Met with a last period of 196 symbols when that sample ends its word (4,610 cycles,
       ``idle_latency_limit``) at pitch 10 (4,320 cycles at commit 16d8b5a,
       ``idle_latency_limit_pitch10``) and at pitch 1 (4,176 cycles at commit 8af997a,
       ``idle_latency_limit_short_pitch``), all at rate 7 with 10 iterations of 42 rows. The steps
       are measured in the specification (Budgets). None of these runs decodes a codeword that
       converges in the tenth iteration. Such a decode runs its final parity check over every
       row (2,344 cycles in the engine testbench against the 2,286 measured here) and takes the
       decoder-aided Es/N0 path, whose time at the top level has not been measured.
   * - Idle latency, savings found but not built
     - About 300 cycles are missing at the longest period, and their sources are known from the
       timeline. Writing the open pool word of a slow carrier at every sample near the end of a
       burst, and counting the fill in samples, would remove the word rounding (up to 384 cycles
       at rate 7), but it changes the ingest, the pool, the fill notice and the datapath's ready
       test, so it needs a design review. Forming the combined Es/N0 estimate as soon as a
       burst's sums are stored would save about 65 of the 70 cycles after the engine result, for
       bursts that do not converge only. Overlapping the restart after the look-ahead block with
       the block's drain saves at most the 54 cycles between the block and the next period, less
       the wait for the block's phase. A readout, demapper and rate recovery of two symbols a
       cycle for the last two periods would save about 135 cycles with a full last period.
   * - Implementation loss within 0.4 dB at 1% packet error rate
     - Met by both curves in ``make loss`` on the design with the phase smoother (commit
       c6c08a5, 2,016 packets a point, every point in :doc:`verification`): 16APSK rate 3/4
       loses 0.37 dB (RTL 1% at 11.80 dB against the model's 11.43 dB) and QPSK rate 1/2
       -0.22 dB (2.35 dB against 2.58 dB). The 95% interval of the 16APSK loss runs from 0.23
       to 0.58 dB, so the run does not exclude a loss above 0.4 dB, and more packets a point
       would be needed to show the target with confidence. Earlier designs missed it: the
       pilot phase tracker with the segment refinement (commit b7a4e1f) lost 0.68 dB (0.50 to
       0.88 dB) for 16APSK and 0.28 dB for QPSK, and before the tracker the losses were
       0.70 dB and 0.90 dB on fewer packets. A model chain with the earlier linear pilot phase
       interpolation, 6-bit LLRs and the engine's fixed-point decoder reached 1% at 3.13 dB
       and 12.31 dB and failed mostly the same bursts as the RTL of that time, so the pilot
       phase noise was the main source then. The analysis below led to the smoother.
       The chain of bit-exact unit models in ``dv/unit/demap/apsk_study.py`` (see the
       demapper page) places the 16APSK loss in the datapath and tracking. With exact symbols
       the demapper, rate recovery and the engine model fail 11/360 packets at 11.0 dB and
       1/360 at 11.4 dB, as many as floating-point max-log LLRs in the engine model, and with a
       coarse gain 5% high 16/360 and 1/360. Through the datapath and tracking models (loop
       gains of the unit testbench) the same format fails 105/360 and 35/360, in line with the
       RTL's 14/120 at 11.4 dB, so tracking and the datapath cost more than 0.8 dB at this
       format against the engine. Dividing each burst by its true phase roughly halves the
       failures and its true amplitude changes nothing. In one-off runs a true phase line per
       period left 26/120 failures at 11.0 dB against 3/120 for exact points with the same
       noise level, so part of the loss is not phase. ``dv/unit/symdp/floor_study.py`` traced
       the error vector magnitude floor at 40 dB to two causes (table on the datapath page).
       The cubic Lagrange interpolator left -27 dB and a 2.6% low radius at a timing fraction
       of 0.5. Its coefficients are now fitted to the signal band, which gives -33 dB there,
       and the same command as the ``symdp`` rows on the demapper page at 11.4 dB now fails
       20/240 and 19/240 (gains 1.0 and 1.05) against 22/240 and 21/240 with the Lagrange
       coefficients on the same seeds. The other cause was the coarse timing error, which the
       first period keeps because the first Gardner step reaches the datapath two periods after
       the UW. The study drew it uniformly within ±0.08 sample, which leaves a floor of -24 to
       -26 dB, and in one-off runs of the same command an exact coarse timing fraction gave
       12/240 with the Gardner loop off and 13/240 with it at 16. The estimator itself leaves
       less (``timing_study.py`` on the datapath page). Its three-point fit was biased toward
       the nearest sample, and a constant table in the estimator now removes that bias, so
       the first period of this format has the same timing error as the second. Applying the
       UW's Gardner step from the first period, as re-reading that period would, gained under
       0.003 sample rms in the model and was not built. The combined chain in
       ``apsk_study.py`` still draws the coarse timing error, so its timing share below is a
       bound rather than the estimator's figure. The failures left with exact timing
       were not traced further and are probably phase.

       The loss study on the datapath page (Loss by cause, 240 to 480 packets a point) splits
       the 0.60 dB that the model chain loses against the ``float`` reference into 0.85 dB of
       phase and 0.10 dB of first-period timing, against -0.42 dB for the engine's advantage
       over py3gpp's decoder, 0.07 dB for the datapath floor and nothing for the demapper. The
       timing share is the least certain (0.39 dB on the first 240 packets alone). With the
       phase smoother the chain reaches 1% 0.23 dB after the reference, and 0.07 dB after it
       with an exact first-period timing as well. The smoother is now built in the RTL, and its
       bit-exact model fails the same packets as the floating-point fit in the study (datapath
       page, Loss by cause). For QPSK rate 1/2 the bit-exact chain with the smoother stays below
       1% from 2.2 dB, where the reference reaches 1% at 2.57 dB (240 packets a point), in
       line with the 2.35 dB that ``make loss`` measured on the RTL.
   * - Reference decoder of the loss comparison
     - py3gpp's default layered decoder (version 0.6.0), which the requirements name as the
       floating-point reference, uses the unscaled min-sum update. The engine's decoder with
       6-bit LLRs reaches 1% 0.18 dB lower for 16APSK rate 3/4 and more than 0.2 dB lower for
       QPSK rate 1/2 with the true phase, so the measured losses understate what tracking
       costs against a belief-propagation reference.
   * - Acquisition at the QPSK rate-1/5 operating point
     - Met at the detector's own testbench (2 misses in 2,000 bursts, 0 false detections in
       2,000 empty slots, every carrier's first burst included, ``make test``) and at the top
       level (1 missed burst in 2,000 and 0 false detections in 2,000 empty slots,
       ``acquisition_run`` in ``make long``). The unit figure is at the limit: one of its two misses is a carrier's first burst.
   * - Timing at 600 MHz
     - Not closed. ``make synth`` on the RTL of commit f675752, with the reset change, the
       phase smoother, the decoder-aided refit and the registered debug gate flags, gives
       2,811,175 cells, 438 macros and 630,178 um^2, and WNS -204.6 ps and TNS -12,938.0 ps over
       72 endpoints before placement. Every failing endpoint is the write enable of one of the
       36 ``fakeregfile_64x64`` tiles of an LDPC engine's APP memory (-204.6 ps in engine 1,
       -154.8 ps in engine 0). The path starts at ``u_syndrome.o_verdict_iteration`` and
       reaches the write enable at 621 ps through the decoder's control logic, and then one
       ``AO21x1`` drives all 36 macro pins and takes 1,170 ps, because synthesis builds no
       buffer tree on a net that leaves the module into the kept RAM wrapper. The tracking
       paths (-58.5 ps) and the pass counter path (-12.7 ps) of the run on commit d2e9b6a no
       longer fail, and no other path fails. A write enable registered once per tile, or a
       buffer tree in the wrapper, is the fix to try, and it moves the engine's write timing,
       so it needs the engine tests again. Synthesis took 3 hours 15 minutes with a peak of
       8.2 GB (``NUM_CORES=2``), and the whole run 3 hours 23 minutes. The RTL merged after
       commit f675752 (debug step hold, context release, datapath abort fixes, the detector's
       registered peak select and the demapper's two-stage multiplies) has not been
       synthesized as a whole. Earlier runs: -58.5 ps over 16 endpoints on commit d2e9b6a,
       -247.7 ps over 2,290 on 8def44a and -542 ps over 4,686 on bd2e50f.

   * - ``make check`` within about half an hour on 8 cores
     - Met on eight cores: ``.ci/run`` took 14 minutes 41 seconds (``make check`` 860 s, commit
       fd47514, empty HOME) while a whole-design synthesis ran on the same machine. Earlier it
       took 28 minutes 54 seconds at commit 22ed545 beside a ``make long`` run. Two cores were
       not measured at commit fd47514, which adds six top-level and eight unit tests (about
       400 CPU-seconds). On two cores it took
       54 minutes 2 seconds (``make check`` 3,202 s, commit 3104f69, pinned with ``taskset -c
       0,1``, empty HOME, with ``make loss`` on the other six cores), within the 75 minutes that
       a 2-core machine allows. The mutant rows and equivalence proofs came from
       records that matched their files. A change that voids the records adds about 100 s of
       CPU time for each row that runs again.

Synthesis and timing
--------------------

Each unit below was synthesized alone with
``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh MODULE rtl/top/top.f`` (one core) and timed on
data pins at the slow corner before placement. The variable flattens every module below
20,000 NAND2 equivalents into its parent, and the ASAP7 platform's own default is 1,000. WNS and
TNS are over all paths, ports included. A unit that is the top of its run takes the SDC's
default port delays (40% of the cycle on unit inputs and outputs, 50% on AXI and APB inputs),
where the real neighbour drives from a register.

.. list-table:: Units synthesized alone at 600 MHz
   :header-rows: 1

   * - Module
     - Cells
     - Area (um^2)
     - WNS (ps)
     - TNS (ps)
     - Worst path
   * - ``pbd_detect``
     - 551,205
     - 73,222
     - +216
     - 0
     - segment bank into the product multipliers. Before the changes below: -459 ps, TNS
       -258,635 ps, 509,486 cells
   * - ``pbd_coarse``
     - 167,090
     - 21,876
     - +30
     - 0
     - CORDIC first stage
   * - ``pbd_symdp``
     - 267,308
     - 36,046
     - -397
     - -95,999
     - ``i_mf_taps`` port into the matched filter multipliers (ports only, +161 ps register
       to register)
   * - ``pbd_demap``
     - 161,242
     - 23,007
     - +119
     - 0
     - refit reciprocal into the first stage of the correlation share multiply (one core, commit
       f675752, with the decoder-aided refit and the report unit, 12 macros). Before them:
       +35 ps, 98,294 cells, from the symbol magnitude into the error register of ``u_symbol``
   * - ``pbd_timeplan``
     - 76,255
     - 11,047
     - +43
     - 0
     - ``m_axi_rvalid`` into the descriptor consumer index
   * - ``pbd_pool``
     - 128,196
     - 57,027
     - +137
     - 0
     - debug context port into the page readout
   * - ``pbd_ingest``
     - 29,038
     - 4,262
     - +260
     - 0
     - into the window index registers (two cores). Before the frame period was registered at
       the input: -177 ps, TNS -2,050 ps, 29,589 cells, from the ``i_frame_period`` port into
       the frame start multiplier
   * - ``pbd_output``
     - 75,742
     - 11,354
     - +170
     - 0
     - report base port into the address adder. Before the response register below: -71 ps,
       TNS -217 ps, from ``m_axi_bresp`` into the producer index
   * - ``pbd_decsched``
     - 13,150
     - 1,731
     - +617
     - 0
     - ``i_job_valid`` into the queue slots (two cores, modules under 40,000 flattened, which
       flattens the whole unit as 20,000 does)
   * - ``pbd_csr``
     - 32,414
     - 4,147
     - +285
     - 0
     - ``s_apb_paddr`` into the read data register, with 50% of the cycle as input delay (two
       cores). Earlier: +264 ps, 33,200 cells. Before the request was registered: -110 ps, TNS -110 ps, 27,536 cells, from
       ``s_apb_paddr`` to ``o_debug_write``
   * - ``pbd_track``
     - 173,996
     - 32,834
     - +55
     - 0
     - ``i_dd_gain`` port into the decision-directed gain multiplier (one core, commit c8ae8b2,
       37 macros). Worst register path +199 ps, into the first stage of the slope gain
       multiply. With modules under 40,000 flattened instead: 162,117 cells, -145.4 ps
       (TNS -1,883 ps) on 20 endpoints from the ``i_gardner_gain`` port only, register paths
       +158.9 ps
   * - ``pbd_debug``
     - 24,532
     - 3,824
     - +342
     - 0
     - ``i_address`` into the granularity registers (two cores, and the same figures on one core
       at commit f675752). The stop gates with their wait flags and hold input sit in
       ``pbd_top``, outside this run. Before the pass counter took
       registered flags: +45 ps, 24,445 cells, from ``i_gate_unit_passed`` into the pass
       counter. Before the read value, the event sources and the monitored beats were
       registered: -265 ps, TNS -8,752 ps, 24,562 cells, from ``i_address`` to
       ``o_read_value``

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Item
     - State
   * - Detector correlator
     - ``pbd_detect`` alone missed by 459 ps (TNS -258,635 ps) on three paths of the
       correlator: the 1, 2, 1 prefilter straight into the power squares (-459 ps), one
       register of step controls driving all 129 lag accumulators through a chain of buffers
       (-175 ps), and a three-term sum after the compare in the magnitude (-173 ps). The
       filter output is now registered before the squares, the accumulators sit in 15 banks of
       9 lags (``pbd_detect_lag_bank``, kept as its own module so that synthesis keeps each
       bank's copy of the controls), and three eighths of both parts are formed beside the
       compare. The detector meets the clock with +216 ps and 8% more cells. The detector and
       top-level tests pass (``--only dv/unit/detect``, ``dv/top:one_carrier_qpsk``,
       ``dv/top:eight_carriers``). The M11 equivalence proof was run again on the changed
       correlator (``scripts/mutants_equiv.sh M11``) and passed.
   * - Unit ports
     - ``pbd_symdp`` fails only from ``i_mf_taps`` (-397 ps) and ``i_init`` (-37 ps), and
       ``pbd_track`` only from ``i_gardner_gain``, because those ports take 40% of
       the cycle as input delay. At the top they come from the configuration register of
       ``pbd_csr`` and the initial-state register of ``pbd_coarse``, which leave about 550 ps
       more, so these paths are not counted as failures. They have not been timed in the
       whole design. A hold check by hand on the ``pbd_demap`` and ``pbd_debug`` netlists of
       commit f675752 (OpenSTA, not part of any make target) gives -60 ps in each, from an
       input port straight into the address pin of a ``fakeregfile_64x64`` (``i_symbol`` into
       the demapper's context memory, ``i_burst`` into the debug readout's context memory),
       with the SDC's 20 ps minimum input delay against the macro's hold time and no wire. The
       flow's own synthesis timing checks setup only, so this is left to hold repair in layout.
   * - Register and debug unit ports
     - Both units were checked for paths between ports with OpenSTA on their netlists from the
       runs above (``report_checks`` from every input to every output, a command run by hand and
       not part of any make target). ``pbd_debug`` had none. ``pbd_csr`` had only the reset
       gates from ``i_rst_n`` to ``s_apb_pready`` and ``o_irq``. Both outputs now leave a
       register on the port reset. The same check on the netlists of the table above finds no
       path from an input to an output in either unit.
   * - Port registers and unit outputs
     - The sample stream, the AXI read data and write response channels enter through a full
       register slice (``pbd_skid``), the time inputs through one register, and the AXI
       address and write data channels and the payload stream leave through a slice. The
       sample and payload streams keep their stop gates at the port, so
       ``s_axis_sample_tready`` and ``m_axis_payload_tvalid`` are a slice register ANDed with
       the gate state rather than a bare register, and the sample ``tvalid`` and payload
       ``tready`` pass that AND before the slice register. The gates stay there so
       that a stop leaves no sample accepted at the port outside the ingest, whose stream time
       the readout shows, and so that a payload monitor's event keeps its cycle after the
       handshake at the port. The
       descriptor consumer index (-141 ps from ``m_axi_rvalid``), the monitor hits (-69 ps from
       ``m_axi_bvalid``) and the register read data (-65 ps from ``m_axi_rvalid``) therefore
       start at a slice register now, and no logic of the instance other than the slices reads
       those ports. The demapper's multiplies, the LLR scale in ``u_symbol`` (-248 ps) among
       them, each register two partial products before their add.
       ``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh pbd_demap_symbol rtl/top/top.f`` (one
       core) gives 62,223 cells and a worst slack of +177 ps from register to register, on the
       partial product of the error square. Its WNS of -368 ps (755 endpoints) comes only from
       the input ports ``i_apsk``, ``i_apsk_zero`` and ``i_apsk_one`` with 40% of the cycle as
       input delay, which ``pbd_demap`` drives from its context registers. None of this has
       been timed in the whole design, where the flow maps the demapper inside a larger
       module. A Yosys pass over each unit that ``pbd_top`` holds, other than
       ``pbd_csr`` and ``pbd_debug`` (read as ``syn/elab.ys`` does, flattened, with the input
       cone of every output port cut at flip-flops), found no output that depends on an input
       port without a flip-flop between them, apart from the reset, which then still gated valid
       and ready outputs and no longer does. A path between units therefore starts at a flop and passes only the stop gate
       of its stream, whose valid and ready are an AND of the unit's signal with the gate
       state. With these changes the demapper's 13 unit tests and the slice's 5 pass, and the
       40 top-level tests give 38 passes and the two known failures above. ``eight_ends_ci``
       measures 10,259 cycles for its last verdict against 10,258 on the design before the
       port registers, and ``one_carrier_qpsk`` 1,279 against 1,287.
   * - ``make synth`` on ``pbd_top``
     - Run on the RTL of commit f675752 with modules under 40,000 gate equivalents flattened
       (Timing at 600 MHz above). By unit: the LDPC engines 452,781 and 450,159 cells, the
       detector 531,372, the symbol datapath 257,915, rate recovery 223,568, the coarse
       estimator 160,077, the demapper 155,144, the pool 138,592, tracking 129,325, the output
       76,278, the time plan 73,836, the ingest 29,228 and the top level with the flattened
       units 132,900 (``pbd_csr`` 4,317 and ``pbd_debug`` 2,826 of them named). The run on
       commit 8def44a, before the port registers, the registered APB request and the
       demapper's split multiplies, failed by -247.7 ps over 2,290 endpoints in the demapper,
       the registers, the debug monitors, the time plan and tracking. None of these fails on
       commit f675752.
   * - Undriven wire warnings in ``make synth``
     - The flow's generic synthesis of the whole design warns that wires of ``pbd_pool`` (two
       slang temporaries of 7 and 15 bits), ``pbd_debug_readout`` (one of 6 bits) and
       ``pbd_demap_report`` (the 12-bit return value of the package function
       ``known_weight``) are used but have no driver. ``make elab``, and a Yosys run by hand
       that reads ``pbd_top`` with the flow's own slang options and macro blackboxes, purges,
       runs ``proc`` and ``check``, report no problem, so the warnings come from a step of the
       flow that was not reproduced. In the netlist of commit f675752 the register that takes
       ``known_weight`` (``u_report.weight_r``) is driven by mapped logic from its index
       register, so that path was not lost. The pool and readout temporaries have not been
       traced to their statements.
   * - Units flattened into the top level
     - At 40,000 gate equivalents the registers (``pbd_csr``), the debug unit with its stop
       gates, the decoder scheduler and the logic of tracking and rate recovery outside their
       kept submodules are flattened into ``pbd_top``. ``make synth`` counts their cells in the
       top level and names them, and it assigns their failing paths to the unit by register
       name. Keeping every unit with the flow's ``SYNTH_KEEP_MODULES`` would separate them and
       has not been run to the end.
   * - LDPC engine synthesized whole
     - Meets the clock before placement: 454,027 cells, 101,365 um^2, worst slack +85 ps, TNS 0,
       with the Es/N0 unit included (``SYNTH_MINIMUM_KEEP_SIZE=40000 scripts/synth.sh pbd_ldpc``
       with a file list of ``rtl/common/common.f`` and ``rtl/ldpc/ldpc.f``). The earlier
       failures (check memory read enable, shift difference, write-back slot) are closed, as the
       LDPC page describes. The worst endpoints are the macro write addresses, whose fanout to
       36 register-file tiles is not yet buffered, so they are the first paths to watch in
       layout. No layout has been run. The decoder synthesized alone
       (``scripts/synth.sh pbd_ldpc_decoder``, same file list and setting) fails only on paths
       from its input ports (WNS -281 ps, TNS -58,444 ps, 271 endpoints), because it is the top
       of that run.
   * - Port inputs through the stop gates
     - ``s_axis_sample_tvalid`` and ``m_axis_payload_tready`` are the only port inputs that pass
       more than a register slice before a register, because the stop gates of both streams
       sit at the port. Every other input of ``pbd_top`` goes straight into a slice or a single
       register, as its port connections show, apart from the APB request. ``pbd_csr`` decodes
       ``s_apb_paddr`` in the setup cycle into the read data register, which meets the clock
       with +285 ps at the SDC's 50% input delay (table above). The
       two gates and slices were synthesized alone in a wrapper that places them as
       ``pbd_top`` does, with the SDC's port delays (a run by hand, the wrapper is not kept).
       The worst register path from ``m_axis_payload_tready`` has +553 ps (into the payload
       slice), from ``s_axis_sample_tvalid`` +748 ps, and the payload gate's flags to
       ``pbd_debug`` arrive at 998 to 1,039 ps. Timed with those arrival times on its flag
       inputs (OpenSTA by hand), the ``pbd_debug`` netlist missed by 315 ps into the pass
       counter, the endpoint that missed by 12.7 ps in the whole design, while the quiet
       counter (+171 ps) and the step end register (+392 ps) met. The pass counter now counts
       from ``unit_passed_r``, which the flags reach with +565 ps, and the quiet counter keeps
       +187 ps. A unit is now counted one cycle after it passes, as the debug page states.
   * - Reset fan-out before placement
     - Each ``pbd_reset_pipe`` copy drives the synchronous reset of every register of its unit.
       The flow's ABC script ends with a ``buffer`` pass, which builds a buffer tree on every
       net of high fan-out, the reset copies included, before ``scripts/synth.sh`` times the
       netlist. The RTL therefore holds no reset tree of its own and the reset latency is
       unchanged. ``syn/asap7/reset_fanout`` holds a wrapper in which one copy resets 16,000
       flops in four banks. With
       ``scripts/synth.sh pbd_reset_fanout syn/asap7/reset_fanout/reset_fanout.f`` the banks
       are flattened (51,324 cells), the copy drives the first buffer of a tree of five stages,
       and the worst reset path arrives at 308 ps with +1,309 ps of slack. With
       ``SYNTH_MINIMUM_KEEP_SIZE=1000`` the banks stay modules, the copy drives 24 buffers
       across the four boundaries, and the worst reset path has +1,314 ps. A net that crosses
       module boundaries without logic in the parent is not buffered in the parent, so a copy
       that feeds many kept modules drives the first buffers of all of them (here 24 buffers
       and 128 ps from the clock edge to Q). Both runs have no
       failing endpoint. A first version of the wrapper with 20,000 flops in one module gave
       +1,310 ps. The reset figures come from ``report_checks`` from the copy's flop in
       OpenSTA, run by hand on those netlists. The units' own reset ports are buffered the same
       way. From ``i_rst_n`` with the SDC's 40% input delay, ``pbd_decsched`` has +682 ps,
       ``pbd_debug`` +577 ps and ``pbd_csr`` +684 ps, and with the port driven by a flop
       instead they have +1,274 ps, +1,233 ps and +1,344 ps. No reset path fails in these runs, so no change was made. The largest
       units (an LDPC engine holds about 450,000 cells) have not been checked this way, and
       the trees are timed without wire until placement.
   * - Paths of the whole design
     - Timed on the RTL of commit f675752 (Timing at 600 MHz above). No path between units
       fails there.
   * - Size
     - The whole design has 2,811,175 cells (``make synth``, commit f675752), so it is far
       past the 40,000 cells at which the layout goes unit by unit.

Layout
------

Each unit is laid out alone with ``make pnr UNIT=<module>``, as :doc:`verification` describes
under Layout, where the layout target is given.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Unit or check
     - State
   * - ``pbd_decsched`` layout
     - Met. ``NUM_CORES=3 scripts/pnr.sh pbd_decsched`` at 40% utilization and density 0.60
       routed every net with no DRC or antenna violation, setup slack +283.0 ps at WC and
       hold slack +14.3 ps at BC, and ``make gates`` passed on the routed netlist. Detailed
       routing was stopped twice when the machine's available memory fell below 3 GB for other
       runs and was resumed with ``RESUME=1``, so the run was not made in one piece. Its
       detailed router peaked at 4.9 GB, which leaves little room for the units of twice
       its size on a shared machine.
   * - Reset into unit outputs
     - Every valid and ready at a unit's boundary used to be gated with ``i_rst_n``, and the
       SDC gave ``i_rst_n`` 60% of the cycle, so a path from the reset port through the gate to
       an output had no time left and failed in every layout (in ``pbd_decsched`` on
       ``o_job_ready`` and both ``o_engine_job_valid`` bits). The gating has been removed, and
       ``i_rst_n`` now feeds only the port registers and one reset pipeline register per unit.
       The ``pbd_decsched`` layout confirms the fix for that unit: after global route those
       three outputs have +626 ps of setup slack at WC and the worst path from ``i_rst_n``
       +344 ps (OpenSTA on the global route database, run by hand), and the routed unit meets
       setup. The other units have not been laid out since the change.
   * - ``pbd_ingest`` layout
     - Not run. Its gate-level settings and port wrapper are in place, and it takes the default
       floorplan (40% utilization, density 0.60), because it has no macros and its 4,288 um^2
       of cells and about 900 port bits fit a core of about 104 um square. The frame period
       is now registered at the unit's input, and synthesized alone
       (``NUM_CORES=2 scripts/synth.sh pbd_ingest rtl/top/top.f``) the unit meets setup with
       +260 ps before placement, where it missed by 252 ps from that port before.
   * - Units over 60,000 cells
     - Not run, because a layout of 60,000 cells on ASAP7 needs about 18 GB and these
       machines have 23 GB shared with other runs: ``pbd_detect`` (551,205 cells), ``pbd_ldpc``
       (454,027 for one engine), ``pbd_symdp`` (267,308), ``pbd_raterec`` (254,558),
       ``pbd_coarse`` (167,090), ``pbd_demap`` (161,242) and ``pbd_output`` (75,742). Each
       needs a larger machine or a layout at reduced size. ``pbd_pool`` and ``pbd_timeplan``
       have rows of their own.
   * - ``pbd_pool`` layout
     - Not run, because it is too large. The flow's own synthesis gives 139,648 cells and 12
       ``fakeram7_2048x39`` macros, more than twice the 60,000 cells that a layout on these
       machines can hold. Its floorplan and macro placement go through with the default
       settings, as :doc:`verification` describes under Layout results. Bank 2 has one macro
       at the lower left of the die and two at the lower right, 236 um and more from the
       first, so its address and read data cross the die. Watch those paths first when the
       unit is routed.
   * - ``pbd_timeplan`` layout
     - Not run, because it is too large. The flow's own synthesis gives 73,619 cells, of which
       14,104 are flops and 6,069 are ``BUFx2`` buffers. Without those buffers it would still
       have 67,550. Its floorplan goes through with the default settings, but before placement it misses setup at WC on six
       endpoints of ``u_fetch`` (figures under Layout results in :doc:`verification`). Five
       of them are the report credit register, reached from ``i_report_size_log2`` with the
       40% input delay of a unit port, although ``pbd_top`` drives that port from its own
       configuration register. The sixth is ``o_desc_consumer``, reached from
       ``m_axi_rvalid``.
   * - Gate-level settings of ``pbd_pool`` and ``pbd_timeplan``
     - Neither unit has a row in ``scripts/gates.py``, so ``make pnr`` would fail after their
       layout. Both unit testbenches read signals inside the DUT (``u_dut.table_write_r`` in
       the pool bench, ``u_dut.retire`` in the time plan bench), so they cannot be built on a
       netlist as they stand. The time plan bench also reads a cases folder written by its
       ``prepare`` script, which ``scripts/gates.py`` does not run. The reset check alone
       was run by hand on both synthesized netlists with the functions of
       ``scripts/gates.py``. In ``pbd_timeplan`` 5 of 22 outputs stayed unknown
       (``m_axi_araddr``, ``m_axi_arlen``, ``o_burst``, ``o_rate`` and ``o_outcome``), and in
       ``pbd_pool`` 3 of 23 (``o_window``, ``o_fill`` and ``o_outcome``), and every other
       output was known. Each unknown output is a payload qualified by its valid, so these
       are the data outputs to leave out when the two units get their rows.
   * - ASAP7 flop model in Verilator
     - The PDK's Verilog model of ``DFFHQx4_ASAP7_75t_R`` (a UDP clocked through the delayed
       signals of ``$setuphold``) does not simulate the ingest netlist correctly in Verilator
       5.052. With it, the synthesized ``pbd_ingest`` failed its ``reset``, ``rate_change`` and
       ``mismatch`` tests: in ``rate_change`` the carrier and stamp of each output belonged to
       a sample two beats away from its data, and ``reset`` ran into its watchdog. The same
       netlist passed all three when Yosys wrote it as plain logic from the PDK's Liberty
       functions, and ``rate_change`` passed with the PDK's combinational models and a plain
       model of the flop, which ``make gates`` now uses (``dv/gates``). Those comparisons were
       run by hand. The construct of the PDK model that Verilator mishandles has not been
       found, and the Icarus reset check still uses the PDK's flop model.
   * - Gate-level check
     - The reset check holds every input low, so it does not show an output that stays
       unknown only for other input values. In ``pbd_ingest`` five of the eleven checked
       outputs are also cleared by the low ``i_enable``. Icarus cannot compile the unit
       testbenches, so their tests run in Verilator from random initial values, not from X.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Feature
     - State
   * - 8PSK decision-directed loop
     - Not built, and not planned. 8PSK segments get the pilot tracking and the per-segment
       decision-directed correction, but not the 16APSK loop. ``phase_study.py`` finds that a
       decision-directed estimate over 200 8PSK symbols at 6 dB removes only 7% of a common
       phase offset, so a loop of that kind would gain little where 8PSK reads low.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Unit
     - Weakness
   * - Pool
     - The path that waits for a free page inside a burst is never reached by the tests. The
       prefetch queue keeps at least two pages while a refill is on its way, so a writer that
       takes one page a cycle does not find it empty (argued in :doc:`units/ingest`, Filling a
       burst). The free-list proof, with two prefetched pages, does not cover this wait.
   * - Pool
     - Only two windows a carrier can be open at once. This relies on the time plan's rules.
   * - Pool
     - At the full input rate the word queues keep ``tready`` high with one word to spare. The
       worst case leaves nine words waiting against a ready threshold of ten, and
       ``full_rate_all_overlap`` (``dv/unit/pool``) measures nine. A wait for a returning page
       at that moment would lower ``tready`` for a few cycles, which no test has shown.
   * - Pool
     - A carrier's queue of bursts waiting for a slot holds 32 entries. An entry of a burst
       that ended before its slot was loaded stays until it reaches the head, so many such
       bursts on one carrier behind a burst that waits for a slot could fill it. An assertion
       checks the room, and no unit ends a burst that early today.
   * - Ingest
     - A carrier whose previous marker is more than 32,767 frames old is unwrapped wrongly.
   * - Time plan
     - At most two pending rate changes a carrier. The latency bound of the capacity rule
       relies on two release properties of the datapath and tracking, measured and argued but
       not proved, and does not cover the cases that :doc:`units/timeplan` lists under the
       bound.
   * - Datapath
     - Bursts with a pilot pitch of 1 run at 0.082 symbols a busy cycle and bursts with a pitch
       of 32 at 0.63, including one chunk overhead (``throughput_pitch1``,
       ``throughput_pitch32``). At the full input rate pitches 1 and 4 fall behind the input
       (failing tests above). The block count is 8 bits wide, which sets the interface
       specification's limit of 255 pilot blocks a burst, so a pitch-1 burst holds at most 255
       data symbols.
   * - Datapath
     - The last chunk of a slow burst takes 1,014 cycles to leave tracking (unit test
       ``latency``), against the plan's estimate of about 530, because it holds the last two
       periods (the period before the last waits for the closing block of the last) behind the
       last block and two pass set-ups, and the segment refinement reads each period once more.
       Before the phase smoother it took 977 cycles. ``idle_latency_limit`` (``make long``)
       measured 4,592 cycles against 4,800 on this design, run on its own. Eight bursts whose
       last periods of 271 symbols end together leave tracking 1,016 to 5,650 cycles after
       their last samples, about 662 cycles apart (``eight_worst``, 3,236 for the last before
       the smoother, and up to 669 apart at the top level), so the last decode job is released
       up to 7,525 cycles after its last symbol.
       The time plan's latency bound (Decode capacity in :doc:`units/timeplan`) models this
       release sequence and gives 14,627 cycles with the capacity rule unchanged, provided
       that the datapath releases every job within 2,842 cycles of its last symbol when no
       other last chunk waits, and otherwise in runs of at most eight jobs at most 669 cycles
       apart. The spacing is measured only for eight bursts ending together at 2.34 Mbaud, and
       the bound does not cover three cases: a run's first chunk waiting behind a chunk of
       another burst beyond the bound's 373 cycles of margin, a run of more than eight jobs
       when a carrier at a fast rate ends a second burst during it, and a last chunk of more
       than two periods when a burst's earlier periods are still unread at its end.
       ``full_load_latency_long_period`` (``make long`` list, run on its own), the worst case
       of the bound, passed with 12,125 cycles for the last verdict, its jobs released 2,605 to
       6,897 cycles after their last symbols. ``full_load_latency`` (``make long``) gave 11,734
       cycles for the last verdict of the plan with last periods of 196 symbols on this design,
       run on its own.
   * - Tracking
     - The per-segment decision-directed correction removes a constant phase error over each
       pilot period but not a slope error. A period's estimate uses one pilot block after its
       own, through the phase smoother. The 16APSK loop that follows restarts every pilot period
       and applies an update 32 symbols after its symbol. In ``phase_study.py`` the smoother
       leaves 0.07 dB for the QPSK rate-1/2 loss format (2.7 dB) and 0.12 dB for the 16APSK
       rate-3/4 format (11.3 dB, two pilot periods) of error vector magnitude loss against
       true-phase symbols, against 0.16 dB and 0.19 dB with the former tracker.
   * - Tracking
     - The per-segment correction averages the error to the nearest decision direction, and a
       wrong decision folds the error back toward zero. Over 200 data symbols it removes 28% of
       a common phase offset for QPSK at 2.7 dB, 17% for 16APSK at 11.3 dB and 56% for 16APSK at
       15.5 dB (``phase_study.py``), so at the loss operating points most of the pilot phase
       error of a period reaches the demapper.
   * - Tracking
     - The per-segment correction also removes ``1/(2D)`` of the noise power of a segment of
       ``D`` data symbols, which no Es/N0 estimate accounts for. Segments of fewer than 16 data
       symbols are therefore left uncorrected, but a burst whose periods hold 16 to about 32
       data symbols still reads up to 0.14 dB high. Periods of 8 to 15 data symbols lose the
       correction, which in ``pitch_study.py`` changed the QPSK phase error at 12 dB from 3.59
       to 3.79 degrees rms at pitch 8. No packet error rates were run at these pitches.
   * - Detector
     - Empty slots whose window holds a neighbour of the same carrier 10 dB above the
       acquisition operating point are taken for bursts in 0.8% of cases (1.6% at 23 dB, from
       ``detect_study.py``), because the normalized guard is set low to keep bursts at -3 dB.
       An undetected slot with such a neighbour also raises the carrier's noise estimate for the
       next few windows.
   * - Detector
     - A carrier's first windows after reset, before it has seen an empty slot, are tested on
       the normalized statistic alone, which misses about 0.1% of bursts at -3 dB.
   * - Time plan
     - The capacity rule counts live bursts on both sides of a new burst's end, so a plan
       fetched well ahead may hold at most 21,200 worst-case decode cycles in any 36,400 ticks,
       about 30% of the two engines. A plan posted in end-time order may hold that much in any
       18,200 ticks.
   * - Coarse estimator
     - The gain is 2.6% high on average and up to about 8% high (8.5% in one burst of
       ``timing_truth``) because the quadratic interpolation loses amplitude between samples.
   * - Coarse estimator
     - The timing fit assumes that the detector's lag is the sample nearest to the UW start.
       When the lag is the other neighbour of the start (about 10% of bursts at -3 dB in the
       detector model) the fit is pulled toward the lag, by about 0.15 sample at 20 dB, and a
       start more than a sample from the lag gives a raw offset of 0.
   * - Coarse estimator
     - The bias table holds for root-raised cosine taps with roll-off 0.25 (the tests' taps
       and the register reset values). Other taps keep part of their own bias.
   * - Coarse estimator and datapath
     - In the QPSK rate-1/2 format of ``make loss`` the first data period keeps 0.058 sample
       rms of timing error against 0.047 in the fifth, as the Gardner loop averages over
       later periods (``timing_study.py``). The difference costs about 0.01 dB of error vector
       magnitude in the model.
   * - Rate recovery
     - Inside rate recovery, the column word that ``pbd_raterec_stream`` offers to the buffer
       owner can change while it waits for ready, because a lower row whose word fills takes
       priority over a waiting one. No word is lost, since each waits in its own register, but
       the offer does not follow the valid-stable rule of the unit ports, and ``a_word_stable``
       checks only the marker. Changing it would change the order in which repeated LLRs are
       added, so it was left.
   * - Demapper
     - The LLR scale comes from a blind estimate over the unique word that runs high at low
       Es/N0.
   * - Demapper
     - The unit testbench reports the Es/N0 statistics of the combined estimate in the default
       burst format only. Other UW lengths and pilot patterns change ``K`` and with it the
       bound, and they are exercised only by the bit-exact comparison with the model.
   * - LDPC engine and demapper
     - The disagreement sum counts a repeated position (``E > N - F``) once, with the sum of its
       two LLRs, which biases the Es/N0 of such bursts slightly high at low Es/N0. The engine
       testbench does not check the sum; it is covered only through the Es/N0 reports at the
       top level.
   * - Datapath
     - The rule that a pool abort after the datapath has taken up a burst's last period is moot
       is swept in the datapath testbench (``abort_end_*``). At the top level
       ``pool_exhausted_trailing`` runs the pool out before a burst's trailing words are
       stored, but in a run with prints added to a copy of the design the datapath's
       ``release_all`` closed that burst about 100 cycles before its trailing word arrived, so
       no abort was raised, and the ports cannot show the difference. The withdrawal
       of an abort offer at the save of a finished burst is not shown to be needed, because the
       sweep also passes without it.
   * - Output
     - The latency bound for a held payload stream in :doc:`interface` (15,000 cycles plus the
       cycles in which ``tready`` was low after the burst's last sample) does not hold once
       the hold lasts long enough for bursts to wait for an LLR buffer, because their samples
       are demodulated one burst after another after the hold. A run of an earlier plan of
       ``pool_exhausted``, in which seven complete bursts of 13 to 16 pages waited through the
       hold, gave 19,983 cycles against a limit of 18,241 for the sixth of them to be decoded.
       The plan in the repository keeps two complete bursts in the shortage, which meet the
       bound. A packet of seven beats held after its first beat also frees its payload buffer,
       so a ninth decode completes under the hold, and ``pool_exhausted`` therefore holds a
       packet of 30 beats.
   * - LDPC engine
     - py3gpp's floating-point decoder, which ``floatref`` and ``make loss`` use as the
       reference (layered belief propagation, 10 iterations), fails far more packets on AWGN
       max-log LLRs than the engine's fixed-point model. For QPSK rate 1/2 (A = 976) at 2.0 dB it
       failed 158 of 500 packets against 1 for the model (``dv/unit/ldpc/normalization.py``,
       see the LDPC page). In a one-off comparison of 40 packets at 2.0 dB, which no script in
       the repository repeats, it failed 14 where py3gpp's own normalized min-sum (factor 0.75)
       failed none. A loss measured against it understates the loss against a sound
       floating-point decoder, and the reference needs to be checked.
   * - Output
     - About half of its area is per-context report fields in registers, because each array is
       below the macro threshold.
   * - Reports
     - The latency field depends on timing, so a stopped and continued run differs there only.
   * - Debug
     - STOPPED is decided from the wires between units: 256 quiet cycles with every gate closed
       and each engine idle or held. A unit that worked longer than that without any ungated
       transfer would be reported stopped too early. The bound is argued from the units' cycle
       budgets, not proved.
   * - Debug
     - While a symbol gate waits for its marker, the AXI gates, PAYLOAD_OUT and the HARD
       gates still close. That rate recovery never needs them to take the rest of a burst is
       argued from the decode queue having a slot for every LLR buffer, not proved, and
       ``debug_stop_burst_midburst`` and ``debug_stop_granularity`` exercise it on one plan.
   * - Debug
     - The stop bound at burst granularity on the symbol gates is the rest of a burst's air
       time plus the idle latency, which is far longer than an element stop for long bursts on
       slow carriers. ``debug_stop_burst_midburst`` measures it only on rate-2 bursts of 4,300
       to 5,400 cycles (at most 2,100 cycles from the command to ``STOPPED``).
   * - Debug
     - The testbench puts burst and chunk markers on all 33 gates. At the top level only the
       symbol, LLR, hard-decision and payload gates have markers, and their wiring is checked
       only by the top-level tests with every gate open.
   * - Tests
     - Verilator 5.052 gets ``|=>``, ``|-> ##1``, ``$past`` and ``$stable`` wrong when the
       property reads a signal declared inside a generate loop. Every iteration after the first
       then gives false failures, missed failures or both, with or without ``disable iff`` and
       also for an ``assert property`` inside an ``always`` block. The same properties are
       evaluated correctly on module-level signals indexed by the genvar, in a module instantiated
       in the loop and through a hierarchical name from another loop, and so is a property without
       a clock delay on the loop's own signals. This was found with a stand-alone test that is not
       kept in the repository, three iterations and 3,000 random handshake cycles checked cycle by
       cycle against the expected failures. Inside the generate loops of ``rtl/``, only two
       properties have a clock delay. The time plan engine's ``a_schedule_cleared`` indexes
       module-level arrays and keeps its ``|=>``. The decoder scheduler's ``a_job_stable`` reads
       the loop's own signals, so it registers its stalled cycle and job by hand and uses ``|->``.
       Its earlier ``|=>`` form fails the ``random_stall`` test of ``dv/unit/decsched`` on
       engine 1. A new property with a clock delay inside a generate loop must use one of the
       correct forms, and nothing checks this.
   * - Tests
     - The model's floating-point receiver and packet error counts use the true phase and
       frequency, so they leave out the loss of the pilot phase estimate. At 16APSK rate 0.9 this
       loss decides whether a top-level case passes.
   * - Tests
     - Each ``offset_edges`` case sends one burst for each pair of window edge and frequency
       sign, so it shows that each modulation works at the stated margin above its 1% point,
       not a packet error rate there. The 8PSK rate-2/3 point comes from 400 packets a point.
   * - Tests
     - ``debug_apb_registers`` reads the context table while bursts run, one 32-bit word at a
       time. A context whose first two words change during its read is read once more, and a
       second change fails the test. A context released and given to a burst with the same
       first two words between the reads would not be noticed. The debug stand-in of
       ``dv/top/selftest`` answers a debug read with the value of the setup phase, not that of
       the cycle the register access rules name.
   * - Tests
     - A carrier re-enabled after five seconds and descriptors more than 2^30 ticks ahead are
       tested only in the time plan engine's testbench (``far``). No top-level test has a gap
       of that length (3 billion cycles), so the review finding on stale stream times (R9 in
       :doc:`design_review`) is not covered at the top level.
   * - Tests
     - The model predicts an over-capacity rejection only when every burst that decides it is
       certainly live, which it takes to mean that the stream has not reached the burst's window
       start, and it refuses a case that depends on when contexts are released.
       ``capacity_ninth_end`` rejects a burst whose load counts bursts fetched ahead, and no
       case rejects one whose load counts bursts already in decoding. Only no-detect is used to
       free a context before reuse.
   * - Tests
     - The model ends a case's sample stream a fixed tail (``tail_ticks``) after the last
       transmitted burst, so a plan that ends in empty slots must set a longer tail, as
       ``acquisition_run`` does, or its last windows never complete.
   * - Continuous integration
     - A mutant row runs again whenever a file that its testbench reads changes, at about
       100 s of CPU time a row. The preparation inputs are hashed broadly, so a change to the
       model, to any case script or to the register description voids the records of every
       row whose testbench has a ``prepare`` script (22 of the 29 simulated rows), and a
       change to ``rtl/common`` voids all of them. On a 2-core machine 22 rows add about 20
       minutes to every check until their new records are committed.
   * - Continuous integration
     - The limits of ``TEST_TIMEOUT`` (900 s), ``FORMAL_TIMEOUT`` (900 s) and
       ``EQUIV_TIMEOUT`` (1,800 s) are wall-clock limits. ``make check`` runs lint, elab and
       formal beside the tests, so on two cores each job gets about half a core while they
       overlap, and a loaded machine can push a long test or proof past its limit. In two runs
       of ``.ci/run`` on two cores of a shared machine, the earlier bounded
       ``pbd_raterec_owner`` proof took 804 s and 287 s of its 900 s. Its k-induction proof
       takes a few seconds.
   * - Continuous integration
     - The top-level testbench's build compiles 106 C++ files and is built first with as many
       compile jobs as the runner has cores, while the other builds take one job each, so the
       cores are oversubscribed while it runs. No top-level test can start before it ends. One
       of the files, the testbench classes (``Vpbd_top_tb_vm_classes_0.cpp``), took about 10
       minutes of CPU time alone at Verilator's default ``-Os``, so it bounds the build from
       below. A lower optimization level for that file has not been tried.
   * - Continuous integration
     - The model's self-checks run twice in every check, in the preparation of both
       ``dv/top`` and ``dv/top/selftest``. One elaboration run was ended by the out-of-memory
       killer on a shared machine, so its CPU time is not known (see :doc:`verification`).

Coverage
--------

Line and branch coverage meet the 90% target (99.0% and 97.7% in ``make check`` at commit fd47514, over the unit
and top-level tests). Of the test plan's cover points nine have no cover property yet:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - State
   * - Reset right after a read transfer
     - ``c_reset_with_read`` is hit once in ``make coverage``, by ``reset_on_read``, which resets
       right after a cycle with ``m_axi_arvalid`` high. ``reset_on_read_data`` resets right after
       a cycle with ``m_axi_rvalid`` high and ``m_axi_arvalid`` low, and hits it once in a
       coverage build of that case alone (``COVERAGE=1 scripts/run_tests.sh --only
       dv/top:reset_on_read_data``). ``make coverage`` at commit fd47514 ran with both cases and
       hit all 36 cover properties.
   * - Nine further points of the plan
     - No cover property yet (listed under Coverage in :doc:`verification`).

Formal proofs
-------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Proof
     - Weakness
   * - Output order (``dv/formal/output``)
     - Proved at 3 contexts, 2 carriers and 2 payload buffers only. The order properties follow
       one pair of bursts of one carrier, chosen freely by the proof, so the order of longer
       runs follows from the pairs. abc pdr had not finished after 25 minutes.
   * - Time plan engine
     - Exactly one report per accepted burst and their order are proved where reports are made,
       in the output unit. That every fetched descriptor becomes exactly one accepted burst or
       one rejection inside the time plan engine has no proof, only the unit's tests.
   * - Buffer manager (``dv/formal/pool``)
     - Only the free list is proved, at 8 pages and 2 prefetched. Run once by hand, the same
       induction passed at 16 pages and 4 prefetched in about 4 minutes, too slow for the
       target, and at the full 128 pages it did not finish its induction step within 6 minutes
       with yices or 11 minutes with bitwuzla. The page tables and the release walk of
       ``pbd_pool`` have no proof, because its sizes are package constants and not parameters.
       That a released context's pages all return is checked in simulation only, by the page
       count assertion of ``pbd_pool`` and the free-list properties bound into every test that
       holds the pool.
   * - Rate recovery (``dv/formal/raterec``)
     - Proved at 4 buffers and 4 contexts only.
   * - Induction harnesses (output order, free list, rate recovery)
     - The strengthening invariants read the units' internal registers by hierarchical name, so
       a change to a unit's queues, lists or setup sequence may need them rewritten before the
       proof passes again. The probe runs that showed the proved events are reached from reset,
       and the faults that showed each proof can fail, were run once by hand on copies and are
       not repeated by any script.
   * - Scheduler and rate recovery harnesses
     - Their properties live in the harness and are not bound into the simulations. The units'
       own assertions check related rules, not the same properties.
   * - Event network (``dv/formal/debug``)
     - The proof assumes that the step gate setting does not change in the second and third
       cycles after a step command, and simulations check this as an assertion. The network
       reads the setting three cycles after the command reaches it, which is four cycles after
       the completing cycle of the APB write, so a second ``DBG_CTRL`` write in that time with
       another ``STEP_GATE`` value would send the step to that gate. With the debug window's
       four wait states the next write to ``DBG_CTRL`` completes six cycles after the first at
       the earliest, so the APB cannot make such a write. This is argued from the register
       access timing, not proved.
   * - Read gate (``dv/formal/debug``)
     - The proof assumes a link that finishes only issued reads and never holds 63 reads at
       once. Only the top-level tests hold the read gate, so only they check this contract.

Mutants
-------

The 34 mutants in ``dv/mutants/mutants.tsv`` are deliberate test bugs, each applied to a copy
by ``make mutants``. None is open: 27 are killed by their unit's tests, 5 are proved
equivalent (``dv/mutants/outcomes`` names each proof) and 2 are waived with their reasons in
``dv/mutants/waived`` (M02, M28). Two of the proofs are weaker than the others:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Weakness
   * - M11, M12
     - Proved on the mutated statement alone, with the unit's own types and constants, rather
       than on the whole module. That every other line is unchanged follows from how a mutant
       is made. A whole-module proof with eqy or with Yosys equivalence checking did not finish
       within 40 minutes.

In the last ``make check`` the five proofs were run again because the shared package they read
had changed, and passed (M03 took about 8 minutes). Their records are committed. A proof whose
record no longer matches its sources gets 1,800 seconds in ``make mutants``, and the M03 proof
has taken up to 24 minutes on a loaded machine, so a change to the free list may need that proof
run by hand with a longer ``EQUIV_TIMEOUT``.

M01, a reset value of 1 for the pool's ``fill_valid_r``, is no longer caught by
``unit_pool:reset``, the test first named for it. That test passes with the fault applied,
and ``unit_pool:reuse_slot`` fails. The line of M12 had moved by one, so its row was
re-pointed and its proof run again, and it passed.

Rows M32 to M35 were drawn later for the debug unit. M33, which let a second stop reopen a gate
that an element stop closed in mid-burst, survived its first run, and the ``restop`` test was
added for it and killed it. Its line was later rewritten, so the row left the table and M37
took its place.
