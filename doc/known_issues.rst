Known issues
============

This page lists what is still open: the tests that fail, the targets that are missed, the
features not built and the known weaknesses. A test marked ``xfail`` in its ``tests`` file runs
in every ``make test`` (``make long`` for ``dv/top/long_tests``) and is reported as a known
failure. Remove its row when it passes. Figures that meet their targets are in the README, and
how each check is run is in :doc:`verification`.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Figure and cause
   * - ``unit_demap:esn0_combined_accuracy_8psk_5db``
     - 95th percentile of 0.61 dB over 96 bursts that do not converge (0.50 dB over 500 in
       ``esn0_study.py``) against 0.5 dB, where 1.96 times the Cramér-Rao bound is 0.48 dB.
   * - ``unit_demap:residual_combined_accuracy_qpsk``, ``_8psk``, ``_16apsk``
     - With the same residuals, bursts that do not converge read low at high Es/N0 (means down
       to -0.41 dB for QPSK and 8PSK and -0.35 dB for 16APSK at 15 dB, 48 bursts a point),
       because the combined estimate keeps whole-burst sums. The 95th percentile misses at QPSK
       3, 13 and 15 dB, 8PSK 6 and 13 to 15 dB (0.52 to 0.63 dB) and 16APSK 9 and 13 to 15 dB
       (0.53 to 0.62 dB). The misses at 3, 6 and 9 dB come from spread at the Cramér-Rao edge.

``make long`` ends with an error, because the Es/N0 sweeps miss the target (below). The whole
``make long`` was last made at commit 16d8b5a. Since then only single long runs were made:
``idle_latency_worst``, ``idle_latency_rate6`` and ``idle_latency_rate6_worst`` at commit
d73a8da, ``full_load_latency_rate6`` at commit 38960fd, ``idle_latency_limit_short_pitch`` at
commit 81c984d, ``idle_latency_limit_word_edge`` and ``idle_latency_limit_long_period`` at
commit 18d3a7c, ``full_load_latency`` and ``full_load_latency_long_period`` at commit 97ecf63,
and the six Es/N0 sweeps with ``scripts/esn0_stats.py`` at commit 89e04e0. The RTL has changed
in every unit from the pool to the demapper since commit 16d8b5a, so the other long runs and
``make loss`` have not been repeated on it.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - State
   * - Es/N0 within ±0.5 dB from 0 to 15 dB, demapper alone
     - Bursts that do not converge miss the 95th percentile below 3 dB (QPSK), 6 dB (8PSK) and
       9 dB (16APSK), up to 0.75, 0.91 and 1.21 dB, where 1.96 times the Cramér-Rao bound itself
       exceeds 0.5 dB except at 8PSK 5 dB (Accuracy in :doc:`units/demap`). More UW or pilot
       symbols would lower the bound. Only the default burst format is measured.
   * - Es/N0 within ±0.5 dB from 0 to 15 dB, top level (``make long``, ``esn0_sweep_*``,
       commit 89e04e0)
     - Every mean lies within ±0.5 dB. Where the codewords converge, every point meets the 95th
       percentile except 16APSK rate 1/5 at 14 dB (0.53 dB over 42 bursts), and at 8PSK rate
       1/5 0 dB, where 7 of 42 bursts fail CRC, the mixed point reads 0.71 dB. These bursts run
       at rate 3 and are all walked (Fit over decoded symbols in :doc:`units/demap`), and the
       study of the walk gives 0.47 dB for 16APSK at 14 dB over 200 bursts, so that miss lies
       within the spread of a 42-burst statistic. Bursts that fail CRC miss where 1.96 times the
       bound of their UW and pilot symbols exceeds 0.5 dB, and also at QPSK 3 dB (rate 3/4,
       0.54 dB) and 8PSK 6 dB (rate 0.64, 0.56 dB). A known-symbol refit of bursts that do not
       converge gains nothing at those two points, so they stay missed (table below).
   * - Verdict within 4,800 cycles of the last symbol with idle decoders
     - Met in every measured run, but not by the worst-case sum of a burst of three periods or
       more. The measured runs at rate 7 took 4,566 cycles for two periods
       (``idle_latency_two_periods``), 4,524 to 4,648 for one period at ``Zc`` 8 to 22 and 4,582
       for two periods at ``Zc = 22`` on commit 3045adb (``scripts/run_tests.sh --only
       dv/top:NAME``), and 4,659 for the walked burst of ``idle_latency_worst`` on commit d73a8da
       (Bursts of one and two periods and Measured idle latency in :doc:`specification`).
       Combining the longest figure of each step, with the bound of the walk
       (``ceil(min(Nd, 1,024) / 32) + 56`` cycles) and the longest report write measured (28
       cycles), gives 4,794 cycles for two periods, 4,729 for one and 4,816 for three periods or
       more, 16 over the target (Worst case with idle decoders in :doc:`specification`). No run
       combines these figures. With a report write of 10 cycles the last sum is 4,798. The
       overlapped restart after the look-ahead block (about 48 cycles), which would cover it, is
       not built. The walk's bound rests on the decoded bits' bound of ``S + 16`` cycles, which is
       measured, not proven (below).
   * - Implementation loss within 0.4 dB (``make loss``, commit c6c08a5)
     - Met by the point estimates, -0.22 dB for QPSK 1/2 (95% interval -0.35 to -0.01 dB) and
       0.37 dB for 16APSK 3/4, but the 16APSK interval runs from 0.23 to 0.58 dB, so the run
       does not exclude a loss above 0.4 dB. More packets a point are needed (table below). How
       the loss splits by cause is under Loss by cause in :doc:`units/symdp`.
   * - Layout of every unit (``make pnr``)
     - Missed. ``make pnr`` lays out every unit in turn, but on this machine only the stop
       gates, port slices and reset pipeline, ``pbd_decsched`` and ``pbd_debug`` were laid out,
       and they meet the layout target (Layout below). Three runs were killed for memory
       (``pbd_csr``, ``pbd_ingest``, ``pbd_raterec``), four reduced units were not run, and
       ``pbd_detect`` at its reduced size and ``pbd_coarse``, ``pbd_symdp``, ``pbd_track`` and
       ``pbd_demap`` at full size do not fit in 23 GB, so ``make pnr`` fails.

.. table:: Es/N0 sweeps at commit 89e04e0, 42 bursts a point, errors in dB

   ===========  ========================================  ==============  =========================
   Sweep        CRC pass                                  Mean            p95 misses (value at dB)
   ===========  ========================================  ==============  =========================
   QPSK 1/5     42 at every point                         -0.07 to +0.01  none
   QPSK 3/4     none to 3 dB, 1 at 4, 42 from 5           -0.09 to -0.00  0.88 at 0, 0.58 at 1,
                                                                          0.62 at 2, 0.54 at 3
   8PSK 1/5     35 at 0 dB, 42 from 1                     -0.06 to +0.03  0.71 at 0
   8PSK 0.64    none to 6 dB, 31 at 7, 42 from 8          -0.08 to +0.04  0.79 at 0, 0.65 at 1,
                                                                          0.57 at 2, 0.51 at 3,
                                                                          0.56 at 6
   16APSK 1/5   none to 1 dB, 4 at 2, 38 at 3, 42 from 4  -0.19 to +0.01  0.84 at 0, 1.13 at 1,
                                                                          1.04 at 2, 0.53 at 14
   16APSK 0.48  none to 6 dB, 10 at 7, 42 from 8          -0.22 to +0.03  1.09 at 0, 1.15 at 1,
                                                                          1.36 at 2, 0.77 at 3,
                                                                          0.75 at 4, 0.86 at 5,
                                                                          0.58 at 6, 0.67 at 7
   ===========  ========================================  ==============  =========================

Every burst of every sweep was detected and reported an Es/N0, and every frequency and timing
report lay within its bound.

.. table:: Implementation loss at commit c6c08a5, 2,016 packets a point unless stopped at 100 errors

   ==================  ========================  ======================  ===============================================
   Curve and chain     Es/N0 (dB)                Failed packets          PER (95% interval)
   ==================  ========================  ======================  ===============================================
   QPSK 1/2, model     2.2, 2.4, 2.6, 2.8        128 of 1,008, 52,       12.70% (10.70 to 14.91%), 2.58% (1.93 to 3.37%),
                                                 18, 1                   0.89% (0.53 to 1.41%), 0.05% (0 to 0.28%)
   QPSK 1/2, RTL       2.0, 2.2, 2.4, 2.6        101 of 1,512, 55,       6.68% (5.47 to 8.06%), 2.73% (2.06 to 3.54%),
                                                 15, 8                   0.74% (0.42 to 1.22%), 0.40% (0.17 to 0.78%)
   16APSK 3/4, model   11.2, 11.4, 11.6          107 of 1,764, 27, 3     6.07% (5.00 to 7.28%), 1.34% (0.88 to 1.94%),
                                                                         0.15% (0.03 to 0.43%)
   16APSK 3/4, RTL     11.6, 11.8, 12.0          54, 20, 10              2.68% (2.02 to 3.48%), 0.99% (0.61 to 1.53%),
                                                                         0.50% (0.24 to 0.91%)
   ==================  ========================  ======================  ===============================================

The 1% points are 2.58 dB (2.50 to 2.64 dB) for the QPSK model, 2.35 dB (2.29 to 2.49 dB) for
the QPSK RTL, 11.43 dB (11.39 to 11.49 dB) for the 16APSK model and 11.80 dB (11.72 to
11.96 dB) for the 16APSK RTL. The run used ``LOSS_ARGS="--jobs 6 --model-jobs 2 --qpsk-rtl 2.0
2.2 2.4 2.6 --qpsk-model 2.2 2.4 2.6 2.8 --apsk-rtl 11.6 11.8 12.0 --apsk-model 11.2 11.4
11.6"`` and took 68 minutes on six cores.

Not built
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - 8PSK decision-directed loop
     - Not built and not planned. 8PSK segments get the pilot tracking and the per-segment
       correction but not the 16APSK loop, because a decision-directed estimate over 200 8PSK
       symbols at 6 dB removes only 7% of a common phase offset (``phase_study.py``).

Synthesis of units
------------------

Each unit was synthesized alone with ``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh MODULE
rtl/top/top.f`` and timed on data pins at the slow corner before placement, except rate recovery
(``scripts/synth.sh pbd_raterec``) and one LDPC engine (``SYNTH_MINIMUM_KEEP_SIZE=40000
scripts/synth.sh pbd_ldpc`` on ``rtl/common/common.f`` and ``rtl/ldpc/ldpc.f``, with the Es/N0
unit). WNS and TNS include ports at the SDC's default unit port delays (40% of the cycle, 50% on
AXI and APB inputs). ``pbd_symdp`` meets +161 ps and ``pbd_track`` +199 ps from register to
register. Runs were made on two cores for ``pbd_ingest``, ``pbd_decsched`` (modules under 40,000
flattened), ``pbd_csr`` (commit 7a2f515) and ``pbd_debug`` (commit 7a2f515, and one core at
commit f675752), on one core for ``pbd_track`` (commit c8ae8b2) and ``pbd_coarse``
(commit 5d9c537, ``SYNTH_MINIMUM_KEEP_SIZE=40000``), and on three cores for
``pbd_demap`` (commit 51022f7). Other commits were not recorded.

.. table:: Units synthesized alone at 600 MHz

   ==================  =======  ===========  ========  =========  ================================================
   Module              Cells    Area (um^2)  WNS (ps)  TNS (ps)   Worst path
   ==================  =======  ===========  ========  =========  ================================================
   ``pbd_detect``      551,205  73,222       +216      0          segment bank into the product multipliers
   ``pbd_coarse``      166,945  22,100       +210      0          segment amplitudes in the front half
   ``pbd_symdp``       267,308  36,046       -397      -95,999    ``i_mf_taps`` port into the matched filter
   ``pbd_demap``       270,526  110,305      +213      0          symbol input into the symbol pipeline's adders
   ``pbd_ingest``      30,453   4,413        +378      0          period register into the frame start product
   ``pbd_decsched``    13,150   1,731        +617      0          ``i_job_valid`` into the queue slots
   ``pbd_track``       261,488  45,166       see text  see text   register to register +201.9 ps (commit 25b3499)
   ``pbd_debug``       24,532   3,824        +342      0          ``i_address`` into the granularity registers
   ==================  =======  ===========  ========  =========  ================================================

These units were synthesized again alone with ``SYNTH_MINIMUM_KEEP_SIZE=40000`` and one core.
The pool's run was made on a working tree before the queue parameters and index names of commit
a3bc9ca, not on a commit.

.. table:: Units synthesized alone again at 600 MHz, full size

   ================  ========  ===========  =============================================  ========
   Module            Cells     Worst slack  Worst path                                     Commit
   ================  ========  ===========  =============================================  ========
   ``pbd_ldpc``      455,096   +112.9 ps    schedule head into the read pipeline           43326aa
   ``pbd_raterec``   251,351   +11.1 ps     ``i_read_buffer`` port into the macro address  42aa94e
   ``pbd_pool``      146,480   +171.9 ps    not noted                                      see text
   ``pbd_output``    73,881    +155.7 ps    not noted                                      42aa94e
   ``pbd_timeplan``  74,549    -159.9 ps    ``m_axi_r*`` ports into the receive index      3fcaf70
   ``pbd_csr``       not kept  +398.5 ps    group register to ``s_apb_prdata``             6a16c6c
   ================  ========  ===========  =============================================  ========

The time plan's miss is a path from its ``m_axi_r*`` input ports through the read response
handling into the receive index. The SDC picks its port groups by name, so these unit ports get
the 50% input delay of the instance's AXI ports. In ``pbd_top`` they are driven by the registers
of the read data slice (``pbd_skid``), so the whole design does not have this path, but a
layout of ``pbd_timeplan`` alone will miss on it until the unit registers these inputs or its
ports are renamed.

``pbd_track`` was run again after the streamed smoother gains (commit 25b3499): every endpoint
meets 600 MHz, and the worst path from a register has +201.9 ps. ``pbd_track_gains`` alone
fails on 8 paths from its ``i_pilot_pitch`` port (-62.8 ps at the 40% input delay), which
``pbd_track`` drives from a register. ``pbd_ldpc_decoder`` alone has 431,903 cells (one
core).

The whole design meets 600 MHz before placement (``make synth``, commit 4ca9fdb, slow corner,
data pins): 3,335,997 cells, 705 macros, 773,427 um^2, no failing endpoint and a worst slack of
+6.9 ps, on the demapper's refit (``u_demap/u_final/u_refit``, an inverse into the first stage
of a split multiply). The next worst paths lie in the same refit (+21.1 to +76.7 ps) and in the
LDPC schedule head (+74.1 ps). Yosys took 3 hours 22 minutes at a peak of 9.5 GB
(``NUM_CORES=3``). The margin is small, and earlier runs moved such paths by tens of
picoseconds between runs of the same RTL, so a rerun may miss by a few picoseconds. Later
commits add the count parameters and elaboration checks of ``pbd_ldpc``, ``pbd_raterec``,
``pbd_output``, ``pbd_timeplan`` and ``pbd_pool`` with full-size defaults, and a
simulation-only check in ``pbd_csr``. They were not synthesized as a whole design.

Layout
------

``make pnr`` lays out every unit of ``syn/asap7/units.mk`` in turn. The runs below were made
with ``make pnr UNIT=<module>`` on the machine of this project (8 cores, 23 GB), several at a
time and beside the whole-design synthesis, on trees with the unit RTL, SDC and flow settings
of the commit named. Detailed routing needed about 9 to 11 GB for units of 20,000 to 30,000
cells, so two such layouts beside the synthesis do not fit, and the kernel's out-of-memory killer
ended three of them. The SDC times every port from the clock pin of the unit's first flop by
name, so that flop's clock arrival stands for the one of the register outside.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - State
   * - ``pbd_reset_pipe``, ``pbd_skid`` (145 bits), ``pbd_debug_read_gate`` and
       ``pbd_debug_write_gate`` (76 bits), ``pbd_debug_gate`` (205 bits, burst and chunk)
     - Meet the layout target at both corners, 0 DRC and 0 antenna violations, and pass the
       reset check (``NUM_CORES=2 make pnr UNIT=...``, commit ea9504d for ``pbd_reset_pipe``
       and ``pbd_debug_gate``, whose cores ``UNIT_FLOW_<module>`` widens, and 7d02551 for the
       others). Worst setup slack at WC: +847.0, +512.0, +39.5, +15.2 and +14.4 ps; worst hold
       slack at BC: +25.0, +19.1, +18.3, +21.2 and +18.2 ps. The three gates' worst setup paths
       run from ``i_step`` through the gate to ``o_step_event`` or ``o_passed``, a path from an
       input port to an output port, which the unit ports' 40% delays leave 20% of the cycle.
       Each run took 3 to 7 minutes.
   * - ``pbd_decsched``
     - Meets the layout target at both corners (``NUM_CORES=3 make pnr UNIT=pbd_decsched``,
       commit 42aa94e): 12,910 cells, 1,787 um^2 at 41%, setup +315.3 ps at WC and +629.8 ps
       at BC, hold +55.6 ps at WC and +19.7 ps at BC, 0 DRC and 0 antenna violations. The
       gate-level check passes (reset from X, and the ``reset`` and ``random`` tests on the
       netlist). The run took 65 minutes beside other runs.
   * - ``pbd_debug`` (19 ungated streams, as in ``pbd_top``)
     - Meets the layout target at both corners (``NUM_CORES=3 make pnr UNIT=pbd_debug``, commit
       7d02551): 26,540 cells and 3 macros, 4,115 um^2 at 43%, setup +114.4 ps at WC and
       +552.8 ps at BC, hold +46.3 ps at WC and +14.2 ps at BC, 0 DRC and 0 antenna violations.
       The gate-level check passes (reset from X, and the ``gate_element`` and ``step`` tests
       on the netlist). The run took 95 minutes, detailed routing about 8.8 GB.
   * - ``pbd_csr`` (read path of commit 6a16c6c)
     - Not laid out on the new read path. The run at commit ab78344 (``NUM_CORES=3``) was
       killed by the out-of-memory killer in detailed routing at 12.0 GB, in its fourth
       iteration with 4,136 violations left, beside the whole-design synthesis at 9.5 GB. Unit
       synthesis gives +468.3 ps from ``s_apb_paddr`` and +398.5 ps on the worst path, from the
       group register to ``s_apb_prdata`` (Synthesis of units above). The last routed run, at
       commit 2613017 on the old read path, missed setup at WC by -5.5 ps on paths from
       ``s_apb_paddr`` to the ``s_apb_prdata`` registers.
   * - ``pbd_ingest``
     - Not laid out. The run at commit 7d02551 (``NUM_CORES=2``) was killed by the
       out-of-memory killer in detailed routing at 9.7 GB, beside the layout of ``pbd_debug``
       and unit syntheses. It was not run again.
   * - ``pbd_raterec`` (``BUFFERS 4 CONTEXTS 4 COLUMN_LANES 16``, 21,547 cells before placement)
     - Not laid out. The run at commit ab78344 (``NUM_CORES=3``) was killed by the out-of-memory
       killer in detailed routing at 10.8 GB, beside the whole-design synthesis at 9.2 GB. It
       was not run again.
   * - ``pbd_output`` (28,131 cells), ``pbd_pool`` (36,709 cells), ``pbd_timeplan`` (44,961
       cells) and ``pbd_ldpc`` (49,973 cells), at the reduced sizes of ``units.mk``
     - Not laid out, for lack of machine time and memory beside the synthesis. Before placement
       the reduced ``pbd_timeplan`` misses setup by -143.9 ps (and the full unit by -159.9 ps)
       on paths from ``m_axi_rresp`` and ``m_axi_rvalid``, which the SDC gives the 50% input
       delay of the instance's AXI ports, into the descriptor receive index, so its layout
       would miss too (Synthesis of units above). The reduced sizes and their figures are in
       the unit pages.
   * - ``pbd_detect`` (``LAGS 9 CARRIERS 2 CONTEXTS 4 OUTSTANDING 4``, 81,316 cells)
     - Not laid out. The reduced size is still past the about 60,000 cells whose detailed routing
       fits in 23 GB, because the multipliers of two lanes, the front squarers and the decision
       pipeline do not depend on a count (Reduced size for layout in :doc:`units/detect`).
   * - ``pbd_coarse``, ``pbd_symdp``, ``pbd_track``, ``pbd_demap``
     - Not laid out, and laid out at full size by ``make pnr``, which does not fit in 23 GB.
       No count brings them near a size that fits: trials with count parameters, which were not
       kept, gave 118,850 cells for ``pbd_coarse`` (3 filter taps, a 4-entry read queue),
       138,213 for ``pbd_symdp`` and 181,380 for ``pbd_track`` (4 contexts and jobs), and the
       demapper's symbol pipeline and final estimate alone hold about 150,000 cells (Synthesis
       in :doc:`units/demap`). Their arithmetic (matched filters, Farrow interpolators,
       rotators, CORDICs, the divider, the split multipliers) does not depend on a count. A
       layout below the unit level, or a machine with more memory, is needed.
   * - Gate-level unit tests
     - The unit tests run on the netlists of ``pbd_decsched``, ``pbd_ingest``, ``pbd_csr``,
       ``pbd_debug`` and ``pbd_coarse`` only. The stop gates and ``pbd_reset_pipe`` have no bench
       of their own, ``dv/unit/skid`` is built for 32 bits against the 145 of the layout, and a
       unit at a reduced size gets only the reset check. ``pbd_symdp``, ``pbd_track`` and
       ``pbd_demap`` are laid out at full size, but ``dv/unit/symdp`` and ``dv/unit/demap`` read
       signals inside their units (state registers, strobes and enumeration values of
       ``pbd_symdp``, ``pbd_track`` and ``pbd_demap_final``), which a netlist does not have, so
       these units get only the reset check too. No ``pbd_coarse`` netlist has been checked with
       its ``basic`` test yet. The data outputs that the reset check leaves out
       of the units past 40,000 cells were found by a simulation from X of their RTL as Yosys
       reads it, in Icarus, and not on a netlist. That simulation gave exactly the lists found on
       the netlists of ``pbd_decsched``, ``pbd_ingest``, ``pbd_pool`` and ``pbd_timeplan``.
   * - Top-level test on a netlist
     - Not run. The requirement asks that the synthesized netlist pass one top-level test, but
       ``make pnr`` checks each unit's netlist alone and nothing simulates the netlist of
       ``pbd_top`` from ``make synth``.
   * - Logic of ``pbd_top`` outside its units
     - Not laid out. The few registers and gates of ``pbd_top`` itself and the wires between
       units are timed only before placement, by ``make synth``.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Area
     - Weakness
   * - Demapper
     - The bound of ``S + 16`` cycles from the load to the last segment of a walk over the decoded
       banks (``pbd_demap_decoded``, ``S`` segments, ready held high) is measured, not proven.
       ``unit_decoded:walk_cycles`` asserts it for every lifting size at Qm 4 with four filler
       kinds and one set of row starts each, and reached 16 at commit 1491624
       (``scripts/run_tests.sh --only dv/unit/decoded``). Nine cycles are set-up and read
       latency. The rest comes mostly from the start, where a row whose first positions end at a
       word end, the filler start or the buffer end needs two or three reads. At the smallest
       lifting sizes the chunks of one read can average less than the 128 bits that four rows
       take a cycle (92 bits for ``A = 24`` at Zc 8), so a walk of more than 32 segments could
       fall behind one segment a cycle. Up to 32 segments the row buffers and the reads shared by
       rows hide it.
   * - Pool
     - The wait for a free page inside a burst is never reached by the tests or the free-list
       proof (Filling a burst in :doc:`units/ingest`).
   * - Pool
     - Only two windows a carrier can be open at once, which relies on the time plan's rules.
   * - Payload output
     - No latency bound is given for a payload once a burst has waited for an LLR buffer. A
       ``tready`` held low long enough fills every LLR buffer, and new bursts then wait in the
       pool and can end overrun (Payload stream in :doc:`interface`).
   * - Tracking
     - The UW chunk of a burst of two periods writes its chunk end with the last UW symbol,
       because the UW does not wait for the look-ahead block that would move the end onto it. No
       test shows the need: with that write removed, ``unit_symdp:order_two_periods``,
       ``_apsk``, ``_pilot1``, ``_pitch1`` and ``_pitch32`` still pass, although they stop the
       datapath gate for 300 cycles before the block and hold the pool reads after the UW.
   * - Datapath and demapper
     - The UW chunk of a burst of two periods is the only chunk without a data symbol. The
       demapper ends it with no LLR, and the datapath counts it done on the tracking notice
       alone. The demapper's handling of such a chunk is covered only by the top-level runs
       listed under Verdict within 4,800 cycles above and the debug stop tests.
   * - Datapath
     - LLR buffer requests go out in end-time order, but a request is held until rate recovery
       takes it, so a burst of another carrier that starts waiting later with an earlier end time
       waits behind it. Order within a carrier is kept. ``payload_hold_order`` reproduces the old
       order fault only because two descriptors of different carriers are swapped in the ring,
       and it is tuned to 16 LLR buffers and 8 payload buffers.
   * - Pool
     - At the full input rate the worst case leaves nine words waiting against a ready threshold
       of ten (``unit_pool:full_rate_all_overlap``), so a wait for a returning page at that
       moment would lower ``tready`` for a few cycles. This is untested.
   * - Pool
     - The entry of a burst that ended before its slot was loaded stays in the carrier's
       32-entry queue until it reaches the head. An assertion checks the room, and no unit ends
       a burst that early today.
   * - Ingest
     - A carrier whose previous marker is more than 32,767 frames old is unwrapped wrongly,
       unless a reset or an enable clear comes between (``unit_ingest:keep_silent``).
   * - Ingest
     - A reset drops the kept frame numbering, so a channelizer queue left by a debug stop before
       a reset delays the first marker after the next reference by its whole length. At the full
       input rate such a queue never drains, and if it reaches a frame period every stamp lies
       whole frames ahead of true time and nothing reports it. The same holds after a change of
       ``FRAME_PERIOD`` or an off-grid reference pulse. The interface requires the channelizer
       to start with an empty queue in these cases (Time base in :doc:`interface`).
       ``unit_ingest:keep_reset``, ``keep_period`` and ``keep_off_grid`` check that the numbering
       is dropped, and no top-level test holds a queue across a reset.
   * - Ingest
     - A channelizer that pauses for a cycle while it still holds a queue, or renumbers its
       frames without a pause, between an enable clear and the first marker after the next
       reference breaks the interface's rule and gets stamps whole frames off, which nothing
       reports.
   * - Latency
     - At the full input rate the channelizer never makes up a debug stop, so every later burst's
       latency field and ``MAX_LATENCY`` include the stop's length
       (``top:time_base_keep_enable_clear`` reports 18,095 cycles), as What a stop changes in
       :doc:`interface` states. Such a run misses the latency targets by design.
   * - Debug
     - The top-level testbench knows only the case's reference, so its per-cycle port checks do
       not run in a stop across a clear of ``CTRL.ENABLE``. ``enable_clear_stopped`` clears the
       enable while stopped in the supported order (clear, continue, wait for ``STATUS.IDLE``,
       set) only after the first part's stream and reports have ended, so no sample is offered
       and no burst is in flight during that stop. ``time_base_keep_stop_over_clear`` makes the
       same stop with the stream running and checks the port only from 16 cycles after the
       clear, because the interface gives no cycle from which the port takes samples past the
       closed SAMPLE_IN after a clear.
   * - Enable clear
     - The interface does not say which of the samples taken next to an enable clear are counted
       in ``DROPPED_SAMPLES``. The ``time_base_keep_*`` tests allow 16 samples either way, and
       the count ends 8 above the testbench's count after the clear when the port streams at
       the clear.
   * - Ingest
     - A sample taken while no carrier can be kept is dropped whatever the schedule does later.
       This is right only under the 12-cycle rule for rate changes, which
       ``a_uncounted_dropped`` checks in simulation and no proof covers.
   * - Enable clear
     - No bound in cycles is given for ``STATUS.IDLE`` after ``CTRL.ENABLE`` is cleared, because
       it includes the write responses of the report ring. The tests ``disable_before_window``
       and ``disable_mid_window`` require it within 4,800 cycles with no burst carrying on.
   * - Enable clear
     - A burst whose last pilot period the datapath has taken up when ``CTRL.ENABLE`` is cleared
       is decoded and reported with its verdict, not ended overrun. A burst whose detector finds
       no UW around the clear is reported no-detect or overrun, depending on timing. Either way
       it gets exactly one report.
   * - Enable clear
     - The pool's sweep of the contexts while disabled has assertions but no proof.
   * - Time plan
     - At most two pending rate changes a carrier. The latency bound of the capacity rule
       relies on release properties that are measured and argued, not proved, and excludes the
       cases listed under Decode capacity in :doc:`units/timeplan`.
   * - Time plan
     - A plan fetched well ahead may hold at most 21,200 worst-case decode cycles in any 36,400
       ticks (about 30% of the two engines), because the capacity rule counts live bursts on
       both sides of a burst's end. A plan posted in end-time order may do so in any 18,200.
   * - Datapath
     - With every sample already in the pool, pitch-1 bursts run at 0.45 symbols a busy cycle
       and pitch-32 bursts at 0.69 (``unit_symdp:throughput_pitch1``, ``throughput_pitch32``),
       and a burst holds at most 255 pilot blocks. At the full input rate every pitch keeps up,
       pitch 1 with one-symbol pilot blocks only just (0.503, ``throughput_full_pitch1_pilot1``).
   * - Datapath
     - The last chunk of a slow burst takes 1,002 cycles to leave tracking
       (``unit_symdp:latency``) against the plan's estimate of about 530, because its last two
       periods are read after its last samples (Performance in :doc:`units/symdp`).
   * - Datapath
     - Three paths hold more than one add in a stage, and they meet the clock only in the
       synthesis of the whole design at commits 8225b9c, 7ad2d5f, 8598352, c7ee4ea and 4ca9fdb, before
       placement: the reader's plan step (a compare and mux into a three-operand add, a subtract and a compare),
       the symbol generator's choice of one of 16 stored timing steps into an add and the offset
       clamp, and the save pipeline's two chained 16-bit adds. The exact last-segment wait adds a
       five-stage pipeline that is covered by simulation only, and every testbench burst gains
       exactly one sample from it. No test requires a need lowered by the bound of a step still on
       its way to be lowered again once the step is stored. Only the assertions on the lowered
       need and on stored samples and the symbol checks cover it.
   * - Datapath
     - ``pbd_fifo`` keeps ``o_ready`` and ``o_valid`` high during ``i_flush`` while it drops the
       beat. The only flush in use comes with no read outstanding.
   * - Datapath
     - The release spacing that the time plan's latency bound needs is measured only for eight
       bursts ending together at 2.34 Mbaud, and at 4.69 Mbaud (646 to 647 cycles,
       ``full_load_latency_rate6``). The bound does not cover a run's first chunk
       waiting beyond its margin, a run of more than eight jobs or a last chunk of more than two
       periods (Decode capacity in :doc:`units/timeplan`).
   * - Datapath
     - In ``pool_exhausted_trailing`` the datapath closed the burst about 100 cycles before its
       trailing word arrived (seen with prints in a copy of the design), so no top-level test
       raised an abort after the last period was taken up. Only ``unit_symdp:abort_end_*``
       sweeps that rule, and the withdrawal of an abort offer at the save of a finished burst
       is not shown to be needed.
   * - Tracking
     - The line update takes 4 cycles a block, so periods of two symbols run at the input's rate
       with no margin, and tracking grew from 173,996 to 261,488 cells. The slope clamp of the
       line update is reached only in a Python check, and the new modules have no proof.
   * - Tracking
     - A timing step now applies ``1 + ceil(30 / (pitch + pilot_length))`` periods after the
       one it was measured on (at most 16). The rule and the streamed gains were not given a
       separate design review.
   * - Tracking
     - The per-segment correction removes a constant phase error but not a slope, and the
       16APSK loop restarts every period and applies an update 32 symbols late. The smoother
       leaves 0.07 dB (QPSK 1/2 at 2.7 dB) and 0.12 dB (16APSK 3/4 at 11.3 dB) of error vector
       magnitude loss (``phase_study.py``).
   * - Tracking
     - A wrong decision folds the per-segment error back toward zero, so the correction removes
       only part of a common phase offset (56% for 16APSK at 15.5 dB, Verification in
       :doc:`units/symdp`).
   * - Tracking
     - Periods of 16 to about 32 data symbols read up to 0.14 dB high, and shorter ones are
       not corrected (Short pilot periods in :doc:`units/symdp`). No packet error rates were run
       at these pitches.
   * - Detector
     - An empty slot next to a neighbour 10 dB above the acquisition point is taken for a burst
       in 0.8% of cases and raises the noise estimate (Limitations in :doc:`units/detect`).
   * - Detector
     - A carrier's first windows after reset take the normalized test alone. One of the two
       misses of ``unit_detect:acquisition`` is such a first burst, so that figure is at the
       limit.
   * - Coarse estimator
     - The gain is 2.6% high on average and up to about 8% high, from the quadratic
       interpolation (Limitations in :doc:`units/detect`).
   * - Coarse estimator
     - The timing fit is pulled toward the detector's lag when that is not the sample nearest
       to the UW start, about 10% of bursts at -3 dB (Limitations in :doc:`units/detect`).
   * - Coarse estimator
     - The bias table holds for root-raised cosine taps with roll-off 0.25 only.
   * - Coarse estimator
     - The first data period keeps more timing error than later ones, about 0.01 dB in the
       model for the QPSK rate-1/2 loss format (Timing bias table in :doc:`units/detect`).
   * - Rate recovery
     - The column word that ``pbd_raterec_stream`` offers can change while it waits for ready,
       when a lower row's word fills. No word is lost, but the valid-stable rule is broken and
       ``a_word_stable`` checks only the marker. A fix would change the order of LLR additions.
   * - Demapper
     - The LLR scale comes from a blind estimate over the UW that runs high at low Es/N0.
   * - Time plan and demapper
     - The latency bound of the capacity rule (Why every accepted plan meets 15,000 cycles in
       :doc:`units/timeplan`) takes at most 2,370 cycles from a job's acceptance by an engine to
       its report. Every converged burst is walked, and the walk's step of up to
       ``ceil(min(Nd, 1,024) / 32) + 56`` cycles (88 for 1,024 data symbols) replaces the
       decoder-aided 60, so a converged burst at the decode limit takes about 2,450 cycles,
       and up to 88 more when its walk waits for the walk of the other engine's burst. At rate 6
       and faster the last needed sample comes about 900 cycles sooner than figure a allows,
       which is expected to pay for this, but not at rate 7, and the bound has not been redone
       with walks. No top-level run has one walk waiting for another.
   * - Demapper
     - An engine result is taken only when the output unit and the demapper are both ready, and
       Es/N0 reports from the two engines can leave in another order than their results. The
       output page does not say so, and this change of flow control had no design review.
   * - Pool
     - The rule that drops an open-word write adding no sample is never reached by a test, and
       by the queue backlog bound it cannot be in a legal plan.
   * - Demapper
     - The symbol store takes 256 register-file macros in the ASAP7 build (32 groups of 1,024 x
       18 bits tiled from ``fakeregfile_128x64``, 18 of 64 bits used). The store of two memories
       of 16,384 x 18 bits that it replaced took 71,382 um^2 when synthesized alone
       (``scripts/synth.sh pbd_demap_store``, commit 51022f7), more than the rest of the
       demapper, and the new organisation has the same macros. Several symbols in one word of a
       deeper macro would need fewer of them, but take a write mask or held symbols, and are not
       built.
   * - Latency
     - A burst of one period at rate 7 whose codeword is found in the tenth iteration, so that
       the final parity check runs over every row, has not been run. Such a decode takes 68 cycles
       more than one that settles on its codeword, as in the one-period tests (Timing in
       :doc:`units/ldpc`), which would put it past 4,800 cycles. No stimulus was found, because
       py3gpp's decoder takes only Zc of 13 or more and the iteration in which the engine finds
       a codeword depends on the LLRs of the design, which the model does not predict.
   * - Report ring
     - The idle target holds only if memory accepts the report write within a few cycles, and
       :doc:`interface` gives no bound for ``m_axi_awready`` and ``m_axi_wready``. The
       testbench's memory raises each ready at random, so no run has a longest write. The
       slowest settings of any case (ready in one cycle of five) are used by the one-period and
       two-period tests above.
   * - Demapper
     - A walk whose ``ctx`` has had no row positions from rate recovery since the walker's reset
       gives no fit, and the burst reports the decoder-aided estimate. Rate recovery sends them at
       every burst's set-up, and both units take the instance's one reset through pipes of the
       same length, so no burst of a running instance can reach this. No test reaches it.
   * - LDPC engine and demapper
     - The disagreement sum counts a repeated position (``E > N - F``) once, which biases the
       Es/N0 slightly high at low Es/N0. Only the top-level Es/N0 reports cover the sum.
   * - Loss reference
     - py3gpp's default decoder (version 0.6.0), the reference of ``floatref`` and ``make
       loss``, uses the unscaled min-sum update and loses more packets than the engine's model
       (:doc:`units/ldpc`). The engine's decoder reaches 1% 0.18 dB lower for 16APSK 3/4 and more
       than 0.2 dB lower for QPSK 1/2 with the true phase, so the measured losses understate the
       cost of tracking. The reference needs to be checked.
   * - Output
     - About half of its area is per-context report fields in flops, each array being below the
       macro threshold.
   * - Reports
     - The latency field depends on timing, so a stopped and continued run differs there only.
   * - Debug
     - A POOL_SAMPLE step while held samples drain leaves SAMPLE_IN open in the stopped state,
       offering a sample that the ingest does not take (``debug_step_held_period``). The
       Granularity rules of :doc:`interface` allow this, so the testbench accepts an open
       SAMPLE_IN while ``tready`` is low, but software that waits for every port gate to close
       would wait for ever.
   * - Debug
     - STOPPED means 256 quiet cycles with every gate closed and each engine idle or held, so a
       unit that worked longer without an ungated transfer would be reported stopped early. The
       bound is argued, not proved.
   * - Debug
     - While a symbol gate waits for its marker, the AXI gates, PAYLOAD_OUT and the HARD gates
       still close. That rate recovery never needs them to finish a burst is argued, not proved
       (exercised by ``debug_stop_burst_midburst`` and ``debug_stop_granularity``).
   * - Debug
     - A burst-granularity stop on the symbol gates can take the rest of a burst plus the idle
       latency. It is measured only on rate-2 bursts of 4,300 to 5,400 cycles (at most 2,100
       cycles to ``STOPPED``, ``debug_stop_burst_midburst``).
   * - Debug
     - At the top level only the symbol, LLR, hard-decision and payload gates have burst
       markers, and their wiring is checked only with every gate open.
   * - Debug readout
     - A decode job that waits at a closed ENGINE_JOB gate is counted in bits 4:0 of the QUEUE
       object but shows in no queue slot, engine or payload buffer owner. Stopped by a
       DECODE_JOB monitor 5 cycles after the job was taken, ``debug_stop_same_reports`` read a
       count of 1 with no valid slot and both engines idle, which fails the queue check of the
       state readout. :doc:`registers` does not say whether such a job is waiting, so that stop
       reads the contexts, buffers and engines only.
   * - Unit port timing
     - Alone, ``pbd_symdp`` and ``pbd_track`` fail only from input ports (Synthesis in
       :doc:`units/symdp`), and ``pbd_demap_symbol`` (62,223 cells, +177 ps register to
       register) only from ``i_apsk``, ``i_apsk_zero`` and ``i_apsk_one`` (-368 ps, 755
       endpoints). At the top these ports come from registers, so they are not failures.
   * - Hold at macro inputs
     - OpenSTA by hand on the ``pbd_demap`` and ``pbd_debug`` netlists of commit f675752 gives
       -60 ps hold from ``i_symbol`` and ``i_burst`` into a ``fakeregfile_64x64`` address pin at
       the SDC's 20 ps minimum input delay. This is left to hold repair in layout.
   * - LDPC engine
     - The APP read enable and read column still reach all 24 APP tiles from one gate each
       (+255.0 and +420.1 ps before placement in the decoder alone). The Q buffer now reads in
       every decoding cycle.
   * - LDPC engine layout
     - The engine is laid out only at 16 lanes, 2 slots and 16 chunks (49,973 cells before
       placement, Reduced size for layout in :doc:`units/ldpc`), where its nets reach a
       twelfth of the lanes and APP tiles. Such a layout cannot show that the full-size schedule
       head path (+112.9 ps before placement, commit 43326aa) closes after placement.
   * - Reduced layouts
     - A reduced size shortens some of the paths closest to failing at full size, so its layout
       cannot show that they close after placement. In rate recovery the worst path, from
       ``i_read_buffer`` into the buffer macro address, has +11.1 ps at full size and +388.3 ps at
       ``BUFFERS 4`` (Synthesis of rate recovery in :doc:`units/demap`). In the output unit and the
       pool, the worst paths between registers run through the 32-entry per-context reads, which
       select among four contexts at the reduced size (output +567.6 ps at full size and +726.2 ps
       reduced). The reduced units are built only by synthesis and layout and never simulated, so
       their RTL at those sizes is checked only by elaboration and, after a layout, by the reset
       check.
   * - ``make synth``
     - The flow warns of undriven wires in ``pbd_pool`` (two slang temporaries of 7 and 15
       bits), ``pbd_debug_readout`` (6 bits) and ``pbd_demap_report`` (``known_weight``).
       ``make elab`` reports none, ``u_report.weight_r`` is driven in the netlist of commit
       f675752, and the other two have not been traced.
   * - ``make synth``
     - ``pbd_csr``, the debug unit, the decoder scheduler and parts of tracking and rate
       recovery fall below 40,000 gate equivalents and are flattened into ``pbd_top``, so their
       failing paths are assigned by register name. A run with ``SYNTH_KEEP_MODULES`` has not
       finished.
   * - Lint
     - ``make lint`` checks the RTL build and the macro build (``PBD_ASAP7_MACROS``), but not
       with ``SYNTHESIS`` defined as the flow does. Verilator ``-Wall`` then gives 41 warnings on
       signals used only in assertions. slang is clean on that build.
   * - Reset fan-out
     - One ``pbd_reset_pipe`` copy resetting 16,000 flops (``scripts/synth.sh pbd_reset_fanout
       syn/asap7/reset_fanout/reset_fanout.f``) has +1,309 ps flattened and +1,314 ps with kept
       banks, and ``pbd_decsched``, ``pbd_debug`` and ``pbd_csr`` have +682, +577 and +684 ps
       from ``i_rst_n`` at 40% input delay (+1,274, +1,233 and +1,344 ps from a flop, OpenSTA by
       hand). The largest units are not checked, and no tree is timed with wire.
   * - Gate-level check
     - ``make gates`` simulates ``DFFHQx4_ASAP7_75t_R`` with a plain model (``dv/gates``),
       because the PDK's model failed the ingest netlist in Verilator 5.052 for a reason not
       found. The Icarus reset check still uses the PDK's model and holds every input low, the
       unit tests on a netlist start from random values, not from X, and in
       ``pbd_ingest`` five of the eleven checked outputs are also cleared by a low ``i_enable``.
   * - Assertions
     - Verilator 5.052 evaluates ``|=>``, ``|-> ##1``, ``$past`` and ``$stable`` wrongly on a
       signal declared inside a generate loop, after the first iteration. Such a property must
       read module-level signals (``a_schedule_cleared``) or register by hand
       (``a_job_stable``), and nothing checks this.
   * - Tests
     - The model's floating-point receiver uses the true phase and frequency, so it leaves out
       the pilot phase loss, which decides whether a 16APSK rate-0.9 top-level case passes.
   * - Tests
     - Each ``offset_edges`` case shows a margin above the 1% point, not a packet error rate.
       The 8PSK rate-2/3 point comes from 400 packets a point.
   * - Tests
     - ``debug_apb_registers`` reads contexts one word at a time, so a context reused with the
       same first two words between reads would pass. The debug stand-in of
       ``dv/top/selftest`` answers with the setup-phase value.
   * - Tests
     - A carrier re-enabled after five seconds and descriptors more than 2^30 ticks ahead are
       tested only in ``unit_timeplan:far``, so review case R9 is not covered at the top level.
   * - Tests
     - The model predicts an over-capacity rejection only when every deciding burst is
       certainly live. No case rejects a burst whose load counts bursts already in decoding,
       and only no-detect frees a context before reuse.
   * - Tests
     - A plan that ends in empty slots must set a longer ``tail_ticks``, as ``acquisition_run``
       does, or its last windows never complete.
   * - Tests
     - ``make test`` does not cover the quiesce-then-reset
       sequence with the memory left running or the implementation loss. ``eight_ends_ci``
       checks full load at rate 3 only, where the filter tail is 16 times shorter than at rate 7.
   * - Continuous integration
     - A mutant row runs again (about 100 s of CPU time) whenever a file its testbench reads
       changes. A change to the model, a case script or the register description voids 22 of
       the 29 simulated rows, about 20 minutes on 2 cores, and ``rtl/common`` voids all.
   * - Continuous integration
     - ``TEST_TIMEOUT`` (900 s), ``FORMAL_TIMEOUT`` (900 s) and ``EQUIV_TIMEOUT`` (1,800 s)
       are wall-clock limits, which a loaded 2-core machine can push a long test or proof past.
   * - Continuous integration
     - The top-level build compiles 106 C++ files (the testbench classes alone about 10 minutes
       of CPU time at Verilator's default ``-Os``), and no top-level test starts before it ends.
       The model's self-checks run twice, for ``dv/top`` and ``dv/top/selftest``.

Coverage
--------

Nine cover points of the test plan have no cover property yet, so they are not measured: a
rate change with a burst in flight, shared samples written to two bursts, a page table wrapping
within a long burst, mixed rates with gaps down to two symbols, sequence numbers skipping
rejections, every invalid rule, both rings wrapping, fetching paused on a full report ring, and
reports discarded after disable. ``c_reset_with_read`` is hit once in ``make coverage``, by
``reset_on_read``. ``reset_on_read_data`` hits it as well when run alone with coverage
(``COVERAGE=1 scripts/run_tests.sh --only dv/top:reset_on_read_data``).

Verilator counts the case lines of the table functions in ``pbd_demap_fit.sv`` (the points of
8PSK and 16APSK and ``V(n)``) as never run, so that file reads 69.5 % of lines and 74.0 % of
branches in ``make coverage`` at commit a57a7f2, although every walk of the unit testbench gives
exactly the model's result for all three modulations. ``pbd_symdp_pkg.sv`` (32.4 %),
``pbd_detect_recip.sv`` (70.6 %) and ``pbd_track_cordic.sv`` (82.4 %) also read low, and their
reason was not examined.

Formal proofs
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Weakness
   * - Output order
     - Proved at reduced size on one freely chosen pair of bursts. abc pdr had not finished
       after 25 minutes.
   * - Time plan engine
     - No proof that every fetched descriptor becomes exactly one accepted burst or rejection,
       only the unit's tests. Reports and their order are proved in the output unit.
   * - Buffer manager
     - Only the free list is proved, at 8 pages and 2 prefetched (by hand: 16 and 4 in about
       4 minutes, 128 pages unfinished after 6 minutes with yices and 11 with bitwuzla). The
       page tables and release walk have no proof, because their sizes are package constants.
   * - Rate recovery
     - Proved at 4 buffers and 4 contexts only.
   * - Induction harnesses
     - The invariants read internal registers by name and may need rewriting after a change.
       The probe runs and faults that showed each proof can fail are not repeated by a script.
   * - Scheduler and rate recovery
     - Their properties are not bound into the simulations, where only related unit assertions
       run.
   * - Event network
     - Assumes a step gate setting stable in the second and third cycles after a step command,
       which simulations assert and the four wait states of the debug window make impossible
       to break over APB (argued, not proved).
   * - Read gate
     - Assumes a link that finishes only issued reads and never holds 63 at once, which only
       the top-level tests check.

Mutants
-------

M02 and M28 are waived, with their reasons in ``dv/mutants/waived``. M11 and M12 are proved
equivalent on the mutated statement alone with the unit's own types and constants, not on the
whole module, because whole-module proofs with eqy and Yosys did not finish within
40 minutes. The M03 proof has taken up to 24 minutes on a loaded machine against the
1,800 s of ``EQUIV_TIMEOUT``, so a change to the free list may need it run by hand with a
longer limit.
