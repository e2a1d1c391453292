Design review record
====================

The architecture was reviewed before design work by reviewers who had only the requirements
and the plan, and a second set of cases was later worked through the plan in the same way.
Each row gives the failing case, its severity, the change made, the tests or runs that cover
it, and their state.

Tests are named as ``bench:test`` (``top`` for ``dv/top/tests``, ``long`` for
``dv/top/long_tests``, ``unit_<name>`` for ``dv/unit/<name>/tests``) and proofs by their file
under ``dv/formal``. Every name was checked against its ``tests`` file. The state of a test
without the ``xfail`` mark is a pass in the last recorded ``make check`` (``.ci/run`` on a
clean clone of commit a57a7f2, 453 passed and the 4 ``xfail`` tests failing as expected), and
the state of a proof is its pass in the same run. A test marked ``xfail`` fails, as listed in
:doc:`known_issues`. A long run's state comes from the known issues, where the commit of each
run is given. Of the long runs ``idle_latency_worst``, ``idle_latency_rate6`` and
``idle_latency_rate6_worst`` were repeated at commit d73a8da, ``full_load_latency_rate6`` at
commit 38960fd and ``idle_latency_limit_short_pitch`` at commit 81c984d.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 29 7 23 24 12

   * - ID
     - Failing case
     - Severity
     - Change
     - Covered by
     - State
   * - R1
     - A long burst at the iteration limit on one engine while four later short bursts of the
       same carrier finish on the other: every payload buffer holds a burst waiting for the long
       one, which then finds none, and everything stalls.
     - high
     - A payload buffer is reserved before a job is dispatched, and jobs go out in end-time
       order, so the oldest burst of a carrier always holds one. Eight payload buffers.
     - ``unit_decsched:long_burst``, ``top:limit_burst_short_followers``, the proof
       ``decsched/pbd_decsched`` (``a_progress`` in the RTL as SVA). The end-time order of a
       carrier's jobs after an LLR buffer shortage: ``top:payload_hold_order``,
       ``unit_symdp:buffer_order``, ``unit_symdp:buffer_order_stall``
     - all pass
   * - R2
     - A rate change and the next frame's bursts are fetched during the current frame, the
       bursts capture the old rate, a burst on a carrier being disabled never opens, and an
       accepted rate change leaks a report slot.
     - high
     - Per-carrier rate schedule in the time plan engine, rate taken at the window start,
       bursts on a disabled carrier invalid, the later of two conflicting descriptors rejected,
       a report for every rate change.
     - ``unit_timeplan:rate`` (with a disable), ``unit_timeplan:rate_many`` (61 changes
       through a four-slot report ring), ``unit_timeplan:checks``, ``top:one_carrier_qpsk``,
       ``top:rate_change_ring_before``, ``top:rate_change_ring_after``
     - all pass
   * - R3
     - A burst's state was saved at chunk end while tracking still held its last pilot period,
       so after another burst's chunk the period was rotated with a stale estimate.
     - high
     - Units 5 to 8 keep their own per-burst state, saved as the chunk end passes each of them,
       and a burst is not dispatched again until its previous chunk has left rate recovery.
     - ``unit_symdp:r3``, ``unit_symdp:r3_stall`` (bit for bit, with an assertion on the
       dispatch rule)
     - both pass
   * - R4
     - Eight carriers, each with a long burst, a 100-symbol burst and a third burst: fixed
       regions run out and six third bursts are lost as over capacity.
     - medium
     - The pool is 128 pages of 256 samples, given to bursts as they fill and returned as the
       datapath consumes them.
     - ``unit_pool:review`` (peak 32 of 128 pages), ``top:long_short_third_pages`` (k = 3,
       peak of 26 pages), ``top:long_short_third_pages_half_rate`` (k = 4, peak of 24 pages)
     - all pass
   * - R5
     - Four fast carriers with back-to-back short bursts: a detector that meets a per-carrier
       rule falls 2,000 cycles further behind every slot.
     - medium
     - A minimum burst length bounds the aggregate burst rate, and every per-burst cost is
       summed over all carriers.
     - ``unit_detect:acquisition`` (249 cycles a burst at UW 128 against 256),
       ``top:minimum_bursts_all_carriers`` (peak detector backlog 2 against at most 2)
     - both pass
   * - R6
     - A debug stop of two frames: pulses arrive without a handshake, a pending rate change is
       applied early and a frame-time table overflows, so stamps are wrong after continue.
     - high
     - Frame period in a register, frame starts computed from the frame numbers carried by
       the stream, pulses only checked.
     - ``unit_ingest:hold`` (stream held 2.5 frames), ``top:debug_stop_frames`` (stop held
       three frames with a rate change pending), ``top:stream_after_reference`` (first marker
       two frames after the reference), ``top:frame_pulse_extra``, ``top:frame_pulse_missing``,
       ``unit_ingest:late_start``, ``unit_ingest:extra_pulse``, ``unit_ingest:missing_pulse``
     - all pass
   * - R7
     - Reset after a report write's first beat: the interconnect takes the next write's beat
       as the missing one and a late response publishes a report never written.
     - high
     - The links take the instance's reset. Before a reset while the interconnect runs,
       software clears enable and waits for idle.
     - ``top:reset_in_flight``, ``top:reset_mid_bursts``, ``top:reset_mid_traffic``,
       ``top:reset_rejections``, ``top:desc_write_error`` (disable, then idle), each with the
       link models reset with the instance. ``top:idle_while_streaming``,
       ``top:disable_before_window`` and ``top:disable_mid_window`` clear enable and wait for
       idle with bursts waiting for samples. No test runs the clear-enable, wait-for-idle and
       reset sequence with the memory left running.
     - all pass. The software sequence has no test
   * - R8
     - A single step opens only the chosen gate, so nothing reaches it, and opening the
       upstream gates too lets other carriers overrun.
     - medium
     - A single step continues every gate with a one-time trigger on the chosen gate, which
       stops every gate again through the event network.
     - ``top:debug_single_step`` (16 steps on ``DECODE_JOB`` to the end of the run)
     - passes
   * - R9
     - A carrier re-enabled after five seconds looks late from its stale 32-bit time, and a
       descriptor 7.2 s ahead wraps to "now".
     - medium
     - 64-bit descriptor checks, stream time from the newest frame start for a carrier with no
       sample, a start more than 2^30 ticks ahead invalid.
     - ``unit_timeplan:far``. No top-level test has a gap of five seconds.
     - ``far`` passes. No test at the top level
   * - R10
     - With idle decoders at 2.34 Mbaud the filter tail and two passes over a 520-symbol pilot
       period put the verdict at about 5,200 cycles against 4,800.
     - high
     - Pilot periods of at most 256 data symbols, rotation of one period overlapped with the
       next, filter tail counted in the budget.
     - ``unit_symdp:latency``; ``make long``: ``long:idle_latency_slowest``,
       ``long:idle_latency_limit``, ``long:idle_latency_limit_pitch10``,
       ``long:idle_latency_limit_short_pitch``, ``long:idle_latency_limit_long_period``,
       ``long:idle_latency_limit_word_edge``, ``long:idle_latency_worst``. Bursts of one and two
       periods: ``top:idle_latency_one_period``, ``top:idle_latency_two_periods``,
       ``unit_symdp:first_chunk_one_period``, ``unit_symdp:first_chunk_two_periods``,
       ``unit_symdp:order_*``
     - ``latency`` passes, and every listed long run passed when it was last made (4,531,
       4,414 and 4,659 cycles for the last three). On commit 3045adb ``idle_latency_one_period``
       passes at 4,648 cycles and ``idle_latency_two_periods`` at 4,566
   * - R11
     - A read-to-write latency of about 11 cycles in the engine gives 287 to 330 cycles an
       iteration, and eight worst-case decodes end at about 15,100 cycles.
     - high
     - APP words forwarded to the shifter input and a constant layer order, at most about 20
       hazard cycles an iteration and 2,400 cycles a worst-case decode.
     - ``unit_ldpc:zc192_full_rows`` (214 cycles an iteration, at most 2,344 a job),
       ``top:eight_ends_ci`` (the plan at rate 3, every decode at 10 iterations);
       ``make long``: ``long:full_load_latency``, ``long:full_load_latency_long_period``
     - all pass (``full_load_latency`` in ``make long``, ``full_load_latency_long_period``
       alone)
   * - R12
     - After eight long bursts end together, each carrier's next two bursts need 18 LLR
       buffers against 12, and rate recovery would stall the shared datapath.
     - high
     - Sixteen LLR buffers reserved before a burst's first data chunk. A burst without one
       waits in its pages.
     - ``unit_symdp:no_buffer``, ``top:eight_ends_two_more`` (k = 3, verdicts within 10,261
       cycles, at most 14 of 16 LLR buffers in use), ``top:eight_ends_two_more_half_rate``
       (k = 4, within 10,326 cycles, at most 12 of 16)
     - all pass
   * - R13
     - A symbol-spaced differential correlation of a 128-symbol UW misses about 2.6% of bursts
       at -3 dB against at most 2 in 2,000.
     - high
     - The detector's form is chosen from the model's miss and false-alarm curves at the
       rate-1/5 operating point, and the UW length of that test is stated.
     - ``unit_detect:acquisition`` (2 misses, 0 false); ``make long``:
       ``long:acquisition_run`` (1 miss, 0 false)
     - both pass
   * - R14
     - Decision-directed Es/N0 is biased by +3.3 dB at 0 dB, pilots alone spread by about 1 dB,
       and an ideal estimator still puts 4% of reports outside ±0.5 dB.
     - high
     - An estimate over all data symbols with a bias table per modulation, and the statistic
       for ±0.5 dB stated before measurement.
     - ``unit_demap:esn0_accuracy_qpsk``, ``_8psk``, ``_16apsk`` (converged),
       ``unit_demap:esn0_combined_accuracy_8psk_5db`` (not converged); ``make long``:
       ``long:esn0_sweep_*`` (six sweeps) with ``scripts/esn0_stats.py``
     - The three ``esn0_accuracy`` tests pass. ``esn0_combined_accuracy_8psk_5db`` fails
       (``xfail``). The sweeps pass as tests, but ``esn0_stats.py`` finds the 95th percentile
       missed at some points, so ``make long`` fails

Second set of cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 5 29 7 23 24 12

   * - ID
     - Failing case
     - Severity
     - Change
     - Covered by
     - State
   * - S1
     - Carriers 0 to 3 fill every cycle while disabled carriers 4 to 7 send nothing. When all
       move to a new rate at frame 10, carrier 4's first marker would be counted as frame 0 and
       its stamps would stay ten periods behind.
     - high
     - Each marker carries its frame number in ``tuser``. A carrier's first marker is placed
       against the newest marker of any carrier, and a carrier with no sample takes its stream
       time from that marker.
     - ``unit_ingest:rate_change``, ``unit_ingest:late_enable``
     - both pass
   * - S2
     - A 32-symbol UW with 256-symbol pilot pitch at about 1.3 dB: the phase error at the first
       pilot exceeds pi in about a third of bursts and the first period is rotated by a full
       turn.
     - high
     - The pilot pitch may not exceed twice the UW length, and a longer pitch is rejected as
       invalid.
     - ``unit_timeplan:checks``
     - passes
   * - S3
     - Gardner corrections from burst A's last symbols reach the datapath while it processes
       burst B, so they disturb B or make A depend on where its chunks were cut.
     - high
     - Each correction is applied at a fixed later pilot period of its own burst, and pending
       corrections are saved with the burst's state.
     - ``unit_symdp:cuts``, ``unit_symdp:cuts_stall``, ``unit_symdp:r3`` (bit-identical
       whatever the chunk cuts)
     - all pass
   * - S4
     - An overrun abort frees a burst's pages and LLR buffer while its chunk still reads them,
       so another burst's page or buffer gets two owners.
     - high
     - Only the unit holding the burst ends it. After the window notice the pool only flags the
       abort, and the datapath releases pages and buffer once the last dispatched chunk has left
       rate recovery. The datapath decides once, when it takes up the burst's last period, which
       needs every word of that period stored. A later abort is moot and the burst is decoded, so
       a burst gets one outcome and no LLR abort follows its last symbol.
     - ``unit_symdp:abort_in_flight``, ``unit_symdp:abort_end_*`` (54 tests with the stall
       forms), ``unit_pool:capacity``, ``unit_raterec:abort``, ``unit_raterec:abort_sweep``,
       ``unit_raterec:abort_after_last``, the proof ``raterec/pbd_raterec_owner``
     - all pass
   * - S5
     - A rate change fetched after its frame's marker was ingested is acknowledged but never
       applied, so every later window of the carrier is misplaced.
     - high
     - A rate change is late unless its effective time is ahead of the carrier's stream time by
       the setup margin.
     - ``unit_timeplan:checks``, ``unit_timeplan:rate``
     - both pass
   * - S6
     - After a report write error the contexts stay held, so idle never comes and the instance
       cannot be reset safely while the interconnect runs.
     - high
     - When enable is cleared after a write error, bursts in flight finish, their reports are
       discarded and counted, and their contexts are released, so idle is reached.
     - ``unit_output:write_error``, ``top:desc_write_error``,
       ``top:write_error_rejections``
     - all pass
   * - S7
     - A no-detect burst's ``release_all`` waits in the pool's holding register behind the
       datapath's releases while its report is written and its context is given to a new burst.
       The old release is then walked on the new burst and frees its pages.
     - high
     - The time plan gives a released context to a new burst only after the pool has closed it
       (the pool's registered open bits), whichever unit asked for the release.
     - ``unit_pool:reuse_release``, ``unit_timeplan:contexts_closing``,
       ``unit_timeplan:random_closing``, and the assertions ``a_free_closed`` and
       ``a_allocate_closed`` of ``pbd_timeplan_contexts`` in every test that holds the unit
     - all pass

Review of the open pool words
-----------------------------

The change that lets a slow carrier's open pool word be read before it is complete, with the
fill counted in samples, was reviewed from its specification alone before it was built. The
review worked from the requirements, the plan and the changed pages of the unit specification
only.

.. list-table::
   :header-rows: 1
   :widths: 5 29 7 23 24 12

   * - ID
     - Failing case
     - Severity
     - Change
     - Covered by
     - State
   * - P1
     - The idle worst case at rate 7 (last period of 256 data symbols and a block of 15, last
       symbol centre on a sample, final parity check over every row) adds up to 4,898 cycles,
       and the budget's summary row showed a figure that counted a saving not yet built.
     - high
     - The budget states the design's own figure and the miss. The ready test of a burst's
       last segment waits for the exact last needed sample once the timing offset of that
       segment is known, which removes one sample of wait (128 cycles at rate 7).
     - ``long:idle_latency_worst``, ``long:idle_latency_limit_word_edge``,
       ``long:idle_latency_limit_long_period``, ``unit_symdp:latency``
     - see :doc:`known_issues`
   * - P2
     - A decode without a codeword whose only failing row is the last one checked also runs the
       full parity check, and then took the combined Es/N0 path (70 cycles), longer than the
       decoder-aided one.
     - medium
     - The combined estimate is formed when the burst's sums are stored, so its report follows
       the engine result within 4 cycles.
     - ``unit_demap:esn0_combined_latency``, ``unit_demap:esn0_combined_early_result``
     - both pass
   * - P3
     - The budget's summary table and the datapath page's latency table disagreed with the
       detailed worst case.
     - medium
     - The summary refers to the detailed table, and the datapath page gives only its own step.
     - documents only
     - no test
   * - P4
     - The eight-burst figure (about 12,100 cycles) was below what its own steps give.
     - medium
     - Stated as about 13,000 cycles with its arithmetic.
     - ``long:full_load_latency``, ``long:full_load_latency_long_period``
     - both pass
   * - P5
     - An open-word write queued just before its burst's ``release_all`` is taken after a freed
       page has gone to another burst, and overwrites that burst's word.
     - medium
     - Storing stops when the release engine takes the release, before any page is freed, and a
       queued write of a burst that no longer stores is dropped when it is taken.
     - ``unit_pool:open_word_release``
     - pass
   * - P6
     - ``complete`` and "page finished" fired on the first open write of a burst's last word,
       so a symbol could depend on read timing and a page could be freed with samples still due.
     - medium
     - Both are defined on the sample count.
     - ``unit_pool:open_word_walk`` and the fill check of every pool test
     - pass
   * - P7
     - The bandwidth text said the higher write rate occurs once; it recurs at every slow window
       end (136 of every 255 samples).
     - low
     - Text and figures corrected (peak about 0.53 writes a cycle).
     - ``unit_pool:open_word_bandwidth``, ``top:full_rate_open_word``
     - both pass
   * - P8
     - The datapath's ready rule still said "every word of its next segment".
     - low
     - Stated in samples.
     - documents only
     - no test

Review of the fit over decoded symbols
--------------------------------------

The Es/N0 fit over decoded symbols (Fit over decoded symbols in :doc:`units/demap`) was
reviewed from its first specification before its RTL was merged. The review worked from the
requirements and the pages of the demapper, the engine, the specification and the interface
only. That first specification skipped the walk when a deadline test on ``i_sample_count``
failed or the walker was busy, and stored the symbols in pages of a shared ring.

.. list-table::
   :header-rows: 1
   :widths: 5 29 7 23 24 12

   * - ID
     - Failing case
     - Severity
     - Change
     - Covered by
     - State
   * - F1
     - A QPSK burst of 1,000 data symbols at rate 2 is walked when it runs freely, but an element
       stop held for 4,000 cycles after its last LLR makes the deadline test fail, so the stopped
       run reports another Es/N0. The busy walker, the freshness of pages and a later pass into
       the bank made the choice depend on timing in the same way.
     - high
     - The choice depends only on the decode: every converged burst is walked, in the order of
       the results. Each
       context has a store region of its own, and an engine's next result is taken only after
       the walk of its previous one, so no bank is written while a walk needs it.
     - ``top:debug_stop_same_reports``, ``unit_demap:fit_back_to_back``,
       ``unit_demap:fit_all_contexts``, ``unit_demap:fit_rate7``
     - pass
   * - F2
     - A 1,000-symbol burst at rate 7 among seven busy faster carriers finds 14 of its 16 pages
       overwritten at its walk, and a fit over about 100 symbols is reported with a 95th
       percentile near 0.9 dB.
     - medium
     - No shared ring. The first 1,024 data symbols of each context are kept in its own region,
       which only its own burst writes.
     - ``unit_demap:fit_all_contexts``, ``unit_demap:fit_store_limit``
     - pass
   * - F3
     - The 8PSK point at angle 0 has ``c = 4096``, which wraps to -4096 in a 13-bit coefficient,
       so a quarter of the symbols are fitted with the wrong sign and the fit reads about 5 dB low.
     - medium
     - 16-bit coefficients, which also bring the unit energy of the points within 4 x 10^-5.
     - ``unit_demap:esn0_sweep_8psk``, ``unit_demap:fit_one_pilot_8psk``
     - pass
   * - F4
     - At rate 7 a burst with 2,048 stored symbols needed its result within about 2,400 cycles of
       its end, so only decodes of one or two iterations were walked, and a second result during
       a walk of 2,078 cycles was never walked.
     - medium
     - The walk takes one segment of 32 symbols a cycle over at most 1,024 symbols, and results
       are queued. Every converged burst is walked, also at rate 7 (Review of the chunk order,
       the segment walk and the time base below).
     - ``unit_demap:fit_rate7``, ``unit_demap:fit_back_to_back``,
       ``top:idle_latency_rate6_two_periods``, ``long:idle_latency_rate6_worst``,
       ``long:full_load_latency_rate6``
     - pass
   * - F5
     - Eight one-iteration decodes of one engine during one walk wrap the 3-bit pass number, so
       a check of the pass at the end of the walk can pass on another burst's bits.
     - low
     - The engine is held from the walk's start to its end, so no column of the walked bank
       arrives. Assertions check it.
     - ``a_bank_untouched`` and ``a_bank_kept`` in every demapper and top-level test
     - no firing
   * - F6
     - An 8PSK burst of an all-zero payload has every symbol on point 0, and without noise
       ``P - F`` is zero.
     - low
     - The conversion limits the noise to one unit.
     - none
     - no test
   * - F7
     - A walk runs up to about 560 cycles with no gated handshake, so the debug unit could count
       the demapper as quiet and set STOPPED in the middle of it.
     - low
     - The demapper's state byte counts the walk's store reads, and the two new beats are
       listed among the ungated signals.
     - ``top:debug_stop_continue``, ``top:debug_single_step``
     - pass
   * - F8
     - The interface said that a 16APSK burst with labels other than the reset labels reports the
       combined estimate, but the walk fits such a burst against its own labels.
     - low
     - The interface says that a walked burst reports the fit for every label table.
     - ``unit_demap:fit_labels``
     - pass

Review of the chunk order, the segment walk and the time base
-------------------------------------------------------------

Three later changes were reviewed from their plans before their RTL was merged: the chunk order
of bursts of one and two periods (Bursts of one and two periods in :doc:`specification`), the
walk of every converged burst at one 32-symbol segment a cycle (Fit over decoded symbols in
:doc:`units/demap`) and the sample port that stays open until the first marker after the
reference (Time base in :doc:`interface`). The review worked from the requirements and the
project's documents only, and the fix of the held-period release in tracking was checked
against the chunk plan.

.. list-table::
   :header-rows: 1
   :widths: 5 29 7 23 24 12

   * - ID
     - Failing case
     - Severity
     - Change
     - Covered by
     - State
   * - W1
     - The idle worst case at rate 7, now walked, with a report write of 28 cycles comes to about
       4,810 cycles, and about 4,822 for 16APSK at ``Zc = 8`` with 1,024 data symbols, where rows
       cross the filler and wrap jumps within segments.
     - high
     - The walk's step is bounded at ``ceil(min(Nd, 1,024) / 32) + 56`` cycles and measured, with
       the decoded bits' jumps inside that bound. The overlapped restart is not built, so the sum
       with a 28-cycle write stays 16 cycles over the target, listed in :doc:`known_issues`.
     - ``unit_demap:fit_step_*``, ``unit_demap:fit_small_lifting``,
       ``unit_decoded:walk_cycles``, ``long:idle_latency_worst``,
       ``top:idle_latency_converged_rate7``
     - pass, sum missed
   * - W2
     - The demapper formed the UW scale at the start of the next chunk, which put a stall of
       about 20 cycles on the last chunk of a two-period burst.
     - high
     - The scale is formed before the demapper saves a chunk that ends on its UW.
     - ``top:idle_latency_two_periods``, ``unit_symdp:order_two_periods``
     - pass
   * - W3
     - A UW chunk ended on tracking's save while its UW symbols were still in tracking. An abort
       then freed the context, and a new burst in it took the stale UW symbols as its own.
     - high
     - The scheduler ends a UW chunk once both tracking and the demapper have saved it.
     - ``unit_symdp:abort_uw_hold``, ``unit_symdp:abort_uw_hold_nostall``
     - pass
   * - W4
     - A channelizer queue left by a hold while anchored, or by a long reset, survives an enable
       clear, so the first marker after the next reference can still come a frame late.
     - high
     - The ingest keeps the frame numbering across an enable clear (Keeping the frame numbering
       in :doc:`interface`). A queue carried across a reset is still the channelizer's limit
       (K1 below).
     - ``top:time_base_keep_enable_clear``, ``top:time_base_keep_stop_over_clear``,
       ``unit_ingest:keep_queue``
     - pass
   * - W5
     - A reference pulse or first marker during a stop made STOPPED fall and rise again, so
       ``IRQ_STATUS.DEBUG_STOPPED`` was set twice for one stop.
     - medium
     - The quiet rule no longer watches the ingest's time base bits.
     - ``unit_debug:stopped``, ``top:time_base_stop_two_frames``,
       ``top:time_base_stop_within_frame``
     - pass
   * - W6
     - The walk's plan reduced its adder trees 4:1 a stage and accumulated two fitted terms into
       ``F`` in one stage, against the rule of one 32-bit add a stage.
     - medium
     - The trees reduce 2:1 a stage. The accumulation of ``F`` still adds two terms in one stage,
       listed in :doc:`known_issues`.
     - ``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh pbd_demap rtl/top/top.f`` (+43.3 ps at
       commit d73a8da)
     - met, rule not
   * - W7
     - The plan's step figures assumed no extra cycles at jumps and a store read one cycle short.
     - low
     - The step is stated from its bound and measured.
     - ``unit_demap:fit_step_*``
     - pass
   * - W8
     - The one-period budget counted the restart as 5 cycles instead of about 50, and named the
       wrong largest lifting size that uses all 42 rows.
     - low
     - The budget uses the measured last chunk. One-period cases run at ``Zc`` 8, 11, 16 and 22.
     - ``top:idle_latency_one_period_zc8``, ``_zc11``, ``top:idle_latency_one_period_8psk_zc16``,
       ``top:idle_latency_one_period_16apsk_zc22``
     - pass
   * - W9
     - A UW chunk never reaches DEMAP_LLR, so the transaction granularity rule did not say when
       it ends.
     - low
     - The interface states that such a chunk ends on TRACK_SYMBOL with its last UW symbol.
     - ``top:debug_stop_uw_chunk``. A transaction step on TRACK_SYMBOL is not run.
     - pass
   * - W10
     - Relaxing ``a_resume_releases_held`` for an empty held period would hide the held-period
       release bug of one-symbol pilot blocks.
     - low
     - The relaxation is keyed on a burst of one period.
     - ``unit_symdp:resume_stop``, ``_back2``, ``_pitch1_long``, ``top:debug_step_held_period``
     - pass
   * - W11
     - The time base plan described setting ``CTRL.ENABLE`` again while stopped, which the
       interface forbids, and did not test the supported order.
     - low
     - The text is removed, and the supported order is tested.
     - ``top:enable_clear_stopped``
     - pass

Review of keeping the frame numbering
-------------------------------------

The rule that keeps the frame numbering across a clear of ``CTRL.ENABLE`` was reviewed from the
requirements and the project's documents only, before its RTL was merged. Row K8 comes from the
writing of the top-level tests of the rule.

.. list-table::
   :header-rows: 1
   :widths: 5 29 7 23 24 12

   * - ID
     - Failing case
     - Severity
     - Change
     - Covered by
     - State
   * - K1
     - A reset after a debug stop at the full input rate drops the numbering while the
       channelizer still holds the stop's queue, so every stamp after the next reference is
       whole frames late.
     - high
     - No mechanism, because a reset clears all state. The interface requires the channelizer
       to start with an empty queue after a reset, and :doc:`known_issues` lists the case.
     - ``unit_ingest:keep_reset`` (the numbering is dropped)
     - pass, limit listed
   * - K2
     - A change of ``FRAME_PERIOD`` or an off-grid reference pulse drops the numbering, and the
       first marker then carries the whole queue, while the text counted only a queue from
       before a reset.
     - medium
     - The first marker's latency counts any queue, and the channelizer must start with an
       empty one after these events.
     - ``unit_ingest:keep_period``, ``unit_ingest:keep_off_grid``
     - pass
   * - K3
     - A channelizer that pauses for a cycle with samples waiting, as AXI4-Stream allows, drops
       the numbering while its queue stays.
     - medium
     - The rule that a channelizer with samples waiting offers one in every cycle applies only
       from the clear to the first marker after the next reference.
     - ``top:time_base_keep_channelizer_restart``, ``unit_ingest:keep_gap``,
       ``unit_ingest:keep_idle_edges``
     - pass
   * - K4
     - A channelizer that renumbers its frames after a pause while the instance is enabled, and
       is then resynchronized by a clear and a set without a pause, keeps the wrong numbering.
     - medium
     - A new numbering may start only across a reset, or while the bit is clear and after a
       cycle without a beat.
     - ``top:time_base_keep_channelizer_restart``
     - pass
   * - K5
     - Each carrier's own unwrap history survived the clear, so a carrier silent for more than
       32,767 frames before it was placed 65,536 frames off, and a new enable no longer cured
       that.
     - medium
     - At the clear the ingest forgets every carrier's own previous marker and keeps the newest
       one.
     - ``unit_ingest:keep_silent``
     - pass
   * - K6
     - A stopped run whose burst window is still queued in the channelizer at an enable clear
       ends that burst overrun, while the unstopped run stores and decodes it.
     - medium
     - What a stop changes in :doc:`interface` limits the equality of the two runs to runs
       without such a clear. This was so before the change.
     - none
     - no test
   * - K7
     - The text did not give the cycles in which a port cycle without a beat counts, whether an
       off-grid reference pulse sets the frame-mismatch error, or that stream times can lie
       before ``FRAME_REF``.
     - low
     - The window runs from the completing cycle of the clearing write to the cycle in which the
       port takes the first marker, an off-grid reference pulse sets no error, and the stream
       times are stated.
     - ``unit_ingest:keep_idle_edges``, ``unit_ingest:keep_first_marker``,
       ``unit_ingest:keep_off_grid``
     - pass
   * - K8
     - A rate change on a frame of the kept numbering after the newest marker but before
       ``FRAME_REF`` was acknowledged by the model, while the time plan engine takes only the
       reference plus zero or more frame periods.
     - low
     - The invalid row of Descriptor checks states the rule, and the model follows it.
     - ``top:time_base_keep_rate_before_reference``
     - pass
