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
   * - ``dv/unit/demap`` ``esn0_accuracy_qpsk``
     - The 95th percentile of the Es/N0 error stays within 0.5 dB only from about 6 dB up (1.09 dB
       at 0 dB), because a blind estimate over 1,000 symbols is too noisy at low Es/N0.
   * - ``dv/unit/demap`` ``esn0_accuracy_8psk``
     - As above, within 0.5 dB only from about 7 dB (1.52 dB at 0 dB).
   * - ``dv/unit/demap`` ``esn0_accuracy_16apsk``
     - As above, within 0.5 dB only from about 9 dB (1.50 dB at 0 dB).
   * - ``dv/top`` ``long_then_short``
     - Es/N0 reads 12.1 dB for a 136-symbol burst at 14 dB, outside the testbench's own ±1.5 dB
       sanity bound. The requirement covers bursts of 1,000 symbols or more only.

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
       seconds, longer than the runner's 900-second limit, so ``make long`` reports it as timed
       out. Its figures were read from the same test binary and inputs run without that limit
       (the testbench passed). It also counted 49 reports outside the model's bounds, which a
       statistics run counts rather than fails, and these have not been examined.

Targets not met or not yet measured
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Target
     - State
   * - Es/N0 within ±0.5 dB from 0 to 15 dB (bursts of 1,000 symbols or more)
     - Missed below about 6 dB (QPSK) for the 95th-percentile statistic. A decoder-aided
       re-estimate after LDPC is the planned second attempt.
   * - Implementation loss within 0.4 dB at 1% packet error rate
     - Not measured yet. The LDPC engine's fixed-point model decodes about as many frames as the
       floating-point decoder at two points (60 frames each), which is no loss measurement.
   * - Acquisition at the QPSK rate-1/5 operating point
     - Met at the detector's own testbench (2 misses in 2,000 bursts, 0 false detections in
       2,000 empty slots, every carrier's first burst included, ``make test``) and at the top
       level (1 missed burst in 2,000 and 0 false detections in 2,000 empty slots, ``acquisition_run``, run outside the ``make long`` time limit as listed
       above). The unit figure is at the limit: one of its two misses is a carrier's first burst.
   * - Timing at 600 MHz
     - Not closed. Some units were synthesized alone before layout (see the unit pages). The
       whole design has not been synthesized (``make synth``) and no layout has been run.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Feature
     - State
   * - Debug run control (monitors, event network, stop gates, single step)
     - Not built. ``o_debug_event`` is tied low and ``i_debug_event`` is unused. The debug
       register window returns ``pslverr``. The stop-and-continue corner case is untested.
   * - Formal proofs of the time plan engine, buffer manager and debug gating
     - Not written. Proof harnesses exist for the decoder scheduler's payload-buffer ownership
       and rate recovery's LLR-buffer ownership (``dv/formal``) but are not run by a make target.
   * - Coverage target (90% of lines and branches)
     - Not measured.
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
     - Fill notices can reach the datapath after a burst was released. They are ignored for
       bursts it does not hold, but a context reused while a stale notice waits could see it.
   * - Pool
     - The path that waits for a free page inside a burst is never reached by the tests, because
       the free-list prefetch refills faster than one page a cycle.
   * - Pool
     - Only two windows a carrier can be open at once. This relies on the time plan's rules.
   * - Pool
     - A burst released before its gather slot was loaded still gets a live slot. Reusing its
       context while that slot is live could write the old window's words into the new burst.
       No unit releases a burst before its window notice today, and no test covers it.
   * - Ingest
     - A carrier whose previous marker is more than 32,767 frames old is unwrapped wrongly.
   * - Time plan
     - At most two pending rate changes a carrier, and the capacity rule assumes every decode job
       is released within 3,200 cycles of the burst's last symbol.
   * - Time plan and ingest
     - The ingest clears its rate state while disabled, the time plan engine only at reset.
   * - Datapath
     - Bursts with a pilot pitch of 1 run at 0.087 symbols a cycle. At most 255 pilot blocks a
       burst (8-bit field), so longer bursts are rejected as invalid.
   * - Datapath
     - The last chunk of a slow burst takes 670 cycles to leave tracking, against the plan's
       estimate of about 530. The idle-decoder budget still holds (4,134 cycles measured by
       ``idle_latency_slowest``, ``make long``).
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
     - The 16APSK Es/N0 bias table is built for ring ratio 2.85 only, and the LLR scale comes
       from a blind estimate that runs high at low Es/N0.
   * - Rate recovery
     - An abort after a burst's last chunk is ignored and its job is still offered. The engine
       read path has a 16-to-1 multiplexer before its output register.
   * - LDPC engine
     - The converged flag can miss a codeword reached in the last iteration.
   * - Output
     - About half of its area is per-context report fields in registers, because each array is
       below the macro threshold.
   * - Reports
     - The latency field depends on timing, so a stopped and continued run differs there only.
   * - Tests
     - Every simulation starts from one fixed random initial state (seed 7). The top-level pool
       wrap test assumes pages are handed out in order, which is not visible at the ports.
   * - Tests
     - The model ends a case's sample stream a fixed tail (``tail_ticks``) after the last
       transmitted burst, so a plan that ends in empty slots must set a longer tail, as
       ``acquisition_run`` does, or its last windows never complete.
   * - Continuous integration
     - ``make check`` took 9 to 12 minutes in two runs on an 8-core machine, around the ten
       aimed at, mainly the top-level testbench build and the mutant runs. A 2-core machine
       will take several times longer.

Mutants
-------

The 30 mutants in ``dv/mutants/mutants.tsv`` are deliberate test bugs, each applied to a copy
by ``make mutants``. In the latest run 22 were killed by their unit's tests and 3 were proved
equivalent (``dv/mutants/outcomes`` names each proof). Two are waived with their reasons in
``dv/mutants/waived`` (M02, M28). Three survivors are not settled yet:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - State
   * - M11
     - An out-of-range loop iteration in the detector's correlator, expected to be equivalent. The
       eqy proof splits the module into about 7,900 partitions and has not finished.
   * - M12
     - A maximum that picks either of two equal magnitudes in the coarse estimator, expected to be
       equivalent. The eqy proof splits the module into about 61,000 partitions and has not
       finished.
   * - M17
     - A register of the 16APSK decision-directed loop that feeds only an assertion, so no output
       depends on it. The eqy proof has not finished.

The equivalence proofs run with ``scripts/mutants_equiv.sh ID`` and are not part of ``make
check`` yet.
