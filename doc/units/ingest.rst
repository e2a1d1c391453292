Sample ingest and buffer manager
================================

Unit 1 takes the channelizer's sample stream, gives every sample an absolute time stamp and
stores the samples of every accepted burst in the shared sample pool, where the detector, the
coarse estimator and the symbol datapath read them. ``pbd_ingest`` stamps the samples.
``pbd_pool`` gathers them into pool words, owns the 128 pages and the per-burst page tables,
and arbitrates the four pool banks. The file list is ``rtl/ingest/ingest.f``, with the internal
types in ``pbd_ingest_pkg``.

Sample ingest
-------------

Time stamps
~~~~~~~~~~~

After ``i_enable`` rises, every carrier is disabled and the ingest waits for the first
``i_frame_pulse``. The value of ``i_sample_count`` in that cycle is the reference ``T_ref``
(``o_frame_reference``). The ingest keeps a running frame start, the latest
``T_ref + m * period`` at or before ``i_sample_count``, and steps it by one period when the
count reaches the next one. The reference restarts the running frame start from its own count.

The first frame marker (``tuser[0]``) ingested in a later cycle, on any carrier, is the first
marker after the reference, and it sets ``o_anchored``. If the ingest holds no frame numbering,
that marker takes the running frame start of the cycle in which it is ingested, ``S_1``, and its
frame number ``N_1`` (``tuser[16:1]``). This is right because the channelizer's latency from a
frame start to its markers is below one period and nothing holds the stream before that marker.
The ingest never holds a sample that it will drop (Flow control), and the top level keeps the
sample port open past a closed SAMPLE_IN gate while ``o_anchored`` is low. With a numbering kept
from before an enable clear (see Keeping the numbering), the first marker after the reference is
placed by its number, as every later marker is. A marker ingested in the same cycle as the pulse
belongs to the time before the reference, and its samples are dropped.

Each later marker's 16-bit frame number ``n`` is unwrapped against the previous marker of its
own carrier, or, for the first marker of a carrier after reset or after an enable clear, against
the newest marker of any carrier.
Frame ``n`` starts at ``S_1 + (n - N_1) * i_frame_period``. Sample ``i`` after a carrier's
marker is stamped ``frame_start + i * 2^k``, with ``k`` the carrier's rate in that frame.
Markers are followed on every carrier, enabled or not, so a carrier that is enabled late starts
from the right frame.

The frame start is not computed with a long multiply. A frame step ``d`` is measured against an
anchor, the newest marker whose start is already known, and ``pbd_ingest_frame_start`` forms
``anchor_start + d * period`` from two 17 by 17 bit partial products, each with two register
stages, in five cycles. ``d`` is normally 0 or 1 and must lie within ``±65535`` frames of the
anchor, which holds whenever any carrier sends markers. A carrier whose own previous marker is
more than 32,767 frames old is unwrapped wrongly, so such a carrier needs an enable clear or a
reset of the instance before it sends again.

The running frame start needs only compares and adds. The count is compared with the next
frame start in two registered 32-bit halves, and the next start is stepped by the period with
the carry into its upper half a cycle later. The running start therefore trails the count by
two cycles at each frame start. The first marker's frame start is taken one cycle after the
marker, from the compare of the marker's own cycle, so that this delay does not matter.

Later frame pulses are only checked. A later pulse must fall on a computed frame start
``T_ref + m * period`` for some whole ``m``, and a pulse elsewhere gives a one-cycle
``o_frame_mismatch`` three cycles after the pulse at ``i_frame_pulse``. A missing pulse gives
nothing, and an extra pulse one event. After the first marker, stamps depend on the frame
numbers only, so holding the stream for any length changes no stamp.

Keeping the numbering
~~~~~~~~~~~~~~~~~~~~~

A hold of the input while the time base is anchored leaves a queue in the channelizer, and at
the full input rate that queue never drains. A first marker placed by its own cycle after an
enable clear would then be whole frames late. The ingest therefore keeps its frame numbering
(the running frame start, the newest marker and the anchor) once the first marker after the
reference has been ingested. When you clear ``i_enable``, the reference, ``o_time_valid``,
``o_anchored``, the carriers, the pending changes and the stream times are cleared as after
reset, and the numbering stays. The last marker of every carrier is forgotten in the first cycle
with ``i_enable`` low, together with a marker ingested in that cycle, so each carrier's first
marker after the clear is unwrapped against the newest marker, as after reset. While the bit is
low, the running frame start keeps stepping and every marker is unwrapped and moves the anchor
as usual, so a disable of any length keeps the markers within the step range. After the bit is
set again, the first marker after the reference takes its frame start from its number.

The numbering is dropped, and the ingest is then in its state after reset, when one of these
events comes while ``i_enable`` is low, or after the bit is set again but before the first
marker after the reference has been ingested.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Input
   * - The sample port is offered no beat in a cycle
     - ``i_port_idle`` high
   * - ``FRAME_PERIOD`` is written with another value
     - ``i_frame_period`` differs from its value in the cycle before
   * - The reference pulse is off the kept frame starts
     - The count in the cycle of the registered pulse differs from the next running frame start
       (64-bit compare)
   * - Reset
     - ``i_rst_n`` low

Once the first marker after the reference has been ingested, the numbering is kept whatever
these inputs do until the next clear. ``i_port_idle`` must come from the top-level port, because
a closed SAMPLE_IN gate also empties the ingest's own input. A reference on the kept frame starts
restarts the running frame start with the same values. A marker that is in the pipeline when the
numbering is dropped no longer moves the anchor.

The top level drives ``i_enable`` from ``CTRL.ENABLE`` and registers ``!s_axis_sample_tvalid``
for ``i_port_idle``. If the write that clears the bit completes in port cycle ``C``, ``i_enable``
is low from cycle ``C+1``, and ``i_port_idle`` in that cycle reports port cycle ``C``. While the
bit is set and ``o_anchored`` is low, the sample slice and the ingest take every beat without a
wait, so a marker that the port takes in cycle ``M`` is in the input register in cycle ``M+2``,
in which ``i_port_idle`` reports port cycle ``M+1``. If ``M`` is the port cycle that takes the
first marker after the next reference, an idle port cycle from ``C`` through ``M`` therefore
drops the numbering, which is the window of the interface. A first marker after the reference
that the port takes in cycle ``C-1`` reaches the input register in ``C+1``, the first cycle with
``i_enable`` low. It was taken before the write completed, so it sets up the numbering as with
the bit set, and an idle port cycle ``C``, which ``i_port_idle`` reports in the same cycle,
already drops it. The assertions ``a_enable_clear_after_write``, ``a_port_idle_after_port`` and
``a_unanchored_sample_latency`` in ``pbd_top`` check these alignments.

Carriers and rate changes
~~~~~~~~~~~~~~~~~~~~~~~~~

A rate change (``i_rate``) names a carrier, an enable, a rate ``k`` and an effective time, which
is a frame start. Each carrier holds two pending changes. A change is applied at the first marker
of its carrier whose frame start is at or after the effective time, and the marker's own sample
already uses the new setting. If both pending changes are due at one marker, the later one wins.
The time plan engine sends a change only when its effective time lies ahead of the carrier's
stream time, and an assertion checks this on arrival. A change must reach the ingest at least
12 cycles before the marker of its frame, which the setup margin of the time plan engine covers.
Changes that arrive while ``i_enable`` is low are discarded. Clearing ``i_enable`` also disables
every carrier, empties both pending slots and drops the reference and the stream times, so the
ingest starts from the state after reset when the bit is set again, apart from a kept numbering.
The time plan engine clears its own schedule in the same way.

A sample is dropped, with a one-cycle ``o_sample_dropped``, when its carrier is disabled or has
had no marker since the reference.

Stream time
~~~~~~~~~~~

``o_stream_time[c]`` is the 64-bit stamp of the latest sample of carrier ``c`` that was passed to
the pool. Until the carrier has such a sample after enable, and again from the marker at which it
is disabled, it follows the newest frame start of any carrier. ``o_time_valid`` rises when the
first marker after the reference has been resolved.

Flow control
~~~~~~~~~~~~

A sample reaches the output queue 13 cycles after its input beat. The queue has 16 entries, and
an input beat is accepted only while the pipeline and the queue together hold fewer than 16
samples that can be kept, so ``tready`` stays high while the pool takes one sample a cycle.
A beat taken while ``i_enable`` is low, or while no carrier is enabled and no rate change is
pending or held, enters no count and is dropped, so ``tready`` stays high in that state whatever
the queue holds. Kept samples can wait in the queue behind a held pool port across an enable
clear, and they must not hold the stream while the time base waits for its first marker. A beat
reaches stage 8 nine cycles after it is taken, so under the 12-cycle rule for rate changes above
no such beat would have been kept (``a_uncounted_dropped``). ``tready`` and ``o_rate_ready`` are
low in reset.

``o_idle`` is set when no rate change is held and no sample on its way to the pool is in the
pipeline or the queue. Samples that will be dropped do not count. While no carrier is enabled
and no change is pending, as with ``i_enable`` low, the flag is set as soon as the samples kept
before have left the queue, whatever the channelizer sends.

Sample pool
-----------

Organization
~~~~~~~~~~~~

The pool holds 8,192 words of four samples (96 bits) in four single-port banks of 2,048 words.
Word address ``a`` is in bank ``a[1:0]``. The pool is divided into 128 pages of 64 words, handed
out by a free list (a counter for pages never used, then a RAM queue of returned pages with a
four-entry prefetch buffer). Every burst context has a page table of 16 entries, used as a ring:
burst page ``p`` (burst words ``64p`` to ``64p + 63``) is entry ``p mod 16``. A burst can hold at
most 16 pages at a time, so a long burst wraps its table, and as pages return to the free list it
also wraps the pool's address space.

Filling a burst
~~~~~~~~~~~~~~~

The pool learns a burst from the one-cycle ``i_burst_valid`` broadcast and queues it on its
carrier. Every carrier has two open slots, which is enough because bursts of one carrier do not
overlap and are at least 128 symbols long, so at most two windows of a carrier are open at once.
A waiting burst is loaded into a free slot about six cycles after the broadcast, and it must be
loaded before its first window sample reaches the pool (an assertion checks this). The setup
margin of the time plan engine must therefore cover at least ten samples of the carrier,
because after a stall the ingest can pass them one a cycle.

For every sample of carrier ``c``, both slots of ``c`` compute ``s = (stamp - window_start) >> k``
and take the sample if ``0 <= s < sample_count``. Overlapping windows of two bursts therefore
both store the shared samples. Four samples form word ``s / 4``, sample ``j`` at bits
``24j + 23:24j``. In the last word, positions past ``sample_count`` are zero.

Words are written one a cycle, with priority over reads. The first word of a page takes a page
from the free list and writes its page-table entry. The window opens at the burst's first
stored word.

.. list-table:: Page shortages
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - No free page at window open
     - ``o_outcome`` with ``STATUS_OVER_CAPACITY``. Nothing is stored and no notice is sent.
   * - No free page later, or 16 pages held, before the window notice
     - ``o_outcome`` with ``STATUS_OVERRUN``. The pool stops storing the burst and frees its
       pages itself. The outcome is sent only once that release has closed the burst, because
       the outcome lets the context be taken again.
   * - The same after the window notice
     - The pool stops storing the burst and sets ``o_aborted[ctx]``. The unit that holds the
       burst must release it with ``release_all``. The flag clears when the release is done.
       If the datapath has already taken up the burst's last period, the abort is moot and its
       ordinary ``release_all`` clears the flag.

Clearing the enable
~~~~~~~~~~~~~~~~~~~

While ``i_enable`` is low the ingest drops every sample, so a burst that the pool still stores
would wait for ever. The pool therefore sweeps its contexts in a continuous round, one a cycle,
and ends every burst that it still stores, through the same paths as a page shortage.

.. list-table:: Bursts ended by the sweep
   :header-rows: 1
   :widths: 35 65

   * - Burst
     - Outcome
   * - No page taken yet (waiting in its carrier queue or its slot)
     - ``o_outcome`` with ``STATUS_OVERRUN``. Its queue entry or slot is dropped.
   * - Stored short of its window notice
     - ``o_outcome`` with ``STATUS_OVERRUN`` once the pool has released its pages, as for an
       overrun.
   * - Stored past its window notice
     - The pool sets ``o_aborted[ctx]`` and ``o_cleared[ctx]``. The unit that holds the burst
       ends it as for an abort, and the output reports it as overrun without metrics unless it
       was decoded. ``o_cleared[ctx]`` stays set until the context takes a new burst.

A burst whose window is stored in full is left alone. The sweep acts only in a cycle in which
the writer stages hold no word, so it never meets a word's own page failure, and it skips a
context that is being closed or broadcast in that cycle and ends it one round later. Once the
words that were on their way at the clear have been written or dropped, a round of 32 cycles
ends every such burst. In the ``disable`` test below (``make test``) the last burst stopped
being stored 34 cycles after the clear.

A page that is on its way back from the free-list RAM is waited for with a short stall of the
writer and is never reported as missing. The prefetch queue is refilled from the RAM at one page
a cycle, each page arriving two cycles after its read. Whenever the RAM queue holds a page, the
prefetch queue holds or has ordered four pages, of which at most two are in flight, so it holds
at least two while a page is on its way. The writer takes at most one page a cycle, so by this
count it cannot find the queue empty while a page is pending. No test has reached this wait, and
the free-list proof (at two prefetched pages) does not cover it.

Each carrier's waiting bursts are kept in their own queue of 32 entries in one RAM, and an entry
holds the context and the low six bits of the burst's sequence number. A context also holds a
waiting flag, set by the broadcast and cleared when its slot is loaded or when the burst ends.
A queue entry loads a slot only if its context still waits for that carrier with that sequence
number. A burst that is released before its slot was loaded, and the context that takes its
number afterwards, therefore never receive the old entry's slot. The bursts that a carrier
broadcasts while the entry waits all queue behind it, so the six bits tell the two bursts of a
context apart.

Every burst also carries a two-bit context generation (``burst_t.gen``), which the time plan
engine advances at each allocation of the context. A slot keeps the generation it was loaded
with and every gathered word carries it. The pool writes a word only when its generation matches
the context's, so a word of an ended burst is never written into the burst that reuses the
context.

Open words
~~~~~~~~~~

A word is normally written once, when its fourth sample or the burst's last sample arrives.
At rate 7 the three samples that follow the last sample the datapath needs take 384 cycles,
so the end of a slow burst also writes its open word. A window of a burst with ``k`` at least
6 (``OPEN_WORD_MIN_K``) writes the word that holds sample ``s`` at every sample with
``s >= sample_count - 136`` (``OPEN_WORD_SAMPLES``), not only at the word's last sample. The
written word holds the samples received so far and zeros in the later positions. Every later
write of the same word adds samples and changes none, and the word's last write is the usual
closing write. The 136 samples cover the last sample that the datapath can need at any lag
of the search window, which lies at most 131 samples before the end of the window.

Open-word writes wait in a queue of their own (four entries, ``OPEN_QUEUE_DEPTH``), and the
writer takes one only in a cycle in which both word queues are empty. An open-word write that
finds its queue full is skipped, and the next sample of the window makes a new one with one
more sample. The closing write is never skipped. Because an open word can be overtaken by a
later write of its window, the writer compares its sample count with the count that the burst
already holds and drops it unless it adds samples. An open-word write that finds no free page
or a full page table ends the burst in the same way as a closing write (see Page shortages),
at most three samples earlier.

An open word is rewritten at the bank address of its first write, through the page that the
first write took, so the wrap of the pool or of the page table needs nothing more. When the
writer takes a write, open or closing, it checks that the pool still stores the burst. The pool
stops storing a burst at an abort or an overrun, and at a ``release_all`` in the cycle in which
the release engine takes it, before the walk frees a page. A write that is still queued when
its burst stops is therefore dropped and never reaches a freed page. The time
plan engine rejects a window that crosses a rate change of its carrier, so ``k`` of the slot is
the rate of every sample the window takes.

The fill of a burst counts samples. After a write of word ``w`` holding samples up to
position ``j``, the burst holds ``4 w + j + 1`` samples, and every sample below that count can
be read. Since a write that adds no samples is dropped, the count never falls. A page is
finished when the sample count reaches its end, that is, after the closing write of its last
word. The burst is complete when the count reaches ``sample_count``, with the closing write of
its last word, and an open write of the last word leaves it incomplete.

Input rate
~~~~~~~~~~

The pool takes one sample a cycle in every plan that the time plan engine accepts, so
``o_sample_ready`` (and with it ``tready``) stays high outside reset and debug stops. The
argument is made on closing words first, because a sample closes at most one word of each
window, and open-word writes are added at the end.

At most two windows of a carrier are open at once (see above), so at most 16 windows are open
over the eight carriers. A sample enters both windows of its carrier, and a window completes a
word at every fourth sample and at its last one, so the input of one sample a cycle makes at most
0.5 words a cycle on average. Each slot index has its own word queue, and the writer takes one
word a cycle from the two queues, twice that average.

The words do not come evenly. When the windows of all eight carriers share a word phase, the
eight samples of one round of the input can complete 16 words in eight cycles, of which the
writer has taken seven. Over any run of ``n`` samples of one carrier, its two windows complete at
most ``2 * ceil(n / 4)`` words, plus one where a window ends, so a carrier adds at most one word
to the backlog over one word a cycle, and at most nine words wait in the two queues together.
The writer takes an open-word write only while both word queues are empty, so at most one
open word is written ahead of each period in which the word queues hold words, and it delays
their words by one cycle. The backlog is therefore at most one word above the closing-word
backlog, ten words in the two queues. The open queue has no part in ``o_sample_ready``.
Each queue holds 16 words and the ready register falls only when a queue holds more than ten.
The other six entries take the samples that are already accepted when ``o_sample_ready`` falls
(the ready register and three compare stages), which bounds the queues when the writer stalls.

Nothing else takes the write port. Every bank serves the write before any read, and a write
needs one bank in a cycle. The four single-port banks give four accesses a cycle against at most
one write and one request from each of the three read ports. The detector and estimator together
read at most about one word a cycle and the datapath reads 0.5 (two samples a cycle), so a bank
conflict only delays a reader, and readers accept any latency. The free list, the slot loader and
the page tables live in RAMs of their own and share no port with the banks.

Open-word writes raise the write rate while a slow window ends, which recurs with every window
end of a slow carrier. The two windows of a carrier end at least 255 samples apart, because
bursts of one carrier do not overlap and hold at least 128 symbols, so one sample makes at most
one open-word write. With eight carriers at
``k = 3`` (the full input rate) no window writes open words and the writes stay at 0.5 a cycle.
A slow carrier makes up to 1.25 writes a sample while one of its windows ends (one for the
ending window and a quarter for the next), against 0.5 otherwise. The highest rate comes from
three carriers at ``k = 6`` whose windows end together and five carriers at ``k = 2, 2, 2, 3``
and 4 that fill the rest of the input, about 0.53 writes a cycle for 136 samples of rate 6
(8,704 cycles) at each such end. A carrier that sends bursts of 128 symbols back to back spends
136 of every 255 samples there and makes about 0.8 writes a sample. A port that reads
consecutive words loses about the write rate, so the datapath reads up to 6% below its 0.5
words a cycle during that time, which is still 1.88 samples a cycle.

The writer stalls only while it waits for a page that is still on its way out of the free-list
RAM, which the prefetch queue avoids (see Filling a burst).

Notices
~~~~~~~

The window notice (``o_window``, the context) is sent once, when the words up to burst sample
``S0 + 64 + 2 * uw_length + FILTER_TAIL_SAMPLES`` (152 + 2 ``uw_length``) have been written, so
after word ``(152 + 2 * uw_length) / 4``. A burst ends before that sample only when its unique
word fills it (``uw_length`` at least ``total_symbols``), and its notice is then sent with its
last word. The detector must then read no further than that word.

Fill notices (``o_fill``) carry the number of samples stored (``pool_fill_t.samples``, see
Open words) and ``complete`` when that number reaches ``sample_count``. They are merged, so a notice always
reports the current count, and contexts are served round robin. A notice also carries the burst's generation (``pool_fill_t.gen``). It can
still be delivered after its burst was released and its context taken again, and you must
ignore a notice whose generation differs from that of the burst you hold. Such a notice can
only be late by one burst of the context, because the next one needs its own notices, so two
bits are enough.

Reads
~~~~~

Each read port takes a request ``{ctx, word}``, with ``word`` the word index in the burst, and
returns 96-bit data in request order, with no ready on the data. Without contention the data
arrives 6 cycles after the request. The request must name a word that holds at least one stored
sample (``4 word`` below the fill) and that lies on a page not yet released (an assertion checks
both). A read of an open word returns the samples stored when the bank is read, which are at
least those counted by the fill notice you acted on, and zeros or later samples above them. You
must not use a sample at or above the count you waited for. Each port translates through its
own copy of the page tables and keeps up to eight requests in flight. Every bank serves the
write first and the read ports round robin.

Releases
~~~~~~~~

``word_limit`` frees every page of the burst that lies wholly below that word and that the pool
has finished writing. A page is finished when the burst's sample count reaches its end, and
every page of the burst is finished once the count reaches ``sample_count`` or the pool has
stopped storing the burst. A limit past the stored samples therefore frees the full pages and
keeps the page being filled, open last word included, because the writer goes on writing into
it. ``release_all`` frees all its pages
and closes the burst. ``o_open`` shows which contexts hold an open burst, from the broadcast
until that close. The time plan gives a context to a new burst only after its bit has fallen,
because a release that still waits in the engine would otherwise free the new burst's pages. The release engine frees one page a cycle. You must not release a page
while your reads of it are outstanding. A release of a context that is not open is ignored.

``o_pages_in_use`` counts the pages out of the free list. ``o_idle`` is set when no burst is open
and no word, read, release or outcome is in flight.

Ports
-----

.. list-table:: pbd_ingest
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Width
     - Description
   * - ``i_enable``, ``i_frame_period``
     - 1, 32
     - Instance enable and frame period in ticks (a multiple of 128).
   * - ``s_axis_sample_*``
     - 24, 3, 17
     - ``tdata`` ``{Q, I}``, ``tid`` carrier, ``tuser`` ``{frame number, marker}``.
   * - ``i_port_idle``
     - 1
     - The top-level sample port was offered no beat in the cycle before. Drops a kept frame
       numbering.
   * - ``i_sample_count``, ``i_frame_pulse``
     - 64, 1
     - System time and frame pulse. Pulses must be at least 8 cycles apart.
   * - ``i_rate_*``, ``o_rate_ready``
     - ``rate_change_t``
     - Rate changes from the time plan engine.
   * - ``o_sample_*``
     - ``stamped_sample_t``
     - Stamped samples to the pool (low 32 bits of the stamp).
   * - ``o_stream_time``
     - 8 x 64
     - Stream time per carrier.
   * - ``o_time_valid``, ``o_frame_reference``
     - 1, 64
     - Time base valid, and ``T_ref``.
   * - ``o_frame_mismatch``, ``o_sample_dropped``
     - 1, 1
     - One-cycle events for the register file.
   * - ``o_idle``
     - 1
     - No sample for the pool and no rate change in flight.
   * - ``o_anchored``
     - 1
     - The first marker after the reference has been ingested, placed by its cycle or by a kept
       numbering. Low in reset and while ``i_enable`` is low.

.. list-table:: pbd_pool
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Width
     - Description
   * - ``i_enable``
     - 1
     - Instance enable. While it is low, every burst still being stored is ended.
   * - ``i_burst_valid``, ``i_burst``
     - ``burst_t``
     - Accepted burst, one cycle.
   * - ``i_sample_*``, ``o_sample_ready``
     - ``stamped_sample_t``
     - Samples from the ingest.
   * - ``o_window_*``
     - ``ctx_t``
     - Window notice to the detector.
   * - ``o_fill_*``
     - ``pool_fill_t``
     - Fill notices to the datapath, in samples.
   * - ``i_det_read_*``, ``i_coarse_read_*``, ``i_dp_read_*``
     - ``pool_read_t``
     - Read requests of the detector, estimator and datapath.
   * - ``o_det_data_*``, ``o_coarse_data_*``, ``o_dp_data_*``
     - 96
     - Read data, in request order.
   * - ``i_det_release_*``, ``i_dp_release_*``
     - ``pool_release_t``
     - Page releases.
   * - ``o_aborted``
     - 32
     - Burst aborted after its window notice, per context.
   * - ``o_open``
     - 32
     - Burst open (broadcast taken and not yet closed), per context, from a register.
   * - ``o_cleared``
     - 32
     - Burst aborted by the sweep after its window notice, per context, until the context takes
       a new burst.
   * - ``o_outcome_*``
     - ``outcome_t``
     - Over capacity or overrun of a burst the pool ended itself.
   * - ``o_pages_in_use``, ``o_idle``
     - 8, 1
     - Status for the register file.

Synthesis
---------

Both units were synthesized alone with ``SYNTH_MINIMUM_KEEP_SIZE=20000 scripts/synth.sh MODULE
rtl/top/top.f`` and timed before placement (slow corner, data pins only).

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Area (um^2)
     - Worst setup slack at 600 MHz
   * - ``pbd_pool``
     - 128,196
     - 57,027 (40,248 in the four bank macros)
     - +137 ps, debug context port into the page readout
   * - ``pbd_ingest``
     - 29,847
     - 4,388
     - +298 ps, frame step into the first product stage of ``pbd_ingest_frame_start``

For layout, the pool is built at a reduced size through its count parameters, each of which
defaults to the full size. ``CONTEXTS`` (32) sets the per-context state, the page tables of the
three readers and the release engine and the context queues, ``CARRIERS`` (8) the gather slots
and waiting queues, and ``WORD_QUEUE_DEPTH`` (16), ``OPEN_QUEUE_DEPTH`` (4) and
``READ_QUEUE_DEPTH`` (8) the gathered word queues, the open word queue and the bank request
queues. The 128 pages and the four banks of 2,048 words keep their size, so the 12 bank macros
stay. ``CONTEXTS`` and ``CARRIERS`` must be powers of two from 2, ``WORD_QUEUE_DEPTH`` at least 6
because the input credit admits six more words after it is granted, and the other depths at
least 1. No count may exceed its full size, and elaboration stops with an error on any other
value. With ``UNIT_PARAMS="CONTEXTS 4 CARRIERS 2 WORD_QUEUE_DEPTH 8 OPEN_QUEUE_DEPTH 2
READ_QUEUE_DEPTH 4" NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000 scripts/synth.sh pbd_pool
rtl/top/top.f`` the RTL of commit a3bc9ca has 36,709 cells and 6,983 flops with +379.0 ps
before placement, against 146,480 cells, 22,442 flops and +171.9 ps at full size, measured on a
working tree before the queue parameters and index names of that commit, not on a commit. Note that the worst paths between registers of the full unit, from the word in the
placement stage through the 32-entry context state reads into the ending queue, the page bases
and the gather slots (+404.5 ps), are shorter in the reduced unit, because those reads select
among four contexts. The unit stays above 25,000 cells, because the 128-entry free list, the
bank read registers and the gather pipeline do not depend on a count.

The pool has not been laid out, because it is too large to route on these machines, as
:doc:`../known_issues` describes.

Verification
------------

The testbenches are ``dv/unit/ingest`` and ``dv/unit/pool``. Both check every output against a
reference written in the testbench from the rules above, with random stalls on fixed seeds.

.. list-table:: Ingest tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``rate_change``
     - Carriers 0 to 3 fill every cycle at k = 2, carriers 4 to 7 send nothing, and at frame 10
       all move to k = 3 while carrier 4 starts. Frame numbers wrap from 65535 to 0 and the low
       32 bits of time wrap during the run.
   * - ``late_enable``
     - Six carriers at k = 2 to 7, one enabled at frame 3, one disabled at frame 5, one whose
       first marker comes at frame 4.
   * - ``mismatch``
     - Two pulses off the computed frame starts give exactly two mismatch events.
   * - ``reset``
     - Reset in mid-traffic, a beat offered in the first cycle after reset, a new reference.
   * - ``hold``
     - The stream is held for two and a half frames, and every stamp is unchanged.
   * - ``gap``
     - No carrier sends in frames 6 to 8, so the next markers are four frames from the anchor.
   * - ``long_frame``
     - The ``gap`` case with a frame period of 65,664 ticks, which uses the upper half of the
       period in the product.
   * - ``reenable``
     - Enable cleared in frame 5 with a change pending for frame 9, idle, enable set again in
       frame 6 with the stream running. Frame 7 gives the new reference, the pending change never
       applies and new changes enable three carriers.
   * - ``late_start``
     - The channelizer is silent for two frames after the reference and then starts three
       carriers, so the first marker names frame 2.
   * - ``late_start_delay``
     - The ``late_start`` case with every sample delivered 1,984 ticks after its time, just under
       the frame period of 2,048.
   * - ``late_start_no_latency``
     - The ``late_start`` case with a sample taken in the cycle of its own time, so the first
       marker arrives while the running frame start still trails the count.
   * - ``extra_pulse``
     - An extra pulse half a frame after the pulse of frame 5 gives exactly one mismatch event.
   * - ``missing_pulse``
     - The pulse of frame 5 is left out, and no mismatch event follows.
   * - ``idle_disabled``
     - Enable is never set while carriers 0 to 3 fill every cycle at k = 2. ``o_idle`` is high in
       every cycle from 14 cycles after reset.
   * - ``idle_clear``
     - Enable is cleared in frame 6 while carriers 0 to 3 fill every cycle at k = 2. Samples
       accepted before the clear leave in order, at most 10 of them are dropped on the way, and
       ``o_idle`` is high in every cycle from 64 cycles after the clear.
   * - ``held_reenable``
     - The pool port is held in frame 4 until 16 kept samples wait in the ingest, enable is
       cleared, set again in frame 5, and the pool port is released half way through frame 7,
       1.5 frames after the new reference. The samples held at the clear leave in order. The
       channelizer's queue drains after the clear, and its first idle cycle drops the numbering,
       so the stamps and stream times must place the first marker after the reference in frame 6
       by its cycle.
   * - ``held_reenable_delay``
     - The ``held_reenable`` case with every sample delivered 1,984 ticks after its time.
   * - ``keep_queue``
     - Carriers 0 to 3 fill every cycle at k = 2. The input is held for two frames and 500 cycles
       while anchored, and the channelizer keeps that queue. Enable is cleared in frame 5 and set
       again half a frame later. The first marker after the reference (frame 6) comes from
       frame 4 and must be placed by its number, and the carriers enabled again from frame 8 must
       be stamped in their true frames.
   * - ``keep_gap``
     - ``keep_queue``, then a second clear in frame 12 in which the channelizer drops its queue,
       stays silent for 64 cycles and adds 1,000 to its frame numbers from frame 13. The
       numbering is dropped and the next first marker is placed by its cycle.
   * - ``keep_reset``
     - ``keep_queue``, then a reset while the enable is clear in frame 12, with the queue left in
       the channelizer. The next first marker is placed by its cycle, two frames after its true
       frame start.
   * - ``keep_period``
     - Enable is cleared in frame 2, the frame period is halved to 1,024 ticks from frame 4 on,
       and the next reference falls on a frame start of the old numbering. The numbering is
       dropped. Then ``keep_queue`` at the new period.
   * - ``keep_off_grid``
     - From frame 4 on the pulses come 320 ticks ahead of the channelizer's frame starts, so the
       reference after a clear in frame 2 is off the kept frame starts and the numbering is
       dropped. Then ``keep_queue`` on the new frame starts.
   * - ``keep_unplaced``
     - Markers come 1,000 ticks after their frame starts. A clear 500 ticks after the reference
       leaves nothing to keep, and the next first marker is placed by its cycle. After
       ``keep_queue``'s hold and clear, a second clear falls between the reference and the first
       marker after it, and the numbering is still kept.
   * - ``keep_long``
     - ``keep_queue`` at a frame period of 128 ticks, with the enable clear for 65,600 frames. The
       16-bit frame numbers wrap during the clear, so only markers followed all along give the
       right frames.
   * - ``keep_silent``
     - At a frame period of 128 ticks, carrier 3 falls silent after frame 3 and carrier 4 takes
       its share of the full input rate for 33,000 frames. Enable is cleared and set again with
       the numbering kept, and carrier 3 then sends again. Its first marker must be unwrapped
       against the newest marker, not against its own marker of frame 3.
   * - ``keep_first_marker``
     - Markers come 1,000 ticks after their frame starts. Enable is cleared in the cycle after
       the first marker after the reference is taken, so that marker reaches the input register
       with ``i_enable`` low and must set up the numbering. The input is then held for two
       frames and 500 cycles with the bit clear, and the first marker after the next reference
       must be placed by its number. The top level never holds the port in that window, and the
       hold only gives the numbering a queue that shows whether it was kept.
   * - ``keep_idle_edges``
     - ``keep_queue`` with the port idle in the last cycle before the clear and in the cycle after
       the first marker after the next reference is taken. Both lie outside the window, so the
       numbering must be kept. The test fails unless both idle cycles were driven.

Every test compares each stamped sample (carrier, stamp and data), the drop count, the
mismatch count, and, at quiet points, every stream time, ``o_frame_reference`` and
``o_anchored``. The reference keeps or drops the numbering by the rules above, and without a
kept numbering it places the first marker after the reference by the tick in which the
testbench's channelizer first offers it, not by the cycle in which the ingest takes it. It also
checks in every cycle that ``o_idle`` is low while a sample waits at the output. The testbench
drives ``i_port_idle`` high in a cycle in which its channelizer has no beat due, stalls at
random, or leaves the port idle for ``keep_idle_edges``. A hold of the input by the testbench
(a stop, a quiet point or a held pool port) still offers the beat. Each ``keep_*`` test reports the samples stamped after every new enable and
fails if none were stamped although a first marker after the reference was taken.

.. list-table:: Pool tests
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``overlap``
     - Back-to-back bursts of one carrier with overlapping windows, on two carriers.
   * - ``wrap``
     - A filler burst takes fresh pages 0 to 126 through its wrapping table. The burst under
       test starts on page 127 and continues on a returned page, so its unique word crosses the
       pool's wrap, and its 21 pages wrap its table.
   * - ``capacity``
     - Seven bursts that are never released are aborted at 16 pages, and all 128 pages are
       held. Then over capacity, an overrun before the window notice, an abort right after the
       notice, and late releases that clear every abort flag.
   * - ``table_full``
     - One unreleased burst is aborted at 16 pages while 112 pages are free.
   * - ``storm``
     - With every page held, one burst returns its 16 pages and eight bursts open in the same
       tick. Every one of them must get its pages.
   * - ``random``, ``random_seed5``, ``random_seed11``
     - Chains of random bursts on eight carriers (about 350 bursts, 0.46 samples a cycle), one
       in seven ending as no-detect after a release past its written words, checked against a
       sample-accurate scoreboard. Seed 11 has a burst of 128 symbols with a unique word of
       128 symbols, whose window notice comes with its last word.
   * - ``random_heavy``
     - The same at 0.81 samples a cycle, with the datapath starting 1,500 cycles late.
   * - ``reset``
     - Reset in mid-traffic, and a burst broadcast and a release offered in the first cycle
       after reset.
   * - ``review``
     - Eight carriers at k = 3, each with a 1,600-symbol burst, a burst of 100 data symbols and a
       400-symbol burst back to back. The datapath starts each burst 3,000 cycles after its
       estimate. No burst may be ended by the pool.
   * - ``bandwidth``
     - Read rate of one port alone and of all three ports together while three bursts fill.
   * - ``release_race``
     - Eight no-detect bursts at k = 2, each closed with ``release_all`` a different number of
       cycles (0 to 7) after the first word of a new page was sent. A word that arrives while
       the burst closes must not take a page, so every page comes back.
   * - ``release_past_written``
     - Twelve no-detect bursts at k = 1. Each releases past its written words after the window
       is read and again 0 to 11 cycles after the first word of its third page was sent, so that
       a walk that ran up to the newest page would read its table entry in the cycle the entry
       is written. After that release the burst must hold only the page being filled. No page
       may be returned while it is being filled, and no word may be written to a free page.
   * - ``reuse_slot``
     - Two open windows on carrier 0 and a third burst waiting behind them, released before its
       slot was loaded. Its context is taken at once by a long burst on carrier 1, which must
       read back only its own samples, and the old entry must never load a slot.
   * - ``reuse_notice``
     - A fill notice is held while its no-detect burst ends and the context is taken by the next
       burst. The notice then arrives with the old generation and is ignored.
   * - ``reuse_overrun``
     - Four bursts in step run out of pages before their window notices, and each context is
       taken by a new burst as soon as its outcome has been accepted. No release of an overrun
       may reach the new burst, which must fill and complete.
   * - ``reuse_release``
     - Two long held bursts release on the datapath port, and a no-detect burst's
       ``release_all`` is queued behind them. Its context is taken again 32 cycles after that
       release was accepted, but not before the pool has closed it (``o_open``). The context
       must still be open when the 32 cycles are up, so the release really waited.
   * - ``full_rate_overlap``
     - All eight carriers at k = 3, so one sample a cycle without gaps. Carriers 0 to 3 each send
       a 128-symbol burst, 256 ticks apart, and carriers 0 and 1 send a second burst one symbol
       after the first. ``o_sample_ready`` must never fall.
   * - ``full_rate_all_overlap``
     - The same with chains of four bursts one symbol apart on all eight carriers, starting in
       the same tick, so 16 windows of one word phase are open together.
   * - ``open_word``
     - Bursts at k = 7 and 6 that end in both word phases, beside a k = 5 carrier whose fill must
       stay in whole words and a k = 2 carrier. Every sample in the last 136 of a slow window
       must reach a fill notice within 40 cycles, and reads of open words must return the counted
       samples exactly and zeros or the right samples above them.
   * - ``open_word_bandwidth``
     - Three k = 6 windows end together while carriers at k = 2, 2, 2, 3 and 4 send overlapping
       bursts, the highest write rate of open words. ``o_sample_ready`` must never fall and at
       most ten words may wait.
   * - ``open_word_wrap``
     - A k = 6 burst takes the last fresh page as its second page behind a k = 2 filler, and its
       open words cross into a returned page at sample 512.
   * - ``open_word_table_full``
     - A held k = 6 burst of 4,151 samples. The open write of sample 4,096 needs a seventeenth
       page and must abort the burst at that sample.
   * - ``open_word_release``
     - Seven carriers at k = 3 close 14 words in one tick every 64 cycles, so the open word of a
       k = 6 no-detect burst waits in its queue. Each of 13 bursts is released 0 to 12 cycles into
       an open-word write, and no write may reach a freed page.
   * - ``open_word_walk``
     - A release past the stored samples while the last word of a k = 7 and of a k = 6 burst is
       open must keep the last page, and the burst must still complete.
   * - ``open_word_rate_change``
     - Carrier 0 moves from k = 7 to k = 2 between its bursts while a k = 6 burst of carrier 1 is
       open across the change.
   * - ``disable``
     - The enable is cleared and the stream stops with one burst stored, one past its window
       notice, one stored short of its notice, one waiting in its slot on another carrier, and
       two behind on carrier 0, one in a slot and one in the carrier queue. Within 100 cycles no burst may be stored, the four bursts without a notice
       must get overrun outcomes, and only the burst past its notice may be aborted and flagged
       in ``o_cleared``. A later burst of carrier 0 after the enable is set again must be stored
       normally.

A burst's consumer model reads the window (detector port, up to the burst's last word if the
burst ends first), re-reads the unique word (estimator port), then reads every word as it fills
(datapath port) and releases pages behind itself. Every read is compared with the sample values
the source sent. As in the time plan, a context is taken again only after its ``o_open`` bit
has fallen. Each test ends with all pages returned and ``o_idle`` set.

.. list-table:: Measured figures (seed 1)
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Peak pages in use, review plan
     - 32 of 128
   * - One read port alone, with 0.19 writes a cycle
     - 0.85 words a cycle
   * - Three read ports together, same writes
     - 0.80 to 0.81 words a cycle each
   * - Read latency without contention
     - 6 cycles
   * - Ingest latency, input to output queue
     - 13 cycles
   * - Peak words waiting for the writer, ``full_rate_all_overlap``
     - 9
   * - Peak words waiting for the writer, ``open_word_bandwidth``
     - 5

A port that reads consecutive words visits the banks in turn, so it loses one cycle whenever a
write takes the bank it needs next. Its sustained rate is therefore about one word a cycle less
the write rate.

The ownership rule is an assertion in ``pbd_pool``: the free pages, the pages held in the page
tables and the pages being returned always add up to 128. Other assertions cover the table bound
of 16 pages, reads of written and unreleased words only, bursts loaded before their window
starts, queue bounds and the stability of every handshake. The testbench also checks that each
burst gets one window notice, only after its window samples were sent, and that fill counts
never run ahead of the samples sent. It follows the owner of every page from the page-table
writes, and reports a page handed out twice, a word written to a page that its burst does not
hold, and a page returned for a burst that does not hold it.
