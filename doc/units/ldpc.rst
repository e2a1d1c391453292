LDPC engine
===========

The LDPC engine (``pbd_ldpc``) decodes one NR base graph 2 codeword at a time with
layered normalized min-sum. The top level contains two engines. Each engine has 192
lanes and processes one circulant of the base graph a cycle, and consecutive layers
overlap in its pipeline. A full iteration covers the 42 rows of BG2 (197 circulants), and
the cycle counts of an iteration and of a worst-case job are given under Timing.

Operation
---------

A job is accepted when ``i_job_valid`` and ``o_job_ready`` are both high. The engine
then works through four phases:

1. It reads buffer columns 0 to rows+7 of the job's LLR buffer (codeword columns 2 to
   rows+9), one column a cycle, into its APP memory and writes codeword columns 0 and
   1 as zero. In the cycle after the last word arrives it pulses ``o_release_valid``,
   so rate recovery can reuse the buffer at once.
2. It decodes rows 0 to rows-1 until the iteration limit or, with ``early_stop`` set,
   until an iteration converges.
3. It sends the ten information columns as hard beats, column 0 first, with ``last``
   on column 9. The bit order is given under Numeric conventions in
   :doc:`../specification`, and lanes at or above Zc are zero.
   It reads the remaining columns up to rows+9 as well and, against a copy of the loaded
   LLRs, sums the magnitudes of the channel LLRs that disagree with the decisions
   (``pbd_ldpc_esn0``, described with the Es/N0 estimate in :doc:`demap`). In the same
   pass it sends every buffer column to the demapper (see Decoded columns below).
4. It sends one result beat with the number of iterations used, the converged flag, that
   disagreement sum and the pass number.

The next job is accepted only after the result beat has been taken. ``o_idle`` is
high exactly when no job is held. The engine decodes all 10*Zc information bits, so
``kprime`` is not used. Fillers need no special handling because rate recovery writes
them as +31.

Decoded columns
~~~~~~~~~~~~~~~

The demapper fits its Es/N0 estimate to the decoded codeword, so each engine hands over the
hard decisions of its final pass on ``o_column`` (``decoded_column_t``). There is one beat for
each buffer column, columns 0 to 49 in order, and codeword columns 0 and 1 are not sent. Bit
``l`` of a beat is the decision of lane ``l``, 1 for a decoded 1 as in the hard beats, and lanes
at or above Zc are 0. Buffer columns above rows+7 hold no transmitted bit. The engine sends
them as zeros after the last decoded column. The port has no ready, because the demapper
takes every beat, and the debug gates do not stop it.

Every decode makes exactly one such pass, converged or not. A 3-bit pass counter
(``PASS_W``), cleared by the reset, advances after each pass. Every beat of a pass and the
result that follows it carry its number in their ``pass`` field. The result is presented no
earlier than the cycle after the pass's last beat. Because the next job is accepted only after
the result has been taken, a pass never starts while the previous result waits. The shortest
gap from a result to the first beat of the next pass in the unit tests was 237 cycles
(``back_to_back``).

Ports
-----

==================== ========= ================ ===================================================================================
Port                 Direction Type             Use
==================== ========= ================ ===================================================================================
``i_job_valid``      in        logic            job offered
``o_job_ready``      out       logic            engine idle and not in reset
``i_job``            in        engine_job_t     ctx, buffers, zc, ils, rows, iteration limit (1 to 10), early_stop
``o_read_valid``     out       logic            LLR buffer read request
``o_read_buffer``    out       llrbuf_t         buffer of the job
``o_read_column``    out       COLUMN_W bits    buffer column (codeword column minus 2)
``i_read_data``      in        LLR_WORD_W bits  word, exactly two cycles after the request
``o_release_valid``  out       logic            single-cycle pulse, buffer no longer needed
``o_release_buffer`` out       llrbuf_t         buffer released
``o_hard_valid``     out       logic            hard beat valid
``i_hard_ready``     in        logic            hard beat taken
``o_hard``           out       hard_beat_t      one information column
``o_result_valid``   out       logic            result valid
``i_result_ready``   in        logic            result taken
``o_result``         out       engine_result_t  ctx, payload buffer, iterations used, converged flag, disagreement sum, pass number
``o_column_valid``   out       logic            decoded column valid, no ready
``o_column``         out       decoded_column_t pass number, buffer column and hard decisions of its 192 lanes
``o_idle``           out       logic            no job held
==================== ========= ================ ===================================================================================

Every output is driven by a register, and the reset clears every ready and valid register, so
they are low after the first edge of the unit's reset. A reset drops the job in any phase.

Timing
------

The figures below were measured by the engine testbench with no backpressure, at Zc = 192 with
42 rows. A decode is counted from the cycle in which the job is accepted to the cycle in which
its result beat is taken, as in the top-level timeline.

========================================= ============== ========================
Step                                      Cycles         Test
========================================= ============== ========================
Acceptance to ``o_release_valid``         53             ``zc192_full_rows``
One iteration                             214            ``zc192_full_rows``
10 iterations that settle on a codeword   2,276          ``zc192_full_rows``
10 iterations that end without a codeword 2,286 to 2,288 ``rate_fifth_threshold``
Final parity check that finds a codeword  68             ``zc192_full_rows``
Worst-case decode, 10 iterations          2,344          ``zc192_full_rows``
========================================= ============== ========================

A job with fewer than 31 rows has more zero columns to send than the disagreement sum takes
to finish, so its result waits 31 - rows cycles longer (27 at 4 rows, 3 at 28 rows in
``back_to_back``). From 31 rows on, and at the 42 rows of the worst case, the columns add no
cycles.

The worst case is a decode whose tenth iteration reaches a codeword without settling in it, so
the final parity check runs over every row. It takes 2,344 cycles against the 2,400-cycle
budget. A decode that ends unsettled without a codeword stops the check at its first odd row,
which adds 10 to 12 cycles to the settled decode. The decodes of the measured idle latency in
:doc:`../specification` end with CRC fail, so they take this path.

An iteration costs 197 circulant cycles and 17 hazard cycles at 42 rows. With fewer
rows an iteration costs fewer cycles in total but more hazard cycles, because the
layer order is tuned for 42 rows. The 10-iteration decode time grows with rows and
never exceeds the 42-row figure, so 2,344 cycles, the final check included, is the bound
for every job. The table gives the decode-phase cycle model for 10 iterations, without load
and read-out (about 140 cycles, including the pass over all columns for the Es/N0
disagreement sum).

===== ====== ====== ====== ====== ====== ====== ====== ======
Rows  4      8      12     16     20     26     32     42
===== ====== ====== ====== ====== ====== ====== ====== ======
Model 677    905    1,225  1,465  1,715  1,845  2,025  2,135
===== ====== ====== ====== ====== ====== ====== ====== ======

Synthesis
---------

One engine is synthesized with ``scripts/synth.sh pbd_ldpc FILELIST``, where the file list
names ``rtl/common/common.f`` and ``rtl/ldpc/ldpc.f``, and with ``SYNTH_MINIMUM_KEEP_SIZE=40000``
in the environment so that the flow flattens the small modules before mapping. The flow maps
the memories to ASAP7 register-file macros, and the netlist is timed on data pins at the slow
corner before placement, against the SDC clock (Implementation rules in
:doc:`../specification`). Port paths are not failures in this run, because every engine output
is a register.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Value
   * - Cells
     - 454,027
   * - Area
     - 101,365 um^2
   * - WNS
     - 0 ps (worst slack +85 ps)
   * - TNS
     - 0 ps
   * - Write-back shift (``select_r``) and position
     - above +563 ps
   * - Q buffer read address and enable
     - +289 ps
   * - APP and hard-decision memory write addresses
     - +85 ps
   * - Worst register-to-register path
     - +194 ps (schedule head into the read pipeline)
   * - Disagreement sum (``pbd_ldpc_esn0``)
     - above +563 ps

The run contains the Es/N0 unit with its adder tree in packed registers per level. A
write-back position chosen in the cycle of the write-back missed the clock by up to 453 ps, on
paths from the write-back slot (``p2_slot_r``) through one heavily loaded inverter (884 ps)
into the stored shift and the Q buffer address. The position is therefore looked up a cycle
ahead for each of the three possible next steps (same step, next step, first step of the next
slot) and registered, with separate register copies of the position and slot for the shift
lookup and for the column and Q flag lookup. Synthesis kept the copies, although it merged the
write-back slot register itself into the shift lookup's copy. A lookup made a cycle ahead can
miss an order entry written by the issue in that cycle, but a row's write-back fires only after its last
circulant has reached the subtract stage, three cycles after its last entry was written, and
an assertion checks the looked-up position at every write-back.

In the whole design (``make synth`` on commit f675752) one gate drove the write enable of
all 24 APP tiles and 12 hard-decision tiles, and it missed the clock by 204.6 ps in the
worst engine, because the flow builds no buffer tree on a net into the kept RAM wrapper. The
registered copies described under Memories replace it. ``dv/unit/ldpc_macros/write_pins.py``
shows the structure without synthesis. It elaborates ``pbd_ldpc`` with Yosys and the flow's
front-end options, with the macros as black boxes, flattens and optimizes it, and fails unless
the write enable and address pins of the 36 tiles are each driven by a flop that drives at
most three tiles and nothing else, and unless every enable and address pin of the Q buffer is
driven by a flop. It also prints the drivers of the data and read pins. Run it from the
repository root with the project's Python.

The final parity check adds about 62,000 cells, mostly its four one-bit shifters and the
recorded circulants. In the engine run of the table, the 1,000 worst endpoints were macro
write addresses and enables, led by the load or write-back choice of the APP and
hard-decision memory write ports, which the write copies now take off those pins.

The decoder synthesized alone with the write copies (``SYNTH_MINIMUM_KEEP_SIZE=20000
NUM_CORES=1 scripts/synth.sh pbd_ldpc_decoder rtl/top/top.f``) has 431,903 cells and
89,905 um^2, and reports WNS -239.4 ps and TNS -3,587.2 ps over 32 endpoints. Every failing
endpoint starts at an input port (the read-out column and the iteration limit), which the SDC
gives an input delay only because the decoder is the top of that run. In the engine these
inputs come from registers. The paths that start at a register give these slacks:

================================================ ===========
Endpoints                                        Worst slack
================================================ ===========
Any (schedule head into the read pipeline)       +58.2 ps
APP and hard-decision write enables and columns  +1,459.2 ps
Registered write copies (their data pins)        +779.1 ps
Q buffer enables and addresses                   +1,256.1 ps
APP read enable (one gate, 24 tiles)             +255.0 ps
APP read column                                  +420.1 ps
================================================ ===========

The same run on the RTL before the write copies has 427,542 cells and gives WNS -675.9 ps and
TNS -82,792.2 ps over 308 endpoints, and -122.8 ps from the verdict iteration register of the
syndrome check to the APP write enables. A run with the APP copies but without the Q buffer
copies failed by -325.2 ps from the write-back slot to ``p2_gap_r``, because an inverter on
the write-back decision (908 ps) drove the 27 Q buffer read enables. The whole design has not
been synthesized with these changes.

Reduced size for layout
~~~~~~~~~~~~~~~~~~~~~~~

The engine is too large for the layout flow on this machine, so it is laid out at a reduced
size through three parameters of ``pbd_ldpc``. ``pbd_top`` instantiates the engine with their
defaults, which give the full-size engine described above.

============ ======= ======= ===================================================================
Parameter    Default Reduced What it sets
============ ======= ======= ===================================================================
``LANES``    192     16      lanes of every word, and so the largest Zc that the engine decodes
``SLOTS``    4       2       state slots for rows waiting for or in their write-back
``CHUNKS``   64      16      chunks of four circulants recorded for the final parity check
============ ======= ======= ===================================================================

Every engine memory is mapped to register-file macros at any size, so the reduced engine
contains the same memories with fewer tiles (16 tiles of 64 x 64 and the 64 x 256 copy of the
Es/N0 unit). The LLR widths, the fixed-point formats, the schedule tables and every pipeline
stage are those of the full engine. The shift values need no change, because the schedule
keeps the base graph's values and reduces them modulo Zc at run time.

============================ ======= ============ =========== ===================================
Run                          Cells   Area (um^2)  Worst slack Worst register-to-register path
============================ ======= ============ =========== ===================================
Reduced engine               49,973  11,966       +664.2 ps   write-back slot into the update
Full engine                  455,096 101,611      +112.9 ps   schedule head into the issue
============================ ======= ============ =========== ===================================

Both runs are before placement at the slow corner on commit 43326aa, the reduced one with
``NUM_CORES=1 SYNTH_MINIMUM_KEEP_SIZE=40000 UNIT_PARAMS="LANES 16 SLOTS 2 CHUNKS 16"
scripts/synth.sh pbd_ldpc rtl/top/top.f`` and the full one with the same command without
``UNIT_PARAMS``. The reduced engine also has the schedule head path, with 2 APP tiles on the
read enable instead of 24. A run with 4 slots had 58,442 cells, and one with 4 slots and 64
chunks 102,047 cells, while the small memories were still built of flops.

The reduced engine does not show that the full-size paths close after placement. Most of the
engine's worst paths at full size come from nets that reach all 192 lanes or all 24 APP tiles
(the issue decision into the APP read enables, the rotation amount into the shifter, the
position and slot selects into the subtract and update stages). At 16 lanes these nets drive
one twelfth of the load. The shifter's coarse step can then only pass the word or clear it,
the parity reductions of the syndrome and final checks have one group of 16 lanes, the APP
memory has one group of two tiles, and the disagreement sum of ``pbd_ldpc_esn0`` has four adder
levels instead of eight, so its result comes four cycles earlier. Two slots shorten the slot
select in front of the update stage, and 16 chunks shorten the chunk select of the final
check. In a run with the modules kept apart, the decoder's own logic (column shifts, slot
tables, hazard and forwarding registers) has 17,721 cells and the final check's own logic
9,554, most of which do not scale with the lanes, so these parameters give no size near
25,000 cells.

The reduced engine decodes only Zc up to 16 and records the final parity check of jobs that
fit in 16 chunks. It is built only for layout and is not simulated.

Fixed-point algorithm
---------------------

The engine is bit-exact to sequential layered decoding in the layer order of the
schedule table. You need the following rules to model it.

============================= =========================================================
Quantity                      Rule
============================= =========================================================
Initial APP                   channel LLR sign-extended to 8 bits, 0 for columns 0 and 1
APP                           8-bit signed, saturated to -127..+127
Old check message R           0 in the first iteration, else the message stored for the
                              edge in the previous iteration
Q                             saturate(APP shifted to the row - R) to -127..+127
Magnitude                     min(abs(Q), 63)
New message                   sign times round(0.75 min) = (3 min + 2) >> 2, where min is
                              the smallest magnitude of the other edges of the row
Sign                          product of the signs of the other edges, Q = 0 is positive
New APP                       saturate(Q + new message) to -127..+127
Hard decision                 1 when APP < 0
============================= =========================================================

An iteration has converged when every decoded row had even parity of the hard
decisions as its layer read them, and no layer update of that iteration changed a hard
decision. The syndrome of the final hard decisions is then zero. A decode stops at the
first converged iteration when ``early_stop`` is set. With ``early_stop`` clear, every job
runs to its limit.

When the last iteration allowed has not converged by that rule, its updates may still have
reached a codeword. The engine then checks the parity of every decoded row on the final hard
decisions (``pbd_ldpc_check``). The converged flag is therefore always the syndrome test of
the hard decisions sent, and the iteration count reports the limit.

The check keeps its own copy of the hard decisions in four one-bit memories, written with every
APP word, so it reads four circulants a cycle without the APP memory's port. During the last
iteration it records the column and shift of each circulant as it is issued, four to an entry
with every row starting a new entry (60 entries at 42 rows). It starts once that iteration's
last update has been written, rotates each column from the shift it was stored in to the row's
shift with a one-bit copy of the cyclic shifter, and accumulates each row's parity. It ends at
the first row with odd parity in any lane, or after the last row. Only decodes that end
unsettled at the limit run it.

The magnitude limit is 63 rather than 31. With a limit of 31 a message is at most 24, which
cannot overturn a channel LLR of +/-31 on the degree-1 parity columns, and such frames never
converged in the model. The limit of 63 allows messages up to 47. Rounding to nearest was chosen against
rounding down and up from the model's frame error counts at rates 0.2, 0.5 and 0.71.

Normalization factor
~~~~~~~~~~~~~~~~~~~~

The factor 0.75 was compared with 0.8125 (``(13 min + 8) >> 4``), 0.875 (``(7 min + 4) >> 3``)
and offset min-sum with an offset of 2 units, at the implementation-loss operating points
(A = 976, 10 iterations, early stop). ``dv/unit/ldpc/normalization.py`` encodes random payloads
with the model's chain, adds AWGN, computes max-log LLRs, quantizes them as the demapper does
with an exact noise estimate (4 units a natural-log unit, saturated to +/-31) and decodes every
packet with each rule of the bit-exact model and with py3gpp's floating-point layered decoder.
The table gives failed packets of 500 at each point.

========== ======== ======= ====== ====== ====== ========
Curve      Es/N0    py3gpp  0.75   0.8125 0.875  offset 2
========== ======== ======= ====== ====== ====== ========
QPSK 1/2   1.6 dB   401     45     44     111    22
QPSK 1/2   1.8 dB   313     3      6      27     1
QPSK 1/2   2.0 dB   158     1      1      6      0
QPSK 1/2   2.2 dB   60      0      0      0      3
QPSK 1/2   2.4 dB   18      0      0      0      2
16APSK 3/4 10.4 dB  390     275    250    287    283
16APSK 3/4 10.8 dB  172     71     50     67     50
16APSK 3/4 11.0 dB  69      26     19     26     20
16APSK 3/4 11.2 dB  27      7      5      4      5
16APSK 3/4 11.4 dB  6       1      0      1      1
16APSK 3/4 11.8 dB  1       0      0      0      1
16APSK 3/4 12.2 dB  0       0      0      0      1
========== ======== ======= ====== ====== ====== ========

The rows come from these runs, each with ``--packets 500 --jobs 3``: ``--curve qpsk_r12
--points 1.6 1.8 2.0 2.2 2.4``, ``--curve apsk16_r34 --points 10.4``, ``--curve apsk16_r34
--points 10.8 11.0 11.2`` and ``--curve apsk16_r34 --points 11.4 11.8 12.2``.

No rule is clearly better than 0.75, so the engine keeps it. Interpolated on a log scale,
the 1% points of QPSK rate 1/2 lie at 1.76 dB (0.75), 1.82 dB (0.8125) and 2.03 dB (0.875),
and those of 16APSK rate 3/4 at 11.23, 11.20 and 11.18 dB. 0.8125 thus gains about 0.03 dB on
16APSK and loses about 0.06 dB on QPSK, within the counting error of 500 packets, and 0.875
loses about 0.25 dB on QPSK. The offset rule matches the best normalized rule in the waterfall
but leaves failures at 2.2 dB and above on QPSK and at 11.8 and 12.2 dB on 16APSK, where the
normalized rules have none. py3gpp's layered decoder fails more packets than every
fixed-point rule, so it is a weak reference for the implementation loss (see
:doc:`../known_issues`). Its 1% points lie above 2.4 dB and near 11.4 dB.

Pipeline
--------

Cycle t is the cycle in which a circulant is issued. Every stage holds at most one
small add or the equivalent in compares and muxes.

======= ===================================================================================
Cycle   Work
======= ===================================================================================
t       read APP column, set its pending bit, start the shift difference
t+1     finish the rotation amount, choose the forwarding source
t+2     APP word out of the RAM, forwarding mux, coarse shift by 16-lane groups
t+3     fine shift and merge of the direct and wrapped paths
t+4     subtract the old message, row parity (a row's old messages are read from the
        check memory at t+1 of its first circulant and held in a register from t+4)
t+5     update the running minima, write Q and the old hard decisions to the Q buffer,
        load the scaled minima into the row's slot after its last circulant
r       write-back read of the Q buffer, clear the pending bit (r >= t_last+4, and only
        Q words written in an earlier cycle)
r+2     select the new message and add it to Q
r+3     write the new APP word
======= ===================================================================================

The APP memory holds each column rotated by the shift of the last row that wrote it.
A read rotates the stored word by the difference between the new row's shift and the
stored one, modulo Zc, so one shifter serves both directions. The read-out of the hard
decisions rotates each column back to shift 0. Shift values are the base graph's
V(iLS) reduced modulo Zc by four stages of compare and subtract, two steps a stage.

The cyclic shifter handles every lifting size up to 192. Output lane l takes input
lane (l + s) mod Zc. It shifts the word down by s for lanes below Zc - s, and up by
Zc - s for the lanes above, each in two steps of 16 lanes and single lanes, and
zeroes lanes at or above Zc.

Hazards and schedule
--------------------

A column may be read by a row only after the previous row that used it has started
its write-back. A pending bit per column is set at issue and cleared at the write-back
read of the Q buffer, and the issue stalls while the head circulant's column is
pending. A read issued in the cycle after the clear finds the new word on the write
port two cycles later, and words written in the two cycles before are kept in
registers, so three forwarding paths cover every write the RAM read misses.

Four state slots hold the scaled final minima of rows that are waiting for or in
their write-back. A row's first circulant is issued only when its slot is free. With
the shipped schedule the cycle model shows that four slots never stall the issue for
any number of rows, so a second testbench (``dv/unit/ldpc_slots``) builds the engine
with two slots (parameter ``SLOTS``) to exercise the stall. One idle write-back cycle
separates iterations, so that the convergence verdict of an iteration is known before the
next iteration writes.

The schedule table fixes the layer order, the read order within each layer and the
write-back order. Columns shared with recent layers are read late and columns needed
soon by later layers are written back first. The order was found by a
simulated-annealing search (``gen_bg2_schedule.py --search STEPS SEED``) over a cycle
model of this pipeline, which counts 17 hazard cycles an iteration at 42 rows.
The testbench measures the same figure on the RTL.

The generator ``rtl/ldpc/gen_bg2_schedule.py`` reads the base graph from py3gpp,
checks the order against it, prints the cycle model figures and writes
``rtl/ldpc/pbd_ldpc_schedule_pkg.sv``. Run it from the repository root with the
project's Python after you change the order.

Memories
--------

=============== ============== ========= ==========================================
Memory          Words x bits   Wrapper   Contents
=============== ============== ========= ==========================================
APP memory      52 x 1,536     1R1W      8-bit APP of 192 lanes per column
Check memory    42 x 4,992     1R1W      per row and lane: two scaled minima (6 bits
                                         each), index (4), ten message signs
Q buffer        64 x 1,728     1R1W      Q and old hard decision, 16 words per slot
Hard decisions  4 x 52 x 192   1R1W      sign of every APP word, one copy per read
                                         port of the final check
=============== ============== ========= ==========================================

All of them use a read latency of two cycles. The state slots (4 x 4,992 bits), the row
state of the subtract stage and the running minima are registers.

The APP memory is built as eight wrappers of 192 bits, and each of the four hard-decision
memories is one more. Each of these twelve groups of three tiles has its own registers for
the write enable and column, so no gate drives the write pins of more than three tiles. The
registers are loaded a cycle ahead and every write lands in the same cycle as with a single
enable, so the forwarding and hazard rules below are unchanged. The write-back column is taken
from the add stage, the load path gives its write and column a cycle before the word, and the
halt that cancels a write-back is predicted from the values that the verdict registers of the
syndrome check and the done register of the final parity check take at the next edge. The
write data and the read ports are not copied. Each write data bit reaches at most five tiles
(the sign bit goes to the APP memory and to the four hard-decision copies), and the APP read
enable and read column still reach all 24 APP tiles from one gate each, because the issue
decision cannot be made a cycle earlier without lengthening the hazard loop.

The Q buffer (27 tiles) takes its write enable and address from its own copies of the stage 5
registers. It is read in every decoding cycle at the write-back position, with its own copy of
the write-back slot, and only the words read for a firing write-back are used. Its read
enable therefore comes from a register and not from the write-back decision, which drove all
27 read enable pins through one gate before.

Verification
------------

The testbench ``dv/unit/ldpc`` models the LLR buffer read port with its two-cycle
latency and checks that reads stay within the job's buffer and transmitted columns,
and that the buffer is released once. Its ``prepare`` script encodes random payloads
with py3gpp's LDPC encoder, maps them to BPSK, adds noise and quantizes the
observations to 6 bits (8 steps for a noiseless symbol). py3gpp's ``nrLDPCEncode``
raises an error when K <= 640 because it sizes its matrices with Kb < 10, so for
Zc <= 64 the script calls its encoder core with all ten information columns and the
lifting set of Zc. Every codeword is checked against the
lifted parity-check matrix.

Every job is compared with a NumPy model of the algorithm above
(``dv/unit/ldpc/ldpc_model.py``): hard bits, iterations and converged flag must match
exactly. Every decoded-column beat is compared with the model's decisions of that buffer
column, so each job must send all 50 columns in order with lanes at or above Zc zero. The pass
numbers must count up from 0 after each reset, and each result must carry the pass of its
beats and follow the last of them. A beat while no job is held is an error. Where py3gpp's
floating-point normalized min-sum decoder (scaling 0.75, same iteration limit) decodes a
frame, the engine must return the transmitted bits, and its decode success must agree with
the model on every frame.

======================= ============================================================ ======
Test                    What it checks                                               Result
======================= ============================================================ ======
zc192_full_rows         Zc 192, 42 rows, noiseless and at -5.0 to -5.9 dB, early     pass
                        stop on and off, measures cycles per iteration and the
                        worst-case decode (a channel whose tenth iteration reaches
                        a codeword without settling) against the 2,400-cycle budget
rate_fifth_threshold    rate 1/5 at -6.0 to -6.5 dB, Zc 192 and 96                   pass
zc96_rates              Zc 96 at 12, 20, 30 and 42 rows, early stop on and off       pass
small_lifting_sizes     Zc 2, 8, 15, 20, 36, 44, 52, 60 (all eight sets)             pass
lifting_sets            Zc 64, 104, 112, 120, 128, 144, 160, 176                     pass
iteration_limit         limits 1 to 10 on one noisy frame, early stop off and on     pass
last_iteration          two frames whose decode first reaches a codeword in the      pass
                        fifth iteration without settling, limit 5, early stop on
                        and off: converged, 5 iterations
back_to_back            12 jobs of six sizes with no gap                             pass
backpressure            as back_to_back with 70% hard and 60% result stalls          pass
reset_mid_decode        reset 700 cycles into a decode, then the job again           pass
reset_mid_load          reset during the buffer load                                 pass
reset_mid_output        reset after the first hard beat, under 80% stalls            pass
random_jobs             24 jobs of random size, rows, K', limit, early stop and      pass
                        channel, with 20% stalls on both outputs
======================= ============================================================ ======

The second testbench runs the same cases on an engine with two state slots.

========================== ========================================================= ======
Test                       What it checks                                            Result
========================== ========================================================= ======
two_slots_zc192            as zc192_full_rows, with the slot stall active            pass
two_slots_small_zc         as small_lifting_sizes                                    pass
two_slots_random           as random_jobs                                            pass
two_slots_reset_mid_decode as reset_mid_decode                                       pass
========================== ========================================================= ======

A third testbench (``dv/unit/ldpc_macros``) builds the RAM wrappers from the ASAP7
macro models and runs zc192_full_rows and random_jobs as ``macros_zc192`` and
``macros_random``. Both pass. You run all three with
``scripts/run_tests.sh --only dv/unit/ldpc`` and the two other folder names.

After a reset the testbench offers the job again from inside the reset, so the first cycle
after reset carries a valid job. It checks that every ready and valid output is low in each
cycle that follows a clock edge in reset. It holds the engine's assertions off until the first
clock edge of the initial reset, because the control registers are random before that edge and
the address checks of the RAM wrappers would see random enables. Assertions in the RTL check
that no read is issued to a pending column, that the registered write enable and column of
every tile group equal the write of that cycle and that the predicted halt matches the halt,
that no write-back falls outside the forwarding window, that no write-back reads the Q buffer
in the cycle its word is written, that the write-back position looked up a cycle ahead matches
the slot's order when it fires, that nothing is written while the final parity check runs, and
the handshakes. The testbench also counts the reads served by each forwarding path (3,423 in
zc192_full_rows).

Five faults were applied to copies of an earlier RTL, in which a check pass stood where the
final parity check is now, and they have not been applied to the current RTL. Four made zc192_full_rows fail.
They removed the forwarding from the write port, the pending check, the check that a Q word
was written, and the shift restore after an early stop. The fifth removed the slot stall,
passed every full-size test and failed two_slots_zc192.

Two faults were applied together to a copy of the current RTL to show that the column checks
can fail: lane 0 of every column beat flipped, and the result numbered one pass ahead of its
beats. ``back_to_back`` failed with errors from both checks.

The frame error counts behind the rounding choice come from the model, not the RTL,
on 60 frames per point at Zc 96 with 10 iterations and early stop. At 1.0 dB and rate
0.71 the model decoded 50 frames and the floating-point decoder 48. At -1.5 dB and
rate 0.5 they decoded 53 and 55. In one earlier draw at rate 1/5 and -6.5 dB with 8
iterations, a frame decoded in floating point was lost by the engine. Implementation
loss at the stated operating points is measured at the top level.
