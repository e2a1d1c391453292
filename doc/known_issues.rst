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
   * - ``dv/unit/detect`` ``strong_tail``
     - An empty slot whose window holds the tail of a 20 dB burst that ended 20 symbols before
       the slot's nominal start is detected. The detector does not mask a previous burst's tail.
   * - ``dv/unit/ram`` ``random_access``
     - Fails with its own seed (1755946828): one single-port read at cycle 14046 differs from the
       testbench's array. It passed with the former common seed 7. Not yet analysed, so the fault
       may lie in the wrapper or in the testbench's timing.
   * - ``dv/unit/ram_macros`` ``random_access_macros``
     - The same check on the macro models fails with its own seed (14658147). Not yet analysed.
   * - ``dv/unit/raterec`` ``apsk8_rows``
     - Fails with its own seed (420562724) in the first cycle, before reset takes effect: an LLR
       buffer RAM (``g_buffer[5]``) is enabled with an address out of range, which
       ``a_address_in_range`` of ``pbd_ram_sp`` rejects. The enable comes from the random initial
       state, and the assertion is not held off during reset.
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
   * - ``dv/top`` ``full_load_latency``
     - The first burst of carrier 7 at -2.5 dB reports no-detect. A carrier that has had no empty
       slot since reset tests its first window against that window's own mean, which misses
       about 1.7% of bursts at the acquisition operating point.
   * - ``dv/top`` ``acquisition_run``
     - A burst of carrier 6 is rejected as over capacity, so the plan or the capacity rule needs
       a second look before the miss and false-detection counts can be read at the top level.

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
     - Met at the detector's own testbench (1 miss in 2,000 bursts, 0 false detections in 2,000
       empty slots, ``make test``). The top-level run ``acquisition_run`` (``make long``) fails
       as listed above. A carrier that has had no empty slot since reset misses about 1.7% of
       bursts at -3 dB, because its threshold then comes from each window's own mean.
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
   * - Proof of the debug stop gates
     - Not written here. ``make formal`` runs every ``.sby`` file under ``dv/formal``, so the gate
       proof joins the target when it is added in ``dv/formal/debug``.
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
     - The top-level pool wrap test assumes pages are handed out in order, which is not visible
       at the ports.
   * - Continuous integration
     - ``make check`` took 9 to 12 minutes in two runs on an 8-core machine, around the ten
       aimed at, mainly the top-level testbench build and the mutant runs. A 2-core machine
       will take several times longer.

Coverage
--------

Line and branch coverage meet the 90% target (98.9% and 98.0%, ``make coverage``). The test
plan's cover points do not all pass:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - State
   * - Payload buffers full, decode jobs waiting
     - Missed (``c_jobs_wait_for_payload_buffer``). ``payload_backpressure`` holds the payload
       stream back, but no decode job was seen waiting for a payload buffer, so the case does not
       reach what it is meant to cover.
   * - Report statuses 1 to 4
     - Missed at the top level (CRC fail, no-detect, over capacity, overrun). No passing
       top-level test produces them. ``long_then_short``, whose long burst sits near its
       threshold, is a known failure and writes no coverage.
   * - Nine further points of the plan
     - No cover property yet (listed under Coverage in :doc:`verification`).
   * - Unit testbenches
     - Not run again since the cover properties were added, so the points their units reach
       (page reuse in ``dv/unit/pool``, for example) count only from the top-level tests.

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

The 30 mutants in ``dv/mutants/mutants.tsv`` are deliberate test bugs, each applied to a copy
by ``make mutants``. None is open: 23 are killed by their unit's tests, 5 are proved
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

With the per-test seeds, the 25 simulated rows were run once with ``scripts/mutants.sh run``:
23 were killed (M31 by the cycle watchdog of ``unit_symdp:basic``), and M02 and M28 survived
as waived. The proofs of M03, M08, M11, M12 and M16 were run again and their records committed. The
proof of M03 (abc pdr on a miter at 16 pages) took 24 minutes on the shared machine, and a
first attempt was cut off at the 1,800-second limit that ``make mutants`` gives a proof whose
record no longer matches. A change to the free list may therefore need that proof run by hand
with a longer ``EQUIV_TIMEOUT``.
