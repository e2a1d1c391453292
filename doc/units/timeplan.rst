Time plan engine
================

The time plan engine (``pbd_timeplan``) reads burst and rate-change descriptors from a ring in
memory, checks each one against the carrier schedule and the decode capacity, and either turns it
into an accepted burst or reports why it was rejected. Accepted bursts get one of the 32 burst
contexts and the next sequence number of their carrier, and are broadcast once to every unit.
The broadcast also carries the context's generation, a two-bit count of its allocations, which
lets the pool and the datapath tell a reused context from its previous burst. Rate changes are
kept in a per-carrier schedule and passed to the ingest, which applies each from its effective
frame start on (Carriers and rate changes in :doc:`ingest`).

The engine is split into five blocks, one module each:

========================== =============================================================
Module                     Function
========================== =============================================================
``pbd_timeplan_fetch``     AXI4 read requests, beat assembly, ring and credit accounting
``pbd_timeplan_check``     16-stage pipeline of field checks and NR code parameters
``pbd_timeplan_decide``    carrier schedule, late, overlap and rate checks, outcomes
``pbd_timeplan_capacity``  decode load of the live bursts around a new burst end
``pbd_timeplan_contexts``  free list of the burst contexts
========================== =============================================================

Two helpers are used inside the check pipeline: ``pbd_timeplan_divide`` (a pipelined ceiling
quotient by compare and subtract, for the pilot blocks and the last coded column) and
``pbd_timeplan_frame_check`` (a serial remainder that tests whether a rate change falls on a
frame start).

Ports
-----

=========================== ====== ================== ==================================================
Port                        Dir    Type               Use
=========================== ====== ================== ==================================================
``i_enable``                in     1                  fetch new descriptors while set
``i_desc_base``             in     64                 ring base, 32-byte aligned (bits 4:0 are ignored)
``i_desc_size_log2``        in     5                  ring holds 2^n descriptors
``i_desc_producer``         in     32                 free-running producer index written by software
``o_desc_consumer``         out    32                 free-running consumer index kept by the engine
``i_report_size_log2``      in     5                  report ring holds 2^n reports
``i_report_consumer``       in     32                 report ring consumer index
``i_setup_margin``          in     32                 ticks a window or rate change must lie ahead
``i_frame_period``          in     32                 frame period in ticks
``i_frame_reference``       in     ``time_t``         tick of frame 0
``i_uw_length``             in     8 x 8              UW table lengths in symbols
``m_axi_ar*``, ``m_axi_r*`` both   AXI4               descriptor reads (read channels only)
``i_stream_time``           in     ``time_t`` x 8     stream time of every carrier
``i_time_valid``            in     1                  stream times are valid
``o_burst_valid``           out    1                  one-cycle broadcast of an accepted burst
``o_burst``                 out    ``burst_t``        the accepted burst
``o_rate_*``                out    ``rate_change_t``  accepted rate change to the ingest (valid/ready)
``o_outcome_*``             out    ``outcome_t``      rejection or rate acknowledgement (valid/ready)
``i_ctx_release_*``         in     ``ctx_t``          context's report is written
``i_pool_open``             in     32                 per context, the pool still holds the burst open
``o_read_error``            out    1                  one-cycle pulse on an AXI read error
``o_idle``                  out    1                  nothing in flight and every context free
=========================== ====== ================== ==================================================

A released context is held back until the pool has closed it, and only then joins the free
list (``pbd_timeplan_contexts``). The pool's own release of the burst can still wait in its
release engine when the report is written, and it would free the pages of a new burst on the
context. ``i_pool_open`` is registered on entry, so a close is seen one cycle late. An open is
never missed this way, because a context opens again only after it has been allocated. One
closed context joins the free list a cycle, the lowest first. The free count that limits
fetching counts free contexts only, so a context still closing is never fetched for.

Every output is driven from a register. ``o_idle`` is registered after the state it summarizes,
so it follows that state by one cycle. Every outcome and accepted rate change is presented on a
one-entry output register. The decision stage does not decide the next descriptor until both
registers are empty, so outcomes leave in descriptor order and a rate change is never more than
one descriptor ahead of its acknowledgement.

Descriptors
-----------

Each descriptor that you post is 32 bytes, read as two little-endian 128-bit beats. A descriptor is invalid when
any byte marked zero is not zero or when a field is outside the range given.

=========== ============================ ==================================================
Bytes       Burst (type 0x01)            Rate change (type 0x02)
=========== ============================ ==================================================
0           type                         type
1           carrier, 0..7                carrier, 0..7
2-3         tag                          tag
4           modulation 0..2              new rate k 2..7, or 0 to disable
5           rate index 0..15             zero
6           UW index 0..7                zero
7           pilot block length 1..15     zero
8-9         pilot pitch 1..256           zero
10-11       payload bits A, 24..1896     zero
12-13       data symbols, 1..16383       zero
14-15       zero                         zero
16-23       start time (ticks)           effective time, a frame start
24-31       zero                         zero
=========== ============================ ==================================================

Any other type byte is invalid. The reported ``desc_index`` is the descriptor's free-running ring
index and ``desc_type`` is the raw type byte.

Fetching
--------

The engine fetches whole descriptors in INCR bursts of 16-byte beats (``arsize`` 4, ``arid`` 0,
``arcache`` 0011). One burst holds at most eight descriptors and never crosses the end of the
ring or a 4 KB boundary. A new request is sized from the smallest of these limits:

* descriptors available (producer minus fetch index),
* slots left before the ring end and before the next 4 KB boundary,
* contexts free minus descriptors in flight (fetched and not yet decided),
* report slots left, which is ``2^report_size_log2`` minus (fetch index minus report consumer).

The size is computed in a four-stage pipeline and a request waits four cycles after the previous
one was accepted, so several reads can be outstanding while their data streams in. Every one of
these limits can only grow between two requests, so the pipelined size is never too large.
Reads return in order on one ID. A full context table or report ring therefore pauses fetching,
and no descriptor is ever dropped.

``o_desc_consumer`` advances when both beats of a descriptor have arrived without error. Clearing
``i_enable`` stops new requests, and descriptors already requested are still read and decided.
Fetching also waits for ``i_time_valid``.

While ``i_enable`` is low the carrier schedule is held clear. Every carrier is disabled, with no
pending change and no last burst, as the ingest clears its own rate state. A descriptor
decided in that time is reported invalid, so neither a burst nor a rate change is accepted.
Sequence numbers are kept, because the output unit orders reports by them across the clear.

A beat with ``rresp`` SLVERR or DECERR sets a sticky halt and pulses ``o_read_error``. Nothing of
the failed beat is used. The descriptor it belongs to and every later one are dropped and are not
consumed, remaining beats of requests already issued are accepted and discarded, and no further
request is issued until reset. A read address can still leave the port up to two cycles after
the beat with the error response. Its data is discarded and not consumed. Descriptors that
arrived before the error are decided normally.

Checks
------

Every descriptor ends with exactly one result. An accepted burst appears on ``o_burst``, and
everything else, including the acknowledgement of an accepted rate change, appears on
``o_outcome`` with no context. The first failing check, in this order, sets the status.

=================== ======================================================================
Status              Burst
=================== ======================================================================
INVALID             a field is out of range or a zero byte is not zero, the UW entry length
                    is outside 32..128 (so an entry of length 0 is invalid), the pilot pitch
                    exceeds twice the UW length, 10 K' > 9 E, the pilot block count exceeds
                    255, the total symbol count is under 128, the carrier is disabled at the
                    start time, the start time is off the carrier's sample grid
                    (start minus frame reference not a multiple of 2^k), or the start time is
                    more than 2^30 ticks after the carrier's stream time
LATE                the window start is not after stream time plus setup margin
OVERLAP             the start time is not after the end time of the carrier's previous
                    accepted burst, or the stored region crosses a pending rate change
                    (window start < effective time <= sample end)
OVER_CAPACITY       the decode load rule below fails
=================== ======================================================================

=================== ======================================================================
Status              Rate change
=================== ======================================================================
INVALID             a field is out of range or a zero byte is not zero, the effective time
                    is not the frame reference plus zero or more whole frame periods (or the
                    frame period is 0), or it is more than 2^30 ticks after the carrier's
                    stream time
LATE                the effective time is not after stream time plus setup margin
OVERLAP             the sample end of the carrier's last accepted burst is at or after the
                    effective time, or the effective time is not after the carrier's latest
                    pending change
OVER_CAPACITY       the carrier already holds two pending changes that are not yet in force
RATE_ACK            accepted, and sent to the ingest on ``o_rate``
=================== ======================================================================

The late check of a rate change is needed because the ingest applies a change at the first marker
of its carrier at or after the effective time. A change that arrived after the marker of its
effective frame would take effect a frame or more late, while the engine already decides bursts
of that frame at the new rate. Set the setup margin to cover the time from a decision until the
ingest takes the change from ``o_rate``, so that the ingest always holds the change before the
marker of its frame.

All descriptor checks use 64-bit times. Accepted bursts carry the low 32 bits of their times.

Rate schedule
-------------

Each carrier has a rate in force (disabled after reset) and up to two pending changes in
effective-time order. A burst looks up its rate at its start time. It takes the last pending
change whose effective time is at or before the start time, or else the rate in force. Because a burst whose
region crosses a pending change is rejected, every accepted burst has the same rate from its
window start to its sample end, which is the rate in force at its window start.

The window start depends on the rate, so it cannot be used to find the rate. Note that a burst
whose start time falls after a change but whose window start falls before it is reported as
OVERLAP, not INVALID, even when the change enables the carrier.

Pending changes whose effective time is at or before the carrier's stream time are moved into the
rate in force when the next descriptor of that carrier is decided. This only frees table entries,
because no later burst can have its window before the stream time. The engine never has more than
two changes per carrier whose effective time is after the stream time, which matches the two
pending entries per carrier that the ingest holds.

Region and code parameters
--------------------------

For an accepted burst at rate k, with total = UW length + data symbols + pilot blocks x pilot
length and pilot blocks = ceil(data symbols / pilot pitch):

================= ==========================================================
Field             Value
================= ==========================================================
``window_start``  start - 76 x 2^k
``end_time``      start + (2 x total - 2) x 2^k
``sample_end``    end_time + 76 x 2^k
``sample_count``  2 x total + 151
================= ==========================================================

The code parameters follow the NR subset of the specification. K' = A + 24, Kb comes from three
compares on K', and Zc is the smallest of the 43 lifting sizes up to 192 with Kb x Zc >= K',
found by comparing K' with the 43 constants Kb x Zc in parallel. Then F = 10 Zc - K', Ncb = 50 Zc,
E = data symbols x Qm, and rows = max(4, c_last - 9) with
c_last = 1 + ceil(min(E + F, Ncb) / Zc). The two ceiling quotients are computed by
compare-and-subtract pipelines of 8 and 6 stages, so no divider is built.

Decode capacity
---------------

Each burst is given a worst-case decode cost in engine cycles,
cost = 10 x (C(rows) + 20) + 200, where C(rows) is the number of BG2 circulants in the rows
decoded (8 for one row, 197 for all 42). The largest cost is 2,370 cycles, within the
2,400-cycle worst-case decode of one engine.

The rule accepts a new burst B when the costs of all live bursts whose end times are at most
H = 18,200 ticks from B's end time, plus B's own cost, sum to at most L = 21,200. Live means the
burst holds a context. The check compares all 32 live end times in parallel (wrap-safe, low 32
bits) and adds the masked costs in a 6-cycle pipeline.

The eight-burst plan
   Eight QPSK rate-1/5 bursts with A = 1896 and 4800 data symbols (Zc = 192, 42 rows, cost
   2,370) ending in the same symbol on eight carriers at k = 7 give a load of 18,960, which
   passes. The next bursts of the same carriers end at least 128 symbols (32,768 ticks) later and
   fall outside the window, so a plan of such groups on every carrier also passes. A ninth
   worst-case end within H of the group gives 21,330 and is rejected.

Plans on every carrier
   The rule counts live bursts on both sides of B's end, including bursts fetched ahead of time.
   When you post descriptors in end-time order, a burst is checked before any later one is
   live, so a plan passes when no interval of length H that ends at a burst's end holds more
   than L of cost. For rate-1/5 bursts of 26 rows (cost 1,750) that is at most 12 ends in any
   18,200 ticks, one end every 1,517 ticks on average over all carriers, or about 1.16 times
   one engine's worst-case throughput. Descriptors posted out of end-time order can be rejected
   earlier, because their later neighbours are already live. A plan whose worst-case decode
   demand exceeds the two engines, such as eight rate-1/5 bursts of 292 symbols ending together
   every 6,016 ticks (14,000 cycles of decoding every 6,016 ticks), is rejected whatever the
   order, and rightly so.

Why every accepted plan meets 15,000 cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst's decode job is released when rate recovery hands it to the decoder scheduler, after
the burst's last chunk has left tracking. The two engines take released jobs in end-time order
and never preempt one. Because every new burst is checked against a window reaching H on both
sides, any interval of length H that contains burst ends holds at most L cycles of decode work.
The bound below uses these figures.

.. list-table:: Figures of the latency bound
   :header-rows: 1
   :widths: 10 10 80

   * - Figure
     - Cycles
     - Meaning and source
   * - W
     - 15,000
     - the latency target
   * - a
     - 2,842
     - last symbol to the release of a job whose last chunk finds no other last chunk waiting:
       at most 1,792 until the pool holds the last word that the datapath needs (11 samples
       at 2.34 Mbaud and the rest of the word, argued on the symbol datapath page), 1,016
       through the datapath and tracking for a last period of 271 symbols (``eight_worst`` in
       ``dv/unit/symdp``, ``make test``) and 34 through the demapper, rate recovery and
       scheduler (``idle_latency_limit``, ``make long``)
   * - b
     - 669
     - largest spacing measured between the releases of last chunks of the longest periods
       (271 symbols) that wait together. Eight such bursts leave tracking 1,016 to 5,650 cycles
       after their last samples, 661 to 663 cycles apart (``eight_worst``), and 669 cycles
       apart at the top level (``full_load_latency_long_period``).
   * - cost
     - 2,370
     - largest decode cost, against 2,364 cycles measured from the engine's acceptance to the
       report (``idle_latency_limit``)

The bound relies on two properties of the datapath and tracking, which they must keep for every
plan the rule accepts:

* A job whose last chunk finds no other last chunk waiting is released within a of its burst's
  last symbol.
* Last chunks that wait together are read back to back in end-time order, and each of their
  jobs is released within b of the one before. Such a run holds the jobs of at most eight
  bursts, one a carrier, as when eight bursts end together.

A chunk of a later burst goes ahead of B's only when B's chunk is not yet ready, so a burst
ahead of B in a run ends at most 1,792 cycles after B, and the first job of a run is released
within a of the last symbol of every burst in the run. The k-th job of a run is therefore
released within a + (k - 1) x b of the last symbol of each of its bursts, which is 2,842 to
7,525 cycles for eight bursts that end together.

Take any burst B, and suppose that every burst that ended more than W before B met the target,
so its job was finished by B's last symbol. Let u be the last instant, at or after B's last
symbol, at which an engine is idle before B starts, or B's last symbol if there is none. From u
until B starts, both engines are busy.

If u comes less than a after B's last symbol, every job that runs between u and B's start
belongs to a burst that ended less than W before B, or at most a after it. A job of a later
burst starts only before B is released, so it was released before B's run began or it was ahead
of B in the run. All of these bursts end inside an interval of length W + a = 17,842, within H,
so their work other than B's is at most L - cost(B). B starts within (L - cost(B)) / 2 of u and
finishes within a + L/2 + cost(B)/2 <= 2,842 + 10,600 + 1,185 = 14,627 cycles of its last symbol.

If u comes a or more after B's last symbol, it falls between the releases of the i-th and
(i + 1)-th jobs of B's run, with i at least 1. Every burst outside the run that ended before B
has been released by then, within a of its last symbol. No job waits at u, so every job
released by u has started and at most one of them still runs. The engines therefore work only
on that job and on the jobs of the run released after u, at most 7 - i of them besides B,
which is at most (8 - i) x 2,370 cycles. B finishes within a + i x b + (8 - i) x 1,185 + 2,370
cycles of its last symbol, which is 14,176 for i = 1 and 516 less for each further job.

Every job of an accepted plan therefore ends within 14,627 cycles of its last symbol, with the
L and H above, as long as the two properties hold. The eight-burst plan measured 11,737 cycles
for the last verdict with last periods of 196 symbols (``full_load_latency``, ``make long``) and
12,125 cycles with last periods of 271 symbols and every decode at the iteration limit
(``full_load_latency_long_period`` from the ``make long`` list, run on its own). In the second
run the jobs were released 2,605 to 6,897 cycles after their last symbols, each within
a + (k - 1) x b.

The bound does not cover these cases:

* The first chunk of a run can also wait for a chunk of another burst that the datapath is
  already reading, because a running chunk is not cut. a has no allowance for this wait, and
  the first case above leaves 373 cycles of margin.
* A carrier at a fast rate can end a second burst while a run is read, so a run can hold more
  than eight jobs.
* A burst whose earlier periods are still unread when its last samples arrive has a last chunk
  longer than two periods, whose release can come more than b after the one before.

The 16 LLR buffers and 8 payload buffers are not tracked here.

Throughput
----------

The check pipeline accepts one descriptor per cycle. The decision stage takes one descriptor at
a time, because each decision depends on the carrier state and capacity left by the previous
one. Measured with no back-pressure, a burst descriptor takes 14.8 cycles and a rate change 72
cycles, most of which is the 64-step frame remainder.

The input carries at most 600 Msample/s, so all carriers together carry at most 0.5 symbol a
cycle. With bursts of at least 128 symbols that is at most one burst every 256 cycles, against
about 15 cycles per burst descriptor. Rate changes can happen at most once per carrier per
frame.

Assertions and formal accounting
--------------------------------

Each module ends with concurrent assertions: AR payload stable until accepted, read data only
when beats are due, single read ID, descriptor FIFO never overflowing, contexts allocated only
when free and released only when held, no free context open in the pool, free count equal to
the free map population, capacity entries never inserted during a query, output registers
stable while not accepted, and one result per decision. The top level keeps two counters (descriptors taken into the check
pipeline and descriptors decided) and asserts that decisions never pass arrivals and that every
decision produces exactly one burst broadcast or one new outcome. These counters and
properties are the starting point for a SymbiYosys proof at reduced sizes.

Verification
------------

The testbench ``pbd_timeplan_tb`` holds the ring in an AXI4 read slave model with random
``arready`` and random gaps on ``rvalid``, and drives random ready on the outcome and rate
outputs. Expected results come from a reference written in the testbench from the rules above.
The BG2 row weights for the cost come from py3gpp through the ``prepare`` script. Stream times
change only while no descriptor is being decided, and contexts are released only at those
points, so the reference sees the same state as the engine.

The slave model fails a test on any request that is not whole descriptors, crosses 4 KB or
leaves the ring. On every request the testbench checks the report-slot and context limits. A
pool model opens a context with its burst and closes it a set or random number of cycles after
its release (at once unless a test says otherwise), and a burst on a context the model holds
open fails the test.

================ ==========================================================================
Test             What it checks
================ ==========================================================================
checks           every field check with passing limits, late and overlap boundaries, the
                 check order, rate-change checks, bursts around pending changes, retirement
random_long      20,000 random descriptors near every limit with rate changes and releases
random_fast      10,000 random descriptors with no back-pressure
random_slow      5,000 random descriptors with heavy back-pressure on every channel
far              stream time above 2^32, a carrier disabled and re-enabled five seconds
                 later, starts at and beyond 2^30 ticks ahead, a rate change too far ahead
rate             change with bursts in flight and next-frame bursts in both ring orders,
                 a disable with a burst in flight, and time passing the change
rate_many        61 rate changes through a four-slot report ring consumed slowly
wrap             160 bursts through an eight-entry ring that crosses a 4 KB boundary
contexts         40 bursts with no release: fetch stops at 32, resumes by exactly the
                 number of contexts released
contexts_closing three contexts released and closed by the pool 200 cycles later: no fetch
                 150 cycles after the release, three fetches once closed, each context
                 taken again
random_closing   5,000 random descriptors with every close up to 80 cycles after its release
read_error       SLVERR on the second beat of descriptor 11: one error pulse, consumer
                 stops at 11, no further requests
disable          enable cleared with descriptors in flight: no new request, fetched
                 descriptors still decided, invalid once enable is clear
reenable         a burst and a change ahead, enable cleared, idle, new reference: every
                 carrier disabled, new changes and bursts not blocked by the old schedule
code             every A from 24 to 1896 and 4,127 random A and E values in all
                 modulations, all code fields compared
capacity         the eight-burst plan in three groups, then a ninth end in the window,
                 overlap ahead of capacity, and both edges of the window
reset            one-cycle reset in mid-traffic, then a fresh ring from index 0
throughput       back-to-back bursts and rate changes with no back-pressure
================ ==========================================================================

All eighteen tests pass. In every test the engine must be idle with all contexts free at the end,
and from the second cycle of any reset the testbench requires ``arvalid``, ``rready`` and every
valid output to be low. The link model is reset with the engine. The unit's files are part of
the line and branch coverage that ``make check`` measures over ``rtl/`` with every testbench
(Coverage in :doc:`../verification`). The unit has no formal proof, as :doc:`../known_issues`
lists under Formal proofs.

Synthesized alone with ``NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000 scripts/synth.sh
pbd_timeplan rtl/top/top.f`` (commit 3fcaf70), the unit has 74,549 cells and 14,168 flops. Before
placement (slow corner, data pins only) it misses 600 MHz by -159.9 ps on the paths from
``m_axi_rresp`` and ``m_axi_rvalid`` into the descriptor consumer index, with the port delays of
the current SDC. The worst path between registers, from the rate in force through the span
shift into the region adders of ``pbd_timeplan_decide``, has +468.7 ps. Commit 7029b71 names the
index signals of these figures without changing the logic, and was not synthesized again.

For layout, the unit is built at a reduced size through its count parameters, each of which
defaults to the full size. ``CONTEXTS`` (32) sets the context free list and the capacity sums,
``CARRIERS`` (8) the carrier schedule and the carrier check, and ``DESC_FIFO_DEPTH`` (4) the
descriptor beat queue. ``CONTEXTS`` must be a power of two from 4, because the capacity sums
take the contexts in groups of four, ``CARRIERS`` a power of two from 2 and ``DESC_FIFO_DEPTH``
at least 1. No count may exceed its full size, and elaboration stops with an error on any other
value. With ``UNIT_PARAMS="CONTEXTS 8 CARRIERS 2 DESC_FIFO_DEPTH 2"`` in the
same command, the unit has 44,961 cells and 9,543 flops, misses by -143.9 ps on the same port
paths, and its worst path between registers, in the region adders too, has +485.6 ps. Note that this is
well above the 25,000 cells that a unit layout on these machines aims at. The 16-stage check
pipeline alone holds about 4,800 flops, each stage with the whole descriptor record, and the
decision stage about 2,600 for its working registers. Neither depends on a count, so only a
shorter pipeline or narrower records would make the unit smaller. No layout has been run.
