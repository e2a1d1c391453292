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
   * - ``dv/top`` ``descriptor_rejections``
     - A 274-symbol QPSK burst at 12 dB reports 10.47 dB, 0.03 dB below the testbench's
       ±1.5 dB sanity bound. The decoder-aided estimate is lower than the blind one wherever a
       channel decision was wrong, and the symbols of this burst reach the demapper about
       1.5 dB worse than the channel, like the top-level sweeps below.
   * - ``dv/top`` ``long_then_short``
     - A short burst's Es/N0 can fall outside the testbench's ±1.5 dB sanity bound (12.1 dB for a
       136-symbol burst at 14 dB). This is spread and not a bias of the estimator. A burst of
       100 data symbols with 2-symbol pilot blocks every 50 symbols gives, in a NumPy model of an
       ideal pilot-interpolating receiver, a mean of -0.5 dB (phase noise of the interpolated
       pilot estimates) and a standard deviation of 0.7 dB at 14 dB, so one of ten bursts
       outside ±1.5 dB is expected. The run reports 13.41, 14.41, 13.72, 13.03 and 12.09 dB for
       the first five short bursts (mean -0.67 dB), in line with that. The requirement covers bursts of 1,000 symbols or more, and
       the bound for short bursts needs to widen with the burst length.
   * - ``dv/top`` ``apsk_operating_points``
     - The 16APSK rate-0.9 burst of carrier 1 (A = 1200, 15.5 dB, rate index 12) ends with CRC
       fail after 10 iterations. The expected outcome comes from the model's receiver, which
       derotates with the true phase. The tracked symbols of this burst match those of a
       floating-point pilot-aided receiver (UW and 4-symbol pilot blocks, linear
       interpolation), and both are about 0.7 dB worse in error vector magnitude than the
       true-phase symbols. Both still decode with py3gpp's belief-propagation decoder but fail
       in the engine's fixed-point model (normalized min-sum with factor 0.75, 10 iterations),
       which needs 9 iterations even for the true-phase symbols. The demapper's LLRs of this
       burst agree with a floating-point max-log demapper on the same symbols to 0.3 LLR units
       rms, so the demapper and its scale are not the cause. The testbench's model of the
       decision-directed loop left the error vector magnitude unchanged with ``DD_GAIN`` at
       32, 64, 128 and 255. These figures come from a one-off comparison that no make target
       repeats. The burst fails with the default ratio and labels as well, and one of 16 probe
       bursts at 15.5 dB with frequency offsets up to 2% failed. A fix needs a redesign, either
       a feed-forward phase refinement over each held pilot period or another normalization
       factor in the engine (0.875 decodes this burst), to be checked against the loss targets
       first.

Long runs (``make long``)
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Reason
   * - ``dv/top`` ``acquisition_run``
     - The run simulates about 6.1 million cycles, because the capacity rule admits at most 12
       rate-1/5 burst ends in any 18,200 ticks. On a loaded 8-core machine that took 1,410
       seconds, so ``make long`` now gives each long test 7,200 seconds (``TEST_TIMEOUT``). The
       figures in the README were read from a run of the same test binary and inputs without a
       limit (the testbench passed), before that change and before the last merges of other
       units, and ``make long`` has not been run since. The run also counted 49 reports outside
       the model's bounds, which a statistics run counts rather than fails, and these have not
       been examined.

Tests to be written
-------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Design review row
     - Missing top-level test
   * - R1
     - The long burst forced to the iteration limit on one engine while four short bursts of
       its carrier finish on the other. The scheduler proof and ``dv/unit/decsched``
       ``long_burst`` cover the rule.
   * - R4
     - Eight long bursts, each followed by a 100-symbol burst and a third, with no over-capacity
       report and the peak page count reported.
   * - R5
     - All carriers at their minimum burst length back to back, with the detector backlog
       reported.
   * - R12
     - The eight-burst plan followed by two more bursts a carrier, with every latency checked.

Targets not met or not yet measured
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Target
     - State
   * - Es/N0 within ±0.5 dB from 0 to 15 dB (bursts of 1,000 symbols or more)
     - Met in the demapper's testbench for converged bursts at code rate 1/5 (``make test``,
       ``esn0_accuracy_*``, 40 bursts a point), QPSK from 0 dB, 8PSK from 2 dB and 16APSK from
       5 dB, the lowest points at which that rate decodes.
       Missed at the top level (``make long``, ``esn0_sweep_*``, 11 to 12 CRC-passing bursts a
       point with frequency, timing and phase offsets): QPSK mean error -0.35 to -0.80 dB and
       95th percentile 0.72 to 2.22 dB from 0 to 15 dB, 8PSK -0.31 to -0.66 dB and 0.65 to
       1.83 dB from 2 to 15 dB, and 16APSK -0.33 to -0.52 dB and 0.57 to 1.28 dB from 5 to 15
       dB. 185 of the 191 QPSK errors are negative, the largest
       is +0.16 dB, and the same estimator is unbiased on ideal symbols, so the symbols reach
       the demapper with a lower Es/N0 than the channel's, by a different amount per burst.
       The errors do not depend on the frequency offset or the timing fraction of the burst. A
       NumPy model of an ideal pilot-aided receiver with the sweep's burst format (128-symbol
       UW, 4-symbol pilot blocks every 200 data symbols, phase interpolated linearly between
       pilot estimates, data-aided Es/N0 over the data symbols) gives -0.76, -0.42, -0.35 and
       -0.30 dB with standard deviations of 0.57, 0.31, 0.26 and 0.25 dB at 0, 5, 10 and 15
       dB. The interpolated phase carries noise in proportion to N0 (about N0 / (3 L) for
       L-symbol pilot blocks), so the demapper's symbols are worse than the channel by a
       roughly constant amount, which matches the top-level means. The 17-tap matched filter is
       ruled out (intersymbol interference -49 dB). Smoothing the pilot phase over several
       pilot blocks in tracking would reduce both this error and the implementation loss.
   * - Implementation loss within 0.4 dB at 1% packet error rate
     - Only a reduced run of ``make loss`` was made (60 packets a point and chain, one
       simulation at a time), which cannot place the 1% points: QPSK rate 1/2 failed 5/60
       packets at 2.6 dB (95% interval 3.6% to 18%) and 2/60 at 3.0 dB (0.9% to 11%) in the
       RTL, against 0/60 at both in the floating-point model. 16APSK rate 3/4 failed 14/60 at
       11.4 dB (14% to 35%) and 1/60 at 12.0 dB (0.3% to 8.9%), against 0/60 at both. Separate
       model runs of 200 packets put the model's 1% points near 2.7 dB (5/200 at 2.5 dB, 0/200
       at 3.0 dB) and 11.3 dB (33/200 at 11.0 dB). The RTL's 1% points therefore lie above
       about 3.0 dB and 12.0 dB, a loss that is probably larger than 0.4 dB for both curves.
       It agrees with the symbol Es/N0 deficit of 0.3 to 0.8 dB that the Es/N0 sweeps measure
       and that the model above puts on the pilot phase interpolation, which the floating-point
       chain (exact phase) does not have. The full
       measurement (2,000 packets a point, steps of 0.2 dB, ``LOSS_ARGS="--jobs 2"``) has not
       been run.
   * - Acquisition at the QPSK rate-1/5 operating point
     - Met at the detector's own testbench (2 misses in 2,000 bursts, 0 false detections in
       2,000 empty slots, every carrier's first burst included, ``make test``) and at the top
       level (1 missed burst in 2,000 and 0 false detections in 2,000 empty slots, ``acquisition_run``, run outside the ``make long`` time limit as listed
       above). The unit figure is at the limit: one of its two misses is a carrier's first burst.
   * - Timing at 600 MHz
     - Not closed. The whole design has not been synthesized to the end (``make synth``, see
       below), so no whole-design slack exists. Rate recovery synthesized alone meets the clock
       before placement, and the LDPC decoder alone misses it by 486 ps (see below and the
       unit pages). No layout has been run.

Synthesis and timing
--------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Item
     - State
   * - ``make synth`` on ``pbd_top``
     - Not completed. ``syn/asap7/config.mk`` now flattens modules under 40,000 gate
       equivalents (``SYNTH_MINIMUM_KEEP_SIZE``), which leaves 66 kept modules instead of 351:
       the large units and submodules and 26 RAM wrappers. A run on the RTL of commit bd2e50f,
       on a machine shared with other syntheses and simulations, spent 54 minutes in generic
       synthesis with a peak of 7.1 GB. abc's speed script then mapped 49 of the 66
       modules in 78 minutes, the detector's correlator taking 21 of them and each LDPC
       decoder 5 to 7, and the run was still mapping. The LDPC decoder and other units have
       changed since that commit, so figures from that run hold for that commit only. The
       flow's area script (``ABC_AREA = 1``) mapped the correlator's netlist, taken from that
       run and given to abc alone, in 7 minutes with a peak of 6.2 GB, so it would shorten the
       run at some cost in delay. A whole run with it has not been made. An earlier run that
       kept all 351 modules was stopped after 87 minutes with 121 mapped, and one before it
       stopped at the flow's 4,096-bit array limit, which the configuration now raises for
       constant tables and shallow register banks.
   * - Units flattened into the top level
     - At 40,000 gate equivalents the registers (``pbd_csr``), the debug unit with its stop
       gates, the decoder scheduler and the logic of tracking and rate recovery outside their
       kept submodules are flattened into ``pbd_top``. ``make synth`` counts their cells in the
       top level and names them, and it assigns their failing paths to the unit by register
       name. Keeping every unit with the flow's ``SYNTH_KEEP_MODULES`` would separate them and
       has not been run to the end.
   * - LDPC engine, check memory read enable
     - -1,054 ps in ``pbd_ldpc`` synthesized alone, where one gate drove the read enable of
       all 78 register-file tiles of the check memory. The memory is now split into 13 groups
       of six tiles, each with its own registered enables and row addresses. The decoder
       synthesized alone (``scripts/synth.sh pbd_ldpc_decoder``) now has more than +335 ps
       of slack on these pins.
   * - LDPC engine, shift difference
     - -255 ps into ``difference_r``. Both stored-shift lookups are now made before the
       running or read-out choice, with the same pipeline length. The decoder synthesized
       alone now has +314 ps of slack there.
   * - LDPC engine, write-back slot paths
     - The decoder synthesized alone misses the clock by 486 ps (TNS -19,919 ps, 168
       endpoints). From ``p2_slot_r`` the write-back shift (``select_r``, -486 ps, +101 ps
       before) and the Q buffer read address (-155 ps, +293 ps before) now fail, through a
       single inverter on the write-back position with a 932 ps delay. The slot lookup
       change that cleared ``pending_r`` (-16 ps before) is the likely cause, and it was not
       timed on its own. The hard-decision column and iteration limit ports fail too
       (-332 ps and -176 ps), but only because the decoder was the top of that run.
   * - LDPC engine synthesized whole
     - ``scripts/synth.sh pbd_ldpc`` with the Es/N0 unit included stopped at the flow's array
       limit (``SYNTH_MEMORY_MAX_BITS``), because the adder tree of ``pbd_ldpc_esn0`` was
       written as an unpacked array of 9 x 192 registers and was taken for a memory. Each tree
       level is now a packed register of its own. The engine has not been synthesized whole
       since, and the engine figures above predate that unit.
   * - Paths of the whole design
     - Not timed, so paths that cross units, the detector's correlator, the Es/N0 estimator
       and every unit not synthesized alone have no slack figure yet.
   * - Size
     - Rate recovery alone has 254,558 cells and the detector alone 312,132, so the whole
       design is far past the 40,000 cells at which the layout goes unit by unit.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Feature
     - State
   * - Proofs of the debug read gate and event network
     - The stop gate and write gate proofs run in ``make formal``. The read gate and the event
       network have no proof, only assertions and the unit testbench.
   * - Gate-level check from X in Icarus
     - Not run.
   * - 8PSK decision-directed refinement
     - Not built. The 16APSK loop uses angle decisions only, so the ring ratio does not enter it.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Unit
     - Weakness
   * - Pool
     - The path that waits for a free page inside a burst is never reached by the tests, because
       the free-list prefetch refills faster than one page a cycle.
   * - Pool
     - Only two windows a carrier can be open at once. This relies on the time plan's rules.
   * - Pool
     - A carrier's queue of bursts waiting for a slot holds 32 entries. An entry of a burst
       that ended before its slot was loaded stays until it reaches the head, so many such
       bursts on one carrier behind a burst that waits for a slot could fill it. An assertion
       checks the room, and no unit ends a burst that early today.
   * - Ingest
     - A carrier whose previous marker is more than 32,767 frames old is unwrapped wrongly.
   * - Time plan
     - At most two pending rate changes a carrier, and the capacity rule assumes every decode job
       is released within 3,200 cycles of the burst's last symbol.
   * - Datapath
     - Bursts with a pilot pitch of 1 run at 0.087 symbols a cycle. At most 255 pilot blocks a
       burst (8-bit field), so longer bursts are rejected as invalid.
   * - Datapath
     - The last chunk of a slow burst takes 670 cycles to leave tracking, against the plan's
       estimate of about 530. The idle-decoder budget still holds (4,134 cycles measured by
       ``idle_latency_slowest``, ``make long``).
   * - Tracking
     - The 16APSK decision-directed loop restarts every pilot period and applies an update 32
       symbols after its symbol, so at a pitch of 64 it corrects only the second half of each
       period and leaves the pilot estimation error in place.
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
     - The gain can be up to about 5% high because the interpolation loses amplitude between
       samples.
   * - Demapper
     - The 16APSK Es/N0 tables are built for ring ratio 2.85 and the default labels only, and
       the LLR scale comes from a blind estimate that runs high at low Es/N0.
   * - Demapper
     - A burst whose codeword does not converge reports the blind estimate, which misses the
       95th-percentile statistic below about 6 dB (QPSK), 7 dB (8PSK) and 9 dB (16APSK). A
       data-aided estimate over the unique word and pilots for such bursts is not built.
   * - LDPC engine and demapper
     - The disagreement sum counts a repeated position (``E > N - F``) once, with the sum of its
       two LLRs, which biases the Es/N0 of such bursts slightly high at low Es/N0. The engine
       testbench does not check the sum; it is covered only through the Es/N0 reports at the
       top level.
   * - Datapath
     - The rule that a pool abort after the datapath has taken up a burst's last period is moot
       is swept only in the datapath testbench (``abort_end_*``). No top-level test makes the
       pool run out of pages while a burst's trailing words are stored. The withdrawal of an abort
       offer at the save of a finished burst is not shown to be needed, because the sweep also
       passes without it.
   * - LDPC engine
     - A decode that first reaches a codeword in its tenth iteration without settling runs a
       full check pass and takes about 2,490 cycles at Zc = 192 with 42 rows, over the
       2,400-cycle budget and above the 2,370 cycles that the capacity rule counts. The figure
       is the sum of the 2,276-cycle decode and the 214-cycle pass, each measured by
       ``zc192_full_rows``, and not measured as one decode.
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
     - A monitor hit is combinational from the stream handshake through the context copy
       lookup and the comparisons to the first network register. Its timing has not been
       checked by synthesis.
   * - Debug
     - The testbench puts burst and chunk markers on all 33 gates. At the top level only the
       symbol, LLR, hard-decision and payload gates have markers, and their wiring is checked
       only by the top-level tests with every gate open.
   * - Tests
     - The model's floating-point receiver and packet error counts use the true phase and
       frequency, so they leave out the loss of the pilot phase estimate. At 16APSK rate 0.9 this
       loss decides whether a top-level case passes.
   * - Tests
     - ``context_reuse`` allows ±3 dB on the Es/N0 report instead of ±1.5 dB, because its
       160-symbol bursts read up to 2.2 dB low (see ``long_then_short``). The model does not
       predict over-capacity rejections, so no top-level case ends a burst as over capacity, and
       only no-detect is used to free a context before reuse.
   * - Tests
     - The model ends a case's sample stream a fixed tail (``tail_ticks``) after the last
       transmitted burst, so a plan that ends in empty slots must set a longer tail, as
       ``acquisition_run`` does, or its last windows never complete.
   * - Continuous integration
     - ``make check`` took 2,262 seconds on an 8-core machine, about 15 minutes of it for five
       equivalence proofs run again on changed sources. The tests with coverage took about 25
       minutes of it. A 2-core machine will take about three times as long, within CI's limit
       only while the proof records match their sources.

Coverage
--------

Line and branch coverage meet the 90% target (99.0% and 96.8% in ``make check``, over the unit
and top-level tests). Of the test plan's cover points one is missed and nine have no cover
property yet:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - State
   * - Payload buffers full, decode jobs waiting
     - Missed (``c_jobs_wait_for_payload_buffer``). ``payload_backpressure`` holds the payload
       stream back, but no decode job was seen waiting for a payload buffer, so the case does not
       reach what it is meant to cover.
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
     - Bounded at 11 cycles from reset, which is enough for two bursts of one carrier to
       be accepted, decided and reported, but not for a context to be reused. abc pdr did not
       finish within 15 minutes, and deeper bounded runs slow down steeply.
   * - Time plan engine
     - Exactly one report per accepted burst and their order are proved where reports are made,
       in the output unit. That every fetched descriptor becomes exactly one accepted burst or
       one rejection inside the time plan engine has no proof, only the unit's tests.
   * - Buffer manager (``dv/formal/pool``)
     - Only the free list is proved, bounded at 18 cycles with 8 pages. The page tables
       and the release walk of ``pbd_pool`` have no proof, because its sizes are package
       constants and not parameters. That a released context's pages all return is checked in
       simulation only, by the page count assertion of ``pbd_pool`` and the free-list properties
       bound into every test that holds the pool.
   * - Rate recovery (``dv/formal/raterec``)
     - Bounded at 36 cycles. abc pdr did not finish within the target's time limit.
   * - Scheduler and rate recovery harnesses
     - Their properties live in the harness and are not bound into the simulations. The units'
       own assertions check related rules, not the same properties.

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

Rows M32 to M35 were drawn later for the debug unit. M33, which lets a second stop reopen a gate
that an element stop closed in mid-burst, survived its first run, and the ``restop`` test was
added for it and kills it.
