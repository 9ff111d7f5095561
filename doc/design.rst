Erlian-DBA design notes
=======================

This document describes how the block is built: its units, the signals that
pass between them, and the rules that keep them consistent. What is visible at
the ports and registers is specified in the interface specification
(``doc/interface.rst``); where the two disagree, the specification decides.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Frame timing
     - ``eld_frame_line``, ``eld_frame_core``
     - line frame timer and per-port boundaries; core tick, frame number,
       commit and window latching, pass start
   * - Register block
     - ``eld_axil_slave``, ``eld_regs``
     - AXI4-Lite slave, register file, decode to tables and records
   * - Tables
     - ``eld_table_ctrl``, ``eld_table_sla``, ``eld_table_slots``,
       ``eld_table_report``, ``eld_table_state``, ``eld_table_onu``,
       ``eld_table_hint``, ``eld_table_host``, ``eld_table_inject``
     - SECDED tables, arbitration, initialization, host access, copy-back,
       scrubber
   * - Hint admission
     - ``eld_hint_admit``
     - fronthaul hint stream, hint frame, decision, write queue to the hint
       table, pass interlock, hint counters
   * - Error records
     - ``eld_err_*``
     - 13 records, group status, fault injection, interrupts
   * - DBA engine
     - ``eld_dba_*``
     - pass 1, shares, pass 2, state updates
   * - Map builder
     - ``eld_map_*``
     - layout, descriptors, map FIFO and timeline FIFO per port
   * - Burst supervisor
     - ``eld_sup_*``
     - eight lanes: timeline following, classification, parsing, rogue,
       window responses and ranging outcomes
   * - Report ingest
     - ``eld_ingest``
     - report checks, report table writes, per-port barrier
   * - Upstream path
     - ``eld_up_*``
     - line capture and input FIFOs, packer, burst buffer, merge
   * - Top
     - ``eld_top``
     - reset synchronizers and wiring

Common conventions
------------------

Every unit runs on ``clk`` with the synchronized core reset ``rst`` except the
line capture and the line frame timer, which run on ``line_clk`` with
``line_rst``. Valid/ready channels follow the AXI4-Stream rule: data holds while
valid is high and ready is low. Per-port signals are flat vectors, port ``p`` in
the slice ``[W*p +: W]``. Allocation indices inside a port are local (10 bits);
the global index is ``{port, local}`` (13 bits).

Error event channel
~~~~~~~~~~~~~~~~~~~

Every unit that records errors drives one or more event channels into the error
record unit. A channel is:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ev_valid``
     - 1
     - an event is offered
   * - ``ev_ready``
     - 1
     - the record unit takes it
   * - ``ev_record``
     - 4
     - record index, 0 to 12
   * - ``ev_sev``
     - 2
     - 0 CE, 1 DE, 2 UE, 3 CI
   * - ``ev_ierr``
     - 8
     - error code
   * - ``ev_addr``
     - 64
     - address value for the record
   * - ``ev_covered``
     - 1
     - a UE covered by poison or an in-band error response

``ev_ready`` is normally high. A unit that cannot stall holds its events in a
small queue and counts an event that finds the queue full (the counter is
visible in a status register of that unit, where one exists). The record unit
takes events from ``NUM_EVENT_CHANNELS`` channels (concatenated vectors, channel
``c`` in slice ``c``) and can take several events for one record in a cycle;
it never drops an accepted event.

Line entries and frames
~~~~~~~~~~~~~~~~~~~~~~~

The line capture writes one 44-bit entry per line cycle into each port's input
FIFO, with the fields named ``ELD_LINE_*`` in ``eld_defs.vh``. Port 0's entries
also drive ``eld_frame_core``: an entry with the frame-start flag is the core
frame tick. Each lane counts frame-start flags in its own entry stream, starting
from all ones after reset, so its frame number matches the core's only if every
lane and port 0 take exactly the same entries.

The FIFOs are therefore run in lockstep. The line side writes every FIFO in the
same line cycle, and a sample that finds any FIFO full is dropped at every port
(each port then records ``IN_OVERFLOW``). Each FIFO brings its write pointer into
the core domain through its own synchronizer, and with asynchronous clocks two
of them can show the same write a core cycle apart. The core side pops all
FIFOs together, in the first cycle in which every one of them holds an entry,
and presents the entries as ``line_valid[p]`` and ``line_entry[44*p +: 44]`` for
one cycle. All ports share one ``line_up``, which gates them in the same cycle.
Nothing can stall the core side. The lockstep adds no register. An entry waits
one core cycle more than it would in its own FIFO alone when the synchronizers
resolve its write in different cycles, and never longer. The all-valid AND (8
inputs at full size) lies in the read pointer loop, ahead of the pointer
increment and the empty compare, and drives the enables of the presented
entries. At the slow corner, after synthesis of the input block alone, that
loop keeps about 800 ps of the 2,083 ps period.

A line reset empties the entries still in the FIFOs, but every port loses the
same ones. The last sample before the reset is written at the line edge at which
the frame timer stops. Its write pointer takes two synchronizer stages, the
empty flag and the presentation register to reach a lane, while the fall of
``line_running`` takes the two stages of ``line_up``, and the lane keeps an
entry only while ``line_up`` is still high in the cycle after it. At 480 and
311.04 MHz this loses at most the samples of the last 4 line cycles before
``line_rst`` rises, also when one synchronizer resolves a cycle late, which is
the bound that the specification gives. In the ``up_input`` unit test, with one
FIFO a core cycle late, port 0's lane missed up to 4 of them.

A line reset that falls after a global frame start but before the port's
boundary cuts that frame at the port. The frame never begins there, because the
next frame start after the release belongs to the following frame. The lane
queues a boundary marker for the cut frame, so the pass waits no longer for the
line, and its tracker drops the cut frame's header as soon as it holds it,
without waiting for a boundary. The lane decides a cycle after the fall whether
the frame is cut and keeps its number, because an entry can still arrive in the
fall cycle. The marker then waits for room in the report queue even after the
line has come back, because a reset of one cycle leaves no cycle with the line
down. A boundary of the next frame that is queued first stands for the marker,
which is then dropped.

The next frame's header must reach the tracker before that frame's boundary,
which comes the reset's length plus the port's boundary offset after the fall,
or the header is found stale. The frames that a line reset ends are therefore
skipped in the timeline FIFO rather than drained one entry a cycle. These are
the frame running at the port and a cut frame, that is every frame up to the
global frame of the fall. The tracker holds that frame number from the fall to
the next boundary. While the frame whose header the timeline reader took last
is one of them, the reader raises ``tl_skip`` to the map unit, and the port's
timeline FIFO drops every entry up to the next frame header (see Timeline
FIFO). The reader keeps two kinds of entry from a skip:

* the window after a cut frame's header, so the lane records ``RNG_LOST`` for a
  ranging window in it,
* the first allocation of a burst that is already a record, so the parser never
  waits for an allocation that was skipped (a burst still in the reader's
  descriptor stage is dropped instead).

A walk that the reset cuts hands a report only for the allocation whose first
report word position came before the fall, flagged missing when a word did not
come. The parser walks a truncated burst by position up to its end, so this also
holds for a burst that ``phy_valid`` or a second delimiter ended with the line
up. A walk that the next burst's delimiter ended is drained with every report.
The reader has then already passed every allocation of that burst, because the
next burst's record follows them, so the skip drops none of them. After a cut
walk the parser drains the rest of the burst's allocations without reports, as
it drains a discarded burst, so the skip starts as soon as the fall is seen,
whatever walk was cut and however many allocations its burst has left.
Once the skip has started and no descriptor is in the reader's stage, the
allocation that the reader holds back is handed to the parser as the last of its
burst. The skip takes only a header, and without this the parser's drain would
wait for a later map. The timeline checker asserts that a skip that is due waits
at most 8 cycles while the FIFO offers a descriptor (``a_skip_prompt``).

The records already built (at most seven, two of them in the tracker's register
slice, with up to seven allocations) are discarded by the tracker one a cycle,
in parallel with the skip. The parser takes a drain behind the one it is doing,
up to seven of them but never behind a walk that waits, so a discarded burst
does not wait for the parser to become idle.

A walk that is handed while the parser still owes allocations of an earlier
burst waits behind their drain (``pend_reg``) and starts when the drain ends.
This happens when the next burst's delimiter ends a walk short of its last
allocation, or comes while the parser drains a missing burst. The tracker
searches for a burst's delimiter only after the previous burst's record has
left it, so either case needs a margin that reaches far into the previous
burst. From a walk, the walked burst's gap must exceed the next burst's by at
least the next delimiter and the last allocation less 15 words, which a map
with one guard never gives. From a drain, a missing burst whose longer preamble
widens its margin must end its window a few words before the next delimiter,
while allocations of it are still to be drained. The parser does not read the
line while a walk waits, so the lane holds the line's entries for it in an entry
queue of four places (``eld_sup_entry_queue``), and the parser checker asserts that no
entry reaches the parser while a walk waits (``a_no_pending_word``).

The queue takes every entry, with the hand and fall of its cycle, from the first
cycle of the wait until the parser has taken all of them. The parser then takes
one a cycle, so it sees the line in its order with the cycles of the wait added,
and catches up by one entry in each cycle without a line entry. A walk or a
drain handed in a search always comes with an entry, so the push is decided from
the entry flags alone and the late hand reaches no enable. The lane holds back
the parser's drain-ready flag while the queue holds entries, so the tracker
hands any other drain only with the queue empty. The drain starts at the missing
burst's window end and takes one allocation a cycle, and with allocations of at
least 18 words the clamps of the margin let the next delimiter come during that
drain only when 17 times the missing burst's allocations is less than the
difference of the two preambles plus 16. A walk therefore waits behind at most
four allocations, for at most three cycles, and the queue holds at most three
entries. The order checker on the queue asserts that no fourth entry arrives
while three wait (``a_entry_depth``). The entry checker, bound into the lane,
asserts that the queue's FIFO never refuses an entry (``a_entry_room``), that
every hand it holds came with an entry, and that it is empty at each
boundary, so the parser's reports of a frame go ahead of the boundary in the
report queue. A line-reset marker also waits for the queue to empty, so the
report of a walk that the fall cut goes first.

A line fall while a walk waits closes that burst, as it closes an open burst.
A fall that comes after words of the burst is queued behind them, and the walk
takes those words before the fall cuts it, as it would without the wait. A
fall that finds the queue empty goes to the parser at once, because no word
of the burst has come. The parser notes it, and once the drain ends the walk
ends in its first cycle as a walk cut by the fall, without taking an entry. It
records its class (overlapping or truncated), hands no report, and its
allocations are drained without reports. Entries of the next frame that arrive
meanwhile are not read. The parser checker asserts that such a walk ends with
its class in its first cycle and takes no entry (``a_pend_fall_ends``), that a
walk waits only during a drain, and that no second walk is handed while one
waits. The parser holds every cycle's hand in registers of its own and loads a
waiting walk from them a cycle later, because the hand comes late from the
tracker's search compares and would otherwise enable every wait register. The
checker asserts that a walk started from the wait takes the fields handed when
it began to wait (``a_pend_fields``).

The queue lets at most three entries wait, although its FIFO has four
places. The FIFO's ready is registered, so a full FIFO refuses an entry even
in a cycle in which its head leaves, and the fourth place takes the entry of
the cycle in which the hold ends. An entry that arrives while three wait is an
overflow. Operation never reaches it, but a wait behind a walk's drain, which
waits for room in the report queue, has no bound of its own. The queue drops
that entry and raises ``overflow``, and the parser ends the waiting walk in the
same cycle:

* it records the walk's class from the fields held for the wait, as for a walk
  that a line fall ends in its first cycle, but sends no drift sample,
* it clears the wait, so the hold ends in the next cycle. The entries still
  queued and the rest of the burst then reach the parser, which is draining
  and reads none of them,
* it queues the walk's allocations as the last drain behind the current one,
  because they follow every allocation ahead of them in the allocation queue.
  A flag for each of the eight places of the drain list (``queued_drop_reg``)
  marks that drain, and each of its allocations raises the lane's report-drop
  event (``RPT_DROPPED``) instead of a report. When the current drain ends in
  that cycle with none queued, the walk's drain starts at once.

A later walk or drain then finds no walk waiting and is taken as usual, so a
later wait holds the line again. The dropped entry and those still queued are
words of the waiting burst or a line fall, which a draining parser ignores.
The next burst's search window opens only after the waiting burst's expected
end, so a hand can come among them only from a second delimiter a few words
after the delimiter of a waiting burst that is late by nearly its whole
margin. A hand in the dropped entry would be lost, and a dropped entry behind
a queued hand would be lost to the walk that the hand starts. The order
checker asserts that the queue flags exactly the entry that it drops and that
neither it nor any waiting entry is a hand (``a_entry_overflow``,
``a_overflow_no_hand``), and the parser checker that an overflow comes only
while a walk waits with the line held and ends that wait
(``a_overflow_in_wait``, ``a_overflow_ends_wait``). The drain list's count has
four bits, and the tracker still hands a drain of its own only while fewer
than seven are queued.

The ``sup_lane`` unit test reaches the wait from a walk and from a drain, with
the line pausing after the delimiter and with the line falling while the walk
waits, and checks the frame after each fall. Its phase of queued words sends
the line back to back from a missing burst's window end, cuts the line 2 to 6
words after the delimiter of the walk that waits, and ends such a walk in its
only allocation by the next burst's delimiter while its words are still
queued. Its overflow phase holds the reports back while a walk waits behind
the drain of a walk cut short, with the line running on, and checks that the
walk ends with its class (truncated, rate mismatch and overlapping), that both
of its allocations record ``RPT_DROPPED`` and nothing else, and that the next
burst and frame are checked. The testbench switches ``a_entry_depth`` off for
that phase only. The ``sup_lane_pend`` unit test places the next delimiter 1 to 3 words
after the window of a missing burst of three or four allocations and sends the
line on without a pause.

The shortest line reset of the specification, 16 line cycles, lasts 24.7 core
cycles. The ``sup_lane`` (phase F) and ``sup_lane_cut`` unit tests drive the
lane directly with the line down for 24 or 25 core cycles and the boundary
entries sent as soon as the line returns, at boundary offsets of 0, 2, 4 and 5
words. The ended frames carry a full timeline, walks cut in bursts of 2, 60 and
500 allocations (in a payload, between the report words and at the first
report word), or a frame cut before the boundary. In these runs the next
frame's header reached the tracker at most 11 core cycles after the lane saw the
line fall and its first record at most 15 cycles after it, while the boundary
came 25 cycles after the fall at the earliest. The testbench fails a reset of 24
cycles or more whose header or first record is not at the tracker before the
boundary. A shorter reset can bring the boundary ahead of them, and the frame is
then found stale or its run starts without its first record (see the known
issues in the README).

Table controllers
~~~~~~~~~~~~~~~~~

A table controller owns one table's RAMs and their SECDED logic. Its clients see
entries as data without check bits.

Read port (DBA), one per table:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``dba_rd_valid``, ``dba_rd_ready``
     - in, out
     - request handshake; ready low while a higher-priority client uses the
       RAM
   * - ``dba_rd_port``, ``dba_rd_index``
     - in
     - port and local index (SLA reads the port's active bank; report and
       hint read the slot given by ``dba_rd_slot``)
   * - ``dba_rsp_valid``
     - out
     - exactly ``ELD_TABLE_RD_LATENCY`` (3) cycles after the accepting cycle
   * - ``dba_rsp_data``
     - out
     - corrected data
   * - ``dba_rsp_ue``
     - out
     - uncorrectable; the data is meaningless

The controller records the CE or UE of every read it serves, with the entry's
global index in ``ev_addr``, so clients only act on ``dba_rsp_ue``. Responses are
never stalled.

Write port (hardware), valid/ready with port, index and whole-entry data; the
report table's write port also carries the slot. The report table has one write
port, for ingest (highest priority), and empties slots itself after the DBA
reads them (see Report slot clear). The hint table has one write port, for
admitted hints, and empties its slots in the same way (see Hint table). The
state table has one write port for
pass 2. The ONU table has a read-modify-write port for drift
and ranging (``eqd`` field only), which is dropped with ``RMW_DROPPED`` when the
read fails.

Host port, one request at a time: ``host_req_valid``, ``host_req_ready``,
``host_req_write``, ``host_req_addr`` (the window offset as decoded by the
register block), ``host_req_wdata``, ``host_req_wstrb``; ``host_rsp_valid``,
``host_rsp_rdata``, ``host_rsp_resp`` (AXI encoding). The register block
decodes the DBA state table's two windows, 0x60000 and 0xE0000, to one table
select and sends ``host_req_high`` beside the word bit for the second. The
state table holds both with the request and answers one of the entry's four
words from the whole-entry read.

Arbitration is by fixed priority: for the report and hint tables, slot writes
(ingest or admitted hints), then the slot clears, DBA reads, host, scrubber;
elsewhere DBA reads and writes, then hardware writers, host, copy engine (SLA
only, which runs in cycles the DBA leaves idle), scrubber. The hint table alone
bounds the wait behind its slot writes (see Hint table).

The five tables are built from the same parts. Each RAM has its own
``eld_table_ctrl``, which holds the SECDED logic, the arbiter, initialization
and the scrubber's read and write-back. ``eld_table_host`` takes the host port
one request at a time, checks the port and index against the build's size and
answers a refused request itself, with DECERR out of range and SLVERR
otherwise. The SLA table also answers a staged word 0 itself, with OKAY, and
holds a write to a port whose copy-back runs. ``eld_table_inject`` arms the
next accepted DBA read for fault injection (kinds 1 and 2).

For a stored error (kinds 3 and 4) the error record holds the wait
(``store_wait``), the kind and the target from MISC1, and ``eld_table_inject``
turns the target into a RAM address and selects the bank or slot RAM. That
RAM's ``eld_table_ctrl`` flips data bits 0 (and 1) of the codeword after the
encoder on the first granted data write to the address, so the check bits stay
those of the data as written. The walk after reset and the forced pattern do
not count. The take is reported back to the record (``store_taken``), which
clears ``PENDING`` two cycles after the write, and ``eld_table_inject`` keeps
any other write from taking it until then. The writes themselves are not held.
The target is registered once in the table, so the compare beside the RAM
address does not reach back into the register block. The controller compares every writer's address with the target ahead of
the address select, in the select's order, so the compare runs beside the
grants and not after them on the way to the write data.

Report slot clear
~~~~~~~~~~~~~~~~~

The report table empties each slot that pass 1 reads, so pass 2 writes no
report slot. Every DBA read of the report table is followed by a clear of the
same slot, whatever the read returns.

``eld_table_slots``, which holds the two slot RAMs of the report table and of
the hint table, opens an entry in a four-entry queue at the grant of each DBA
read and retires the entries in order. The oldest entry waits for its
read's data, three cycles after the grant, then writes zero through write port
B of its slot's controller and leaves in the cycle that write is granted. A
read is granted only while the queue has room, or while its head leaves in the
same cycle. Waiting for the data keeps the clear behind the read in the RAM.

No ingest write reaches a slot between its read and its clear. Ingest writes a
report of frame ``X`` to the slot of parity ``X mod 2``. The pass starts at a
port only after the port's barrier, so every report of frame ``F - 1`` or
earlier is written before pass ``F`` reads the port. Frame ``F + 1`` can begin
at a port while pass ``F`` runs only after a line reset, and ingest writes none
of that frame's reports. The clear checker asserts that no granted ingest write
hits an open entry. Ingest writes come first on each slot's RAM, so an ingest
write to another entry of the slot delays a clear by a cycle, and a write after
the clear simply overwrites the zero.

To discard those reports, ingest keeps one mark per frame number modulo 16. At
each tick of the frame core it marks the new frame if ``line_up`` was low in
any cycle from the previous frame-start entry up to the cycle before the new
one. The tick comes two cycles after its entry, so ingest takes ``line_up``
three cycles late. An entry in the cycle that ``line_up``
falls, which the lanes count before the reset, leaves its frame unmarked. The
check stage looks up the mark of the report's frame. A marked report that
passes the checks is neither written nor recorded, a marked bad one records
its CE as usual, and both count as discarded. A report reaches the check stage
within a few frames of its own, and the ingest checker asserts that it is
within 16.

The report window is read-only, so no host write reaches a slot. The scrubber
cancels its write-back when any write is granted to its entry after its read,
the clear's write included, so it never restores an emptied report. A scrub
write-back that lands between a clear's read and its write holds the data that
the clear's read decoded, and the clear then overwrites it.

Each pass reads and empties every allocation's slot in the RAM of parity
``(F - 1) mod 2``. The RAM of parity ``F mod 2`` takes only ingest writes
during the pass.

.. list-table:: Report RAM use of parity ``(F - 1) mod 2`` per allocation
   :header-rows: 1

   * - Phase
     - Before
     - Now
   * - pass 1
     - one read
     - one read and one write
   * - pass 2
     - one write
     - none
   * - whole pass at 8,192 allocations
     - 16,384 cycles
     - 16,384 cycles

The clears take the cycles that pass 2's writes took, but during pass 1, where
the RAM now alternates a read and a write. Pass 1 of a
port with 1,024 allocations then takes about 2,048 cycles instead of 1,024.
The ``pass_cycles`` test at the full size reads ``PASS_CYCLES`` as 25,858
cycles at most, against 17,698 with the clears in pass 2, so a pass still ends
well within its 48,000 cycles. While pass 1 runs, a host read of the same
parity waits, as it did behind pass 1's reads before, and the scrubber runs
only in the idle cycles of pass 2 and between passes.

Hint table
~~~~~~~~~~

``eld_table_hint`` and ``eld_table_report`` are the same ``eld_table_slots``
with other parameters, so the hint table has the report table's controllers,
clear queue, host front end, fault injection, scrubber pacing and event merge.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Report table
     - Hint table
   * - ``RECORD``
     - 9
     - 12
   * - ``HOST_TABLE`` (the top's table select)
     - 2
     - 5
   * - ``SLOT_ADDR_FLAG`` (``ev_addr`` of a slot 1 error)
     - 0
     - bit 16
   * - ``WRITE_YIELD``
     - 0 (off)
     - 8

Each slot parity has its own controller and RAM of ``NUM_PORTS *
ALLOCS_PER_PORT`` codewords of 39 bits. The RAM wrapper keeps the min set's
2,496 bits in flops and maps the full size to four 2048x39 macros per parity.
A pass reads and empties one parity in parallel with the report table, so its
hint reads and clears add no cycle to ``PASS_CYCLES``.

Admitted hints come first at their parity's RAM, and a granted write is in the
RAM at the end of its cycle. ``hint_wr_ready`` is high from ``init_done`` on,
except in the one cycle after a host or scrubber access of that parity has
waited ``WRITE_YIELD`` cycles behind hint writes, which that access then takes.
The count is kept in ``eld_table_ctrl`` and is off in every other table. The
take of a stored error holds no write. With the scrubber at its reset interval,
each parity's RAM sees one scrub read every 512 cycles, so 8,192 back-to-back
hints lose at most 32 cycles to the yield.

``hint_clear_pending`` has one bit per parity, set while a read of that parity
waits for its clear. Admission keeps every hint off a parity while a pass that
uses hints reads it and while this bit is set, so no hint reaches a slot between its read and
its clear, and a hint written after the clears stays. The hint checker asserts
that no granted hint write meets an open clear of its parity, and the clear
checker, bound to ``eld_table_slots``, asserts the clear order and the pending
bits for both tables.

Record 12 holds the hint table's errors (SERR 6) and is a table record like 8
to 11: FR 0x1AD, MISC1 the target of a stored error with the slot in bit 16,
``PENDING`` in PFGCTL. The table vectors of ``eld_err_records`` are five bits
wide, the SLA table in bit 0 and the hint table in bit 4.

The register block decodes the hint window at 0xC0000 as it does the report
window, word 0 for slot 0 and word 1 for slot 1. It answers a write with SLVERR
and an entry beyond the build with DECERR before the table sees either.
``host_req_table`` is 3 bits wide and carries ``ELD_TBL_HINT`` (4) for the hint
window, which the top turns into table select 5. ``HINTS``, ``HINT_DISCARDS``
and ``HINT_USE`` read the counters of admission and of the DBA straight from
their inputs in the execute cycle, three cycles after the read's address
handshake, so a read accepted 2 or more cycles after a count shows it.
Neither the register block nor the SLA table masks bits 95:90 of an SLA entry,
so the ``coop`` bit is stored as written, and so are bits 95:91.

Hint admission
~~~~~~~~~~~~~~

``eld_hint_admit`` holds one hint, the hint frame ``H``, a queue of four writes
to the hint table with a register slice at its output, and the counters of ``HINTS`` and ``HINT_DISCARDS`` [31:0]. A
beat is taken into the held hint's registers whenever none is held or the held
one leaves in that cycle, and the held hint is decided in every cycle until it
leaves. The decision is one stage between registers: the 16-bit distance
``frame - H``, its compares against 32,768, 16 and 2, the allocation range flag
that was registered with the beat, the parity of the pass and the queue's
room. The room is a count of the hints admitted and not yet written, so the
register slice, which holds up to two of them, does not add to the four. ``s_axis_hint_tdata`` and ``tvalid`` reach only load enables, and
``tready`` is ``init_done`` and the decision. Synthesized alone at the slow
corner with the ports' 30% budgets, the unit meets 2,083 ps, and ``tready``
arrives at 1,152 ps against 1,309 ps needed.

The frame number steps by exactly one at every tick, so the frame that a tick
gives at each lead, ``F + 2 + LEAD``, is registered in the cycle before from
``frame_number + 3 + LEAD``. The tick cycle then holds only the three distances
from ``H``, the select by ``map_lead`` (3 taken as 2) and the move.
``tick_advance`` is the select's result in the tick cycle, and the DBA latches
it at ``pass_start`` as the pass's hint enable.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``tick_advance``
     - out, to the DBA
     - this tick sets ``H`` to a later value, so the pass uses hints
   * - ``pass_hint_active``, ``pass_hint_slot``
     - in, from the DBA
     - a pass that uses hints runs, and the parity it reads; valid from the
       first running cycle
   * - ``hint_write_pending``
     - out, to the DBA
     - per parity, admitted hints not yet written into the table
   * - ``hint_clear_pending``
     - in, from the hint table
     - per parity, reads of a pass whose clears are still open

In the tick's cycle ``H`` still shows its old value, because it moves at the
edge that ends that cycle, and ``pass_hint_active`` rises only in the next
cycle. A hint decided in the tick's cycle is therefore admitted against the old
frame and may still be in the queue when the pass starts. The queue counts its
entries per parity, and ``hint_write_pending`` is set from the cycle after the
decision until the write is granted. The DBA reads its parity only after it has
seen that bit clear during the pass, and from the pass's first cycle no hint of
its parity is admitted, so the bit cannot rise again and every hint decided up
to the tick's cycle is in the RAM before the pass's first hint read. A granted
hint write is in the RAM at the end of its cycle, so the queue and the slice
are all that the bit needs to count.

The write leaves from the slice's output register, because the queue's read
select in front of the table's arbiter and check-bit encoder missed the core
clock by 198 ps in full-size synthesis. The slice's output waits while
``hint_clear_pending`` is set for its parity, so a hint never lands between a pass's read and its clear of the same slot. The
decision does not wait for the clears. Only the read parity of a running pass
makes a hint wait, and a hint admitted in the cycle after the pass ends waits
in the queue or the slice for the last clears instead. The queue fills only when hints come
back to back while the table takes a yield cycle, and the held hint then waits
undecided, as the specification allows.

The hint checker, bound to ``eld_hint_admit``, asserts the stream rule on the
source, ``tready`` low in reset and before ``init_done``, at most one decision
a cycle and one per taken hint, a step of exactly one in each counter per
decision of its kind, ``H`` moving only after a tick and never back, and the
interlock: no admission of the read parity, ``hint_write_pending`` equal to its
own count of admitted hints not yet written, and no write to a parity that the
pass may read or whose clears are open. Each property is a single expression
over registered history, so ``dv/formal/hint_admit.sby`` proves them unchanged
at 2 ports and 8 allocations, by k-induction at depth 4, with the DBA and the
table as free inputs kept to the rules above and the stream rule as an
assumption.

Gap count
~~~~~~~~~

The DBA keeps an 8-bit count per port and slot parity, reset to 0, that adds
one at every frame start (the frame core's ``tick``, which comes whether or not
a pass starts) and saturates at 254. At a tick that starts a pass, the count of
parity ``(F - 1) mod 2`` of every port that the pass will visit (enabled and
not skipped) goes back to 0, and ``gap_all_reg`` takes for each port whether
that count, with the tick counted, has reached 254. The compares are against
constants (254, or 253 with the tick), so the flag costs no adder in the path.
The port's flag is copied into ``gap_reg`` when the pass selects the port.

With ``gap_reg`` set, pass 1 takes no report as fresh. The clears need
nothing special, because every pass empties every slot it reads. The bound
checker counts the frame starts itself and asserts ``gap_reg`` at every report
read.

At the same tick ``record_stale_all_reg`` takes for each port whether both of
its counts, with the tick counted, have reached 254, and the port's flag is
copied into ``record_stale_reg`` beside ``gap_reg``. Pass 1 clears the state
record only under ``record_stale_reg``. A port whose passes keep to one
parity still writes every record at each of its passes, so ``gap_reg`` alone
leaves the distance to the record's stamp exact. The checker asserts
``record_stale_reg`` at every report read, and the record moved under it at
every state write.

Counting per parity rather than per port also covers a port whose passes keep
to one parity, for example one disabled at every other tick, which never reads
the other parity's slots. When pass ``S`` last read a parity, its slots hold
only reports of frames after ``S``. While ``F - S`` is at most 252, a stamp
there that equals ``(F - 1) mod 256`` can only belong to frame ``F - 1``.

Hint read
~~~~~~~~~

Pass 1 reads the hint slot of every allocation beside its SLA, report and state
entries. The fetch has a fourth read channel with its own issue counter, which
steps through the port in rotation order like the other three, and an
allocation's record is joined once all four responses are there, so the pass
still takes one allocation per cycle. The slot parity is that of the map frame
``M = F + 1 + LEAD`` at the tick, and the hint table empties every slot after
the DBA reads it, as the report table does. Its RAMs alternate a read and a
clear beside the report RAMs, so the hint reads add no cycles to a pass.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``hint_rd_*``, ``hint_rsp_*``
     - out, in
     - read port of the hint table, as for the other tables, with
       ``hint_rd_slot`` the parity ``M mod 2``
   * - ``hint_pass_enable``
     - in
     - admission's ``tick_advance`` in the tick's cycle, latched at
       ``pass_start``
   * - ``pass_hint_slot``
     - out
     - ``M mod 2`` of the running pass, from its first cycle to its end
   * - ``pass_hint_active``
     - out
     - a pass that uses hints is running
   * - ``hint_write_pending``
     - in
     - per parity, admitted hints not yet written
   * - ``hint_used_last``, ``hint_used_total``, ``hint_ignored``
     - out
     - 32-bit counts for ``HINT_USE`` and ``HINT_DISCARDS`` [63:32]

A pass whose tick leaves the hint frame unchanged has ``pass_hint_active`` low.
Its fetch issues no hint read and joins an empty slot to every record, so no
allocation is hinted or suppressed by the hint table, no slot is emptied, and
the hint gap counts go on counting.

A hint decided in the tick's cycle can still wait in admission's write queue
when the pass starts. The DBA therefore opens its hint reads only after it has
seen ``hint_write_pending[pass_hint_slot]`` clear during the pass, and it keeps
them open until the next pass, because admission takes no hint of that parity
while the pass runs. The flag is registered, and the first port's pass 1
starts three cycles after the tick at the earliest, so the wait costs nothing
unless the queue is still draining.

Stage A of pass 1 forms ``hinted`` from the slot's valid bit, its stamp against
``M mod 256`` and ``hgap``, and marks each hinted slot of an allocation that is
not suppressed as used (active and ``coop`` set) or ignored. An uncorrectable
slot suppresses the allocation, and the hint table records the UE.

Stage A also decides from the state entry and ``M`` whether the report is
lost. The distance ``d`` to the record's stamp picks the entry that holds map
frame ``F - 1`` (``gr3`` for entry 3), each entry's grant is compared with 0
and 65,535 beside the subtract that forms ``d``, and ``owed``, ``lost`` and
the new ``age`` are ready before the stage's register. A suppressed allocation
takes no report, so ``lost`` is set for it whenever its report was owed, and
the raised ``age`` reaches its state write through the scratch like every
other field. Only an active allocation's ``lost`` goes on to the floor. The same compares give
the ``gr3`` that pass 2 writes, which travels in the scratch with the moved
record. Stage A also forms each credit's cap of four frames as its rate
shifted by two bits, and the floor's frame count ``min(t.since + 1, 4)`` from
one compare of ``t.since`` with 3.

Stage A2 clamps the credits at their caps, takes the granted and hinted sums
from the record after a fresh report and from the state entry otherwise, and
forms the lost-report floor as ``s.assured`` times the frame count. Counts of
1, 2 and 4 are shifts of the rate, and only a count of 3 needs an adder, so
the floor takes one add and a four-way select. Stage A2 also decides whether
the pass takes the floor (``lgrant``): always when the report is lost, and
otherwise when there is no fresh report, ``age`` is above 0 and no grant is in
flight. The kept grants that stage A registers for the granted sum are 0
outside map frames ``F`` to ``M - 1``, so a grant in flight is a compare of
each with 0 and 65,535 and an OR of the three, far shallower than the stage's
adders. Stage A3 adds the hinted sum to the occupancy, once with the hinted
words ``hw`` and once without, marks the estimate unknown when either sum is
at 4,194,303, marks the report aged and limits the floor to the assured
credit. Stage B subtracts the granted sum and floors the demand at ``hw``. The
estimate is below ``hw`` when the occupancy plus the hinted sum is below the
granted sum, so that compare runs beside the subtract, and the floor needs no
stage of its own. Stage B also clears the floor when the pass does not take
it. Neither the age limit nor an unknown estimate touches the floor. The
guaranteed grant is sized from this demand. Stage C registers ``xdem`` beside
it, taking ``hw`` when the report is aged and the demand otherwise, and stage
H subtracts the guaranteed grant from ``xdem``. The aged bit travels one stage
with the demand, so the select sits between two registers and adds no logic to
the estimate's path. Stage D takes the floor when the demand above the fixed
credit is below it, and the assured credit or that demand, whichever is
smaller, otherwise. This equals ``min(ac, max(need, floor))`` because the
floor is already limited to ``ac``, and both compares in stage D are between
registers.

Pass 2 takes the fit of a full excess request from the borrow of the subtract
that leaves the rest of the budget. Synthesis then keeps that subtract ahead
of the select, and the budget loop holds one subtract and a select, as in
pass 1. A compare beside the subtract lets synthesis share one subtract behind
the select of the fit, which doubles the loop's depth.

``eld_dba_hint`` holds the hint gap counts, the read interlock and the
counters. The counts are built as the report gap counts, but indexed by
``(F + 1 + LEAD) mod 2`` at the tick, and only a pass that uses hints restarts
them. ``hgap_reg`` takes the port's flag when the pass selects the port, beside
``gap_reg``. The pass counts its used and ignored hints and adds them to the
totals when it ends, so all three counts change in the cycle that
``pass_running`` falls.

The DBA checker asserts the parity and the hint gap of every hint read against
its own frame counts, the interlock, one read per allocation in rotation order
inside the port's pass 1, no hint read in a pass without hints, and counts that
move only at the end of a pass.

DBA to map builder
~~~~~~~~~~~~~~~~~~

For each enabled port, before pass 2, the DBA offers a frame start on
``map_frame_valid``/``map_frame_ready`` with port, frame (``F + 1 + LEAD``),
lead, window kind, ONU, length and ``continued``, usable end ``U``, quiet start
and length, and guard. The window fields describe the window's part that the
map carries: the own window with its full length ``L``, the remainder with
``continued`` set, or none (kind 0, length 0). In the cycle it accepts, the map builder answers ``map_frame_withhold``,
set when the port's map FIFO has fewer than 772 free entries. The DBA then runs
pass 2 and offers each allocation with ``G > 0`` on
``map_grant_valid``/``map_grant_ready``: local allocation, ONU, payload length,
preamble, delimiter code, rate and equalization delay. The frame start also
carries the window's rate. ``map_grant_last`` marks the end
of the port's pass; it may come with a grant or alone (``map_grant_len`` zero).

Timeline FIFO
~~~~~~~~~~~~~

The map builder writes each port's timeline FIFO with a 52-bit entry that holds
only the descriptor fields the supervisor reads. Bit 51 is the rate of a burst
or window (0 for the other kinds). Bit 50 marks a burst, whose fields fill bits
49 to 0. Every other entry carries its kind in bits 49:48 and its fields in
bits 42 to 0:

.. list-table::
   :header-rows: 1

   * - Entry
     - Bits
   * - burst
     - rate [51], [50] 1, ONU [49:42], start [41:26], preamble [25:20],
       delimiter code [19:18], equalization delay [17:0]
   * - header (kind 0)
     - withheld [32], frame number [31:0]
   * - window (kind 1)
     - rate [51], window kind [42:41], continued [40], ONU [39:32], start
       [31:16], length [15:0]
   * - allocation (kind 2)
     - allocation [41:32], start [31:16], length [15:0]
   * - trailer (kind 3)
     - none

The FIFO is 3,088 entries deep, four times the 772 descriptors that one frame
can hold (header, window, 256 bursts, 512 allocations, quiet window and
trailer). A port's pass 2 starts only after the port's boundary of frame ``F``,
so the lane has finished frame ``F - 1``, and at lead 2 the FIFO then holds at
most frames ``F`` to ``F + 2`` when pass ``F`` writes ``F + 3``. A pass never maps
a frame that the port already has, so a lowered lead adds no frame. The withhold
check against ``ELD_TIMELINE_DEPTH - 772`` therefore never withholds a map for
the timeline's sake. Each FIFO maps to 25 register files of 128 x 64 bits, down
from 32 for whole descriptors at a depth of 4,096. The entry is stored with its
header mark in bit 52 of the 64-bit word.

After a line reset that cut frame ``F``, the marker lets pass 2 start before the
lane has finished frame ``F - 1``. The reader has skipped the rest of ``F - 1``
and of ``F`` within a few cycles of the fall, also when the reset cut a walk, and
the pass reaches its room check for the port only after it has read the port's
allocations in pass 1 (at least one cycle each), so the FIFO then holds the
header and window of ``F`` and at most frames ``F + 1`` and ``F + 2``.

The FIFO is ``eld_fifo_skip``, a show-ahead RAM FIFO like ``eld_fifo_ram`` with
a skip. The map unit marks every header it writes, and the FIFO keeps the RAM
address and sequence number of each marked entry in the RAM in a queue of
``ELD_TIMELINE_FRAMES`` (4) slots. At most frames ``F`` to ``F + 3`` have headers
in the FIFO, and the bound checker asserts that a mark always finds a slot. A
``skip`` request holds until a marked entry leaves the FIFO. Meanwhile the FIFO
drops unmarked entries at its output, one a cycle, and issues no RAM read except
of a marked entry. Once no read is in flight and no marked entry waits at the
output, it jumps its read pointer to the oldest marked entry in the RAM, in two
cycles so that the subtraction of the skipped count from the occupancy has a
cycle of its own. With no marked entry in the RAM, it waits for the output to
empty and moves the read pointer to the write pointer. A header is therefore at
the FIFO's output about five cycles after the request, whatever the number of
entries skipped.

The FIFO's three output slots are a shift register, with the head always in
the lowest slot. A pop moves every slot down by one and a pushed entry goes into
the first free slot, so the head, its mark and the lane's decode of the entry
start from flops rather than from a select by read pointer. The drop and the
occupancy take the head's mark from the same flop. The pop comes late from the
lane, so it is the last select ahead of every slot. While the FIFO shows no
entry, its data output holds whatever the slots last held, and no reader uses it
then.

Each lane reads its timeline into records for the tracker and allocations for
the parser. The reader takes a descriptor a cycle, and three cycles for a burst,
whose margin is clamped first, so 512 allocations of the minimum grant (18
words, about 28 cycles of line each) leave it far ahead of the line. It stops
while the allocation path is full: a four-entry queue, a register slice of two
and the allocation held back until the next descriptor shows whether it ends
its burst. In a burst of seven or more allocations the record after the burst
is therefore built only as the parser frees room, six allocations before the
burst ends. The tracker needs that record only from the end of the walked burst
and treats the line as inside the burst until then. The lane checker asserts
that a checked frame always has its next record at hand, except while the
parser walks a burst short of its last allocation or drains one.

The reader holds its record head in two slots and flips a select when the head
is taken, so a record shows at the reader's head one cycle after it is built.
The tracker takes that head into a register slice of two entries
(``eld_reg_slice``) before any compare. The search window, frame and position
compares then start from flops, and the slice's ready, which comes from a flop,
is all that reaches the reader. A record therefore reaches the tracker two
cycles after it is built, one more than without the slice, and the tracker
still takes one record a cycle. The window unit takes the window fields of a
record from the same slice, beside the tracker's window record strobe, and the
frame from the held header, which a run keeps. The parser finds the end of an
allocation by comparing its word count less one, kept in a register of its own,
with the allocation's length plus its report words less two (``len + k - 2``,
taken from the burst's rate when the record is built), so no adder lies ahead
of its load enables.

Supervisor outputs
~~~~~~~~~~~~~~~~~~

Each lane drives:

* report channel to ingest: both 10G report words (the halves of a 25G report
  word), frame number, expected global allocation, received rate, and flags for
  words missing and words in an uncorrectable codeword;
* boundary channel to ingest: the frame number of each port boundary, in order
  with the reports, which ingest turns into ``barrier_frame[p]`` once every
  earlier report of the port is written;
* payload channel to the upstream unit: word (80 bits, of which a 10G word
  uses bits 31:0), rate, poison, global allocation, first word of the
  allocation, last word (normal end), and close (early end, with or without a
  word);
* drift channel: ONU, offset ``d`` (signed) and the equalization delay sent;
* discovery channel: serial number, ``Xr`` and the window's own frame of each
  complete discovery response with a good CRC;
* ranging channel: ONU and ``Xr`` of each ranged window;
* error events for burst classes, FEC corrections, rogue declarations and
  failed ranging windows, and the ranged and failed counts of ``RANGING``.

The words of a report flagged missing, which ingest ignores, are the line data
at their positions, received or not, except that a word at or after the position
where the line went down is zero.

The payload channel cannot be stalled. The upstream unit must take one word per
cycle per port.

Drift tracking
~~~~~~~~~~~~~~

Drift tracking takes one sample a cycle from the lanes in round-robin order and
turns it into the absolute delay. It keeps the latest delay of every ONU in a
RAM of ``NUM_PORTS * ONUS_PER_PORT`` words with a waiting flag per ONU, and
queues the ONU's index only when its flag is clear. A newer sample for a waiting
ONU replaces the older value in the RAM and is counted as written, because the
write is absolute. The head of the queue reads its value in a cycle without a
sample write, and the lanes are held off for one cycle when a sample write took
that cycle.

The ONU table takes one read-modify-write every 5 cycles, and none while pass 1
reads it every cycle. A burst ends at least 19 words (29 cycles) after the one
before it: 16 payload words, one report word at 25G, one delimiter word and one
word without signal. Eight ports with 511 such bursts in a row across a frame
boundary therefore bring 4,088 samples in 14,983 cycles, against 2,996 writes
that the table can take, and each port's pass 1 can take away 205 more. The
queue holds each ONU at most once, so it never exceeds ``NUM_PORTS *
ONUS_PER_PORT`` entries (2,048) and a sample is never refused. The lanes hold one
sample each, and a lane is held off for at most one cycle while bursts end at
least 29 cycles apart, so a sample never finds the previous one still waiting.
The lanes therefore have no drop counter, and the lane checker asserts that
every sample is taken.

Ranging and discovery windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DBA keeps, per port, the last frame it mapped and the remainder that frame
owes to the next one (kind, ONU and ``L - 38880``). A remainder is recorded when
an own window longer than the frame is placed in a map that is sent. Three
pipeline stages compare the frame of the coming pass (``frame_number + 2 +
LEAD`` before the tick) with each port's last mapped frame and give two flags
per port: ``port_hold`` (the coming pass carries the remainder) and
``port_stale`` (the coming frame is at or before the last mapped one). The
second stage subtracts the two 16-bit halves of each distance separately and
keeps the borrow of the low half, and the third decides the flags from those
parts, so no stage holds a 32-bit carry chain. The inputs change only at ticks
and during passes, so the flags have settled long before the next tick.

The frame core reads the flags at the tick and takes a port's window request
only when the DBA is idle, the port is enabled and neither flag is set; it
latches kind 0 for every port whose request stays pending. The DBA keeps the
flags of the tick for its pass, skips a stale port as if it were disabled, and
places the remainder, the own window (``L`` of 21 or more) or nothing. A tick
counts as an overrun when the DBA was busy in the tick's cycle, so the frame
core and the DBA judge it alike. The map builder starts its cursor at
``min(W, 38880)``, which is also the end cursor of a map without grants.

In each lane, ``eld_sup_window`` follows one window at a time. A checked own
window record opens the context; an own ranging window in a frame that is
discarded or withheld records ``RNG_LOST`` at once. The own part ends at ``L``
or at the boundary. At the boundary a window longer than the frame goes on only
when the frame right after it is checked and its first record is the continued
window, and the lane has not taken a header of another frame meanwhile;
otherwise the window closes as dropped. Responses are taken from checked
parts only, with ``Xr = 38880 + x`` in the continued part, and a response's
words may cross the boundary. The response words and the CRC are kept as they
arrive; the CRC check, the ONU compare and the outcome follow in two registered
stages, so a response can end in every cycle. Ranging outcomes leave on two
event sources of the lane: outcomes of an open window, and ``RNG_LOST`` of a
window record that was never checked.

In a quiet window that a window part runs into, the tracker holds the rogue mark
(``mark_hold``) on every position but the quiet window's last, and the counter
runs on as usual.


Burst profiles
~~~~~~~~~~~~~~

The rate of a burst is decided once and travels with it. Pass 1 takes the
``rate`` bit with the ONU entry that it reads once per run and keeps it in the
scratch for pass 2, so both passes, the grant channel and the map builder use
the rate of that one read. The report cost ``k`` is a select between two
constants wherever 1.0 charged two words, in the run cost, the open-run size
and threshold and the partial grant, so the budget loops of both passes keep
their 1.0 logic. A partial grant is one of two subtractions chosen by the
run's rate flop. The window's rate is latched at the tick beside its kind, ONU
and length and kept with a remainder.

The map builder opens a burst when the ONU or the rate changes from the
previous placed grant, advances the cursor by ``len + k`` and keeps 16 payload
words after ``k`` report words when it trims. Descriptor bits 27 (burst) and 48
(window) reach the timeline in entry bit 51.

Each lane samples ``phy_rate`` with the delimiter that decides the burst, in the
same cycle as the offset ``d``. The end of each allocation follows the burst
descriptor's rate (``A + k - 1 + len``), and the parser reads ``k'`` report
words at the received rate and payload to the end of the air time. A 25G
report goes to ingest as its two 32-bit halves with the received rate, at its
only word's position. The class compares received and expected rate below the
overlapping checks, and a rate-mismatched burst hands its drift sample like an
on-time one. A window reads its responses at its own rate; a 25G response word
carries two of the 10G data words, and a response whose delimiter shows the
other rate is complete after the window's word count with its CRC forced bad.
The lane checker asserts that every word of one packet has the same rate.

Ingest chooses ``OCC_MAX`` or ``OCC_MAX25`` by the report's rate in its check
stage. The record merge counts IERR 0x15 as the sixth class, in ``MISC1``
bits 47:40.

The packer takes a 32-bit or 80-bit word a cycle and rotates its halfwords to
the beat's fill position, held as a one-hot register, so each output halfword
is an and-or of at most five input halfwords. A 25G word that ends its
allocation with bytes left after a full beat sends the full beat and, a cycle
later, the rest from the held accumulator, which serves as a one-entry skid.
The next allocation's first word cannot complete a beat in that cycle, because
it brings at most 10 bytes, and the packer checker asserts that no word that
ends its allocation arrives while the skid beat leaves (``a_spill_alone``). The
buffer and merge carry a count of halfwords (1 to 16) in place of 1.0's word
count, and ``tkeep`` is built from it at the output. ``tuser`` is set per 32-bit
lane from the poison of every word that gave it bytes.
