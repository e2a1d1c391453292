Debug run control
=================

Debug run control lets you stop the whole instance between two beats, look at its state over
APB, and continue or step it. A stop gate sits on every stream between units and on the
external ports, an event network carries stop, continue and step events to every gate with the
same latency, and four monitors watch the streams for the bursts or metrics you are looking
for. What you see at the ports and in the registers is specified in :doc:`../interface` (debug
run control) and :doc:`../registers` (debug registers). This page describes how it is built
and how to use it. The files are listed in ``rtl/debug/debug.f``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Role
   * - ``pbd_debug_gate``
     - Stop gate on one valid/ready stream, with optional burst and chunk markers.
   * - ``pbd_debug_read_gate``, ``pbd_debug_write_gate``
     - Stop gates on the AXI read and write channels. They hold only the address channel and
       count the transactions in flight.
   * - ``pbd_debug_net``
     - Event network, four register stages from a source to every gate.
   * - ``pbd_debug_monitor``, ``pbd_debug_monitors``
     - One monitor, and the four monitors with the beats they watch and their context copy.
   * - ``pbd_debug_readout``
     - State objects read through ``DBG_READ_DATA``.
   * - ``pbd_debug``
     - Debug registers, stop status and the interrupt event, with the network, monitors and
       readout inside.

``pbd_top`` places the gates on its wires and ``pbd_debug`` beside the register file.
``pbd_csr`` takes every APB request into registers in its setup phase. For an address in the
window from 0x0800 to 0x0FFF it hands ``pbd_debug`` the registered address, data and strobes
for the whole transfer, and a write pulse in the completing cycle. ``pbd_debug`` takes the
address into a register, decodes it and registers the read value and the address check.
``pbd_csr`` takes both in the fourth access cycle and answers in the fifth, which gives the
four wait states of the window (interface specification, section Register access). No path
runs from an APB input to an APB output, and every debug register is written from registers.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Window transfer with its setup phase in cycle T
   * - T
     - ``pbd_csr`` registers the request, so ``pready`` is low from T+1.
   * - T+1
     - ``pbd_debug`` registers the address.
   * - T+2, T+3
     - The registered address is decoded, and the selected read value and address check are
       registered at the end of each cycle.
   * - T+4
     - ``pbd_csr`` takes the value registered at the end of T+3, so a read returns the register
       contents of T+3, and raises ``pready``.
   * - T+5
     - Completing cycle. A write pulse reaches ``pbd_debug``, which writes the register at the
       end of the cycle and registers a command for the event network.

The stages run every cycle and the address stays in place until the transfer ends, so the
value taken in T+4 belongs to the transfer's own address. A read whose setup phase directly
follows a ``DBG_READ_SELECT`` write sees the new object, because the readout shows it from the
fourth cycle after the write's completing cycle, which is the read's cycle T+3.

Using it
--------

A typical session stops the instance, waits for ``DBG_STATUS.STOPPED`` (or the
``DEBUG_STOPPED`` interrupt), reads what it needs and continues:

#. Set the granularity of the gates you care about in ``DBG_GRANULARITY``. Element is the default and stops fastest. Burst on ``DEMAP_LLR`` stops after the next burst
   end that reaches rate recovery.
#. Write ``DBG_CTRL.STOP``, or let a monitor with its STOP bit hit.
#. Poll ``DBG_STATUS`` until STOPPED is set. At burst granularity on the symbol gates this can
   take the rest of a burst's air time, because the gates wait for its end.
#. Read the objects you need. Write ``DBG_READ_SELECT`` and then read ``DBG_READ_DATA``.
#. Write ``DBG_CTRL.CONTINUE``, or ``DBG_CTRL.STEP`` with ``STEP_GATE`` set to step one unit
   through one gate.

To stop sixteen instances together, select the sources in ``DBG_EVENT_OUT``, OR every
``o_debug_event`` into every ``i_debug_event`` and set ``EXT_STOP_ENABLE`` in each instance.
Leave bit 5 (pass ``i_debug_event`` on) clear in that wiring, because an event that returns to
the instance that passed it on would circulate for ever. Bit 5 is meant for a chain.

Stop gates
----------

A gate passes valid toward the consumer and ready toward the producer only while it is open, so
a closed gate holds both sides of the handshake and touches no data. Once a beat has been
presented to the consumer, the gate keeps it presented until it is taken, whatever events
arrive. At element granularity a stop closes the gate in the cycle it arrives. At burst or
transaction granularity the gate stays open while a burst or chunk is in progress (the last beat
that passed did not carry the marker) and closes after the beat that carries it. Streams without
a marker treat both settings as element. Each gate takes its granularity into a register of its
own, so a change applies from the next cycle.

The holds of the interface specification (Granularity) arrive on ``i_hold``. A gate treats a
held stop like a stop inside a unit: it stays open while ``i_hold`` is high and then closes at
the next marker of its granularity, at once for an element gate. Every gate brings out
``o_wait``, a register that is high while the gate is open or stopping inside a unit at its
granularity. It is written from the next-cycle values of the gate's state and its granularity,
so it is exact in the cycle the stop arrives, and the gate that raises it has not closed yet.
``pbd_top`` forms the holds from the ``o_wait`` of the three symbol gates: their OR holds every
element gate, DATAPATH_SYMBOL holds TRACK_SYMBOL and DEMAP_LLR, and TRACK_SYMBOL holds
DEMAP_LLR. A hold therefore starts at a register and passes one OR gate before the gate logic,
and no gate is held by a gate that it holds, so the holds always end. ``pbd_top`` also gives
DATAPATH_SYMBOL and TRACK_SYMBOL the coarsest granularity of themselves and the symbol gates
after them (``coarser_granularity`` in ``pbd_debug_pkg``). The AXI gates, PAYLOAD_OUT and the
HARD gates are never held. A held gate is not closed, so it keeps STOPPED low and shows as open
in ``DBG_GATE_STOPPED``.

On the datapath and tracking symbol streams a transaction is one chunk. The datapath puts the
chunk end after the look-ahead block that closes a chunk, and tracking puts it on the last
symbol of the period that the block releases, so a transaction stop on either gate closes after
every symbol that the chunk needs and never strands the block behind a closed gate (datapath
page, Stream conventions).

The AXI gates hold only the address channels. ``DESC_READ`` counts read addresses against last
read beats and ``REPORT_WRITE`` counts write addresses against write responses, so the stopped
state waits for every issued transaction to finish. Write data passes only beside or after its
address, because the report writer raises address and data together.

A step opens every gate and arms the step gate. When one unit of that gate's granularity has
passed, the gate closes itself and raises the step event, and the network closes the others
five cycles later. The gate closes itself so that exactly one unit passes it before that stop.

The stop that ends a step can find a symbol gate at burst or transaction granularity in
mid-burst, and that gate may need more beats through the step gate to reach its marker. The
step gate therefore keeps a ``stepped_r`` flag from its step event until the next event
reaches it, and a stop that arrives with ``i_hold`` high while the flag is set starts it
draining like an open gate. It then closes when the hold ends, as any held gate does. A stop
without a hold leaves it closed, and so does every later stop, because the first event clears
the flag.

``DBG_PASS_COUNT`` counts from a register of every gate's unit-passed flag, so a unit that
passes the gate named in ``STEP_GATE`` in cycle C is added at the end of cycle C+1 and is first
seen by a read whose third access cycle is C+2. A clearing write whose completing cycle is C+1
drops that unit. The register is there because the payload gate forms its flag from
``m_axis_payload_tready``, and the gate select and the counter enable do not fit in what that
port leaves of the cycle.

Event network
-------------

Every source is registered once in ``pbd_debug`` before it enters the network: a monitor hit
through the registered copy of its beat, the commands of a ``DBG_CTRL`` write, the step end of
the gates and ``i_debug_event``. The network then takes ``EVENT_LATENCY`` = 4 cycles to every
gate, so an event reaches the gates 5 cycles after its source cycle. The first network stage
merges the sources, with a stop cancelling a continue or step of the same cycle, and registers
the causes and ``o_debug_event``. Two stages carry the merged event, and the last stage is one
register per gate. The step event at the last stage is a continue at every gate but the chosen
one, where it is a step.

The source register is placed ahead of ``pbd_debug_net`` and the network keeps its four stages,
so the specified latency grew by one cycle instead of the network losing a stage. Every source
takes the same register, so the latency is the same for all of them. The network's own
assertions and its interface stay as they were.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Cycles
   * - APB stop or continue write (completing cycle) to every gate
     - 5, measured by ``unit_debug:latency``
   * - ``i_debug_event`` high at the port to every gate
     - 5, measured by ``unit_debug:latency``
   * - Monitor hit (handshake of the beat) to every gate
     - 5, measured by ``unit_debug:latency``
   * - Step unit through its gate to every other gate closed
     - 5, checked by ``unit_debug:step``
   * - Any selected source to ``o_debug_event``
     - 2, measured by ``unit_debug:latency``

Stopped state
-------------

No unit reports whether it could still advance, so ``pbd_debug`` decides from the wires
between units. The instance counts as stopped after 256 cycles (``QUIET_CYCLES``) in which a
stop is in force, every gate is closed or still offers a beat that its consumer does not take,
no beat passes any gate, no AXI transaction is in flight, each engine is idle or
holds a beat at its HARD or RESULT gate, no ungated signal moves (pool read data, LLR
buffer grants, aborts and chunk-done notices, the row starts of rate recovery, engine buffer
reads and releases, the engines' decoded columns, payload buffer and context releases, the
burst context broadcast, and the AXI read data, write data and write responses), and no unit's
main state register changes. An engine in mid-decode is the only unit that works for long
without any of these signals, so it is named on its own. Every other unit finishes its work
between two of them in far fewer cycles. A gate that offered a beat before the stop cannot close until its consumer takes the
beat, and that consumer may itself wait on a closed gate further on. This happens after a
single step, because the step gate closes five cycles before the others, so such a gate counts
as stopped while its beat waits. ``DBG_GATE_STOPPED`` still shows it as open.

The decision is registered before it is used. STOPPED reads from that register, and the rise
that sets ``IRQ_STATUS.DEBUG_STOPPED`` is a register of its own, so no unit state or gate
status reaches an output of ``pbd_debug`` in the cycle it changes.

Monitors
--------

Each monitor compares every beat of its source with its carrier, status and tag masks and its
metric threshold. The beats are taken at the consumer side of their gates, so a beat counts
once, in the cycle it is taken. For sources that carry only a burst context, the carrier and
tag come from a copy of both, written from the time plan engine's broadcast at acceptance.
Reports are matched when their write response arrives, with the fields taken from the two
data beats of that report. Payloads are matched on their last beat, where the byte count of
the packet is known. ``pbd_debug_monitors`` registers every observed valid and its fields
before anything else, so the context lookup, the comparisons and the hit start from registers,
and a hit reaches the network one cycle after its handshake. The context copy is written from
the registered broadcast too, so a beat and a context acceptance keep their order.

State readout
-------------

The readout registers the selected object once per cycle. Most fields are the units' own
registers, brought out on ``o_debug_*`` ports, and the rest are built from the wires between
units.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Source
   * - CONTEXT
     - A copy of the burst context, written into a small RAM when the time plan engine
       broadcasts it. Its valid bit is cleared by the output unit's context release.
   * - CARRIER bits 5:0
     - The rate schedule of ``pbd_timeplan_decide`` for the indexed carrier
       (``i_debug_carrier``, ``o_debug_carrier``). The engine folds a change into the carrier's
       rate only when it decides the carrier's next descriptor, so the readout compares the
       pending changes with the carrier's stream time in three register stages and shows the
       rate in force and the changes still to come, as that next decision would see them.
   * - CARRIER bits 9:6
     - The applied rate of ``pbd_ingest`` (``o_debug_carrier``).
   * - CARRIER bits 127:64
     - The stream time of ``pbd_ingest``.
   * - POOL bits 15:0
     - The pages in use of ``pbd_pool``.
   * - POOL bits 23:16
     - The pages held by the indexed context, from the allocation and base page counters of
       ``pbd_pool``. The pool registers the count for the index of ``DBG_READ_SELECT``
       (``i_debug_context``). Pages that are being returned to the free list are counted in
       neither the context nor the free pages.
   * - BUFFERS
     - LLR buffer owners follow grants, aborts and engine releases. Payload buffer owners follow
       the dispatched jobs and the payload releases.
   * - QUEUE bits 4:0
     - The count of decode jobs taken by the scheduler less the jobs dispatched.
   * - QUEUE bits 135:8
     - The queue slots of ``pbd_decsched``, their valid bits and the context of each job
       (``o_debug_queue_valid``, ``o_debug_queue_ctx``).
   * - UNITS, ENGINE
     - Each unit's ``o_debug_state``. The engine's context and payload buffer follow its
       dispatched job, and the iteration count is that of its last result.

Every unit brings a state byte out on ``o_debug_state``. The UNITS object shows it in the
unit's byte, and ENGINE shows the engine's state in bits 15:13. ``pbd_debug`` also watches these
bytes to decide the stopped state, except the ingest's bits 2:0. Those follow the frame pulse
and the first marker after it, which can arrive during a stop like the time inputs. Units with one main state register show its state number.
The ingest, time plan engine, rate recovery and decoder scheduler have no single main state
register, so their byte packs the registers that show where they wait:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit (byte)
     - Byte
   * - Ingest (0)
     - Bit 0 stream time valid, bit 1 frame reference valid, bit 2 frame anchor valid, bit 3 a
       rate change is held waiting for room, bit 4 the pipeline or the output buffer holds a sample
       that can be kept
   * - Pool (1)
     - Outcome sender: idle, wait, load, show
   * - Time plan engine (2)
     - Decision state: idle, sum, rate, span low, span high, compare, combine, capacity, decide
   * - Detector (3)
     - idle, lookup, start, run, decide, report
   * - Coarse estimator (4)
     - idle, setup, start, stream, timing, hold, first pass
   * - Datapath (5)
     - Chunk scheduler: idle, wait, load, word, offset, product, product wait, phase, start,
       run, drain, save count, save end, save need, save, abort wait, abort load, abort send
   * - Tracking (6)
     - Input: idle, wait, load, run
   * - Demapper (7)
     - Bits 3:0 chunk state: idle, load, run, APSK, scale wait, scale run, drain, save. Bits 7:4
       the count of the walk's symbol store reads modulo 16
   * - Rate recovery (8)
     - Bits 3:0 buffer setup: idle, read, filler, filler wait, row modulation, row modulation
       wait, row column, row column wait, write, grant. Bits 7:4 LLR stream: idle, load, run,
       flush wait, flush move, flush drain, mark, save, wait mark
   * - Decoder scheduler (9)
     - Bit 0 a job can be taken, bits 2:1 a job is offered to engine 0 and 1, bits 5:3 the
       cycles left for the selection tree to settle after a dispatch (4 to 0)
   * - Output (10)
     - Intake: idle, lookup, run, flush
   * - Engines (11, 12)
     - idle, load, decode, output, result

Verification
------------

``dv/unit/debug`` runs ``pbd_csr`` and ``pbd_debug`` together over APB, with 33 gates on random
streams of numbered beats in bursts and chunks, random valid and ready, and a scoreboard that
checks every beat arrives once, in order and unchanged. The streams do not depend on each other
and the gates have no hold, except in ``step_hold``. There DEMAP_LLR holds every other gate
through its ``o_wait``, as the symbol gates do in ``pbd_top``, and its producer starts a beat
only after a beat has passed POOL_SAMPLE (it keeps at most two such beats in hand). The holds
of the three symbol gates are checked at the top level (``debug_stop_burst_midburst``,
``debug_step_then_burst_stop``) and in ``dv/unit/symdp`` (``gate_stop_ahead``), where the
tracking gate is held by the datapath gate as in ``pbd_top``. A model of the specified gate
behaviour checks each handshake against the cycle in which the bench expects each event at the
gates. A bus checker follows every transfer of every test cycle by
cycle against the wait states of the interface specification: ``pready`` low in each wait state
and high in the completing cycle and between transfers, and ``pslverr`` only in a completing
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``gate_element``, ``gate_burst``, ``gate_transaction``
     - Six stops and continues at one granularity on every gate: no new beat through a closed
       gate, burst and chunk closing after their marker, STOPPED and ``DBG_GATE_STOPPED``,
       nothing moving while stopped, continue reaching every gate in one cycle.
   * - ``restop``
     - A second stop at burst or transaction granularity on gates already closed in mid-burst at
       element granularity keeps them closed.
   * - ``latency``
     - Stop and continue latency from the completing cycle, stop winning over continue,
       ``i_debug_event`` with and without ``EXT_STOP_ENABLE``, a monitor hit from the handshake
       of its beat, ``o_debug_event`` after each source, CAUSE.
   * - ``step``
     - Eight single steps on random gates and granularities: exactly one unit passes,
       ``DBG_PASS_COUNT``, ``DBG_STEP_COUNT``, CAUSE_STEP.
   * - ``step_hold``
     - Six single steps of one POOL_SAMPLE beat, each from an element stop that left DEMAP_LLR in
       mid-burst with more beats to go than the step can feed, and with DEMAP_LLR then set to
       burst. Exactly one beat passes before the stop, STOPPED is read within 456 cycles of the
       end of the step (the quiet cycles and 200 more), the burst has ended on DEMAP_LLR,
       POOL_SAMPLE passed further beats under the hold and ``DBG_PASS_COUNT`` counts them all.
       The design in which the step gate stays closed fails the first step with STOPPED not
       reached.
   * - ``stopped``
     - STOPPED waits for a busy engine, for ungated transfers and for a unit state that
       changes, stays set while the ingest's bits 2:0 move and falls when its bit 4 moves, is
       reached with a beat offered to a stuck consumer, and raises the interrupt.
   * - ``monitors``
     - Twelve rounds of random monitor settings on random beats of every source, hit counts
       against the bench's model of the matching rule, a stop from a monitor.
   * - ``register_map``
     - Reset values, write masks, clamps, read-only registers and ``pslverr`` in the window.
   * - ``readout``
     - Context layout, release, buffer owners, carrier rate state, stream time, pages of one
       context, waiting jobs, idle flags and unit states.
   * - ``back_to_back``
     - Six rounds of a write and a read of every debug register in back-to-back transfers with
       ``psel`` held high, against the write masks and clamps of the register map, a read of
       ``DBG_READ_DATA`` right after a ``DBG_READ_SELECT`` write, and ordinary registers between
       them. Each transfer must start in the cycle after the previous one completed.
   * - ``read_running``
     - 200 back-to-back reads of ``DBG_PASS_COUNT`` while beats pass the named gate, each
       against the bench's own count in the third access cycle.
   * - ``reset_after_transfer``
     - A reset in the first cycle after a ``DBG_CTRL`` stop write, an ordinary write and a window
       read, each followed by a read in the first cycle after reset. No stop reaches the gates,
       every debug register reads zero and traffic passes every gate.

``dv/unit/csr`` checks the register file alone, with a stand-in for ``pbd_debug`` that has the
same two register stages and returns the window address and the cycle in which the value was
formed. Its bus checker also checks that a window write reaches the stand-in in the completing
cycle only, with the transfer's address, data and strobes. ``back_to_back`` writes and reads
back every register of the map in back-to-back transfers, mixes window transfers into them, and
reads ``DESC_CONSUMER`` while its input changes every cycle, so a read must return the input
of its setup cycle and a window read the value formed in its third access cycle.
``reset_after_transfer`` resets in the first cycle after four kinds of transfer and reads in
the first cycle after each reset.

Both testbenches drive the bus through ``pbd_apb_if`` in ``dv/common``. In ``dv/unit/csr`` its
transfers carry a random ``pprot``, which the register file must ignore.

``dv/formal/debug`` holds four proofs, all unbounded with abc pdr. ``make formal`` runs them
all, and ``make formal-debug`` runs the first two in about 20 seconds. The first takes the stop
gate at a payload of four bits with burst and chunk markers and every granularity, with
``i_hold`` as a free input. It shows that a beat is taken on one side exactly when it is taken
on the other, that a presented beat is neither withdrawn nor changed, that a closed gate passes
nothing, that no beat starts through an element gate in a stop cycle without a hold, that a step
lets one unit through and closes the gate, that the gate then stays closed until an event and
passes beats for a stop that arrives with a hold, and that ``o_wait`` equals its definition from
the gate's registers in every cycle. The second takes the write gate with a master that raises a
write's data with or after its address, as the report writer does, and keeps at most three
writes without data. It shows that no data beat is dropped, duplicated or withdrawn, that no
data leaves while the gate holds its address, and that the gate reports quiet only with no write
in flight. The same properties are concurrent assertions at the end of ``pbd_debug_gate`` and
``pbd_debug_write_gate``. The third takes the read gate and shows that no read address is
dropped, duplicated, withdrawn or changed, that nothing new starts while the gate is stopped or
closed, that a step passes one read, and that the gate reports quiet exactly when no read is in
flight. The fourth takes the event network with all 33 gates and shows that every gate sees each
stop, continue or step exactly ``EVENT_LATENCY`` cycles after its source cycle, that a stop wins
over a continue or step of the same cycle, and that only the chosen gate sees the step. The
properties of the read gate and the network are written once in ``dv/formal/debug/*_props.sv``
and bound into every simulation that holds the module.