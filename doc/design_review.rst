Design review record
====================

The architecture was reviewed before design work by reviewers who had only the requirements
and the plan, and a second set of cases was later worked through the plan in the same way.
Each row gives the failing case, its severity, the change made or the reason for none, the
test or run that covers it, and the state of that test or run.

The states of unit tests, top-level tests and proofs come from the ``make check`` of one
``.ci/run`` on a clean clone of commit fd47514, read from its result lines. The states of the
long runs come from ``make long`` on commit 16d8b5a, whose figures :doc:`verification` and
the README give, ``idle_latency_limit_short_pitch`` from its run alone on commit 8af997a and
``full_load_latency_long_period`` from its run alone on the RTL of commit f675752. Between
16d8b5a and fd47514 the RTL changed in the debug gates, the pool's overrun outcome, the time
plan's context release, the datapath's abort handling and the detector's peak readback, and
the long runs were not repeated on it. A failing test is listed in :doc:`known_issues`.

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
     - ``dv/unit/decsched`` ``long_burst``; the scheduler proof ``pbd_decsched`` in
       ``dv/formal/decsched``, with ``a_progress`` as SVA; ``dv/top``
       ``limit_burst_short_followers`` (the long burst at 10 iterations on one engine while its
       carrier's four short bursts finish on the other, checked by two RESULT monitors, with
       order, payloads and latencies)
     - all three pass
   * - R2
     - A rate change and the next frame's bursts are fetched during the current frame, the
       bursts capture the old rate, a burst on a carrier being disabled never opens, and an
       accepted rate change leaks a report slot.
     - high
     - Per-carrier rate schedule in the time plan engine, rate taken at the window start,
       bursts on a disabled carrier invalid, the later of two conflicting descriptors rejected,
       a report for every rate change.
     - ``dv/unit/timeplan`` ``rate`` (with a disable), ``rate_many`` (61 changes through a
       four-slot report ring) and ``checks``; ``dv/top`` ``one_carrier_qpsk`` (rate change
       with a burst in flight), ``rate_change_ring_before`` and ``rate_change_ring_after``
       (next frame's bursts fetched ahead, both ring orders, the later of a conflicting pair
       rejected)
     - all pass
   * - R3
     - A burst's state was saved at chunk end while tracking still held its last pilot period,
       so after another burst's chunk the period was rotated with a stale estimate.
     - high
     - Units 5 to 8 keep their own per-burst state, saved as the chunk end passes each of them,
       and a burst is not dispatched again until its previous chunk has left rate recovery.
     - ``dv/unit/symdp`` ``r3`` and ``r3_stall``, bit for bit, with an assertion on the
       dispatch rule
     - both pass
   * - R4
     - Eight carriers, each with a long burst, a 100-symbol burst and a third burst: fixed
       regions run out and six third bursts are lost as over capacity.
     - medium
     - The pool is 128 pages of 256 samples, given to bursts as they fill and returned as the
       datapath consumes them.
     - ``dv/unit/pool`` ``review`` (peak 32 of 128 pages); ``dv/top``
       ``long_short_third_pages`` (the plan on eight carriers at k = 3, no over-capacity or
       overrun report, peak of 26 pages) and ``long_short_third_pages_half_rate`` (the same
       plan at k = 4, peak of 24 pages)
     - all pass
   * - R5
     - Four fast carriers with back-to-back short bursts: a detector that meets a per-carrier
       rule falls 2,000 cycles further behind every slot.
     - medium
     - A minimum burst length bounds the aggregate burst rate, and every per-burst cost is
       summed over all carriers.
     - ``dv/unit/detect`` ``acquisition`` (249 cycles a burst at UW 128 against 256);
       ``dv/top`` ``minimum_bursts_all_carriers`` (three 128-symbol bursts a carrier back to
       back on eight carriers, detector backlog polled from a DETECT monitor, peak backlog of
       2 against at most 2)
     - both pass
   * - R6
     - A debug stop of two frames: pulses arrive without a handshake, a pending rate change is
       applied early and a frame-time table overflows, so stamps are wrong after continue.
     - high
     - Frame period in a register, frame starts computed from the frame numbers carried by
       the stream, pulses only checked.
     - ``dv/unit/ingest`` ``hold`` (stream held 2.5 frames, stamps unchanged); ``dv/top``
       ``debug_stop_frames`` (stop held three frames with a rate change pending, output
       checked against the unstopped run's expectations, state readout checked before and
       after the hold)
     - both pass
   * - R7
     - Reset after a report write's first beat: the interconnect takes the next write's beat
       as the missing one and a late response publishes a report never written.
     - high
     - The links take the instance's reset. Before a reset while the interconnect runs,
       software clears enable and waits for idle.
     - ``dv/top`` ``reset_in_flight`` (a two-cycle reset with a descriptor read half
       received, a report write without its response, a payload packet half sent and both
       engines busy, then a fresh plan checked in full), ``reset_mid_bursts``,
       ``reset_mid_traffic``, ``reset_rejections`` and ``desc_write_error`` (disable, then
       idle)
     - all pass
   * - R8
     - A single step opens only the chosen gate, so nothing reaches it, and opening the
       upstream gates too lets other carriers overrun.
     - medium
     - A single step continues every gate with a one-time trigger on the chosen gate, which
       stops every gate again through the event network.
     - ``dv/top`` ``debug_single_step`` (16 steps on ``DECODE_JOB`` from a mid-burst stop to
       the end of the run, output identical to the unstopped run)
     - passes
   * - R9
     - A carrier re-enabled after five seconds looks late from its stale 32-bit time, and a
       descriptor 7.2 s ahead wraps to "now".
     - medium
     - 64-bit descriptor checks, stream time from the newest frame start for a carrier with no
       sample, a start more than 2^30 ticks ahead invalid.
     - ``dv/unit/timeplan`` ``far``. No top-level test has a gap of five seconds.
     - ``far`` passes. Not covered at the top level (see :doc:`known_issues`)
   * - R10
     - With idle decoders at 2.34 Mbaud the filter tail and two passes over a 520-symbol pilot
       period put the verdict at about 5,200 cycles against 4,800.
     - high
     - Pilot periods of at most 256 data symbols, rotation of one period overlapped with the
       next, filter tail counted in the budget.
     - ``dv/unit/symdp`` ``latency``; ``dv/top`` ``idle_latency_slowest`` (``make long``,
       3,935 cycles against 4,800) and ``idle_latency_limit`` (``make long``, 4,610 cycles at
       10 iterations), with ``idle_latency_limit_pitch10``, ``_short_pitch``, ``_long_period``
       and ``_word_edge`` at other pilot periods and timings
     - ``latency`` passes. In ``make long`` on commit 16d8b5a the slowest, limit and pitch-10
       runs pass, and ``idle_latency_limit_long_period`` (5,102 cycles, a last period of 271
       symbols) and ``idle_latency_limit_word_edge`` (4,996 cycles) fail and are marked xfail,
       so the case is covered only for last periods of up to 196 symbols (see
       :doc:`known_issues`). ``_short_pitch`` passes (4,176 cycles, commit 8af997a)
   * - R11
     - A read-to-write latency of about 11 cycles in the engine gives 287 to 330 cycles an
       iteration, and eight worst-case decodes end at about 15,100 cycles.
     - high
     - APP words forwarded to the shifter input and a constant layer order, at most about 20
       hazard cycles an iteration and 2,400 cycles a worst-case decode.
     - ``dv/unit/ldpc`` ``zc192_full_rows`` (214 cycles an iteration, at most 2,344 a job with
       the final parity check); ``dv/top`` ``full_load_latency`` (``make long``, 11,737 cycles
       against 15,000); ``dv/top`` ``eight_ends_ci`` (the same plan at rate 3 with every
       decode at 10 iterations, in ``make test``, last verdict 10,258 cycles after its last symbol)
     - ``zc192_full_rows`` and ``eight_ends_ci`` pass. ``full_load_latency`` passed in
       ``make long`` on commit 16d8b5a
   * - R12
     - After eight long bursts end together, each carrier's next two bursts need 18 LLR
       buffers against 12, and rate recovery would stall the shared datapath.
     - high
     - Sixteen LLR buffers reserved before a burst's first data chunk. A burst without one
       waits in its pages.
     - ``dv/unit/symdp`` ``no_buffer``; ``dv/top`` ``eight_ends_two_more`` (the plan at k = 3
       with 10 iterations, then two more bursts a carrier, verdicts within 10,261 cycles, at
       most 14 of 16 LLR buffers in use) and ``eight_ends_two_more_half_rate`` (the same at
       k = 4, verdicts within 10,326 cycles, at most 12 of 16 LLR buffers in use)
     - all pass
   * - R13
     - A symbol-spaced differential correlation of a 128-symbol UW misses about 2.6% of bursts
       at -3 dB against at most 2 in 2,000.
     - high
     - The detector's form is chosen from the model's miss and false-alarm curves at the
       rate-1/5 operating point, and the UW length of that test is stated.
     - ``dv/unit/detect`` ``acquisition`` (UW 128, 2 misses in 2,000 bursts and 0 false
       detections in 2,000 empty slots); ``dv/top`` ``acquisition_run`` (``make long``, 1
       missed burst in 2,000 and 0 false detections in 2,000 empty slots)
     - ``acquisition`` passes. ``acquisition_run`` passed in ``make long`` on commit 16d8b5a
   * - R14
     - Decision-directed Es/N0 is biased by +3.3 dB at 0 dB, pilots alone spread by about 1 dB,
       and an ideal estimator still puts 4% of reports outside ±0.5 dB.
     - high
     - An estimate over all data symbols with a bias table per modulation, and the statistic
       for ±0.5 dB stated before measurement.
     - ``dv/unit/demap`` ``esn0_accuracy_qpsk``, ``esn0_accuracy_8psk`` and
       ``esn0_accuracy_16apsk`` (converged bursts) and
       ``esn0_combined_accuracy_8psk_5db`` (bursts that do not converge); ``dv/top``
       ``esn0_sweep_*`` (``make long``, six sweeps from 0 to 15 dB)
     - The three ``esn0_accuracy`` tests pass. ``esn0_combined_accuracy_8psk_5db`` fails (95th
       percentile 0.61 dB against 0.5 dB) and is marked xfail, see :doc:`known_issues`. The
       six sweeps passed as tests in ``make long`` on commit 16d8b5a but miss the 95th
       percentile at some points, so that run ended with an error (see :doc:`known_issues`)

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
     - ``dv/unit/ingest`` ``rate_change`` and ``late_enable``
     - both pass
   * - S2
     - A 32-symbol UW with 256-symbol pilot pitch at about 1.3 dB: the phase error at the first
       pilot exceeds pi in about a third of bursts and the first period is rotated by a full
       turn.
     - high
     - The pilot pitch may not exceed twice the UW length, and a longer pitch is rejected as
       invalid.
     - ``dv/unit/timeplan`` ``checks``
     - passes
   * - S3
     - Gardner corrections from burst A's last symbols reach the datapath while it processes
       burst B, so they disturb B or make A depend on where its chunks were cut.
     - high
     - Each correction is applied at a fixed later pilot period of its own burst, and pending
       corrections are saved with the burst's state.
     - ``dv/unit/symdp`` ``cuts``, ``cuts_stall`` and ``r3``, bit-identical whatever the chunk
       cuts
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
     - ``dv/unit/symdp`` ``abort_in_flight`` and ``abort_end_*``, ``dv/unit/pool``
       ``capacity``, ``dv/unit/raterec`` ``abort``, ``abort_sweep`` and ``abort_after_last``,
       the ownership proof ``pbd_raterec_owner`` in ``dv/formal/raterec``
     - all pass, ``abort_end_*`` within the 74 passing tests of ``dv/unit/symdp``
   * - S5
     - A rate change fetched after its frame's marker was ingested is acknowledged but never
       applied, so every later window of the carrier is misplaced.
     - high
     - A rate change is late unless its effective time is ahead of the carrier's stream time by
       the setup margin.
     - ``dv/unit/timeplan`` ``checks`` and ``rate``
     - both pass
   * - S6
     - After a report write error the contexts stay held, so idle never comes and the instance
       cannot be reset safely while the interconnect runs.
     - high
     - When enable is cleared after a write error, bursts in flight finish, their reports are
       discarded and counted, and their contexts are released, so idle is reached.
     - ``dv/unit/output`` ``write_error``; ``dv/top`` ``desc_write_error`` and
       ``write_error_rejections``
     - all pass
   * - S7
     - A no-detect burst's ``release_all`` waits in the pool's holding register behind the
       datapath's releases while its report is written and its context is given to a new burst.
       The old release is then walked on the new burst and frees its pages.
     - high
     - The time plan gives a released context to a new burst only after the pool has closed it
       (the pool's registered open bits), whichever unit asked for the release.
     - ``dv/unit/pool`` ``reuse_release``; ``dv/unit/timeplan`` ``contexts_closing`` and
       ``random_closing``; the assertions ``a_free_closed`` and ``a_allocate_closed`` in
       ``pbd_timeplan_contexts``, which every top-level test holds
     - all pass
