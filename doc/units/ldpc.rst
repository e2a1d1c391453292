LDPC engine
===========

The LDPC engine (``pbd_ldpc``) decodes one NR base graph 2 codeword at a time with
layered normalized min-sum. The top level contains two engines. Each engine has 192
lanes and processes one circulant of the base graph a cycle, and consecutive layers
overlap in its pipeline. A full iteration over the 42 rows of BG2 (197 circulants)
takes 214 cycles, and a worst-case job (Zc = 192, 42 rows, 10 iterations, final parity
check included) takes 2,344 cycles from acceptance to the result, load and read-out included.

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
   on column 9. Bit l of column c is codeword bit c*Zc + l, and lanes at or above Zc
   are zero.
   It reads the remaining columns up to rows+9 as well and, against a copy of the loaded
   LLRs, sums the magnitudes of the channel LLRs that disagree with the decisions
   (``pbd_ldpc_esn0``, described with the Es/N0 estimate in :doc:`demap`).
4. It sends one result beat with the number of iterations used, the converged flag and
   that disagreement sum.

The next job is accepted only after the result beat has been taken. ``o_idle`` is
high exactly when no job is held. The engine decodes all 10*Zc information bits, so
``kprime`` is not used. Fillers need no special handling because rate recovery writes
them as +31.

Ports
-----

==================== ========= =============== ==================================================================
Port                 Direction Type            Use
==================== ========= =============== ==================================================================
``i_job_valid``      in        logic           job offered
``o_job_ready``      out       logic           engine idle and not in reset
``i_job``            in        engine_job_t    ctx, buffers, zc, ils, rows, iteration limit (1 to 10), early_stop
``o_read_valid``     out       logic           LLR buffer read request
``o_read_buffer``    out       llrbuf_t        buffer of the job
``o_read_column``    out       COLUMN_W bits   buffer column (codeword column minus 2)
``i_read_data``      in        LLR_WORD_W bits word, exactly two cycles after the request
``o_release_valid``  out       logic           single-cycle pulse, buffer no longer needed
``o_release_buffer`` out       llrbuf_t        buffer released
``o_hard_valid``     out       logic           hard beat valid
``i_hard_ready``     in        logic           hard beat taken
``o_hard``           out       hard_beat_t     one information column
``o_result_valid``   out       logic           result valid
``i_result_ready``   in        logic           result taken
``o_result``         out       engine_result_t iterations used, converged
``o_idle``           out       logic           no job held
==================== ========= =============== ==================================================================

Every output is driven by a register. Ready and valid outputs are also gated with
``i_rst_n``, which keeps them low from the first cycle of a reset. A reset drops the
job in any phase.

Timing
------

The figures below were measured by the engine testbench with no backpressure.

=================================================== ==========
Step                                                Cycles
=================================================== ==========
Acceptance to ``o_release_valid`` (42 rows)         53
One iteration, Zc = 192, 42 rows                    214
Acceptance to result, 10 iterations, 42 rows        2,276
Final parity check that finds a codeword, 42 rows   68
Worst-case decode, Zc = 192, 42 rows, 10 iterations 2,344
=================================================== ==========

The worst case is a decode whose tenth iteration reaches a codeword without settling in it, so
the final parity check runs over every row. It takes 2,344 cycles against the 2,400-cycle
budget (``zc192_full_rows``). A decode that ends unsettled without a codeword stops the check
at its first odd row.

An iteration costs 197 circulant cycles and 17 hazard cycles at 42 rows. With fewer
rows an iteration costs fewer cycles in total but more hazard cycles, because the
layer order is tuned for 42 rows. The 10-iteration decode time grows with rows and
never exceeds the 42-row figure, so 2,344 cycles, the final check included, is the bound
for every job. The table gives the decode-phase
cycle model for 10 iterations, without load and read-out (about 140 cycles, including the
pass over all columns for the Es/N0 disagreement sum).

===== ====== ====== ====== ====== ====== ====== ====== ======
Rows  4      8      12     16     20     26     32     42
===== ====== ====== ====== ====== ====== ====== ====== ======
Model 677    905    1,225  1,465  1,715  1,845  2,025  2,135
===== ====== ====== ====== ====== ====== ====== ====== ======

Synthesis
---------

One engine was synthesized alone with ``scripts/synth.sh pbd_ldpc`` (the OpenROAD flow on
ASAP7, memories on register-file macros) and timed on data pins at the slow corner before
placement, against the 1.666 ns clock. That run predates the Es/N0 unit. It has 382,921
cells and 80,715 um^2, and misses the clock: WNS -1,054 ps, TNS -126,868 ps, 565 failing
endpoints.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Path
     - Slack
     - Cause
   * - Check memory read enable
     - -1,054 ps
     - one gate drives the enable of all 78 register-file tiles
   * - Shift difference (``difference_r``)
     - -255 ps
     - the running or read-out choice of column feeds the 52-way lookup of the stored shift
   * - Macro write addresses
     - -134 ps
     - address fanout to every tile
   * - Column hazards (``pending_r``)
     - -16 ps
     - issue decision into the hazard bits

Every path into the shifter, the subtraction and the check-node minimum finder has at least
+489 ps of slack.

The decoder has since been changed on each of these paths, with no change to its cycle
counts or results:

* The check memory is split into 13 groups of six tiles (384 bits each). Every group has
  its own read and write enables and row addresses, registered one cycle earlier from the
  same terms. The copies carry a ``keep`` attribute, because synthesis would otherwise
  merge identical registers back into one.
* The stored shift of the running column and of the read-out column are looked up and
  subtracted in parallel, and the choice between them is the last step before
  ``difference_r``.
* The write-back column and its Q flag are looked up in every state slot, and the slot is
  chosen afterwards.

The decoder with these changes was synthesized alone (``scripts/synth.sh pbd_ldpc_decoder``
with the common and engine file lists), because ``pbd_ldpc`` with the Es/N0 unit stops at
the flow's array limit. Its ports are then timed with the SDC's port delays, which adds
port paths that lie inside the engine in a whole-engine run.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15

   * - Figure
     - ``pbd_ldpc``, before
     - ``pbd_ldpc_decoder``, after
   * - Cells
     - 382,921
     - 369,716
   * - WNS
     - -1,054 ps
     - -486 ps
   * - TNS
     - -126,868 ps
     - -19,919 ps
   * - Failing endpoints
     - 565
     - 168
   * - Check memory enables and addresses
     - -1,054 ps
     - above +335 ps
   * - Shift difference (``difference_r``)
     - -255 ps
     - +314 ps
   * - Column hazards (``pending_r``)
     - -16 ps
     - above +335 ps
   * - Write-back shift (``select_r``)
     - +101 ps
     - -486 ps
   * - Q buffer read address
     - +293 ps
     - -155 ps
   * - Hard-decision column port (``i_hard_column``)
     - not a port
     - -332 ps

The write-back shift and the Q buffer read address are new failures. Both start at
``p2_slot_r`` and run through the write-back position, and the worst path has a single
inverter that takes 932 ps to drive its load. The slot lookup change is the likely cause
and has not been separated from the other changes by a run of its own.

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

A magnitude limit of 31 was tried first. A message of at most 24 cannot overturn a
channel LLR of +/-31 on the degree-1 parity columns, and such frames never converged.
The limit of 63 allows messages up to 47. Rounding to nearest was chosen against
rounding down and up from the model's frame error counts at rates 0.2, 0.5 and 0.71.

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
with two slots (parameter ``SLOTS``) to exercise the stall. One idle
write-back cycle separates iterations, so that the convergence verdict of an iteration
is known before the next iteration writes.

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
exactly. Where py3gpp's floating-point normalized min-sum decoder (scaling 0.75, same
iteration limit) decodes a frame, the engine must return the transmitted bits, and its
decode success must agree with the model on every frame.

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

After a reset the testbench offers the job again from inside the reset, so the first
cycle after reset carries a valid job. Assertions in the RTL check that no read is
issued to a pending column, that no write-back falls outside the forwarding window,
that the Q buffer is never read in the cycle its word is written, and the handshakes.
The testbench also counts the reads served by each forwarding path (2,553 in
zc192_full_rows).

Five faults were applied to copies of the RTL. Four made zc192_full_rows fail:
forwarding from the write port removed, the pending check removed, the check that a
Q word was written removed, and the shift restore after an early stop removed. The
fifth, the slot stall removed, passes every full-size test and fails two_slots_zc192.

The frame error counts behind the rounding choice come from the model, not the RTL,
on 60 frames per point at Zc 96 with 10 iterations and early stop. At 1.0 dB and rate
0.71 the model decoded 50 frames and the floating-point decoder 48. At -1.5 dB and
rate 0.5 they decoded 53 and 55. In one earlier draw at rate 1/5 and -6.5 dB with 8
iterations, a frame decoded in floating point was lost by the engine. Implementation
loss at the stated operating points is measured at the top level.
