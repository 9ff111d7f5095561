Design review
=============

The rows below are the findings of the plan's design review (R1 to R11), the
cases of a second reading of the plan (S1 to S6), the review of windows that
run on into the next frame (W1 to W9), the review of the timeline skip after a
line reset and of the lost-event count (L1 and L2), and the review of the line
reset changes that followed (L3 onwards): the cut walk that ends without
reports, the minimum line reset of 16 line cycles, the report slot that a pass
keeps for the next frame and the registered record head. C1 is the timing of
the clock-domain crossings, and P1 to P4 are findings in the parser, the
payload path and the table controllers after the first release. N1 onwards come from the review of the discard of a
line-reset frame's reports, the 254-frame rule, the payload path's lost count,
stored table errors and the crossing constraints. Q1 onwards come from the
review of the entry queue ahead of the supervisor parser. D1 to D5 come from
the review of the plan for dual-rate 10G/25G burst profiles, and E1 onwards
from the review of their specification. H1 to H5 come from the review of the
plan for cooperative scheduling from fronthaul hints, and K1 onwards from the
review of its specification. T2 comes from the review of the plan for grant
accounting by map frame, A1 onwards from the review of its specification, and
G1 onwards from the review of the report age rule, J1 onwards from the
review of the lost-report rule, V1 onwards from the review of the credit cap
and the lost-report floor, and F1 onwards, at the end, from the review of the
lost-report grant through ageing and deferral. Each row gives the failing case,
its severity, the fix or the reason for none, and the test or run that covers
it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - An allocation whose queue emptied, whose only report failed, whose ONU
       was silent or whose report slot took a double-bit error sees no demand
       and gets no grant, so it never reports again.
     - high
     - Every allocation with no grant for its poll interval gets a poll grant
       of the minimum size, reserved in pass 1.
     - ``dba`` unit test (polling cases); top test ``poll_recovery``
   * - R2
     - Report slots without a frame stamp are overwritten while the pass reads
       them, so a good report is lost and the map depends on pass timing.
     - high
     - Slots carry a frame stamp, pass ``F`` reads only the slot of frame
       ``F - 1``, and pass 2 empties the consumed slot.
     - top test ``all_ports`` with 10% bad reports, model-exact maps
   * - R3
     - Drift corrections added to the table's current delay are counted twice
       while the next map is in flight, and the delay oscillates.
     - high
     - Timeline bursts carry the delay their map sent, and drift tracking
       writes the absolute value ``sent - offset``.
     - ``rng_drift`` unit test; top test ``drift_tracking``, which applies
       the step in parts no larger than the search margin (see the README's
       known issues)
   * - R4
     - With 1,024 guaranteed allocations on 512 slots, deferred frames lose
       their fixed words and each allocation gets about half its SLA.
     - high
     - Fixed and assured words accrue as credit every frame up to three
       frames' worth, and rotation restarts at the first short allocation.
     - top test ``sla_64``
   * - R5
     - An early burst has signal at its window start from its own preamble and
       was called overlapping.
     - medium
     - Overlapping needs signal that never fell between the previous burst's
       end plus release and this burst's delimiter, or a second delimiter.
     - ``sup_lane`` unit test (early sweep); top test ``faults``
   * - R6
     - At full load no idle time exists, so a stuck laser is only seen as
       overlapping and CRI never rises.
     - high
     - Every frame ends with a quiet window of at least twice the filter plus
       both margins, taken from capacity, where energy is counted.
     - ``sup_lane`` unit test (rogue sweep); top test ``rogue``
   * - R7
     - Minimum grants of 8 to 11 words clustered at frame start on all ports
       overflow the 128-beat buffers.
     - high
     - The minimum grant is never below 16 words.
     - ``up_payload`` unit test (clustered minimum grants); top test
       ``all_ports``
   * - R8
     - Both passes read the ONU table every cycle and starve drift updates.
     - medium
     - The ONU entry is read once per run in pass 1 and carried in the
       scratch.
     - ``dba`` unit test (ONU reads counted per run); top test
       ``drift_all_onus``
   * - R9
     - A double-bit error read by the copy-back is re-encoded and later
       granted as garbage.
     - high
     - Failed data is never re-encoded: the copy engine writes a
       forced-uncorrectable pattern, a failing read-modify-write is dropped.
     - ``table_sla`` unit test (copy-back of a bad entry, then commit); top
       tests ``table_errors`` and ``sla_uncorrectable`` reach the pass-1 read
       only
   * - R10
     - A disabled port sends no boundary marker and the report barrier waits
       for ever.
     - medium
     - Boundary markers flow for every port and the barrier waits only for
       enabled ports.
     - top test ``port_disable``
   * - R11
     - The buffer's reserved closing slot cannot close a second allocation
       that starts while the buffer is full.
     - medium
     - An allocation whose first beat cannot be written is dropped whole and
       recorded.
     - ``up_payload`` unit test (overflow across several allocations)
   * - S1
     - A guaranteed grant larger than what is left of the frame is deferred
       every frame, so an assured rate of 20,000 words is never served.
     - high
     - Pass 1 grants a partial guaranteed grant down to the minimum grant and
       keeps the rest as credit; the allocation is short, so the next frame
       starts at its run.
     - ``dba`` unit test (long-grant case)
   * - S2
     - Every host write to a 96-bit SLA entry is partial, so an entry with a
       double-bit error can never be repaired by the host.
     - high
     - A word 0 write is staged and the following word 1 write of the same
       entry writes the whole entry without reading it.
     - ``table_sla`` unit test (staged repair)
   * - S3
     - A receiver that gives the FEC status with a codeword's last word lets
       earlier beats leave unpoisoned.
     - high
     - The specification fixes the status on the codeword's first data word,
       which a decoder can give because it releases corrected words only
       after decoding the codeword.
     - ``sup_lane`` unit test (codeword poison); harness receiver model
   * - S4
     - Maps built in pass ``F`` for frame ``F + 1`` reach ONUs beyond about
       7 km too late for their bursts.
     - high
     - A programmable map lead of 0 to 2 frames; the timeline FIFO holds four
       frames.
     - top test ``map_lead`` (leads 2, 1 and 0 with ONUs up to 20 km)
   * - S5
     - With no deferred guaranteed allocation, the rotation point never moves
       and best-effort allocations past the slot limit are starved.
     - medium
     - When nothing was short, the next frame starts at the run of the first
       allocation refused an excess grant.
     - ``dba`` unit test (256 fixed and 768 best-effort allocations)
   * - S6
     - The core frame tick crossing by a toggle synchronizer and the port
       boundary crossing through the input FIFO race when the port offset is
       0, so a lane could take the wrong frame number.
     - medium
     - The global frame start travels in-band through every input FIFO, and
       each lane counts frames from its own entries.
     - top test ``one_port`` with offset 0
   * - W1
     - Two discovery responses that meet in a quiet window that the window runs
       through exceed the filter together, so the frame is marked and, at a
       rogue count of 1, a rogue is declared.
     - medium
     - In a quiet window that a window runs through, the frame is marked only
       when the counter exceeds the filter at the quiet window's last position.
       Responses then mark a frame only when several meet at the frame's end.
     - ``sup_lane`` unit test; top test ``ranging``
   * - W2
     - With a filter below 21 words plus ``release``, one ranging response in
       the quiet window marks the frame.
     - medium
     - The effective filter is ``max(filter, release + 21)``, for the mark test
       and for the quiet interval.
     - ``regs`` unit test (filter floor); top tests ``register_limits`` and
       ``ranging``
   * - W3
     - ONUs would answer the descriptor that carries a window's remainder as a
       new window, so a response lands in the grants of the frame after.
     - medium
     - A window descriptor with ``continued`` set asks for no response.
     - top test ``ranging`` (the ONU population answers only new windows)
   * - W4
     - "A delay of its own choosing inside the window" lets a distant ONU pick
       a delay that puts its response beyond the window.
     - medium
     - The discovery delay is 0 to 3,300 words, and the specification states
       when a window reaches an ONU.
     - top test ``ranging``
   * - W5
     - A ranging window whose map is withheld, whose frame is not checked, or
       whose remainder is dropped ends with no outcome, and software waiting on
       the count waits for ever.
     - medium
     - Such a window records ``RNG_LOST`` and counts as failed. An outcome
       decided in the window's own frame stands.
     - top test ``ranging`` (outcome cases)
   * - W6
     - Lowering ``MAP_LEAD`` after all ports were disabled for one tick maps a
       frame a second time, with grants over a window the ONUs already saw.
     - medium
     - A pass never builds a map for a frame at or before one it has mapped
       for that port, and a remainder belongs to its frame, whichever pass
       builds that frame.
     - ``dba`` unit test (skipped ports and remainders against its own model);
       DBA bound checker (each port's frames mapped once and in order)
   * - W7
     - A window of length 0 or shorter than a response is placed and the
       response meets the first burst.
     - low
     - A length below 21 places no window, and the specification states the
       length a window needs for an ONU's round trip.
     - ``dba`` unit test (short windows); DBA bound checker (a window placed
       in its own frame is at least 21 words)
   * - W8
     - Pass 1 started from ``U - W`` unclipped, which a window longer than the
       frame makes negative.
     - low
     - Pass 1 starts from ``B = max(U - W, 0)``.
     - top test ``ranging`` (window of 65,535 words)
   * - W9
     - A port offset changed during a window shifts the remainder, so the round
       trip is measured wrong by the change.
     - low
     - None in hardware. The specification states the effect and that
       software changes an offset only while its port is disabled.
     - none
   * - L1
     - A line reset cuts the walk of a burst of 60 allocations at its third
       allocation. The skip starts only once the reader has passed the rest of
       that burst, which the parser drains one allocation per missing report
       that the report queue takes, so the next frame's header reached the
       tracker 63 core cycles after the fall instead of 9. With the next
       boundary 45 cycles after the fall, that frame was found stale and went
       unchecked, and the cut burst's missing reports came after its boundary.
       A burst can have 511 allocations left, and every lane drains at once
       through ingest, so the interval needed grows to thousands of cycles.
     - medium
     - The specification now discards the cut burst's later allocations
       without reports: only an allocation whose first report word came
       before the reset hands a report. The parser drains the rest of the
       burst without reports, and the timeline skip starts as soon as the
       fall is seen, as it does for a cut frame, so it no longer waits for
       the burst. The specification also sets a shortest line reset of 16
       line cycles. The timeline checker asserts that a due skip waits at
       most 8 cycles while the FIFO offers a descriptor.
     - ``sup_lane_cut`` unit test, both simulators: bursts of 60 allocations
       cut at their 1st, 3rd, 32nd and 60th and bursts of 500 cut at their
       3rd, 251st and 499th, line down 24, 25 and 30 core cycles, boundary
       offsets 5 and 0. ``sup_lane`` phase F: full timelines and bursts of 60
       cut with the line down 24 or 25 cycles at offsets 0, 2 and 4. The next
       header reached the tracker at most 11 cycles after the fall and its
       first record at most 15 (10 and 14 before the tracker registered its
       record head), with the boundary 25 or more.
   * - L2
     - A line reset cuts the walk of a burst of 20 allocations at its third,
       with no later frame header in the timeline FIFO (at lead 0 before the
       pass has written the port's next map, or when no later map is built).
       The reader holds the burst's last allocation until the next descriptor
       shows that it ends the burst, but during the skip it takes only a
       header. The parser stays in its drain, and that allocation's missing
       report and its ``RPT_TRUNC`` are not handed to ingest until a later map
       reaches the port.
     - low
     - Once the skip has started and no descriptor is in the reader's stage,
       the held allocation is handed to the parser as the last of its burst.
     - ``sup_lane`` unit test, phase E (burst of 20 cut at its third, no later
       header)
   * - L3
     - A line reset of 16 line cycles falls at word 2 of frame ``F``, before
       the boundary of every port (offsets 8 or more). Pass ``F`` starts at the
       fall and reads port 7's allocations only after the passes of ports 0 to
       6, about 15,000 core cycles (9,700 line words) later at full size. Frame
       ``F + 1`` begins at port 7 about 26 words after the fall (offset 8), and
       its reports go to the slots of parity ``(F + 1) mod 2``, which are the
       slots that pass ``F`` reads for frame ``F - 1``. A report at position
       100 is written some 200 core cycles after the fall and replaces the
       allocation's report of frame ``F - 1``. Pass ``F`` then finds stamp
       ``F + 1``, takes the allocation as not fresh and grants from the state
       entry. Keeping that slot at the clear saves the report of frame
       ``F + 1`` but not the one of frame ``F - 1``, which no pass sees, and
       whether pass ``F`` sees it depends on whether ingest or the pass comes
       first. Any reset during pass ``F`` does the same to the ports that the
       pass has not yet read, whether it cuts a frame or not. The
       ``line_reset_short`` trace at the ``mid`` set shows it on ports 1 to 3
       (fixed 40 words where the model grants 76).
     - medium
     - Ingest writes no report of the frame that a line reset starts (the
       frame of the first frame start after the reset), at any port, and
       counts each in the discarded field of ``REPORTS``. A bad one records
       its CE as before, and a good one records nothing. No report of frame
       ``F + 1`` then reaches the slots of parity ``(F + 1) mod 2`` while
       pass ``F`` runs, so pass ``F`` reads the report of frame ``F - 1``
       whatever the port, its offset, ``LEAD`` and the time of the read, and
       pass ``F + 2`` finds no fresh report of frame ``F + 1``. The cost is
       one frame of reports at every port for each line reset, for which the
       pass two frames later takes the occupancy from the state entry, as for
       a missing report. The specification states the rule and no longer
       leaves the outcome open. The report table's kept slot was then
       removed, because the rule left it no case, and every pass now empties
       every slot it reads.
     - ``ingest`` unit test, line reset phase (a reset between frame starts,
       two resets with no frame start between them, a frame start whose
       entry comes in the cycle of the fall, reports of the ended frame still
       queued at the fall, every check outcome in the started frame, and
       frames 16 later written); top tests ``line_reset_short`` and
       ``line_reset_walk`` at ``min``, and at ``mid`` once the model takes
       the rule
   * - L4
     - Port ``p`` is disabled at tick ``T`` and enabled again at tick
       ``T + 254``, at lead 2. The last pass for the port was pass ``T - 1``,
       and the reports of frame ``T - 1`` stay in the slots of parity
       ``(T - 1) mod 2`` because no pass empties a skipped port's slots. Pass
       ``T + 254`` empties that parity but keeps these reports, since their
       stamp equals ``(T + 255) mod 256``, the frame after it. Frames
       ``T + 255`` and ``T + 256`` have no maps, so no report replaces them,
       and pass ``T + 256`` takes them as fresh reports of frame ``T + 255``
       (age 0, occupancy 256 frames or 32 ms old). Gaps of 253 to 256 ticks,
       modulo 256, reuse a report this way, against 255 and 256 without the
       kept slot. Clearing ``DBA_ENABLE`` for as long does the same to every
       port. The rule that a stamp never aliases holds only while the port's
       passes run.
     - low
     - Each port counts, per slot parity, the frame starts since its last pass
       that read that parity, saturating at 254, whatever stopped the passes.
       A pass that finds its parity's count at 254 (``gap``) takes no report
       as fresh and offers the stamp of its own frame to keep, which no report
       of that parity has, so the table empties every slot it reads. A port
       idle for 252 ticks or more thus takes no report as fresh in its next
       pass of each parity. A count per parity also covers a port whose
       passes keep to one parity, which a count per port would miss. The
       bound DBA checker counts the frame starts itself and asserts the kept
       stamp of every report read.
     - ``dba`` unit test (a port disabled for 251, 253, 254, 255 and 256
       ticks at leads 0 to 2, and ``DBA_ENABLE`` cleared for 254 and 255
       ticks, with reports left in both slots that match the stamps the next
       two passes compare)
   * - L5
     - An ONU ends a burst of 60 allocations of 18 words early, in its third
       allocation's payload, with the line up, so the parse ends there and the
       lane walks the 57 allocations left, handing each missing report as the
       report queue takes it, about one a core cycle (see L1). The line falls
       20 words (31 core cycles) into that walk. The specification keeps a
       report for every allocation of such a burst, because its parse ended
       while the line was up, and the new rule leaves such bursts unchanged,
       but the skip no longer keeps the rest of the burst being read. If the
       skip drops the allocations that the reader has not taken, about 20
       missing reports and their ``RPT_TRUNC`` are lost without a count. If
       the skip waits for the walk instead, the next header reaches the
       tracker some 36 core cycles after the fall, later than the next
       boundary after a reset of 16 line cycles at offset 0 (about 28). A
       burst of 511 allocations stretches the window to about 510 core cycles
       (330 line words) after the truncation. A burst ended by a second
       delimiter walks the same way.
     - medium
     - The walk is cut like that of any open burst. The specification's line
       reset row calls a burst open until ``E + d`` or until the next burst's
       delimiter is found, also after a truncation or a second delimiter ended
       its parsing, and the report ingest text excepts the allocations whose
       ``A + d`` comes after the reset. The parser walks a truncated burst by
       position, so its allocations before the fall are reported and the rest
       hand no report.
     - ``sup_lane_cut`` unit test, both simulators: bursts of 60 truncated by
       ``phy_valid`` or by a second delimiter 5 words into their third
       allocation, the line down 20 words later
   * - L6
     - The line falls two line words after the first report word ``A + d``
       of the fifth allocation of an open burst. The new rule hands that
       allocation's report (``RPT_TRUNC``, one more in ``REPORTS`` and in the
       CE counter) only when ``A + d`` came before the line went down, but the
       samples still in the input FIFOs at the fall are emptied with them, so
       whether the lane saw ``A + d`` depends on the crossing. Before the
       change every allocation of the cut burst was reported, and the counts
       did not depend on it. The specification gives no number of line words
       before the fall that may be lost, so the model cannot tell whether to
       expect the report.
     - low
     - The specification (Resets, line reset asserted) states that the
       samples of the last 4 line cycles before ``line_rst`` rises may be
       lost, the same ones at every port, and that every earlier sample
       reaches every lane. A rule that depends on what came before the line
       went down may count those 4 words as after it, so the report of an
       allocation whose ``A + d`` lies in them is free. The model does not
       use the bound yet.
     - ``up_input`` unit test: at every line reset only the samples of the
       last 4 line cycles may be missing, and a lane must keep every earlier
       one (its entry presented while ``line_up`` is still high in the next
       cycle). With one FIFO a core cycle late, port 0's lane missed up to 4.
       The top-level tests still place the reset in a quiet window.
   * - L7
     - A line reset falls just after the frame start of frame ``F`` has been
       written to every input FIFO. Each FIFO brings its write pointer into
       the core domain through its own synchronizer, and with asynchronous
       clocks two of them can show the same write a core cycle apart. In the
       cycle in which the reset empties the FIFOs, port 3's lane has taken
       the entry and counted frame ``F``, but port 0's entry, which makes the
       core's tick, is emptied. The specification lets the core miss that
       tick, but lane 3 now counts one frame ahead of the core until a core
       reset. It checks every frame's bursts against the next frame's map,
       so bursts are misclassified, reports fail and payload leaves under
       the wrong allocations. A lane one frame behind checks against the
       previous map and hands each boundary to ingest a frame late, so every
       pass waits a frame for the port and every second tick is an overrun.
     - high
     - The input FIFOs run in lockstep. The line side writes every FIFO in
       the same line cycle and drops a sample at every port when any FIFO is
       full. The core side pops all FIFOs together once each holds an entry,
       and gates all of them with ``line_up`` in the same cycle. Every lane
       and the tick therefore take the same entries in the same cycle. This
       adds no register, and an entry waits at most one core cycle for the
       slowest synchronizer.
     - ``up_input`` unit test, lockstep sweep: one FIFO's write pointer
       synchronizer is given a third stage in the testbench (port 3, then
       port 0), and the line is reset at each of 13 successive core cycles
       from just before a frame start is sampled, in three rounds. The frame
       start must reach every port and the frame tick or none, and must
       arrive unless it was among the last 4 words. The checker asserts that
       ``line_valid`` is the same at every port in every cycle and that the
       ports' frame-start flags agree. On the previous input crossing, with
       those per-cycle checks taken out, the sweep failed at its third reset
       with port 3 counting 44 frame starts against port 0's 45.
   * - L8
     - At lead 0 a line reset cuts frame ``F`` at a port, or ends it while
       pass ``F`` runs. The map of frame ``F + 1`` is built by pass ``F``,
       which for a cut port starts only at the fall, and a port's header is
       written after its pass 1 (over 1,024 cycles at full size, more for
       later ports). The boundary of ``F + 1`` comes about 28 core cycles
       after the fall at offset 0 and at most about 6,350 at offset 4,095,
       so frame ``F + 1`` is stale at every port whose pass 2 starts after
       that boundary. The rule that the lane checks the next frame at every
       port, whatever its offset, cannot hold at lead 0, and
       ``line_reset_short_lead0`` already takes that frame as stale.
     - low
     - The specification's line reset row names the frame that must be
       checked as the next one after those that the reset ended, provided its
       header was written to the port's timeline before the reset.
     - top test ``line_reset_short_lead0``
   * - L9
     - The host arms fault injection of kind 2 on the report table's record,
       and the next pass-1 read is of a slot that already holds a valid
       report of frame ``F + 1`` (the case of L3). Two bits of the read's
       data are flipped before the check, so the pass sees an uncorrectable
       slot and records a UE, and the report table's clear, which decides
       from that read, empties the slot. The specification keeps a slot that
       holds a valid report stamped ``(F + 1) mod 256`` and empties one that
       is uncorrectable when the pass reads it, and this slot is both. The
       report of frame ``F + 1`` is lost to an error that left the RAM intact.
     - low
     - The specification now says that the pass decides from the slot as it
       reads it, so a read that injection makes uncorrectable empties the
       slot, and one with a single injected error keeps it. The design does
       this already.
     - ``table_report`` unit test (reports of frame ``F + 1`` read with one
       and with two injected errors); the proposed ``table_errors`` case has
       not been written
   * - C1
     - The clock group between ``clk`` and ``line_clk`` took every path
       between them out of timing, so nothing bounded the routed delay of a
       crossing. A Gray-coded FIFO pointer whose bits are routed more than a
       sampling period apart can be captured with two bits changed, which
       gives a false fill level, and handshake data that arrives after the
       synchronized request is taken with old bits.
     - medium
     - The clock group is removed. Every synchronizer's first register, the
       offset handshake's data register and the input FIFO storage have a
       maximum delay of one period of the capturing clock without clock
       latency, and no hold check. Any other path between the clocks is timed
       between their edges and fails.
     - ``make pnr``, whose check fails on a path between the clocks without
       a bound, on a missed bound at either corner and on an unconstrained
       endpoint
   * - P1
     - A missing burst with a preamble 63 words long, a guard of 90 words and
       a search margin of 81 is followed by a burst whose delimiter comes 1 to
       3 words after the missing burst's search window. The parser is still
       walking the missing burst's allocations to hand their missing reports
       when the next walk is handed, so that walk waits behind the drain
       (the pending walk, which no test reached since the margin clamp). The
       parser reads no line word while a walk waits, so the first words of
       the next burst are lost and its reports and payload are taken from
       the wrong words. A line fall during the wait used to leave the walk to
       start after the drain, handing reports of the old frame after the next
       boundary.
     - high
     - A line fall now ends a waiting walk in its first cycle with its class
       and no report. An entry queue of four ahead of the parser holds the
       line's entries, with the hand and fall of each cycle, from the first
       cycle of a wait until the parser has taken them, so no word is lost.
       By the margin clamps a walk waits at most three cycles. A margin clamp
       safe without the burst's end was not taken, because it would cut the
       margin to about the receiver release plus 14 words.
     - ``sup_lane`` unit test, phases of pending walks (reached from a walk
       and from a drain, with and without a line fall) and of queued words
       (a line fall and the next delimiter while words are queued);
       ``sup_lane_pend`` unit test
   * - P2
     - The payload path's lost-error count took two losses in one cycle as
       one and reached no register. The record takes an error from the
       payload path in every cycle outside reset, a loss waits at most one
       cycle and the ``POISONED`` errors of a port come several cycles apart,
       so no payload error is lost in operation and the count had no
       function.
     - low
     - The count is removed, the specification states that the payload path
       loses no error, and a checker asserts it in every run.
     - ``a_no_payload_loss`` in every unit and top-level run; top test
       ``payload_storm`` (every allocation poisoned, the buffer full and a
       run of corrected codewords, ``LOST_EVENTS`` bits 63:32 zero)
   * - P3
     - The report table's read without a clear (``dba_rd_clear`` low) was
       tied off at the top and served only the unit test's stimulus.
     - low
     - Removed with its stimulus. Every DBA read of the report table clears
       its slot.
     - ``table_report``, ``table_init`` and ``table_scrub`` unit tests
   * - P4
     - Fault injection flipped bits only in a pass-1 read, so a stored
       single-bit or double-bit error, which the scrubber, the copy engine,
       a read-modify-write and a host read must meet, could not be made from
       the ports, and those paths were tested in unit tests only.
     - medium
     - Injection kinds 3 and 4 store the next write to a host-chosen entry
       (``MISC1``) with one or two flipped data bits and valid check bits of
       the written data, and ``PFGCTL`` bit 4 shows the wait.
     - top test ``table_stored`` (``min`` and ``mid``: scrubber correction
       and UE, cancelled write-back, ``COPY_FORCED``, ``RMW_DROPPED`` on a
       drift update and a host word-1 write, ``HOST_READ``, on the SLA and ONU
       tables), top test ``table_stored_dba`` (``min`` and ``mid``: the report
       and state tables from the pass's read, the scrubber and host reads);
       ``table_ctrl``, ``table_sla``, ``table_report``,
       ``table_scrub`` and ``table_scrub_dba`` unit tests
   * - N1
     - At lead 1, port 7 (offset 4,095) is enabled again at tick ``F - 1``
       after 254 frames without a pass. Pass ``F - 1`` builds its map of
       frame ``F + 1``, and pass ``F`` has ``gap`` set, because the slots of
       its parity went unread for 254 frames. A line reset of 16 line cycles
       falls at word 8 of frame ``F`` while the pass reads ports 0 to 6. The
       254-frame rule's text keeps the old paragraph, in which the reports of
       frame ``F + 1`` are written to the slots that pass ``F`` empties, and
       adds that with ``gap`` set such a report is emptied when ingest writes
       it before the slot's clear and stays when it comes after. The clear's
       time is not specified, so a model cannot predict what pass ``F + 2``
       finds. The discard rule rewrites the same paragraph and writes none of
       these reports. With the discard rule, no report of frame ``F + 1``
       reaches a slot during pass ``F`` (without a line reset, frame ``F + 1``
       begins at a port 60,000 core cycles after tick ``F``, beyond the 48,000
       of ``PASS_CYCLES``). A slot stamped ``(F + 1) mod 256`` then holds a
       report of frame ``F - 255`` or older, whose parity no pass read since
       pass ``F - 256`` or earlier, so ``gap`` is set and the slot is emptied.
       The kept-slot exception, its keep stamp in the DBA and its compare in
       the report table have no case left that a top-level test can reach.
     - low
     - The discard rule's paragraph was taken and the 254-frame rule's
       sentences on a report of frame ``F + 1`` dropped. The kept slot was
       removed from the report table, the DBA and the model, so every pass
       empties every slot of parity ``(F - 1) mod 2`` that it reads, and a
       checker asserts that no ingest write meets an open clear.
     - ``dba`` unit test (gaps of 251 to 256 frames), ``table_report`` unit
       test; top tests ``report_gap``, ``line_reset_short`` and
       ``line_reset_walk`` (``min`` and ``mid``). A port enabled again after
       254 frames at offset 4,095 with a line reset in its first pass is not
       run
   * - N2
     - The host arms kind 3 on the ONU table's record with MISC1 naming ONU 5
       of port 0, which has no grant and so sends no drift sample, with the
       scrubber off, and a ranging window for ONU 5 then ranges it. The
       ranging write of the equalization delay uses the read-modify-write
       port that drift tracking uses, so its write-back takes the injection,
       ``PENDING`` clears and a later host read records ``SINGLE_BIT``. The
       specification lists, for the ONU table, host window writes, drift
       write-backs and scrubber write-backs as stored writes, and names the
       ranging write in neither list, so a model keeps ``PENDING`` set. With
       kind 4 stored first, the ranging write reads a bad entry and is
       dropped with ``RMW_DROPPED``, the entry stays bad and the delay
       unchanged, and ``RANGING`` still counts the ONU as ranged. Table errors
       names only drift updates and host word-1 writes as read-modify-writes,
       and Ranging says that the ranged outcome writes the delay.
     - low
     - Ranging and Table errors now state that the ranging write is a
       read-modify-write of the equalization delay, dropped with
       ``RMW_DROPPED`` on a bad entry while the window still counts as
       ranged, and the ONU table's stored writes include its write-back. The
       RTL already behaved so.
     - top test ``table_stored_dba`` (``min`` and ``mid``: a ranging write's
       write-back that takes a single-bit injection, a ranging write over a
       single-bit entry, and one over a double-bit entry dropped with
       ``RMW_DROPPED`` while ``RANGING`` counts the window)
   * - N3
     - The read pointer of an input FIFO can change in two successive core
       cycles, 2,083 ps apart, when the lanes pop two entries back to back
       after waiting for the slowest write pointer. Its bits into the line
       domain are bounded by one line period, 3,215 ps. A first change routed
       at 3,100 ps and a second at 100 ps both meet the bound, and a line
       edge between 2,183 ps and 3,100 ps after the first change captures the
       second change without the first. In the reflected Gray code, where the
       second change enters a new block (pointer 6 to 7 to 8, code 0101 to
       0100 to 1100), that capture reads code 1101, pointer 9, so the line
       side counts one entry more room than exists and, with the FIFO full,
       writes over an unread entry instead of dropping the sample and
       recording ``IN_OVERFLOW``. The bound limits skew to the capturing
       period, but the pointer changes once per launching period.
     - low
     - The read pointers into the line domain are bounded by the core period
       of 2,083 ps, the smaller of the two, and the crossing text in the
       constraints and in the flow guide says that a pointer's bound must not
       exceed the period of the clock that changes it. The write pointers into
       the core domain already had the core period.
     - ``make pnr`` at both corners with the check reading the read-pointer
       paths against the core period
   * - Q1
     - The entry queue pushes without looking at its room, so a fifth entry
       held for a waiting walk is refused by the FIFO with no trace, and the
       walk then takes the wrong words, as in P1. The bound of three entries
       rests on the map builder (one guard latched per pass, allocations of
       at least 18 words) and on the margin clamps, and a wait behind a
       walk's drain, which hands a report for each allocation and can be held
       by ingest, has no bound of its own. Only ``a_entry_room`` in simulation
       would see an overflow.
     - low
     - An entry that arrives while three wait is an overflow, because the
       queue's FIFO refuses an entry when full even in a cycle that pops.
       The queue drops that entry and the parser ends the waiting walk at
       once with the class that a line fall before its first word gives
       (truncated unless it overlaps or is at the other rate), no drift
       sample and no report. Its allocations are drained after the drains
       ahead of them, and each records ``RPT_DROPPED``. The queued entries
       go on to the draining parser, which reads none of them, and a later
       walk waits as usual. The specification states the rule under Parsing.
       ``a_entry_depth`` states that operation never overflows, and
       ``a_overflow_no_hand`` that no hand is among the entries involved,
       which the rule does not cover.
     - ``sup_lane`` under both simulators, overflow phase: three walks wait
       behind a walk's drain with the reports held and the line running on,
       three entries find no room, the walks end truncated, rate mismatch
       and overlapping, six reports record ``RPT_DROPPED``, and the next
       burst and frame are checked, with ``a_entry_depth`` off for that
       phase only. On a copy of the RTL with the old push without a room
       check, the test failed at ``a_entry_overflow``, and with the queue's
       checkers unbound as well, on a report of the wrong allocation. With
       the dropped reports not raised, it failed on ``RPT_DROPPED`` not seen
   * - Q2
     - Two assertions cannot fail. ``a_no_pending_word`` takes the queue's
       hold as its antecedent, and under hold the queue drives the parser's
       entry flag low, so the check that found P1 now checks nothing.
       ``a_fall_alone`` follows from the lane's definitions of the line fall
       and the live entry. No assertion holds the queue to the three entries
       that the design states (``a_entry_room`` allows four), and none checks
       that every line entry reaches the parser once and in order.
     - low
     - An order checker is bound into every entry queue. It keeps a copy of
       each entry, fall and hand that the queue takes and asserts that the
       parser gets each of them once, in line order and with its own fields
       (``a_entry_order``), that none stays behind when the queue is not held
       (``a_entry_moves``), that at most three wait (``a_entry_depth``, with
       the cover ``c_entry_full``) and that the queue's empty flag agrees with
       the copy (``a_entry_empty``). ``a_no_pending_word`` is described as a
       structural check.
     - ``sup_lane``, ``sup_lane_pend`` and ``sup_lane_cut`` under both
       simulators. On copies of the RTL, the ``sup_lane`` test failed at
       ``a_entry_moves`` with the third queued entry dropped, at
       ``a_entry_order`` with the head shown with the fields of an arriving
       entry, and at ``a_entry_depth`` with the hold kept one cycle longer,
       so that four entries waited and ``a_entry_room`` still passed
   * - Q3
     - The unit tests do not reach three of the queue's cases. With a probe
       on a copy, the ``sup_lane`` unit test queued 5 falls and 2 walks and
       reached three entries, and the ``sup_lane_pend`` unit test one entry
       and waits of two cycles. Neither handed a missing burst's drain into
       the queue, neither held a tracker drain back by a queue with entries
       (the queue's term in the parser's drain-ready flag), and neither held
       a line-reset marker back by it (the queue's term in ``cut_due``).
       Without the first term, a drain handed with no entry while entries
       are queued is lost, because the queue passes only its head's hands.
       Without the second, the marker goes ahead of the cut walk's report.
       Neither term was ever active, so removing either passes both tests
       (by reasoning, not run). The phase of queued words requires only one
       queued fall and one queued walk.
     - medium
     - Add a line fall while words are queued between the line's frame
       start and the port's boundary, with a port offset, which operation can
       reach. The other two need words queued after a walk ends, which only
       a line sent back to back or a line reset shorter than 16 line cycles
       gives, and the testbench can drive both. The phase should require each
       case and three queued entries.
       The ``sup_lane`` unit test now has a phase of queued words after a
       walk, with the port's boundary 2,400 words after the line's frame
       start and the line sent back to back from a missing burst's window
       end. It fails unless a drain is handed into the queue, a drain and a
       line-reset marker are held back by it, and three entries wait.
     - ``sup_lane`` under both simulators: 4 drains handed into the queue, 6
       drains and 12 marker cycles held back by it, three entries. On copies
       of the RTL, without the queue's term in the drain-ready flag the test
       failed at ``a_hand_with_entry``, and with that assertion and the order
       checker also removed, on a report of the wrong allocation. Without the
       term in ``cut_due`` it failed on the next frame's boundary ahead of the
       cut walk's report, and it passed so while the phase had only its
       frames without a walk cut by the fall
   * - D1
     - Every port offset 0. Ports 0 and 1 each grant one 25G ONU some 14,000
       words at the rotation point, the other six ports run 10G at full load.
       For those words the ports offer 0.891 beats per core cycle against 0.8
       drained, round-robin serves the 10G ports in full, and both 25G buffers
       fill after about 1,800 words. A per-frame capacity rule cannot prevent
       it, because every port packs its grants from the frame start.
     - high
     - The stream budget is stated per moment. The block does not shape the
       ingress; the specification gives the stream rate, the beat cost of a
       grant by rate and length and the configuration rule, and beyond the
       rule an overflow is recorded and closed as in release 1.0.
     - ``stream_two_25g`` (``min`` and, in ``make regress``, ``max``): at
       ``max`` 2,320 allocations complete, 238 closed with ``BUF_OVERFLOW``
       and 2 dropped with ``ALLOC_DROPPED``, 0 out of order.
   * - D2
     - One 25G port beside seven 10G ports at full load with 17-word grants
       (3 beats per 19 words): 50,266 beats a frame against 48,000, and 0.92
       beats per core cycle during a cluster of minimum grants. A budget in
       bytes misses the partial beats.
     - high
     - The budget counts beats, partial beats included, and the lossless
       target for one 25G port beside seven 10G ports is set at grants of at
       least 64 words (restated by E1).
     - ``stream_25g`` (``min`` and, in ``make regress``, ``max``): at ``max``
       3,072 packets and 269,952 beats, nothing lost or reordered.
   * - D3
     - ONU 5 owns allocations 0, 1 and 3 to 66, allocation 2 (ONU 9) gets
       no grant, and the host moves ONU 5 from 10G to 25G between the two
       runs' reads of its entry. Merging both runs into one 10G burst either
       lays out 38 words more than pass 1 paid for or sends one-word reports
       inside a burst marked 10G.
     - medium
     - Two runs of one ONU merge into one burst only when both read the same
       rate.
     - ``dba`` and ``map`` unit tests, which flip the rate between the two
       reads; ``rate_change`` at ``min``: 18 maps exact against the model,
       9 of them with the runs split by rate (13 of 18 at ``mid``).
   * - D4
     - With a receiver that takes its rate from the map, ``phy_rate`` always
       equals the profile and rate mismatch never fires. With a receiver that
       detects the rate, a 25G ONU in a 10G burst that sends back to back
       stops early and would be classified truncated.
     - medium
     - The receiver detects the rate and reports it, an ONU fills each
       allocation's air time in its own format, and rate mismatch ranks
       above truncated (below overlapping, see E3).
     - ``faults_dual`` (``max`` in ``make regress``): 1,056 of 1,056 in the
       right class, 120 of them at the other rate.
   * - D5
     - Every ONU has a 1 MiB queue, 262,144 words at 10G and 104,858 at
       25G. One occupancy limit per port either passes an impossible 25G
       report or clamps genuine 10G reports every frame.
     - low
     - One occupancy limit per rate per port (``OCC_MAX`` and
       ``OCC_MAX25``), chosen by the received rate.
     - ``ingest`` unit test (344 reports at and around both limits) and
       ``occ_limits`` at ``min`` (12 clamps of 32 reports at the limits).
   * - E1
     - One 25G port beside seven 10G ports with ``MIN_GRANT`` 64, eight ONUs
       a port, each with 64 adjacent allocations. The 10G ports grant 65
       words (9 beats per 67 words, 0.134 per port), the 25G port 77 words
       (25 beats per 78 words, 0.319). Together 1.255 beats per word time
       against 1.235 drained, so the 25G buffer grows by 0.020 beats per word
       and overflows after some 6,250 words. The target "grants of at least
       64 words" cannot be met with ``MIN_GRANT`` as the only control.
     - high
     - The lossless target is restated to whole-beat grants from 64 words
       (fixed-only SLAs in multiples of 8 and 16 words, 0.3125 + 7 * 0.125
       = 1.19 within the rule). Grants of any length from 64 are outside the
       rule, and the specification says so with the ``MIN_GRANT`` (394) that
       such a mix needs.
     - ``stream_25g`` at ``max`` (``make regress``): 1.184 beats offered per
       word time, nothing lost, order kept.
   * - E2
     - The rule's table gave whole-beat grants their peak at 64 words (0.121
       and 0.308), but ``k / (8k + 2)`` and ``5j / (16j + 1)`` rise with
       length towards 0.125 and 0.3125. A mix at exactly 1.20 by the table
       offered 1.22, leaving 0.0145 of spare instead of 0.035.
     - medium
     - The table gives the supremum, 0.125 and 0.3125, and the example sums
       to 1.19.
     - Table recomputed over every length from 16 to 38,880 (by script, not
       a project test).
   * - E3
     - Rate mismatch ranked above overlapping and fed drift. A mis-ranged
       10G ONU's delimiter lands 5 words early in the window of 25G ONU B,
       whose own delimiter follows. Release 1.0 calls this overlapping and
       sends no drift; ranked first, rate mismatch sends ``d = -5`` for B,
       whose delay then grows by 5 words every map. A stuck 10G laser across
       B's window does the same.
     - high
     - Classes rank missing, overlapping, rate mismatch, truncated, early,
       late, so an overlapping burst sends no drift. ``phy_rate`` is taken
       only at a delimiter and must give that delimiter's burst's rate.
     - ``rate_mismatch`` and ``faults_dual``, whose overlapping bursts and
       stuck lasers at the other rate are classified overlapping, with the
       ONU entries and drift counts as the model's.
   * - E4
     - The configuration rule excluded the release 1.0 default (eight 10G
       ports, ``MIN_GRANT`` 16, peaks summing to 1.263), so the customer's
       lossless target at line rate was no longer promised, although the
       512-allocation limit keeps a cluster of short grants to 9,728 words
       and its backlog to about 35 beats per port.
     - medium
     - The rule applies to configurations with 25G ONUs, and a configuration
       with only 10G ONUs keeps release 1.0's lossless guarantee.
     - ``all_ports`` and ``buffer_overflow`` as in release 1.0.
   * - H1
     - Hint slots read without being cleared: at lead 0 allocation 300 is
       hinted 4,000 words for frame 1,000 (stamp 232) and never again. Pass
       1,255 builds frame 1,256, whose stamp is 232 again, with a gap count of
       2, takes the old hint and grants 4,000 words to an empty queue every
       256 frames. A double-bit upset in a never-hinted slot records a UE at
       every pass of its parity.
     - high
     - Every pass empties every hint slot it reads, with good check bits, as
       it does report slots. Hint writes to that parity wait while the pass
       runs.
     - ``hint_stale`` (one hint, then 300 frames without one; a stored
       double-bit error records one UE and the slot is good at the next pass
       of its parity)
   * - H2
     - With the demand taken as the hint alone, a cooperative allocation
       with assured 1,000, hinted 1,000 every frame and deferred about half
       the time at the max set under 150% load, strands 1,000 words at each
       deferral and receives about 32,000 of its 64,000 assured words over
       64 frames.
     - high
     - A hint counts as arrivals for its map frame in the queue estimate,
       which keeps the hinted words of a deferred pass in the demand of the
       passes after it until a report shows them (grant accounting by map
       frame, T2).
     - ``sla_coop@max`` (150% load, every allocation loaded, one in eight
       cooperative and hinted)
   * - H3
     - Hints give no precedence in rotation order, so where pass 1 defers,
       a hinted allocation is deferred in its own frame and the target
       "every hinted word within credit granted in its own frame" cannot be
       met.
     - medium
     - No precedence, which would need a third scan of every port. The
       specification states that a hinted allocation can be deferred, and
       the own-frame target applies where pass 1 defers nothing.
     - ``sla_coop_frame`` (pass 1 defers nothing, best effort brings the
       load to 150%)
   * - H4
     - Two bits of a hint slot flip as the pass reads it, for an allocation
       with fixed 500. Scheduling it as if it had no hint grants 500, where
       every other table suppresses the allocation and records a UE.
     - medium
     - An uncorrectable hint slot suppresses the allocation for the pass and
       records a UE, and the pass's clear writes the slot good.
     - ``hint_errors`` (fault injection on the hint table during a pass) and
       the ``table_hint`` and ``dba`` unit tests
   * - H5
     - ``MAP_LEAD`` raised from 0 to 2 while a hint for ``hint_frame + 1``
       waits moves ``hint_frame`` past it, though the plan said a waiting
       hint never becomes late, and hints admitted for the skipped frames are
       never used.
     - medium
     - A waiting hint that ``hint_frame`` passes is late. Hints admitted for
       skipped frames are emptied by the next pass of their parity, because
       their stamps never match.
     - ``hint_lead_change``
   * - K1
     - At lead 1, 1,000 words reach an empty queue between the bursts of
       frames 9 and 10, and a hint for frame 12 is admitted. Pass 10 grants
       1,000 in map 12 from the hint, pass 11 subtracts its grant from report
       10, and pass 12 reads report 11, which still shows the 1,000 words
       because they leave only in frame 12, while ``t.last`` is now 0, so map
       14 grants them again. The same double grant follows at lead 1 without
       hints, and at lead 2 a burst is granted three times, because a fresh
       report subtracts only the latest pass's grant while ``LEAD + 1`` maps
       are built after the report's frame.
     - high
     - Grant accounting by map frame: the state entry keeps the grants and
       hinted words of the allocation's last three map frames and the sums
       since its newest good report, and a fresh report subtracts the
       grants of every map built after its frame (see T2 and A1 to A5).
     - ``grant_once`` at leads 0, 1 and 2, with and without hints, which
       failed at leads 1 and 2 on the RTL before the fix; the exact map
       comparison of every test at leads 1 and 2
   * - K2
     - After a lowered lead, a tick leaves ``hint_frame`` unchanged, so its
       cycle is not visible at the ports. A port re-enabled at that tick is
       mapped for a frame before ``hint_frame``, and its pass empties hints
       admitted for a later frame of the same parity if they arrived before
       the tick, but not if they waited, so the outcome cannot be predicted.
       The same pass blocks a back-to-back stream for a whole pass.
     - medium
     - A pass uses the hint table only when its tick advances
       ``hint_frame``. Any other pass reads, uses and empties no hint slot,
       blocks no admission and leaves the hint gap counts alone.
     - ``hint_lead_change`` (leads lowered from 1 and 2 to 0 with a port
       re-enabled at the tick and hints swept across it)
   * - K3
     - Admitted hints always came first at their parity's RAMs, so a
       continuous stream of hints for one frame held a host read of the hint
       window, and every register access queued behind it, for as long as
       the stream lasted.
     - medium
     - A host or scrubber access that has waited 8 cycles takes the next
       cycle. Admitted hints pass through a queue of 4 writes, and a hint
       waits with ``tready`` low only when the queue is full.
     - ``table_hint`` unit test (host and scrubber beside back-to-back
       hint writes), ``hint_rate@max``
   * - K4
     - The ignored count rose as pass 1 read each slot, at times the
       specification leaves open, while ``HINT_USE`` changed at the pass
       end, so a read during a pass could return any value between and the
       two registers disagreed.
     - medium
     - Used and ignored hints are added when the pass ends, all at once.
     - ``coop_hints`` (counters read between passes, exact)
   * - K5
     - With kind 4 armed on a hint slot, two hints for that slot within 4
       cycles of the countdown's zero give either a clean slot or a UE,
       depending on which write takes the injection.
     - low
     - None. Whether a write within 4 cycles of the zero takes the injection
       is free for every table, and the tests keep the target's writes out
       of that window.
     - ``hint_errors`` (injections timed outside the window)
   * - K6
     - The rule that a waiting hint becomes late only under a raised lead was
       false: two overrun ticks from line resets during one pass move
       ``hint_frame`` past a waiting hint without a change of lead.
     - low
     - The wording now says that a waiting hint is late whenever
       ``hint_frame`` moves past its frame.
     - ``hint_resets`` (overrun tick with a hint waiting)
   * - K7
     - The core reset row did not name ``s_axis_hint_tready``, so a hint
       offered at the first edge after ``rst`` rises could be taken and lost
       under one reading.
     - low
     - ``s_axis_hint_tready`` is low from that edge on, like the AXI4-Lite
       readies.
     - ``hint_resets`` (core reset in mid-stream, harness stream checks)
   * - K8
     - The specification did not say whether one scrub read covers both
       slot parities of the hint table, so a test waiting one walk for the
       scrubber's UE could be off by a factor of 2.
     - low
     - The two slot parities share the table's reads, as in the report
       table, so a walk takes twice as long as a walk of the state table.
     - ``table_hint`` unit test (scrubber walk)

Review of the grant accounting plan
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T2
     - Lead 2, assured 1,000, a volume of 4,000 reported in frame 10, maps
       14 to 17 grant 1,000 each, and report 14 fails its CRC. Pass 15
       builds map 18 from report 10. The grants of maps 11 to 17 total
       4,000, but a record of three map frames holds only maps 15 to 17,
       so 1,000 more are granted. A report one frame older than fresh
       needs a fourth record, which at 10% bad reports is common.
     - high
     - The state entry keeps running sums of granted and hinted words since
       the newest good report, and a fresh report sets them from the
       three-frame record, whose later maps are at most ``LEAD + 1``. The
       record is cleared only when a wrapped stamp is possible (A5).
     - ``grant_once`` with one, two and three lost reports in a row after
       the volume at leads 0, 1 and 2; ``report_gap_record`` (gaps of 256
       to 258 frames); the model tests of the record

Review of the grant accounting specification
--------------------------------------------

One reviewer who had no part in the change read the requirements, the plan's
section on grant accounting by map frame with its review rows, and the
specification's DBA, cooperative scheduling and table window sections, and
worked single allocations through the rules frame by frame at leads 0, 1 and
2. Each row gives the failing case, its severity, the fix made in the
specification and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - Cooperative, fixed 500, assured 500, 1,000 words hinted and arriving
       every frame, pass 1 defers nothing. The hint for map 20 is missing,
       so map 20 grants the fixed 500 on unhinted words. Pass 20 (lead 0)
       subtracts that grant from map 21's hint (0 + 1,000 - 500), and map
       21 grants 500 of its 1,000 hinted words, where release 1.2 granted
       1,000. Leads 1 and 2 give the same, and so does a fixed grant or a
       poll that found the queue empty in the frame before a hint (a poll
       of 16 leaves 984). A grant in map ``X`` can never drain words that
       arrive after burst ``X``, but the estimate subtracts every grant, so
       the own-frame target of cooperative scheduling fails at its own 10%
       of missing hints.
     - high
     - The demand is at least this pass's hinted words, ``max(hw, est)``.
       With this floor, random sequences of lost reports and hints, lead
       changes, deferrals, overruns and withheld maps grant no word twice
       (checked by a script of the rules outside the project).
     - ``sla_coop_frame`` with fixed rates above some hints, polls and 10%
       missing hints; ``dba`` unit cases for a missing hint after a fixed
       grant and for a poll on an empty queue before a hint
   * - A2
     - Lead 0, assured 4,000, polled every frame. The distributed unit's
       1,000 words reach the ONU early in frame 9, and the rotation places
       the allocation's burst late in frame 9. A source that counts by
       frame hints 1,000 for map 10, and report 9 also shows 984 of them.
       Map 10 grants 984, then pass 10 adds hint 10 to report 9 and map 11
       grants 1,000 to an empty queue (map 12 at lead 1, 13 at lead 2). The
       hint is defined against the burst of frame ``M - 1``, whose place
       the pass chooses, and the specification does not say how a source
       learns it, nor where words that arrive during that burst belong.
     - medium
     - The boundary is the instant the ONU forms its report in frame ``M -
       1``, at the start of the allocation's grant (with no grant in ``M -
       1``, either hint may name the word, but one only). The specification
       says that map ``M - 1`` leaves before the last admission cycle of a
       hint for ``M``, so a source can place the start from the map, and
       that a word named for the wrong frame or also shown by the report is
       granted late or twice.
     - ``coop_hints`` with the source counting from the report instant and
       words arriving just before and just after the burst: model-exact
       and granted once
   * - A3
     - ``AGE_LIMIT`` 15 (no ageing), cooperative, fixed 20,000, assured
       10,000, 5,000 words hinted and arriving every frame. The last good
       report shows 485,000 and every later report fails CRC. The fixed
       grants drain the backlog and then the hints, but ``gsince`` grows by
       20,000 a pass and ``hsince`` by 5,000, so ``gsince`` saturates at
       pass 205 while ``hsince`` runs on. From pass 750 the estimate rises
       again, to 490,000 once ``hsince`` saturates at pass 844, and over
       frames 800 to 863 the allocation is granted 1,920,000 words for
       320,000 sent, for as long as reports fail. Release 1.2 granted the
       fixed 20,000 a frame.
     - medium
     - A sum at 4,194,303 makes the estimate unknown: the demand is ``hw``
       until the next fresh report.
     - ``dba`` unit test: the ``extremes`` case (state entries with both
       sums within 3,000 of their limit, ``AGE_LIMIT`` 14 and 15) and the
       ``aged`` case (a hinted sum put at its limit); the model test of a
       sum at its limit at ``AGE_LIMIT`` 15
   * - A4
     - Lead 2, assured 1,000, polled every frame, 4,000 words arrive for
       map 10. Maps 14 and 15 grant 3,000 and 936. Pass 13 finds a
       double-bit error in the state entry and writes it as zero, record
       and ``stamp`` included. Pass 14's fresh report 13 shows 3,936, which
       maps 14 and 15 already drain, but the record is empty, so map 17
       grants 1,000 more (the assured credit) to an empty queue. At lead
       ``L`` up to the grants of ``L`` maps are granted again.
     - low
     - An uncorrectable state entry is written as zero except ``stamp`` =
       ``M`` and ``g0`` to ``g2`` at 65,535, so the fresh reports of the
       next ``LEAD + 1`` passes subtract the unknown grants in full. Words
       are then granted late, never twice.
     - ``grant_once`` with a stored double-bit error (kind 4) in the state
       entry during a volume, at leads 1 and 2
   * - A5
     - ``MAP_LEAD`` is written 2 before every even tick and 1 before every
       odd tick from reset to tick 262, so each odd tick skips the port and
       only even passes run. 4,000 words are reported in frame 261, and
       pass 262 grants 3,000 in map 265. Pass 263 is the port's first pass
       of its parity, so ``gap`` is set and clears the record that pass 262
       wrote a frame before. Pass 264 (report 263 fresh) subtracts map
       266's 968 but not map 265's 3,000, and maps 267 and 268 grant 2,032
       words again. A port enabled at every other tick does the same.
       ``gap`` says that one parity went unread, not that the stamp is old.
     - low
     - The record is cleared only when both report gap counts of the port
       are at 254 (``stale``). The port has then run no pass for 253 frame
       starts, and otherwise ``(M - stamp) mod 256`` is the true distance.
     - ``map_lead`` with the lead toggled between 1 and 2 at every tick for
       260 frames and then held at 2, a volume reported across the change:
       model-exact and granted once

The review also recomputed the widths and the pass. The 218 bits add up field
by field. 16 bits hold any grant (at most 38,880 less the quiet interval and
one burst's overhead) and any hint. With ``AGE_LIMIT`` 14 or less the 22-bit
sums cannot saturate while a report is unaged, because they hold at most 18
passes of 38,880 granted or 65,535 hinted words. The demand needs 24 bits
before its clamp. The pass keeps one state read in pass 1 and one write in
pass 2 per allocation, with no loop-carried term, so one allocation per cycle
and ``PASS_CYCLES`` hold. Pass 2 now writes back fields that only pass 1 read
(``hs``, the shifted record and every field of a suppressed or inactive
allocation), so the scratch carries about 100 bits more per allocation than
in release 1.2.

Review of the report age rule
-----------------------------

One reviewer who had no part in the change read the requirements, the plan's
DBA and grant accounting sections, the plan's review, rows T2 and A1 to A5,
and the specification's DBA sections, hint use in pass 1 and the ``BURST``
register with the report age rule in place. The reviewer worked one
allocation (fixed 0, assured 95, no excess weight, poll interval 4) frame by
frame through the rules at leads 0, 1 and 2, and checked the sequences with a
script of the rules kept outside the project. For an allocation offered more
than fixed plus assured, which keeps a backlog, nothing was found wrong. The
filed case at lead 2 now grants 285 in map 10 and 95 in every map after it,
with the estimate at 2,972 in pass 12 and 2,782 in pass 14, where the old
rule granted nothing in maps 15 to 17. The same shape at leads 0 and 1, which
the old rule also served in full, grants 95 in every map after the first
grant. Runs of 5 to 10 lost reports in steady service grant 95 in every pass
at each lead, where the old rule stopped from the fifth pass without a fresh
report (10 lost reports cost it 6.0% to 10.4% of a 64-frame window). A pass-1
deferral or a suppressed entry before the losses, a poll, a report older than
the record, a sum at its limit, ``AGE_LIMIT`` 0 (no excess without a fresh
report) and 15 (never aged) give the grants that the rules give without
ageing. No case grants a word twice, because the guaranteed grant is still
bounded by the estimate or by ``hw``, and every grant is added to
``gsince``. An aged allocation takes excess only for hinted words beyond its
guaranteed grant, and its guaranteed grant never exceeds its own credit, so
it takes no other allocation's guaranteed words. A silent ONU whose last good
report left an estimate of 4,000 words is now granted 95 in 42 passes and 16
in one before its polls, each burst missing, where the old rule polled it
after five passes. This lowers the excess left for the others. An
uncorrectable state entry costs a backlogged allocation with fewer than
65,535 words queued the same under both rules, because the 65,535 entries
hold the estimate at 0 until a poll report arrives (A4). The sums can now
saturate under an aged report at any ``AGE_LIMIT``, and ``known`` then gives
A3's case at ``AGE_LIMIT`` 4 the grants it gives at 15. An allocation with
excess weight whose excess drains its queue each frame pauses as in G1, but
its excess after the next fresh report carries its total above fixed plus
assured.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G1
     - The allocation is offered exactly 95 words a frame (at each frame
       start) and keeps no backlog, so each fresh report leaves an estimate
       of one or two frames of words and the grant takes it all. Lead 2:
       the reports of frames 60 to 62 are lost, passes 61 to 63 find the
       estimate at 0 and grant nothing, and pass 64 (report 63) finds 380
       words but credit at its cap of 285. 95 words are lost, and the
       window gets 98.44% of fixed plus assured. Four lost reports leave
       maps 64 to 66 empty and map 67 with the poll alone, so no report is
       fresh before pass 68, and the window gets 92.45%. Lead 0: an
       allocation that keeps no backlog is granted 190 every other frame,
       because the pass after each fresh
       report finds the estimate spent. One lost report (frame 60) then
       leaves passes 60 to 64 with no fresh report and only the poll of 16.
       Pass 65 finds 554 words and grants 285, so passes 60 to 65 owe 570
       and grant 301, and the window gets 97.14%. Lead 1 loses 364 words
       to three lost reports. The old rule gives the same grants, because
       the estimate is 0 before the age passes ``AGE_LIMIT``. At 10% lost
       reports a 64-frame window holds a run of three with a probability of
       about 0.05, and at lead 0 one of the 32 reports is lost with about
       0.97. The requirement's
       150% is the port's load, an allocation offered exactly its rate is
       offered in full by the SLA accounting, and the fault report expects
       every such allocation within 1% at every lead.
     - high
     - Made after this review as a rule of its own (see Queue estimate in
       the specification). The report of frame ``F - 1`` is lost when map ``F - 1``
       held a grant for the allocation (``owed``, from the record and the
       new state bit ``gr3``, which holds map ``stamp - 3`` for lead 2) and
       pass ``F`` finds no fresh report. A lost report, while the report is
       not aged, grants at least one frame of assured credit beyond the
       fixed credit (``need`` at least ``s.assured``), so the allocation
       keeps its grants and its reports. ``grant_once`` admits these grants
       as it admits polls where its queue has emptied.
     - ``lost_reports``, ``lost_reports_lead1`` and ``lost_reports_lead2``
       with allocations offered exactly fixed plus assured that lose one to
       four reports in a row; the ``dba`` unit test and the model tests of
       the lost-report grant
   * - G2
     - The state entry's ``age`` was described as frames since the last
       good report, but the rule adds one only in a pass in which the
       allocation is active. Port disabled in frames 100 to 399, newest good
       report of frame 98, fresh in pass 99: pass 400 finds ``age`` 1 for a
       report 302 frames old, so with ``AGE_LIMIT`` 4 its excess is still
       shared from that report. A suppressed or inactive allocation, an
       overrun tick and a skipped pass do the same. A model built from the
       table ages the report and grants no excess.
     - low
     - Rule, made after this review with G1: ``age`` counts the lost
       reports since the newest good report, and a pass whose map ``F - 1``
       held no grant keeps it. A report left by a disabled port is therefore
       not aged. The estimate is then a lower bound of the queue, because no
       grant drained it, so no word is granted twice.
     - ``dba`` unit test: a port disabled for more passes than
       ``AGE_LIMIT`` and enabled again, excess shared in its first pass
   * - G3
     - The new paragraph said that lost reports cost nothing while the
       report shows words not yet granted. Cooperative, fixed 0, assured
       30,000, last good report 4,000,000, 5,000 words hinted a frame, every
       later report failed: ``gsince`` reaches 4,194,303 in pass 140 with
       about 505,700 words not yet granted, and from then the demand is
       ``hw``, so 25,000 assured words a pass are lost. It also said that an
       allocation whose estimate has run out is granted its fixed credit and
       its polls, which leaves out the assured credit that a hint still
       gives.
     - low
     - Wording, made: the promise holds while both sums are below their
       limit, and an allocation whose estimate has run out is granted its
       fixed credit, assured credit for ``hw`` beyond the fixed credit, and
       its polls.
     - ``dba`` unit test of A3's case at ``AGE_LIMIT`` 4
   * - G4
     - Fixed 0, assured 95, poll interval 0 (allowed, "0 for none"), offered
       95 a frame at lead 0. The reports of frames 10 and 11 are lost,
       passes 11 and 12 find the estimate at 0, maps 12 and 13 are empty,
       and no later frame carries a grant or a report. The allocation is
       never granted again while 95 words arrive every frame. A queue that
       empties does the same without a lost report (R1). The paragraph said
       that polls carry the next report.
     - low
     - Wording, made: an allocation with neither a fixed rate nor a poll
       interval is then granted nothing until a hint or an SLA commit gives
       it a grant, so an allocation with assured words and no fixed words
       needs a poll interval. The lost-report grant of G1 then serves the
       case as filed, because maps 10 and 11 held grants: passes 11 and 12
       grant 95 each and keep the reports coming. A queue that empties
       without a lost report still needs a poll (R1).
     - none. The SLA populations draw poll intervals of 1 to 4 for
       assured-only allocations
   * - G5
     - The test plan's ``sla_coop`` row keeps every report good because "two
       lost reports age its demand out" for an allocation that pass 1
       defers every other frame. With the age rule the guaranteed demand
       stays at the estimate, so the reason no longer holds.
     - low
     - Not made, outside this review's files: the row should say that the
       age removes only the excess, or ``sla_coop`` can lose reports as
       ``sla_mixed`` does.
     - ``sla_coop``

Review of the lost-report rule
------------------------------

One reviewer who had no part in the lost-report rule or the report age rule
read the requirements, the plan's DBA and grant accounting sections, rows T2,
A1 to A5 and G1 to G5, and the specification's DBA sections, hint use in
pass 1, the table windows and the ``BURST`` register with both rules in place.
The reviewer worked allocations frame by frame through the rules at leads 0,
1 and 2 and checked the sequences with a script of the rules kept outside the
project. Unless a row says otherwise, an allocation has fixed 0, assured 95,
no excess weight and poll interval 4, and its words arrive at each frame
start. The figures are the SLA window's judgement (grants plus carried
credit) of the worst 64-frame window that holds the event. In 3,000 random
sequences of skipped passes, a disabled port, leads raised and lowered,
pass-1 deferrals, suppressed and inactive passes, withheld maps and lost
reports, ``owed`` and ``gr3`` matched the grants of the maps built in every
pass, and no estimate exceeded the queue at its burst, so no word was granted
twice (a changed ``o``, ``gr3`` write or ``keep_i`` was caught each time).
``stale`` clears ``gr3`` with the record, and an allocation whose port
skipped the last ``LEAD + 2`` passes owes no report, which is right because
no pass built map ``F - 1``. The filed case at lead 2 grants 95 in
every map from 11 to 18, 380 in maps 15 to 18. An allocation offered 5.5
times its rate keeps thousands of words in its estimate and is granted 95 in
every pass through runs of 5 to 10 lost reports at every lead. An allocation
whose grants come every frame keeps 100% through runs of one to four lost
reports at every lead, with fixed 0 and assured 95 and with fixed 100 and
assured 200. In the shape of ``grant_once`` (fixed 0, assured 160 to 256,
poll interval 1, volumes of 64 to 1,168 words in each of ``LEAD + 3``
frames, one to three reports lost to a bad CRC or a missing burst) every
volume word is sent once, and every idle word lies in a poll or in a
lost-report grant of at most the assured words, up to 768 in one case. An
idle allocation polled every frame, granted 16 words a frame without losses,
is granted 23.9 a frame with assured 95 and 115 with assured 1,000 when 10%
of its poll reports are lost (6 and 28 when polled every 4 frames, against
4), at every lead. A silent ONU whose last good report left 4,000 words is
granted as under the age rule at ``AGE_LIMIT`` 4 and 0, because its estimate
outlasts the age. The lost-report grant is a guaranteed grant from the
allocation's own credit, at most ``fc + s.assured``, reserved in pass 1
under the budget, slot and burst checks, so it breaks no limit and takes no
other allocation's guaranteed words beyond what any catch-up from credit
takes. A cooperative allocation keeps ``hw`` in its demand, and its credit
after accrual is at least one frame, so a lost-report grant leaves the next
frame's hinted words within fixed plus assured granted in their own frame.
The 219 data bits add up field by field, with 9 check bits they take 228 of
the 234 bits of six 39-bit columns, and word 1 of the second host window
holds bits 218 to 192. The requirement's target holds at every lead for an
allocation that keeps words in its estimate, and at lead 2 for runs of up to
``AGE_LIMIT`` lost reports except in rare chains of lost reports four
frames apart (J1). It does not hold at leads 0 and 1 for an allocation offered
exactly its fixed plus assured whose grants fall every other or every third
frame (J1), past ``AGE_LIMIT`` lost reports in a row (J2), or where pass 1
defers a lost-report grant (J4).

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - J1
     - An allocation offered exactly its fixed plus assured settles, by
       where its first poll falls, into grants of 190 every other frame at
       lead 0 or 285 every third frame at lead 1, because the grant after
       each fresh report spends the estimate and the maps between hold no
       grant and carry no report. Before each grant its credit holds two or
       three frames. A lost report is granted one frame, and the maps after
       that grant are empty again. Lead 1, words from frame 28: the report
       of map 101 fails its CRC, pass 102 grants 95 in map 104, maps 105 and
       106 are empty, and pass 105 finds 475 words with the credit at its
       cap of 285. One lost report gives 96.88%, two 93.75%, three 90.62%
       and four 87.50%, and 92 to 665 words stay queued for good. Lead 0,
       words from frame 30: two lost reports give 98.17%, three 96.61% and
       four 95.05%. With 5% bad CRC and 5% missing bursts from the
       allocation's start and 16 frames of warm-up, the first window fails
       in 500 of 2,000 seeds at lead 0 (lowest 95.31%) and 610 at lead 1
       (lowest 90.62%). The sentence of Queue estimate that an allocation
       offered its fixed plus assured is granted them through lost reports
       does not hold for these patterns.
     - high
     - Made after this review, then replaced after the review of the credit
       cap and the lost-report floor by a floor of ``s.assured`` times the
       passes since the last grant (rows V3 and V6). As first made, a lost
       report was granted
       at least what the map that owed it granted,
       ``need = max(need, s.assured, gowed)`` with ``gowed`` the record's
       grant of map ``F - 1``, with no new
       state (``gr3`` is one bit, so at ``o = 3`` the floor stays
       ``s.assured``). In the script runs of one to four lost reports then
       give 100% at every lead and start phase tried, with fixed 0 and
       assured 95 and with fixed 100 and assured 200, and no
       first window of the 2,000 seeds fails at leads 0 and 1. A queue that
       emptied is then granted up to the owed map's grant per lost report
       (``grant_once``: up to 176 idle words with assured 160, 1,024 in one
       case of three lost reports), and an idle polled allocation as now.
       ``need`` at least ``s.assured * (t.since + 1)`` gives the same
       results but grants an idle allocation polled every 4 frames up to
       three frames of assured words per lost poll report (74.5 words a
       frame at lead 2 with assured 1,000, against 27.2). Under every rule
       tried 2 of the 2,000 seeds still fail at lead 2 (96.88%), where the
       reports of lost-report grants four frames apart are lost in turn and
       each grant of 285 covers four frames of credit.
     - ``lost_reports`` and ``lost_reports_lead1`` with an allocation
       offered exactly fixed plus assured whose grants fall every other
       frame (lead 0) and every third frame (lead 1), losing one to four
       reports; the ``dba`` unit test and the model tests of the floor
   * - J2
     - The lost-report grant ends at the lost report that ages the report,
       and an allocation offered exactly its fixed plus assured then waits
       for its poll with its credit at the cap. At ``AGE_LIMIT`` 4 a run of
       five lost reports gives 89.06% at lead 0 (words from frame 30) and
       81.51% at lead 1 (from frame 28), 95.31% and 94.01% with J1's floor.
       At lead 2 the estimate carries runs of up to six, and seven give
       98.44% and eight 92.45%. At 10% lost reports a run of five starts at
       a given report with a probability of about 0.00001, or 0.0005 in a
       64-frame window. ``AGE_LIMIT`` 0 gives no lost-report grant, so one
       lost report gives 95.31% at lead 0 and 94.01% at lead 1. The
       specification did not say how far the grant reaches.
     - low
     - Wording, made: the grant covers at most ``AGE_LIMIT`` lost reports
       in a row, an allocation whose estimate has run out then waits for
       its poll and loses the assured credit beyond its cap, and
       ``AGE_LIMIT`` 0 gives no lost-report grant. A rule that covers
       longer runs must still end the grant for a silent ONU (J3).
     - ``lost_reports`` with a run of five at ``AGE_LIMIT`` 4 and one lost
       report at ``AGE_LIMIT`` 0, whose shortfall the test plan states
   * - J3
     - With ``AGE_LIMIT`` 15 no report is aged, because ``age`` saturates at
       15, and every lost-report grant owes the next report, so an ONU that has
       gone silent (every burst missing) keeps the grant. With its last good
       report at 4,000 words it is granted 95 words in every frame for as long
       as it is silent (28,500 words in 300 passes, against 4,739 at
       ``AGE_LIMIT`` 4), a missing burst is recorded in every frame, and the
       allocation is never polled. The specification said that a silent ONU is
       granted its fixed credit and its polls.
     - low
     - Wording, made: with ``AGE_LIMIT`` 15 the lost-report grant never
       ends, and a silent ONU is granted its fixed plus assured words in
       every frame. A rule that ends the grant at ``age`` 15 whatever
       ``AGE_LIMIT`` is would be the alternative, for the integrator.
     - ``dba`` unit test: a silent ONU at ``AGE_LIMIT`` 15 and 4
   * - J4
     - A lost-report grant that pass 1 defers is not carried to the next
       pass, because the deferred map holds no grant and the next report is
       therefore not owed. Lead 0, words from frame 30: the report of map
       100 fails its CRC, pass 101 defers the allocation, nothing follows
       until the poll in map 104, and pass 105 finds 554 words with the
       credit at its cap. The window gets 95.31%, against 99.74% for the
       same deferral without the lost report. Lead 1, words from frame 28:
       94.01% against 98.44%. The 98.44% of the deferral alone comes from
       the credit that grants every third frame hold, which leaves a
       deferral no room under the cap, although the plan says a deferral
       never loses guaranteed words.
     - medium
     - Not made, listed in the known issues (with the figures of row V4 at
       lead 2). The fix would be a rule
       change: pass 2 sets a state bit
       (bit 219) when a pass with a lost-report grant leaves the allocation
       short, and the next pass takes the lost-report ``need`` again
       without raising ``age``. The entry then holds 220 data bits, 229 with
       check bits, still inside six 39-bit columns. In the script this
       gives the figures of the deferral alone (99.74% at lead 0 and 98.44%
       at lead 1), and the cost of the deferral alone stays open.
     - ``dba`` unit test: the pass after a lost report that a full port
       defers; ``lost_reports`` with a deferral in its port
   * - J5
     - An uncorrectable state entry is written with ``g0`` to ``g2`` at
       65,535 so that fresh reports subtract unknown grants (A4), and
       ``owed`` reads them as grants. Idle allocation, assured 1,000, poll
       interval 0, no report lost: after pass ``P`` finds the entry bad,
       passes ``P + 1`` and ``P + 2`` at lead 0, ``P + 1`` to ``P + 3`` at
       lead 1 and ``P + 2`` to ``P + 4`` at lead 2 count lost reports and
       grant 1,000 words each to an empty queue, 2,000 or 3,000 idle words.
       One of these maps is the one that the suppressed pass built, which
       is known to hold no grant. With poll interval 4 one to three such
       grants follow.
     - low
     - Made after this review: ``owed`` and the ``gr3``
       write count a record grant of 65,535 as no grant (``held_i``). A grant is at most
       38,880 words, so only the written marks are affected, and the
       estimate still subtracts them.
     - ``dba`` unit test of a stored double-bit error in the state entry
       of an idle allocation at each lead; ``grant_once`` with kind 4
       admitting no idle words but its polls and lost-report grants
   * - J6
     - An allocation offered exactly fixed plus assured whose credit
       reached its cap before its first grant parks credit that it never
       spends, because its estimate never exceeds its rate (fixed 100,
       assured 200, 300 words from frame 30: 400 assured words at every
       lead). A run of five
       lost reports grants 100 in the aged pass and 500 in the next, and a
       single pass-1 deferral grants 0 and then 600. Every 64-frame window
       holds 19,200 granted words and the queue does not grow, but the
       carried credit falls from 400 to 200, so the SLA window judges
       98.96%.
     - low
     - Not made, outside this review's files: the SLA accounting counts
       parked credit as owed. Printing, beside the judgement, the growth of
       the queue over the window from the ONU population's counts would
       tell such a case from a real shortfall in the tests of these rows.
     - the SLA window of ``lost_reports`` with fixed 100 and assured 200
   * - J7
     - Found after this review by the model's verifier in scratch runs of
       the model. Lead 2, offered exactly 95 words a frame from frame 5,
       resumed by the poll of map 6: map 10 holds 174, and maps 11 to 13
       are empty because passes 8 to 10 owe no report, so its grants come
       every fourth frame until a backlog builds, and the credit cap of
       three frames loses 95 words even without a lost report (98.44% over
       maps 11 to 74). If the report of map 10 is lost, ``o`` is 3, the
       record holds only ``gr3``, and the lost-report grant is 95: 93.75%.
       With the whole grant of map ``stamp - 3`` kept in the record (16
       more state bits), map 14 is granted 174 and the window still gets
       95.05%, because maps 11 to 13 stay empty with the credit at its cap.
     - medium
     - Made after the review of the credit cap and the lost-report floor:
       the caps hold four frames. The loss comes from the gap of
       ``LEAD + 2`` frames between a grant and the first grant that its
       report can shape, which at lead 2 was longer than the three-frame
       cap, and widening ``gr3`` alone did not remove it.
     - ``lost_reports_lead2`` (its exact-rate targets resume from a poll);
       the model tests of the lost-report grant at lead 2

Review of the credit cap and the lost-report floor
--------------------------------------------------

One reviewer who had no part in the change read the requirements, the plan's
DBA sections with its sentence on the credit cap, the specification's DBA
sections (pass 1, Queue estimate with the lost-report rule, the record and the
case table) and hint use in pass 1 with the change in place, rows G1 to G5 and
J1 to J7, and the test plan's entries and the test code that hold the old rule.
The RTL was not read. The reviewer worked single allocations frame by frame
through the rules at leads 0, 1 and 2, and ran the cases through the reference
model of the branch and through a copy of it, kept outside the project, in
which the cap and the floor can be set to the old or the new rule. The copy
gives the results of the model's unit tests under both rules and the figures of
rows J1, J2 and J4 under the rules those rows name. Unless a row says
otherwise, an allocation has fixed 0, assured 95, poll interval 4, no excess
weight and ``AGE_LIMIT`` 4, its words arrive at each frame start, a bad CRC (C)
sends the burst's data and loses its report, and a missing burst (M) sends
neither. "Judged" is the SLA window's figure (grants plus carried credit) and
"plain" the grants alone, both over 64 passes against 64 times fixed plus
assured. The model's unit tests and its closed loop at 10% bad reports were
built and run from the branch, and the loop passes. The RTL, the RTL unit
tests, the harness tests and ``make test`` were not run. The shapes of
``sla_coop`` and ``lost_reports`` were rebuilt in the script, not taken from
the harness.

Nothing was found wrong in the following. An 18-bit credit field holds the new
cap, since 4 x 65,535 is 262,140. In 300 random sequences of 400 passes (32
allocations of random SLA and load, lead changes, disabled passes, capacity
cuts that defer or shorten, ``AGE_LIMIT`` 0, 4 and 15, 5% bad CRCs and 5%
missing bursts) no estimate exceeded the queue at its burst in 3,658,528
passes, 323,979 of them with a lost report, so no word was granted twice. A
copy that leaves the newest record entry out of a fresh report's sum was caught
in 112,280 passes. In every lost pass ``t.since + 1`` was at most ``LEAD + 2``.
The filed case of J7 now grants 380 in every fourth map from map 14, 100.00%
plain over maps 11 to 74 (98.44% before), and the same with the report of map
10 lost (93.75% before), of maps 10 and 14 (89.06%) or of maps 10, 14 (M) and
18 (84.38%). In the shape of the ``sla_mixed_lead2`` allocation (assured 16,
poll interval 4, 24 words a frame, lead 2) with every report lost until pass 19
finds the first good one, the window from pass 17 gets 95.31% under the old
rule and 100.00% under the new. J1's runs of one to four lost reports and the
mixed runs MCCM, CMM, MC and M to MMMM are judged 100% at every lead under both
rules, with fixed 0 and assured 95 and with fixed 100 and assured 200. An idle
allocation polled every frame is granted as before (23.9 words a frame with
assured 95, 113.8 to 115.7 with assured 1,000, at 10% lost poll reports), and a
silent ONU is granted within 95 words of before at ``AGE_LIMIT`` 0 and 4 and as
before at 15 (28,500 words in 300 passes). Cooperative allocations hinted up to
their fixed plus assured, with 10% of hints and reports lost, had a guaranteed
grant of at least the hint in every hinted frame under both rules. In the shape
of ``sla_coop`` (1,024 allocations on 256 ONUs, fixed plus assured at 70% to
100% of the budget after overhead, every one loaded, one in eight hinted, 0%
and 10% lost reports) pass 1 deferred exactly 512 allocations in every pass
under both rules, no allocation was short in more than 2 passes in a row (1
with the old cap), and none was below 100.00%. On 64 allocations limited by
capacity (fixed plus assured at 80% to 95% of the budget, offered 1.5 times), a
cut to 10,000 words for one to three frames left allocations short for up to 7
frames longer with the new cap, and the new cap clipped less credit (at 95% and
two frames, 22 frames against 17, no credit clipped against 13,800 words, no
allocation below 99% against 26 of 64), so the larger catch-up ends and does
not cascade. In random runs of allocations offered exactly their rate (1,000
seeds of 32 allocations, 5% bad CRCs and 5% missing bursts from the start, the
worst of 159 windows after 16 frames of warm-up), assured 95 is judged below
99% in 12, 47 and 83 of 32,000 at leads 0, 1 and 2 (6, 92 and 343 before), and
below 99% in plain grants in 9, 6 and 12 (4, 4 and 223). Fixed 100 plus assured
200 is judged below 99% in 5, 5 and 6 (0, 2 and 6), at 98.96% at worst, and
never in plain grants. At ``AGE_LIMIT`` 15 the new rule fails less at every
lead.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - The change updates the specification, the RTL and two lines of the
       model, but not the unit tests that hold the old rule. Built from the
       branch, the model's unit tests fail 99 of 5,908 checks, all of which
       pass at the commit before the change, in nine cases whose expected
       values were worked under the three-frame cap and the owed map's grant.
       The volume case, for example, now grants 400, 100 and 100 in maps
       ``4 + LEAD`` to ``6 + LEAD`` instead of 300 and three times 100, and a
       lost report that then finds the estimate spent adds 100 idle words. The
       cap alone causes 87 of the failures and the floor alone 10. The
       reference of the ``dba`` unit test still forms ``fc`` and ``ac`` with
       three times the rate and ``need`` with ``max(assured, gowed)``, so its
       expected grants differ from the RTL's wherever a credit reaches its cap
       (a case that the test counts) or a lost report is granted.
     - high
     - Made: the model's unit tests were worked again from the
       specification, with cases of the floor at one to four and more passes
       since the last grant at each lead and of both caps, and the ``dba``
       unit test's reference takes the new cap and floor.
     - ``make test`` (the model's unit tests, the ``dba`` unit test). The
       model's unit tests were run here on the branch and on the commit before.
       The ``dba`` unit test was read, not run
   * - V2
     - Two top-level tests hold the three-frame cap in their own code.
       ``lost_reports`` fails unless each event target is granted fixed plus
       three times assured in the pass that resumes it, and the model now
       grants fixed plus four times assured there at every lead (380, 1,600,
       640, 620 and 400 words for the targets of assured 95, 400 and 160, fixed
       60 plus assured 140 and fixed 200 plus assured 50), so ``lost_reports``,
       ``lost_reports_lead1`` and ``lost_reports_lead2`` fail at ``min`` in CI.
       ``sla_coop_frame`` sizes its ports so that fixed plus three times
       assured fills 80% of the budget, which is its reason that pass 1 defers
       nothing. With four frames the same sizing fills about 102% of the budget
       at the ``min``, ``mid`` and ``max`` sets by the test's own formula, so
       the test no longer establishes its premise. ``sla_mixed_lead2@max.1`` is
       still in ``KNOWN_FAILING`` and in the README's known issues with the
       three-frame cause, although it is reported to pass with the change.
     - high
     - Made: ``lost_reports`` takes the event targets' credit at four
       frames, ``sla_coop_frame`` sizes its ports with four times the assured
       rate, and ``sla_mixed_lead2@max.1`` left ``KNOWN_FAILING`` and the
       known issues.
     - ``lost_reports`` at each lead and ``sla_coop_frame`` at ``min``, ``mid``
       and ``max``, not run here (the resume grants are the model's);
       ``sla_mixed_lead2@max.1``
   * - V3
     - An idle allocation whose poll report is lost is now granted the assured
       words of every map since its last grant, ``LEAD + 2`` frames of them
       when its poll interval is ``LEAD + 2`` or more. With 10% of its poll
       reports lost, over 2,900 frames, an idle allocation at poll interval 4
       is granted 57.5, 78.3 and 102.8 words a frame at leads 0, 1 and 2 with
       assured 1,000 (30.6, 28.6 and 28.4 before, 4 without losses), in single
       grants of up to 2,000, 3,000 and 4,000 idle words, and 8.8, 11.0 and
       13.4 with assured 95 (6.3, 6.1 and 6.0 before). Cooperative allocations
       whose data is all hinted (fixed 0 or 100, assured 400) fill 19.2% to
       20.0% of their grants with idle words against 17.3% to 18.4% before, in
       single grants of up to 1,600 idle words at lead 2 against 500. Row J1
       set this floor aside for this cost, at 74.5 words a frame when the cap
       held three frames. The words are guaranteed words reserved in pass 1, so
       they come out of the port's excess, and where guaranteed words fill the
       budget they can defer other allocations in that frame. The sentence that
       a queue that emptied is granted at most the assured credit per lost
       report now means up to four frames of it.
     - medium
     - Kept, and its cost stated in Queue estimate (at most ``floor`` idle
       words per lost report). The alternative is to take the frames only when the newest good report
       showed words, and one frame otherwise. In the script it keeps idle
       allocations at the old figures and the random exact-rate runs close to
       the new rule (lead 2: 76 of 32,000 judged below 99%, against 83), but it
       brings back the ``sla_mixed_lead2`` shape (95.31%), whose allocation has
       no good report yet, unless a state bit marks an allocation that has not
       reported since its entry was written as zero.
     - a ``dba`` unit case and a model case of an idle allocation at poll
       interval 4 with its poll report lost at each lead, granted as the rule
       chosen gives
   * - V4
     - With four frames of credit, an allocation offered exactly its fixed plus
       assured keeps no backlog at lead 2. It is granted four frames of assured
       words in every fourth map, with its credit at the cap at each grant. The
       floor covers a lost report in this pattern, but any other event that
       delays or shrinks one of these grants costs whole frames, because the
       next grant that its report can shape is four maps later. In steady
       service (words from frame 28, events from map 101) runs of 5, 6, 7 and 8
       lost reports give 94.01%, 88.03%, 82.04% and 76.05% (100%, 100%, 98.44%
       and 92.45% before), one lost report at ``AGE_LIMIT`` 0 gives 94.01%
       (100% before), and J4's lost report whose grant pass 1 defers gives
       92.45% judged and 94.01% plain (100% before). The old rule served these
       cases because its cap lost one frame early (J7) and left a backlog that
       kept the grants coming every frame. In J7's shape (words from frame 5)
       one deferral of a grant pass gives 98.44% plain (96.88% before), and
       three lost reports at the first grants, whose lost-report grants empty
       the queue, leave the next map with the poll alone (93.75% with words
       from frame 7, 89.06% at worst before). At ``AGE_LIMIT`` 0, 500 seeds of
       the random runs leave 8,330 of 16,000 allocations below 99% at lead 2
       (934 before), and 10,333 and 10,159 at leads 0 and 1 (7,387 and 6,751).
       Caps of five and six frames were tried and do not remove these losses
       (95.31% plain for the deferral at both), because the words wait for the
       report cycle, not for credit. The paragraph on the cap says that it
       keeps all four frames at lead 2, but not that no room is then left for a
       deferral, which the plan's cap sentence covers only without the lead.
     - medium
     - Not made: the cases are listed in the known issues with these
       figures, and Queue estimate states them. The recommendation was to
       carry a lost-report grant that pass 1 defers or shortens into the next
       pass without raising ``age``, as J4 proposed (one state bit). In the
       script J4's case then gives 99.74%, 98.44% and 98.44% judged and at
       least 100% plain at leads 0, 1 and 2. List the rest in the known issues
       with these figures, and say in Queue estimate that at lead 2 an
       allocation offered exactly its rate without backlog loses a frame at a
       deferral of a grant pass, at a run of more than ``AGE_LIMIT`` lost
       reports and, with ``AGE_LIMIT`` 0, at every lost report.
     - ``lost_reports_lead2`` with exact targets that meet a deferral of a
       grant pass and a run of ``AGE_LIMIT + 1``; the ``dba`` unit test of J4's
       case at each lead
   * - V5
     - The SLA window counts the credit that an allocation carries into the
       window as owed, and with four frames an allocation offered exactly its
       rate can carry more that it never spends. J7's shape carries 206 words
       of credit, accrued before its words began, into the window from pass 8
       and is judged 96.61% with 100.00% of its words granted. In a rebuilt
       shape of ``lost_reports``' exact targets (words from the event poll's
       burst, the runs MCCM, C, CMM and MC 13 frames apart, each followed by a
       good report) assured 95 at poll interval 4 is judged 98.17% at leads 0
       and 1 and 96.61% at lead 2, and fixed 100 plus assured 200 98.96% at
       lead 0, with 101.6% to 104.4% plain and 206 to 800 words carried in.
       J6's five lost reports with fixed 100 and assured 200 are now judged
       98.96% at every lead (100% at leads 0 and 1 before) with 100% plain. Of
       the random runs below 99% at lead 2, 83 are judged so and 12 in plain
       grants, and at lead 1 47 and 6, so the judgement cannot tell V4's losses
       from credit that no queued word was ever owed.
     - medium
     - Not made, listed in the known issues. The exact targets of
       ``lost_reports`` are held by ``lost_reports_exact``, whose runs are in
       ``KNOWN_FAILING`` for this judgement. The window should count at its
       first pass only the credit that the allocation could still spend (at
       most the words queued then and arriving in the window, less those
       granted in it), or judge an allocation offered exactly its rate on its
       plain grants and the growth of its queue, which J6 proposed printing.
     - the SLA window of ``lost_reports`` at each lead and of ``sla_mixed``
   * - V6
     - Four phrases of the new text in Queue estimate are not true in the
       specification's terms. The floor counts passes (``since`` is passes
       since the last grant), while the text says frames, and a skipped or
       disabled pass counts a frame that the floor does not. Whenever a report
       is owed, ``t.since + 1`` is at most ``LEAD + 2``, so the floor is at
       most two, three and four frames at leads 0, 1 and 2, and "up to four"
       reads as if more were possible at leads 0 and 1. An allocation offered
       its fixed plus assured is said to be granted them "however many frames
       apart its grants come", which V4's cases contradict. A queue that
       emptied is granted "at most the assured credit per lost report", which
       now means up to four frames of assured words (V3). The paragraph on the
       cap also restates the code block's rule before it gives the reason.
     - low
     - Made as recommended.
     - none (wording)
   * - V7
     - Text outside the change still describes the old floor. The design
       document's Hint read section has stage A register ``gowed``, stage A2
       take the larger of ``s.assured`` and ``gowed``, and stage D equal
       ``min(ac, max(need, s.assured, gowed))``. The model's comment above the
       floor still names one frame of assured credit and the owed map's grant,
       and the model still records ``owed_grant`` in its grant records, which
       no rule uses and which its unit tests still check as the owed map's
       grant.
     - low
     - Made: the design document describes the floor's stages as pass 1
       forms them, and the model records the floor that applied in place of
       ``owed_grant``.
     - none (wording); the model's unit tests of V1

Review of the lost-report grant through ageing and deferral
-----------------------------------------------------------

One reviewer who had no part in the change read the requirements, the plan's
DBA sections, the specification's DBA sections with the change in place
(per-allocation inputs, Queue estimate, the record, the case table, pass 1,
pass 2 and the ``BURST`` register) and rows G1 to G5, J1 to J7 and V1 to V7.
The RTL was not read. The reviewer worked single allocations frame by frame
through the rules at leads 0, 1 and 2 and ran them through a script of the
rules kept outside the project, in which the old rule (``lost and known and
not aged``) and the new one (``lgrant``) can be chosen. The reference model
was not run, because its branch held the new rule in the specification only,
and no project test was run. Unless a row says otherwise, an allocation has
fixed 0, assured 95, poll interval 4, no excess weight and ``AGE_LIMIT`` 4,
its words arrive at each frame start from frame 28, a bad CRC (C) sends the
burst's data and loses its report, and a missing burst (M) sends neither.
"Judged" is the SLA window's figure (grants plus the credit carried out of
the window less that carried in) and "plain" the grants alone, both over 64
passes against 64 times fixed plus assured, worst window holding the event.
The script's figures for the old rule are close to those of rows J2 and V4 at
lead 2 (94.01% for five lost reports, 92.45% for a deferred lost-report
grant), but its random runs fail less often than those of row V5, so its
counts are compared rule against rule and not with the earlier rows.

Nothing was found wrong in the following. The change leaves the estimate
alone, and every lost-report grant is added to ``gsince``, so no estimate
can exceed the queue at its burst. In 3,000 random sequences of 400 passes
(random SLA, load and poll interval, 30% cooperative with honest hints and
10% of hints missing, ``LEAD`` changed at random, ``AGE_LIMIT`` 0, 4 and 15,
5% bad CRCs, 5% missing bursts, pass-1 deferrals, withheld maps, skipped
passes including runs of 260, suppressed passes and uncorrectable state
entries) no estimate exceeded the queue at its burst under either rule, with
77,857 lost-report grants under the new rule, 421 of them in passes that owed
no report. A copy that leaves the newest record entry out of ``keep_i`` was
caught in 14,910 passes of 500 sequences. Runs of one to eight lost reports
in steady service are judged 100.00% at every lead (94.01% to 76.05% for five
to eight under the old rule), and one lost report at ``AGE_LIMIT`` 0 is
judged 100.00% at every lead (94.01% before). A lost-report grant whose map
is withheld is taken up by the next pass (judged 98.44% at every lead, 94.01%
and 92.45% before). The 65,535 marks of an uncorrectable state entry are
neither ``held`` nor in flight, and the zeroed entry has ``age`` 0, so it
gives no lost-report grant. ``stale`` clears ``keep_i`` and ``owed`` with the
record, so an allocation with ``age`` above 0 after a long pause is granted
``floor`` once and then waits for that grant's report. A ``LEAD`` raised at
tick ``F`` keeps map ``F`` in ``keep_i``, so its grant holds back the
lost-report grant until its report is read. An idle allocation polled with
10% of its poll reports lost is granted as under the old rule at
``AGE_LIMIT`` 4 (23.9 words a frame with assured 95 and 114.8 with assured
1,000 when polled every frame). The case table's rows follow from the code
block, and the ``BURST`` register's ``AGE_LIMIT`` field (reset 4) is still
right. In random runs of allocations offered exactly their rate (32,000 seeds,
5% bad CRCs and 5% missing bursts from the start, the worst of 159 windows
after 16 frames), assured 95 is judged below 99% in 0 of 32,000 at every lead
under the new rule (1, 0 and 0 under the old, at 97.14% at worst), and at
``AGE_LIMIT`` 0 in 0 (616, 43 and 29 under the old rule, at 77.35% at worst).
At ``AGE_LIMIT`` 15 neither rule fails.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 26 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - A lost report read by a pass in which the allocation is suppressed,
       or by a pass that is skipped (an overrun tick, a disabled port, a
       ``LEAD`` lowered), never raises ``age``, because only an active
       allocation applies the age rule and the next pass finds map ``F - 1``
       without a grant. No lost-report grant follows. A double-bit error in
       the report slot is the plainest case, since it loses the report and
       suppresses the pass that reads it. Report of the grant of map 102
       lost, pass reading it suppressed: judged 92.45% at every lead (plain
       90.89%, 89.33% and 87.76% at leads 0, 1 and 2), the same as under the
       old rule. The new text says that the second case takes up a
       lost-report grant that a skipped pass or a suppressed allocation left
       out, which holds only when ``age`` was already above 0 (then 98.44%).
     - medium
     - Made for a suppressed allocation: a suppressed allocation whose state
       entry is correctable and whose report was owed has ``age`` raised by 1,
       since it takes no report, so the next pass without a grant in flight
       takes the floor (Per-allocation inputs). ``since`` stays as read, so
       at lead 0 that floor holds one frame fewer than the passes since the
       last grant, and the frame left out is granted through the next fresh
       report. Not made for a skipped pass: Queue estimate states that a
       report that no pass reads is not counted as lost, and the known
       issues list it.
     - ``dba`` unit test and a model case at each lead: stored double-bit
       error in the report slot of an allocation offered exactly its rate,
       and an overrun tick on the pass that reads a lost report
   * - F2
     - A deferred lost-report grant is taken up in the next pass, but the
       assured credit stays at its cap while the words wait, so each
       deferred pass still costs a frame. Deferred once, twice and three
       times, the grant is judged 98.44%, 96.88% and 95.31% at every lead
       (94.01% at leads 0 and 1 and 92.45% at lead 2 before), which is the
       cost of a deferral without a lost report (98.44% at every lead under
       both rules). The motivating case is therefore not brought within 1%.
       With a discovery window that defers the whole pass in 2% of passes
       added to the random runs, assured 95 is judged below 99% in 2, 3 and
       11 of 32,000 at leads 0, 1 and 2 (6, 3 and 17 under the old rule), and
       fixed 100 plus assured 200 in 118, 36 and 5 (148, 38 and 5), at 97.40%
       at worst. The plain figure fails in about 30,200 of 32,000 under both
       rules there, because the worst window ends just before a grant that a
       window delayed.
     - medium
     - Listed in the known issues with these figures and with those of
       ``lost_window``, whose targets are judged on the growth of their
       waiting words: a window alone and a lost report under a window leave
       0.50 frames more waiting at lead 2 and none at leads 0 and 1. The
       cause is the credit cap, which this change does not touch.
     - ``lost_reports`` at each lead with a lost-report grant deferred one
       to three times; the SLA window of ``sla_coop``
   * - F3
     - A silent ONU is now granted its fixed plus assured words for as long
       as it is silent at every ``AGE_LIMIT``, each burst missing and
       recorded, where the old rule polled it after ``AGE_LIMIT`` lost
       reports. Silent from map 101, over 300 passes, assured 95 is granted
       28,500 words (1,200 in polls before at ``AGE_LIMIT`` 0 and 4), and
       fixed 100 plus assured 200 90,000 (30,000 of fixed words before). The
       words are reserved in pass 1 and come out of the port's excess, and
       no register bounds them. Rows J2 and J3 noted that a rule covering
       longer runs must still end the grant for a silent ONU. The
       specification states the behaviour.
     - medium
     - Recommended: end the lost-report grant at a fixed run of lost
       reports that random losses do not reach (``lgrant`` also requiring
       ``age < 15``, so 14 lost reports in a row are covered, about
       10\ :sup:`-14` per report at 10% losses), after which the
       allocation is polled as before. Otherwise state in the known issues
       that a silent ONU keeps its guaranteed words until software clears
       ``active``. Kept: the requirements ask that every guaranteed
       allocation be served whatever the ONUs send, so the grant is not ended
       by a count of lost reports. Queue estimate states the silent ONU's
       grants and the known issues list their cost.
     - ``dba`` unit test: a silent ONU at ``AGE_LIMIT`` 0, 4 and 15 at each
       lead, with and without a fixed rate
   * - F4
     - The new text says that a silent ONU without a fixed rate is granted
       ``LEAD + 2`` frames of assured words in every ``LEAD + 2``-th map.
       That holds only when its grants came every ``LEAD + 2``-th map when it
       fell silent and its poll interval is at least ``LEAD + 2``. An
       allocation that had a backlog, or one polled every frame, keeps
       grants of ``s.assured`` in every map (poll interval 2 at lead 1 gives
       a mix of one and two frames). The total is the assured words of every
       frame in each case. The new sentence on the deferral at lead 2 says
       that the allocation can keep up to half a frame more queued. In the
       script the queue after each burst is a full frame higher from then on
       (475 words against 380), and its average is lower (475 against 522.5),
       because the grants come every frame. At leads 0 and 1 the pattern
       returns to that before the deferral.
     - low
     - Recommended: say that a silent ONU is granted the assured words of
       every frame, spaced as its grants were when it fell silent, and that
       after a deferral at lead 2 its grants come every frame with a frame
       more queued after each burst. Made: the silent ONU's sentence no longer
       gives the spacing, and the sentence on lead 2 says only that each
       deferred pass clips a frame of assured credit.
     - none (wording)
   * - F5
     - ``AGE_LIMIT`` 0 no longer switches the lost-report grant off, so an
       idle allocation at ``AGE_LIMIT`` 0 now takes row V3's idle words.
       Assured 1,000, poll interval 4, 10% of poll reports lost: 55.5, 79.6
       and 101.5 words a frame at leads 0, 1 and 2, against 4.0 under the old
       rule. A system that set ``AGE_LIMIT`` 0 to keep the excess for other
       allocations loses that control. The specification states that the
       grant does not depend on ``AGE_LIMIT``, so this is a cost, not an
       error.
     - low
     - Recommended: give the figures in the known issue of row V3 for every
       ``AGE_LIMIT``. Made.
     - a ``dba`` unit case of an idle allocation at ``AGE_LIMIT`` 0 with its
       poll report lost
   * - F6
     - Text outside the specification still gives the old rule. The
       model's comment and ``eld_model.h`` describe a lost report that is
       not aged, the ``dba`` unit test's comments do the same, the README's
       known issue "Lost reports at lead 2 without backlog" gives the old
       figures for runs past ``AGE_LIMIT``, ``AGE_LIMIT`` 0 and a deferred
       grant, and the test plan's ``grant_once`` row places a lost-report
       grant only in the map that the pass reading the lost report builds.
       Only comments and names were searched, and the model's code on the
       integration branch still holds the old rule.
     - low
     - Recommended: change the model and the unit test's reference with the
       rule, and bring the README's known issue and the ``grant_once`` row
       in line (that test defers nothing, so its ledger still holds). Made:
       the model and the ``dba`` unit test's reference follow the rule, the
       README's known issue is replaced, and ``grant_once`` derives
       ``lgrant`` and ``floor`` from its maps and losses.
     - the model's unit tests and the ``dba`` unit test with cases of both
       ``lgrant`` branches
