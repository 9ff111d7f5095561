Erlian-DBA top-level verification
=================================

The top-level testbench is a C++ harness around the Verilated ``eld_top``. It
drives both clocks at their true ratio, plays an ONU population on the PHY
inputs, and checks every map, every payload beat, the error records and the
tables against a transaction-level reference model. The model and the tests are
written from the interface specification (``doc/interface.rst``) and the top's
ports only. Where the two disagree, the specification decides.

Testbench structure
-------------------

.. list-table::
   :header-rows: 1

   * - Part
     - Files
     - Job
   * - Reference model
     - ``dv/model/eld_model.*``, ``eld_supervisor.cpp``, ``eld_records.*``,
       ``eld_tables.h``, ``eld_crc16.*``
     - register file, SECDED tables as good, correctable or uncorrectable
       reads, frame numbering, DBA passes, map layout with windows and their
       remainders, supervision, window responses, the discovery FIFO, ranging
       outcomes, report ingest, payload packets, error records and interrupts;
       in ``eld_hints.cpp`` the hint port, ``hint_frame`` and the hint table
   * - ONU population
     - ``dv/harness/onu_population.*``
     - per-port ONUs and allocations from a seed, queues with offered load,
       bursts at the mapped positions, reports with the real occupancy, logged
       burst faults, discovery and ranging responses at each ONU's round trip
       (into the next frame where they reach it), and ranging answers that are
       missing, from another ONU, with a bad CRC or cut short, and the words
       that arrive in each allocation's queue in each frame of an SLA window
   * - Harness
     - ``dv/harness/eld_harness.*``
     - clocks, resets, AXI4-Lite master, map and payload receivers with random
       ``tready``, a hint source on ``s_axis_hint`` with random ``tvalid``
       gaps, stream rule checks, cycle watchdog, and a failure for every
       bound assertion that fires after the power-on reset has reached the
       flops
   * - Port setup
     - ``dv/harness/eld_setup.*``
     - one description of a port's ONUs, allocations (a shared SLA class or
       one given per allocation, offered rates, owners) and port registers,
       written by one function that every test calls
   * - SLA window
     - ``dv/harness/eld_sla_window.*``
     - the 64 passes of an SLA test, the credit at their edges and the
       judgement of every allocation, and the growth of the words waiting
       for a grant of an allocation offered exactly its fixed plus assured
       (see SLA accounting)
   * - Invariants
     - ``dv/harness/eld_invariants.*``
     - the layout, class and guaranteed-grant invariants on every run (see
       Invariants)
   * - Grant ledger
     - ``dv/harness/eld_ledger.h``
     - each grant of the allocations that a test watches, as the ONU fills
       it: the queue at the burst, the words sent as data, polls, missing
       bursts and grants with idle words beyond a poll
   * - Tests
     - ``dv/harness/eld_tests.cpp``, ``eld_tests_review.cpp``,
       ``eld_tests_reports.cpp``, ``eld_tests_ranging.cpp``,
       ``eld_tests_drift.cpp``, ``eld_tests_sla.cpp``, ``eld_tests_behaviours.cpp``,
       ``eld_tests_hints.cpp``, ``eld_tests_grant.cpp``,
       ``eld_tests_lost.cpp``
     - named scenarios with fixed seeds

The core clock (480 MHz) and the line clock (311.04 MHz) are generated from one
time base with half periods of 81 and 125 units, which is their exact ratio, so
a frame is exactly 60,000 core cycles. The line clock starts at an odd phase so
that the two rising edges never coincide.

At a rising edge the harness evaluates the model, takes the outputs, drives
the next inputs and lowers the clock in one more evaluation. A falling edge is
then evaluated only where an input has moved since, as when a test asserts a
reset. This saves a third of the evaluations and leaves every result as it
was, because the design and its checkers use rising edges only and every
output of ``eld_top`` comes from a register.

A test draws each random value in a statement of its own, because the order in
which function arguments are evaluated is unspecified, so that a run's stimulus
does not depend on the compiler.

How comparisons are made
~~~~~~~~~~~~~~~~~~~~~~~~

The model follows the design at frame granularity. At line word 4,096 of every
global frame, after every port boundary of that frame, the harness hands each
port's recorded PHY samples of the previous frame to the model, which
supervises that frame (classes, reports into the report table, payload packets,
drift samples and records). The model then runs the passes of the current
frame and the harness compares every map that the design sent for frames up to
``frame + LEAD`` descriptor by descriptor.

Some outcomes are left free by the specification, and the comparison accepts
exactly the allowed ones:

* The equalization delay of a burst descriptor may show a drift correction
  measured in the pass frame, and must show every correction measured
  earlier. The accepted value is then used for the timeline that supervision
  checks.
* Payload beats are compared per port in order, so ports may interleave.
* A record's IERR, SERR and ADDR must match the first error of the highest
  severity in the order of recording that the specification gives. Where it
  leaves the order of two such errors free, either may be held. Each modelled
  error carries its unit, the line time at which it is decided (a time span
  for the errors of a pass, which may come at any point of its 48,000 cycles)
  and its place within the unit. Two errors of different units count as
  ordered when they are more than 64 core cycles plus the input latency
  below apart. ADDR is compared for every modelled error, and UET exactly.

The payload buffer of each port is modelled beat by beat. Every packet beat
carries the line time of the word that completes it. The harness hands the
model the line time of every transfer on ``m_axis_up``, and the model counts,
at each beat, the port's beats written and not yet taken, less the beats that
the shared output stage holds (two, or none when another port may hold them).
A beat is refused when 127 or more remain in the buffer. A refused first beat
drops the allocation whole (``ALLOC_DROPPED``), and a later one is replaced by
the closing beat (``BUF_OVERFLOW``). The outcome is certain unless the output
took a beat of the port between the completing word and the end of the input
latency while the buffer stood at its limit. The model then reports the
allocation as undecided and the run fails, so a test must open the output only
where no payload word is on its way. The specification gives no latency from
a PHY word to the core, so the model takes up to 64 line words for it.

A tick that comes within 48,000 core cycles of the previous one may or may not
find the pass running, because the specification bounds a pass from above only.
A test that causes such a tick reads ``DBA_STATS`` before the frame's hook and
tells the model which it was. The model then expects ``PASS_OVERRUN`` with its
frame, the count, and no pass for that frame, or a normal tick. A run in which
no test says so fails as undecided.

A line reset ends the frame in progress at each port, and a frame whose
boundary it takes never begins at that port. The harness hands the model the
cut frame with the first word that the design did not sample (the word on the
PHY inputs when the reset rose), and the model discards the other frame.
Bursts that ended before that word are judged as usual. A burst still open
there, before its end ``E + d``, is closed as truncated, also when a
truncation or a second delimiter had already ended its parsing. Only those
of its allocations whose first report word came before the cut are handed to
ingest, with ``RPT_TRUNC`` when a word did not come. Its later allocations, a
burst whose delimiter search had not ended, and every later burst of the
frame give no record, no report, no count and no payload. A burst that the
next burst's delimiter closed keeps every report, which the same rule gives,
because each of its report words lies before that delimiter. When the reset
comes before the frame's hook, the model runs that frame's pass at the next
tick that is not an overrun, so that the new tick does not replace it.

Pass ``F`` empties the report slots of parity ``(F - 1) mod 2`` but keeps one
that holds a valid report stamped ``(F + 1) mod 256``. The model runs a pass
whole and takes a frame's reports at the next frame's hook, and the rule gives
the same slots whether ingest writes such a report before or after the clear.
Ingest discards every report of the frame that a line reset starts (the first
frame start after the line went down), so a pass that a reset leaves running
reads exactly the reports of the frame before it, as the model does. The model
counts, per port and slot parity, the frame starts since the port's last pass
of that parity, and a pass that finds the count at 254 takes no report as
fresh and empties every slot it reads. A frame whose port is disabled at its
boundary is discarded from the model's timeline unchecked. The model's unit
tests run both orders of the clear, the count against the rule in frame
numbers for 249 to 258 ticks without a pass, the discarded reports of a frame
that a reset starts and the cut rules above.

Host writes that change pass inputs are made only while the scheduler is
stopped, or for tick-sampled registers (``COMMIT``, ``CTRL``, port ``CTRL``,
``WINDOW``) away from frame starts. The host master holds every access between
line word 37,500 and word 900 of the next frame for this reason.

Hints
~~~~~

The hint port is checked cycle by cycle, unlike the rest of the model. Before
every core clock edge the harness hands the model ``tvalid``, ``tready``,
``tdata`` and ``hint_frame`` of the cycle. The model records each handshake and
decides the hint in the next cycle against the ``hint_frame`` of that cycle,
as the specification does. It then requires ``tready`` to follow the decision:
low while the hint waits, high in the cycle in which it leaves, and low in no
cycle without a waiting hint once ``INIT_DONE`` has been read. A hint that
leaves is counted, logged with its cycles and outcome, and an admitted one is
written into the model's hint table. The harness also fails a run in which
``tready`` is high while the core is in reset, a hint is taken in reset, or
``tready`` was high before a read of ``STATUS`` that still shows
``INIT_DONE`` clear.

The model keeps ``H`` itself and moves it at every frame start. The design
shows the new value from the cycle after its core tick, so the model accepts
the old value for up to 101 core cycles after the line's frame start, takes
the first cycle that shows the new one as the cycle after the tick, and fails
on any other value. A frame start within 174 core cycles of a core reset's
end may be missed by the core (see Frame numbers), and then ``H`` keeps its
value.

Whether a hint must wait for a pass depends on when the pass that reads its
parity ends, which the specification bounds from above only. From the cycle
after the tick, the model accepts both a wait and an admission for such a
hint. Once hints have been sent, the harness reads ``PASS_CYCLES`` at line word
32,000 of every frame. The model takes the pass's reads to end at the tick
plus that count, within 4 cycles, and then fails the run if a hint of that
parity was admitted before the end or still waited after it. A hint decided
in a cycle in which ``hint_frame`` still shows its old value goes into the
table before the model's pass of that tick. One decided later, with the
parity of that pass, goes in after the model's pass, because it can only have
been admitted once the pass had ended.

A hint may also wait when the write queue of the hint table is full. The model
accepts such waits only while the scrubber is enabled, a host access to the
hint window is in flight or ended within 16 cycles, or a stored injection on
record 12 is waiting or was taken within 8 cycles, and never for more than 32
cycles in a row.

``HINTS`` and ``HINT_DISCARDS`` [31:0] are compared exactly when no hint was
decided from 2 cycles before the read was issued, and ``HINT_USE`` and
``HINT_DISCARDS`` [63:32] when no pass can be running. A read of the hint
window is compared when no admitted hint of that slot can meet it and no pass
of that slot's parity can be running on the port. Tests read the counters
through ``check_hint_counters``, which waits for line word 32,000 or later and
for a quiet hint port, and tests that need the hint table read it through
``check_hint_table`` at the same point of a frame.

The hint checks were shown to fail on copies of the model with one rule
changed, kept outside the repository:

.. list-table:: Deliberate model bugs
   :header-rows: 1

   * - Change
     - How the run ended
   * - demand taken as the queue estimate alone, without its floor at the
       hinted words (``dv/model/eld_model.cpp``)
     - ``model_tests``: failed (exit 1), 24 checks, in the demands after fixed
       and poll grants on an empty queue and in two hint pass cases
   * - demand taken as the larger of the hint and the report-derived demand,
       the rule of release 1.2 (``dv/model/eld_model.cpp``)
     - ``model_tests``: failed (exit 1), 37 checks, among them the hinted
       words kept by a shortened allocation, the commits that set and clear
       ``coop`` and the sums at their limit
   * - each hint decided against the ``hint_frame`` of its handshake cycle
       instead of the next cycle (``dv/model/eld_hints.cpp``)
     - ``hint_boundary@min.1``: failed (exit 1) at every round, the hint taken
       in the last cycle before the change of ``hint_frame`` flagged as
       leaving where the model made it wait, and the boundary not met

Invariants
~~~~~~~~~~

Every top-level run also checks the three invariants of the requirements on
the design's own outputs: the map streams and the records and counters read
over AXI4-Lite. The reference model supplies only the guaranteed part of each
grant. A violation fails the run with an error line that starts with
``INVARIANT``, and every run ends with three ``INVARIANT`` lines that give how
much each check covered.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked on
     - Rule
   * - Layout
     - every received map
     - Bursts in increasing position, each at least ``guard`` after the end
       of the previous burst or of the window part, allocations back to back
       from ``X + 1``, every grant at least ``MIN_GRANT``, the last grant
       ending at or before ``U``, at most 512 allocations and 256 bursts,
       trailer counts and end cursor as in Map, the window and the quiet
       window where Frame layout puts them
   * - Classes
     - every port frame
     - The rise of ``BURST_COUNT`` plus the rise of the five class counters
       in ``MISC1`` equals the burst descriptors of the frame's map, and the
       rise of the CE counter equals the class rise plus the port's other CEs
   * - Guaranteed
     - every received map
     - No grant falls below its pass-1 guaranteed grant ``Pg``, a short
       allocation gets exactly ``Pg``, and excess takes no capacity that a
       short allocation could have used

The layout check takes ``CAPACITY``, ``BURST``, ``QUIET``, ``SUP_CFG``,
``WINDOW``, the port enable and ``MAP_LEAD`` as the harness wrote them before
the tick whose pass built the map. A window longer than the frame is expected
to continue into the next map as its remainder.

For the class check the harness reads ``MISC0``, ``MISC1`` and
``BURST_COUNT`` of each port once a frame, ahead of any other host access and
at any line position. The reads are made 40 words after the latest class
decision of the frame's last burst (its expected end plus ``margin`` and
``release``), and at the latest 24 words before the port boundary. They must
be answered before the first burst of the next frame can be classified (its
delimiter position less ``margin``). A frame is checked when its port was
enabled at the frame's tick, and its expected bursts are those of the map
received for it, or none when no map was sent (withheld, or the scheduler
stopped). A port that a test leaves unchecked (``port_disable``) is skipped,
as in the record checks. The port's other CEs are the report errors and
clamps, corrected codewords and injected CEs that the model logged between
the two reads. The CE counter is compared modulo 256.

Where a test allows lane errors to be lost on a port, the reads also take
``LOST_EVENTS``, and every lost error is taken to be a CE. The classes that
neither ``BURST_COUNT`` nor the class counters show must then number at most
the rise of ``LOST_EVENTS``, and the CE counter plus ``LOST_EVENTS`` must rise
by the expected classes and other CEs.

The class counters saturate at 255, and some tests write ``MISC1`` (the
``faults`` test clears it every frame). Where a class counter reads 255 at
either read or the host wrote ``MISC1`` in between, the frame's class total is
taken from the CE counter instead, less the other CEs. A frame is left
undecided when the host wrote both registers, when a read was answered too
late, or when a line reset fell between the two reads. Undecided frames are counted on the ``INVARIANT`` line, and a run
in which no frame with bursts could be decided fails.

For the guaranteed check the model gives, per allocation and pass, ``Pg`` and
whether pass 1 left the allocation short and why. The capacity that a map
spends on excess is the words granted above ``Pg``, two words for each
allocation with ``Pg = 0``, and the guard, preamble and delimiter of each burst
that holds only such allocations. The check then requires:

* after an allocation cut for capacity (a partial grant), no excess at all,
* after an allocation deferred for capacity, less excess than
  ``2 + guard + pre + dw + MIN_GRANT`` of that allocation,
* after a deferral by the 512-allocation limit, no allocation added by excess,
  and after one by the 256-burst limit, no burst opened by excess.

A deferral does not forbid excess outright. Pass 2 extends grants that pass 1
made by whatever budget pass 1 left, and after a deferral that remainder is
below the deferred allocation's overhead and minimum grant, so it could not
have served it.

Each check was shown to fail on a copy of the RTL with one line changed, kept
outside the repository. These are deliberate test bugs, not mutants of the
mutant table:

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - File and line
     - Old text
     - New text
     - Check that caught it
     - How the run ended
   * - ``rtl/map/eld_map_builder.v``, 154
     - ``cursor_reg[`ELD_POS_W-1:0] + {8'd0, guard_reg};``
     - ``cursor_reg[`ELD_POS_W-1:0] + {8'd0, guard_reg} - 16'd1;``
     - Layout
     - ``one_port@min.1``: failed (exit 1) at the end of the test. The layout
       check failed every map (8 of 8, the first burst at 15 with a guard
       of 16). The bound guard assertions of the map checkers fired first,
       and the model comparison failed too
   * - ``rtl/sup/eld_sup_parse.v``, 386
     - ``assign on_time = class_fire && (burst_class == `ELD_CLASS_ON_TIME);``
     - ``assign on_time = class_fire;``
     - Classes
     - ``drift_tracking@min.1``: failed (exit 1) at the end of the test.
       The class check failed in the 6 port frames with a late burst, each
       with 8 bursts expected, ``BURST_COUNT`` up by 8 and the late counter
       up by 1. The final ``BURST_COUNT`` read differed from the model
   * - ``rtl/dba/eld_dba_pass1.v``, 857
     - ``e_want_reg <= {1'b0, d_fc_reg} + {1'b0, d_assured_part_reg};``
     - ``e_want_reg <= {1'b0, d_fc_reg};``
     - Guaranteed
     - ``sla_64@min.1``: failed (exit 1) at the end of the test. The
       guaranteed check failed 5 of 75 maps from the first maps at full load
       (grants below ``Pg``, excess to short allocations), the maps differed
       from the model, and the test's own figure fell to 41.3%. The class
       check also failed 58 of 81 frames

Building and running
--------------------

The harness is built once per parameter set, with Verilator and with the
simulator's Verilator front end, by the Makefile. The sets are the ends and the
middle of each parameter range:

.. list-table::
   :header-rows: 1

   * - Set
     - NUM_PORTS
     - ONUS_PER_PORT
     - ALLOCS_PER_PORT
   * - ``min``
     - 1
     - 32
     - 64
   * - ``mid``
     - 4
     - 128
     - 256
   * - ``max``
     - 8
     - 256
     - 1024

``make test`` runs every entry of ``TOP_TESTS`` (``test@set.seed``) under
Verilator and those of ``TOP_TESTS_SIM`` (``axil_rules@min.1``) under the
simulator as well, together
with the model's own programs ``model_tests`` and ``model_loop``.
``one_port@min.1`` and ``resets@min.1`` run under the simulator in ``make
regress`` (``REGRESS_TESTS_SIM``), outside CI, because they took 432 s and
613 s of processor time there against 26 s and 38 s under Verilator.
``TOP_TESTS`` holds a ``min`` run of every test but ``sla_dual``, most
tests at ``mid``, and the ``max`` runs of ``all_ports``, ``pass_cycles``,
``hint_rate`` and ``coop_hints``, which measure targets of the requirements
(the results table below) and let CI see eight ports, and
``grant_once_lead2@max.1``, which measures the target of grant accounting.
The other runs are entries of ``REGRESS_TESTS``, which ``make regress`` runs
together with every test of ``make test``, outside CI. Among them are the
``max`` runs of ``sla_mixed``, ``faults``, ``rogue`` and ``latency``, whose
targets are therefore measured before a release rather than in CI,
``grant_once`` at leads 0 and 1 and ``report_gap_record`` at ``max``, and
the ``mid`` runs that took the most processor time of the tests that CI runs
at a smaller set. The Makefile gives the reason for each run that was moved
out of CI to keep its time. One run by hand looks like this:

.. code-block:: sh

   make build/harness/max-vl/eld_harness
   build/harness/max-vl/eld_harness +test=one_port +seed=1

Every run prints its progress and ends with ``TEST PASSED`` (exit 0) or
``TEST FAILED`` (exit 1). A run stops with an error when the cycle watchdog
(400 frames, ``ELD_WATCHDOG_FRAMES`` overrides it) or a wait limit expires.

``make gates-reset`` runs the ``min`` set's synthesized netlist from unknown
state through reset, outside this harness (see ``doc/flow.rst``). Its
testbench drives every input of the top with a known value, with
``s_axis_hint_tvalid`` low, and checks ``s_axis_hint_tready`` and
``hint_frame`` with the other control outputs. The simulator accepts a top
port left unconnected without a warning, so ``make lint`` reads the testbench
against the RTL top and fails on any such port. A testbench without the hint
port or ``phy_rate`` therefore fails the lint. The check was shown to fail on
copies of the testbench that force ``s_axis_hint_tready`` or one bit of
``hint_frame`` unknown: each run failed with 64 unknown samples.

Debug options
~~~~~~~~~~~~~

These environment variables change the stimulus within the specification or
add output. A run with a stimulus option prints a note. CI uses none of them.

.. list-table::
   :header-rows: 1

   * - Variable
     - Effect
   * - ``ELD_AXI_PRIME_WRITES=1``
     - every write is preceded by a write of the same data to the unmapped
       address 0x088 (answered DECERR)
   * - ``ELD_AXI_W_SKEW=N``
     - the write data leads (N < 0) or trails (N > 0) the write address by N
       cycles instead of a random skew from -2 to 2
   * - ``ELD_LINE_RELEASE_DELAY=N``
     - power-on releases the line reset N core cycles after the core reset
       (2,000 by default; ``resets`` also checks a release after 8 cycles)
   * - ``ELD_LINE_OFFSET=N``
     - the line reset tests run only the round at boundary offset N
   * - ``ELD_WALK_LEAD=N``
     - ``line_reset_walk`` runs only the round at map lead N
   * - ``ELD_TRACE_AXI``, ``ELD_TRACE_FRAMES``
     - print every host transaction with the frame and line position of its
       response, or stream counts at every frame
   * - ``ELD_TRACE_MAPS=MASK``
     - print every received map of the ports in the bit mask beside the
       model's, one descriptor a line, when it is compared
   * - ``ELD_TRACE_SLOTS``
     - the line reset tests print ``REPORTS``, ``ROTATION`` and the report
       slots and state entries of the first two allocations of every port,
       read through the table windows, beside the model's, at six points in
       the three frames after each reset. The model's passes run at the frame
       hook, so its entries lag the design's until then, and the reads delay
       the pass
   * - ``ELD_TRACE_BUFFER``
     - print every payload transfer and every beat that the model's buffer
       refuses

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - ``model_tests``
     - CRC-16 against the published check value of ``123456789`` and a second
       byte-wise implementation, report word packing, two hand-worked DBA
       cases (guaranteed, excess share, layout, partial grant, deferral,
       rotation), record recording, replacement, write-back clear and CE
       counter wrap, supervision of a hand-built frame, and windows by hand:
       the remainder and its descriptor, a request held during a remainder,
       discovery responses inside, across and past a window, and each ranging
       outcome with its address; for hints, ``hint_frame`` at steady, raised
       and lowered leads and across its wrap, every row of the admission
       table, a cycle-by-cycle port with waits for ticks and passes, breaches
       of the rules and the check against ``PASS_CYCLES``, the hint added to
       the queue estimate and the demand never below it, used and ignored counts, the pass's clear, a stored
       double-bit error and a read flip on a hint slot, the hint window, the
       hint gap count for 249 to 258 ticks without a pass, and the passes of a
       lowered lead, which leave the hint table alone
     - model
   * - ``model_loop``
     - the model and the ONU population in a closed loop without RTL, 10% bad
       reports, every burst on time and every good report written; then
       discovery and ranging windows of 65,535 words with ONUs at 0 to 20 km,
       four failed ranging windows, and the ranged ONUs' bursts on time
     - model
   * - ``one_port``
     - register reset values, configuration over AXI4-Lite, commit, maps with
       lead 0, bursts back, reports into the next map, payload out, records,
       counters and every table entry at the end
     - build order step 1
   * - ``all_ports``
     - every port at 150% offered load, random port offsets, lead 1, 20%
       random backpressure on the payload stream, nothing lost, per-port
       order, poison exact
     - line-rate target
   * - ``latency``
     - report-to-grant latency on the last port, from the report's last word
       at the PHY to the first map descriptor with a grant above the poll size
     - 2-frame target
   * - ``pass_cycles``
     - ``PASS_CYCLES`` with every allocation of every port enabled,
       cooperative and hinted in every frame, fails above 48,000; the pass
       after the last hints must have used a hint for every allocation
       (``HINT_USE``)
     - pass-time target
   * - ``resets``
     - line reset alone in the quiet window, ``LINE_UP`` clear during it and a
       read right after it; core reset alone in mid-traffic with ready and
       ``tvalid`` low while it is asserted and a read presented at its release;
       traffic checked again afterwards
     - reset requirement
   * - ``sla_64``
     - 64 passes at 150% load with 5% corrupted and 5% missing reports, every
       allocation of one shared SLA class offered in full and granted at least
       99% of 64 times fixed plus assured, excess and carried credit included
       (see SLA accounting)
     - SLA target, R4
   * - ``sla_mixed``
     - a mixed population on every port at map lead 1, 150% offered load, 5%
       corrupted and 5% missing reports, 64 passes: every allocation offered
       in full granted at least 99% of 64 times fixed plus assured (within 1%
       either way without excess weight), every allocation offered less
       granted at least 99% of what its passes owed as guaranteed words (see
       SLA accounting)
     - SLA target, R4
   * - ``sla_mixed_lead0``, ``sla_mixed_lead2``
     - ``sla_mixed`` at map lead 0 and 2. At leads 1 and 2 a word already
       granted in an earlier map can be granted again (review row K1), which
       raises what an allocation receives, so lead 0 measures the target
       without those grants. Both run at ``max`` in ``make regress``, and
       ``sla_mixed_lead2`` also at ``mid`` in ``make test``
     - SLA target, R4
   * - ``lost_reports``, ``lost_reports_lead1``, ``lost_reports_lead2``
     - map lead 0, 1 and 2, 64 allocations a port on every port, capacity
       20,000 and ``BURST`` at its reset value (guard 16, ``MIN_GRANT`` 16,
       ``AGE_LIMIT`` 4). The first 19 allocations are targets, each on an ONU
       of its own, and their bursts lose no report at random: eight event
       targets and seven run targets, which these tests hold, and four exact
       targets, which ``lost_reports_exact`` at the same lead holds (below).
       The event and run targets are offered 5.5 times their fixed plus
       assured in every frame of the window. The eight event targets
       wait for an event: four assured only (95 at poll 4 at 10G, 180 at poll
       4 at 25G, 400 at poll 2 and 160 at poll 8), two fixed plus assured
       mixes, and two with excess weight (assured 300, and fixed 40 plus
       assured 200). Each is
       offered nothing until the poll 7 passes after the first pass, and its
       load starts with a backlog of 10 frames in the frame of that poll's
       burst, so that its grants resume when the poll's report is read. Its
       next two reports then fail their CRC and the two after are missing.
       The seven run targets are loaded from the start and lose runs of 5,
       6 and 8 reports in a row in steady service, to bad CRCs and missing
       bursts mixed (assured 95 at poll 4, fixed 50 plus assured 150, and a
       run of 8 with excess weight).
       The other allocations are of every kind, offered 1.5 to 5.5 times fixed plus assured, with 55% of the
       budget guaranteed in all, and lose 5% of their reports to a bad CRC
       and 5% to a missing burst. Each target that the test holds is judged
       as SLA accounting gives over the 64 passes after the one in which the
       event targets resume, and its figure is printed beside its SLA. The
       run also fails unless each event target was granted its whole credit
       at that pass and lost all four reports, each run target lost at least
       the 5 reports that age its report, and the age of each target's
       newest good report reached the most reports that it lost in a row.
       Every loss falls on a burst of a granted map frame, so each is a lost
       report.
       CI runs the ``min`` set, and ``make regress`` the ``mid`` and ``max``
       sets. Run on the RTL and model of release 1.2, in which an aged report
       also set the guaranteed demand to ``hw``, every run failed, with the
       same figures on every port of every set. At lead 2 the event targets
       without fixed words at poll 4 and 8 (assured 95, assured 180 at 25G and
       assured 160) received 98.44%. The run of 8 left assured 95 at poll 4
       with 95.58%, 94.01% and 92.45% at leads 0, 1 and 2, and fixed 50 plus
       assured 150 with 97.66% at every lead. The run of 6 left assured 95
       with 95.58% at lead 0. With the four-frame credit cap and the
       lost-report floor, ``make test-top-lost_reports@min.1-vl``,
       ``test-top-lost_reports_lead1@min.1-vl`` and
       ``test-top-lost_reports_lead2@min.1-vl`` passed, every event and run
       target without excess weight at 100.00%, and so did the ``mid`` and
       ``max`` runs of ``make regress``, on every port
     - SLA target, R4
   * - ``lost_reports_exact``, ``lost_reports_exact_lead1``,
       ``lost_reports_exact_lead2``
     - the ports, loads, losses and window of ``lost_reports`` at the same
       lead, run for the same seed, so the two tests see the same passes; each
       holds the four exact targets (assured 95 at poll 4, fixed 100 plus
       assured 200 at poll 4, assured 160 at poll 1, and fixed 60 plus assured
       140 without a poll), and the event and run targets are left to
       ``lost_reports``. The exact targets are offered nothing until the frame
       of the event targets' poll burst and exactly their fixed plus assured in
       every frame from then on, so they enter service with no backlog and keep
       none. Each loses runs of one, two, three and four reports in a row in
       its next bursts, bad CRCs and missing bursts mixed, the runs starting 13
       frames apart from pass 8 to 11 of the window, and a good report follows
       each run before the next starts. Each is held to the growth of its
       waiting words (see SLA accounting), and the run goes on until every
       exact target has a whole grant period 64 frames after its first loss.
       Its figure over the window of ``lost_reports`` is printed beside it
       and not judged. The run also fails unless each lost every report of
       its runs, had a pass before its first loss that granted its whole
       demand, and held a report as old as its longest run. CI runs the
       ``min`` set, and ``make regress`` the ``mid`` and ``max`` sets.
       Judged by the window, every run failed, with the same figures on
       every port: assured 95 at poll 4 received 98.17%, 96.61% and 95.05%
       at leads 0, 1 and 2, fixed 100 plus assured 200 98.96%, 98.44% and
       97.92%, and fixed 60 plus assured 140 99.06%, 98.59% and 98.12%. Each
       shortfall was assured credit that the target parked while it was
       offered nothing and that its cap clipped in the window's first passes,
       before its first loss (review row J6). Judged by its waiting words,
       ``make test-top-lost_reports_exact@min.1-vl`` and its ``_lead1`` and
       ``_lead2`` tests passed on the same RTL and model, and so did their
       ``mid`` and ``max`` runs, with the same figures on every port. The
       waiting words of every exact target fell by 1.5 to 3 frames of fixed
       plus assured, because after a missing burst the design grants the
       words that the ONU kept, which the waiting words count as covered by
       the grant that the ONU left unused
     - SLA target, R4
   * - ``lost_runs``, ``lost_runs_lead1``, ``lost_runs_lead2``
     - map lead 0, 1 and 2, on every port capacity 20,000 and ``BURST`` at
       its reset value (guard 16, ``MIN_GRANT`` 16, ``AGE_LIMIT`` 4). Five
       targets, assured only at poll 4 without excess weight and each on an
       ONU of its own, are offered nothing until their first poll burst
       after the fifth pass, and exactly their assured words in every frame
       from that burst on. Forty other allocations of every kind on the other
       ONUs take the rest of 150% of the capacity and lose 2.5% of their
       reports to a bad CRC and 2.5% of their bursts. In steady service, the
       reports of the next 5 bursts of assured 158 and the next 8 of assured
       95 fail their CRC from 16 frames after the load starts, and those of
       5 bursts of assured 240 and 8 of assured 189 from 22 frames after it.
       Assured 120 loses none. Each target is held to the growth of its
       waiting words (see SLA accounting), the control from the first loss
       on its port. The run also fails unless every loss was found lost by
       the pass that read it and each report reached the age of its run.
       ``make test-top-lost_runs@min.1-vl`` and the ``_lead1`` and ``_lead2``
       tests failed on the RTL and model that end the lost-report grant once
       the report is aged. At leads 0, 1 and 2 the runs of 5 left 1.40, 1.90
       and 2.40 frames of assured words waiting for good (assured 158, and
       1.43, 1.93 and 2.43 for assured 240), and the runs of 8 12.83, 13.33
       and 13.83 frames (assured 95, and 13.16, 13.66 and 14.16 for assured
       189), against a limit of 0.64. Assured 120 grew by 0. The ``mid`` and
       ``max`` runs of ``lost_runs_lead2`` gave the same figures on every
       port. On the RTL and model that carry the grant, every target grew by
       0 at every lead at ``min`` and ``max``
     - SLA target, R4
   * - ``lost_window``, ``lost_window_lead1``, ``lost_window_lead2``
     - the ports, loads and targets of ``lost_runs`` with four targets
       (assured 189, 240, 158 and 95). From 16 frames after the load starts,
       in the first burst frame that holds a burst of both, assured 189 and
       240 each lose one report to a bad CRC. While the pass of that frame
       runs, the host requests a discovery window of 65,535 words, so the
       pass that finds the reports lost places the window in its map, and
       that map and the next carry the window and its remainder and leave no
       budget. Assured 158 and 95 see the window alone. Each target is held
       to the growth of its waiting words as in ``lost_runs``, and the run
       also fails unless the pass that read the lost reports found them lost
       and granted nothing, and the two maps carried the window and its
       remainder. ``make test-top-lost_window@min.1-vl`` and the ``_lead1``
       and ``_lead2`` tests failed on the RTL and model that drop a
       lost-report grant that pass 1 defers. At leads 0, 1 and 2 assured 189
       was left with 2.42, 2.92 and 4.42 frames of assured words waiting for
       good, and assured 240 with 2.43, 2.93 and 4.43, against a limit of
       0.64. The window alone cost assured 158 and 95 nothing at leads 0 and
       1, and 0.50 frames at lead 2, where their grants came every fourth
       frame before the window and every frame after it. The ``mid`` and
       ``max`` runs of ``lost_window_lead2`` gave the same figures on every
       port. On the RTL and model that carry the grant, every target grew by
       0 at leads 0 and 1, and by 0.50 frames at lead 2, the window alone's
       cost, at ``min`` and ``max``
     - SLA target, R4
   * - ``faults``
     - burst fault campaign (missing, early and late swept across the window,
       truncated, laser on through the guard, second delimiter); class counts
       per port and frame compared exactly with the model, fraction of
       injected faults in the right class printed and held to 99.9%; some
       1,100 faults over 46 frames at the max set, and 40 frames of three
       faults a port below it
     - classification target, R5
   * - ``rogue``
     - laser stuck at five points of the frame under full load, count 1 and 2,
       ``irq_cri`` within 2 frames of the start every time
     - rogue target, R6
   * - ``poll_recovery``
     - queue empties then refills, the only report fails CRC, a silent ONU
       returns, a report-slot double-bit error: each allocation granted again
       within its poll interval plus 2 frames
     - R1
   * - ``stamped_reports``
     - model-exact maps on every port with 10% bad reports and the last port's
       boundary at offset 4,095, so its bursts arrive late in the global frame
     - R2
   * - ``drift_tracking``
     - delay steps on one ONU adding up to 1.5 guard, each within the window:
       the offset returns within tolerance within 3 frames and stays
     - R3
   * - ``min_grant_burst``
     - 512 minimum grants per port clustered at the frame start on every port
       with 20% backpressure: no drop, order kept
     - R7
   * - ``drift_all_onus``
     - one-word drift on a third of all ONUs of every port each frame at light
       load: no burst leaves the tolerance; dropped drift samples printed
     - R8
   * - ``drift_full_load``
     - every ONU of every port drifts one word late each frame, with one
       minimum grant per ONU laid out behind a discovery window so that every
       burst falls at the end of the frame: for each burst of frame ``F``, the
       first map whose equalization delay carries its correction (the model's
       value for that burst or a later one) is at most ``F + 2 + LEAD``. The
       worst distance is printed. Lead 0 with every boundary at offset 0
     - Timing, drift
   * - ``drift_full_load_lead1``, ``drift_full_load_lead2``
     - ``drift_full_load`` at lead 1 and 2 with every port at its own boundary
       offset, the first port at 4,095 (lead 1) or 2,900 (lead 2) and the
       others from 0 to 4,095, so that a port's last bursts arrive after the
       next tick
     - Timing, drift
   * - ``sla_uncorrectable``
     - a double-bit error on a pass-1 SLA read: the allocation is not granted
       and a UE with its index is recorded
     - R9, in part
   * - ``port_disable``
     - a port disabled and re-enabled in mid-traffic, every other port's maps
       arrive every frame
     - R10
   * - ``buffer_overflow``
     - payload output held off through whole frames of light traffic and
       opened for 0 to 2,400 cycles in a 4,000-word quiet window: every beat,
       closing beat and record as the model's buffer gives them, with every
       outcome (complete, closed, dropped whole) reached
     - R11
   * - ``register_limits``
     - ``MAP_LEAD`` 3, ``margin`` 255, ``filter`` 0, ``rogue_count`` 3,
       ``QUIET`` 0xFFFF then 0, ``SCRUB.INTERVAL`` 0, ``CAPACITY`` 0xFFFF,
       ``MIN_GRANT`` 0 and window kind 3 on every port: each reads back as
       written, maps with no grant while the quiet window covers the frame,
       then maps, payload and records exactly as the model gives them with the
       effective values, and no bound assertion
     - field limits
   * - ``pass_overrun``
     - two line resets of 16 line cycles (26 core cycles) just before port
       0's boundary, with every allocation of the port enabled: the next tick is an overrun or not as
       ``DBA_STATS`` shows, and at least one is; ``PASS_OVERRUN`` with its
       frame, the count, the maps and payload after it as the model gives them
     - pass timing
   * - ``line_reset_short``
     - map lead 2, every port with as many bursts and allocations per frame
       as the map allows and a quiet interval of 640 words, port 0's
       boundary at 16, 64, 250 and 499 words and every other port 7 words
       further per port. Per offset, three line resets cut a full frame, each
       after ``FRAME`` has shown the frame's tick and in the cut frame's quiet
       window: 16 line cycles (the minimum) one word before the boundary,
       33,696 line cycles (52,000 core cycles) halfway to it, and 16 line
       cycles as soon as the tick shows. The overrun
       of the next tick is read from ``DBA_STATS``. The first frame after the
       release must be judged on every port (``BURST_COUNT`` and the class
       counters of ``MISC1`` rise by its bursts), and every burst after the
       release is recorded and counted, every payload word forwarded in order
       with its poison, and every map as the model gives. Maps are compared
       as they arrive until two frames after each reset, because a pass that
       the next tick finds running sends them after the next frame's hook, and
       at leads 1 and 2 a map completed after its frame began fails the run
     - line reset, S4
   * - ``line_reset_short_lead0``
     - the same at map lead 0, where the first frame's map is built after the
       reset: that frame is stale when its map header left after the frame
       began at the port (with the map stream always ready). A header within
       32 core cycles of the boundary is decided by the bursts that the port
       judged, all or none, and otherwise fails as undecided. Every later
       frame is checked as above
     - line reset
   * - ``line_reset_walk``
     - one ONU per port holding every allocation of the set up to the map's
       limit (64 at ``min``, 256 at ``mid``, 512 at ``max``), each granted 40
       fixed and 24 assured words (32 and 16 above 256 allocations, so that the
       credit built up after a cut cannot push allocations out of the frame), a
       quiet interval of 640 words, the same framing on every port, and port
       offsets of 0, 1 and 16 words, at map leads 0, 1 and 2. Each lead has a
       round of its own, in which port ``p`` takes entry ``(LEAD + p) mod 3``
       of that list of offsets. In every round, line resets of exactly 16 line
       cycles cut the burst's walk inside the payload of its first, third and
       fourth-last allocation, at least 8 words from its report words and from
       the next allocation on every port. The cut allocation's packet must be
       its payload up to the fall, closed early, less at most the last 4 words,
       which the input FIFOs may lose, as the model's cut packet gives. From the quiet end of the frame before
       the cut to that of the frame after it, ``REPORTS`` must count as written
       the cut allocation and those before it, and as discarded every report
       of the next frame, which the reset starts. ``PAYLOAD`` must count one packet sent for each
       allocation before the cut one and each of the next frame, and one
       closed. A next frame that was stale, or whose map came too late to reach
       the ONU, counts none. The first frame after the release must be judged
       on every port, or be stale at lead 0 as in ``line_reset_short_lead0``,
       and the records, maps and payload after it are those of the model
     - line reset, cut walk
   * - ``scrub_traffic``
     - the scrubber at an interval of 0 (acting as 5), then 5, under traffic
       on every port with map lead 1: single- and double-bit injections into
       each table's pass-1 read recorded as the model gives while the
       scrubber reads, SLA rewrites and commits with both banks compared
       under traffic, then every table entry, map, payload word, record and
       counter as the model gives
     - scrubber
   * - ``axil_rules``
     - reset values, DECERR, SLVERR, read-only writes, ignored address bits,
       SLA staging, write-back clear racing an injected error, injected UE and
       CI raising FHI and CRI, a write and a read presented in the same cycle.
       ``DISCOVERY_SN`` and ``DISCOVERY_INFO`` must read 0 after reset from
       the random start, so a register block that returns the discovery
       FIFO's unreset head storage while the FIFO is empty fails here, as it
       does in the ``regs`` unit test, which reads an empty head with random
       fields
     - records and register map
   * - ``table_errors``
     - single- and double-bit injections into each table's pass-1 read: CE or
       UE with the entry index, suppression, state zeroed
     - table errors
   * - ``table_errors_busy``
     - ``table_errors`` at 120% offered load with the scrubber at interval
       5, each injection armed after the pass: until the next tick, host
       reads of the armed table (both SLA banks, the report, state and ONU
       tables), SLA word-1 writes and, for the SLA table, a commit whose
       copy-back runs beside pass 1, besides the report writes and drift
       updates of the traffic. Every host read answers OKAY before the tick,
       and each injection is recorded at the entry that pass 1 reads first
     - fault injection
   * - ``sla_commit``
     - SLA rewrites and commits on every port under traffic, model-exact maps
     - commit corner case
   * - ``windows``
     - discovery and ranging windows and a larger quiet interval in the layout,
       the ``RNG_NONE`` outcome of an unanswered ranging window, and windows of
       38,881, 38,900 and 38,901 words, whose remainders of 1, 20 and 21 words
       lead the next frame's map. A window checker that holds a remainder to
       the 21-word minimum of a window fails on the first two
     - frame layout
   * - ``map_lead``
     - 16 ONUs per port from 0 to 20 km of fibre (round trip up to 62,208
       words) ranged through ranging windows sized to reach each one, the
       ranged delays compared with the model and the fibre, then map lead 2, 1,
       0 and a lead field of 3: every burst on time, every map sent at least
       the specified time before its first burst
     - S4
   * - ``ranging``
     - lead 2, port 0 and the last port (boundary offset 4,095): a discovery
       window of 65,535 words finds ONUs at 0, 5, 12.5 and 20 km and two more
       that answer at its two ends (serial number, ``Xr`` and frame read from
       ``DISCOVERY_SN`` and ``DISCOVERY_INFO``, both 0 once the last entry
       is popped), and a window of 60,000 words
       requested behind it ignores a response cut by its end; ranging windows
       requested back to back fail for the 12.5 km ONU with no answer, another
       ONU's answer, a bad CRC, a response cut short and a remainder that no
       pass maps (each record, its address and ``RANGING`` checked); the four
       ONUs are then ranged, their delays read from the ONU table and compared
       with the model and the fibre, and their bursts are on time
     - windows, ranging, S4
   * - ``report_faults``
     - reports with occupancy above ``OCC_MAX``, with a wrong allocation field,
       and inside uncorrectable codewords on every port: each fault recorded
       with the code the model gives, the CE counter and discarded-report
       count raised by exactly the injected number, clamped entries in the
       report table
     - report ingest, cover points
   * - ``report_gap``
     - map lead 2, 8 ONUs and 32 allocations a port, each granted and
       reporting every frame, port boundaries at 200 words and more. Passes
       stop for 253, 254, 255 and 256 ticks, first through every port's
       ``CTRL.enable`` and then through ``CTRL.DBA_ENABLE``, each written at
       word 20,000 of the frame before the tick that takes it. The frames
       already mapped play out, so the reports of the frames before the gap
       stay in the slots, and the frames of the gap are made a few dozen words
       long by line resets of 16 line cycles, each after ``FRAME`` shows the
       previous tick. The state entries of the allocations are compared with
       the model through both windows at word 33,000 of the first four frames
       after the gap, and the maps, records, counters and tables as
       everywhere. The model's pass with ``gap`` set must have met a report
       whose stamp alone would make it fresh or kept in at least one round of
       each case
     - report slots, review row L4
   * - ``report_gap_record``
     - the population of ``report_gap`` with every other allocation
       cooperative (fixed 0, no excess weight, assured 800 or 160 words) and
       hinted in every map frame whose pass uses hints, at map lead 2. Passes
       stop for 256 ticks (port enables), 257 (``DBA_ENABLE``) and 258 (port
       enables), so that the record's stamp has wrapped to 1, 2 and 3 frames
       before the first pass after the gap. The records hold grants and
       hinted words when the passes stop, and the hints of the last three
       maps before the gap (600 words against assured 160) leave words queued
       across it. Hints resume with the map of the third pass after the gap,
       because the first two find their hint slots unread for 254 frames
       (``hgap``). The state entries are compared with the model through both
       windows at word 33,000 of the eight frames after each gap, and every
       grant of a cooperative allocation must equal its queue at the burst
       (16 words for an empty queue) where its assured words cover the queue,
       and otherwise lie between its assured words and its queue. A stale
       record would add hinted words or subtract grants and break this. The
       test fails unless the first map built from a fresh report after each
       gap grants some allocation with words queued
     - review row T2, state record
   * - ``map_withheld``
     - port 0's map stream held off until its FIFO cannot take a frame: maps
       withheld and recorded as the model gives, maps again after release
     - map withholding
   * - ``map_lead_held``
     - map lead 2 with ONUs from 0 to 20 km, port 0's map stream held for one
       frame and then for four: every map of a free stream leaves in its pass
       frame at least the specified lead ahead of its first burst, held maps
       leave complete and model-exact when released, the map whose pass 2
       finds fewer than 772 free entries is withheld as the model gives,
       bursts that a late map could not reach in time are missing as modelled,
       other ports are unaffected, and every burst is on time again after the
       release
     - S4, map withholding
   * - ``map_lead_held_lead0``, ``map_lead_held_lead1``
     - ``map_lead_held`` at lead 0 and 1, with the farthest ONU at the round
       trip that the lead covers at any offsets (16,744 and 55,624 words)
     - S4, map withholding
   * - ``poisoned_unsent``
     - one port of 16 allocations with 256 fixed words each, the output held
       from an empty buffer through one frame, and an uncorrectable codeword
       in every burst of that frame whose words lie past the 129 beats that the
       buffer and output stage take: every closed and dropped allocation with a
       poisoned word records ``POISONED`` (``DE`` in the port's record), and
       no poisoned word reaches the output
     - payload poison
   * - ``fec_corrected``
     - one codeword with a nonzero corrected count per port and frame, at a
       random codeword of a random burst: a CE with ``FEC_CORRECTED`` and the
       ADDR that the test computes from the map, and the CE counter raised by
       one; the counter set to 250 then raised by 5 (255, no OFO) and by 1
       (0, OFO set, ``irq_fhi`` raised); ``irq_fhi`` against ``CTLR.CFI`` and
       OFO record by record; 30% of codewords corrected for three frames with
       ``CTLR.ED`` clear on port 0, the counter equal to the count sent modulo
       256 and nothing recorded
     - FEC status, CE counter
   * - ``event_storm``
     - runs of 240 one-word codewords with corrected symbols, one in the
       longest burst of each storm port in every other frame (the only port at
       ``min``, every port but the last at ``mid``), at a random place or up
       to the burst's end, at 90% load: maps and payload exact; after each
       storm frame, every lane CE that the model expects is counted once, by
       the CE counter or by ``LOST_EVENTS``; the
       record holds ``EV_LOST`` (ADDR 0, UET 0) exactly when ``LOST_EVENTS``
       rose, and is otherwise the model's; ``LOST_EVENTS`` reads 0 before the
       storms and on the other port, ignores a write, never falls, and holds
       its count afterwards; port offset 0x78 reads OCC_MAX25
     - lost lane errors, ``LOST_EVENTS``
   * - ``payload_storm``
     - one port of 64 (``min``) or 128 (``mid``) allocations of 24 fixed
       words, eight to an ONU, in three storm frames: the last payload word
       of every allocation in an uncorrectable one-word codeword, the output
       held from an empty buffer so that the later allocations are dropped,
       and 200 corrected one-word codewords in the first burst. After each
       storm frame the rise of the lane half of ``LOST_EVENTS`` balances the
       lane CEs against the CE counter, the payload half must stay 0, since
       the payload path loses no error, and while the lane half did not rise
       the record is the model's; otherwise it must hold a UE with UET 0. The
       count holds afterwards
     - no payload error lost, ``LOST_EVENTS`` bits 63:32 zero
   * - ``table_stored``
     - stored errors (fault injection kinds 3 and 4) under traffic on every
       port, each port's boundary 256 words after the frame start, 32
       allocations of 1,050 fixed words in eight ONUs, so that every
       map is the same and the last burst ends after word 33,000: two host reads of a single-bit SLA shadow entry (two CEs), the
       scrubber's correction of it (one CE, later reads clean), a word-1
       write of a single-bit entry (one CE); an unused ONU entry written
       twice after each single-bit injection while the scrubber walks at
       interval 5, until the CE counter shows four scrubber reads between the
       two writes (at most 4,000 trials, and none fails the run), with every
       read after them returning the second write; a
       double-bit error in an ONU entry of an ONU with late bursts: host read
       (SLVERR, zero data, ``HOST_READ``), the drift updates of the two
       frames already mapped dropped (``RMW_DROPPED``) ahead of each pass's
       ``DOUBLE_BIT``, the scrubber's UEs with the entry left bad, the ONU
       never granted until the host rewrites the entry; a double-bit error
       in an SLA shadow entry: host read and word-1 write refused
       (``HOST_READ``, ``RMW_DROPPED``, SLVERR), a commit at a tick that
       leaves the port out, whose copy-back forces the entry
       (``COPY_FORCED`` alone, with the active entry's index), then the
       port's passes (``DOUBLE_BIT``) and a second commit, the allocation
       never granted until a rewrite and commit. Records, maps, payload,
       ``PENDING`` and the tables as the model gives
     - stored table errors
   * - ``table_stored_dba``
     - the traffic of ``table_stored``, with stored errors in the report and
       state tables of port 0 and in the ONU entry of an ONU that has no
       allocation. Report table: a double-bit error taken by ingest's write
       of a granted allocation's report, which the pass that reads the slot
       records (``DOUBLE_BIT``) and suppresses the allocation for one map, and
       a single-bit one, which the pass records and corrects, so that the
       state entry holds the reported occupancy; errors of both kinds taken
       by a pass's clear of an allocation that is never enabled, met by a
       host read (``HOST_READ`` with SLVERR, or a CE with zero data), by the
       scrubber over two frames (``DOUBLE_BIT`` with the slot left bad, or one
       CE and its write-back) and by the pass two frames later (``DOUBLE_BIT``
       and the slot emptied, or nothing). State table: errors taken by the
       pass's write-back of a granted allocation, met by host reads of all
       four words through both windows (``HOST_READ`` four times, or two CEs
       for reads of words 0 and 2), by the scrubber while port 0 is left out
       of one tick (``DOUBLE_BIT`` with the entry left bad, or one CE and
       later reads clean) and by the next pass (``DOUBLE_BIT``, the
       allocation suppressed for one map and the entry written as zero, or a
       CE with the grant from the corrected credit). Every other read of a
       state entry takes its 219 bits through both windows. The injections
       flip data bits 0 and 1, which the specification fixes, so no stored
       error can be placed in the record above bit 127. ONU table (review row
       N2): a single-bit error taken by a ranging write's write-back, which a
       host read then records; a second ranging write over it (a CE, and the
       new delay clean); a double-bit error taken by a host write, over
       which the ranging write is dropped (``RMW_DROPPED``) while
       ``RANGING`` still counts it, the entry bad until the host rewrites it.
       Every record, ``PENDING``, map, payload beat and table read as the
       model gives, and each suppressed allocation granted in the maps on
       either side of its gap
     - stored report, state and ONU table errors, N2
   * - ``rogue_stays_on``
     - a laser switched on at word 20,000 and left on for four frames under
       full load, at ``rogue_count`` 1 and 2: a ``ROGUE`` CI in every marked
       frame from the count-th one with the ADDR the model gives, a
       write-back clear while it stays on clears CI and ``irq_cri`` until the
       next frame's declaration; after the laser stops, no declaration, and
       CI and ``irq_cri`` held until the record is cleared
     - rogue detection, R6
   * - ``dual_rate``
     - ONUs of both rates on every port, full
       traffic with reports and payload (half of the ONUs 25G at ``min`` and ``mid``, one in eight at ``max``): maps, classes, records, reports and
       every payload beat exact against the model, byte-packed 25G packets
       included
     - burst profiles, D2, D3 layout
   * - ``rate_mismatch``
     - the fault campaign of ``faults`` with bursts at the other rate both
       ways, on time, early, late, truncated and overlapping; reports and
       payload taken at the received rate, ``RATE_MISMATCH`` in its class
       counter, drift from mismatched bursts only
     - rate mismatch, E3
   * - ``faults_dual``
     - the ``faults`` campaign on ports with ONUs of both rates (half at 25G, one in eight at ``max``) and rate
       mismatches both ways among the injected faults, printing the share in
       the right class
     - D4, the 99.9% target with rate mismatches
   * - ``ranging_25g``
     - the ``ranging`` sequence with 25G windows: discovery of ONUs at 0, 5,
       12.5 and 20 km, a ranging answer at 10G taken as a bad CRC, the four
       ONUs ranged, activated and then on time
     - 25G windows
   * - ``stream_25g``
     - one port all 25G beside the other ports at 10G, whole-beat fixed
       grants from 64 words at full load, 20% random backpressure: nothing
       lost, order kept per port (the eight-port target at ``max`` in ``make
       regress``)
     - E1, the stream rule
   * - ``stream_two_25g``
     - two ports at 25G loaded at the frame start beside 10G ports, the
       output slowed so that they overflow: every allocation delivered
       complete, closed with poison and ``BUF_OVERFLOW`` or dropped whole with
       ``ALLOC_DROPPED``, order kept
     - D1
   * - ``occ_limits``
     - reports at, just above and just below ``OCC_MAX`` and ``OCC_MAX25``
       (set apart) from ONUs of both rates on one port: ``RPT_CLAMP`` by the
       received rate's limit only, and the clamped occupancies in the state
       entries after the pass, against the model
     - D5
   * - ``rate_change``
     - the rate bit of an ONU with two runs (allocations 0 to 1 and 26 up to
       66, allocations 2 to 25 of another ONU ungranted, so that the pass reads
       the two runs' entries some 24 cycles apart) toggled by the host at
       swept words of the pass span; the model accepts each split of the runs between old and new
       rate, and the test fails unless some map splits the runs by rate and
       some puts them in one burst
     - D3
   * - ``sla_dual`` (``make regress``)
     - ``sla_mixed`` with half of the ONUs at 25G (one in eight at ``max``)
     - the SLA target with 25G ONUs
   * - ``coop_hints``
     - every port at map lead 0, then 1 and 2, half of the allocations
       cooperative, 5% bad reports and random ``tvalid`` gaps: in every frame
       hints that are late, out of range (16 frames ahead, a port or local
       index beyond the build), for ``H`` and ``H + 1`` to cooperative and
       plain allocations with repeats, and one for ``H + 2`` that waits for
       the next tick and its pass. Maps, payload, records and the three hint
       counters exact after each lead, every outcome reached at each lead,
       hints used, ignored and made to wait, and every table entry at the end
     - cooperative scheduling, K4
   * - ``hint_boundary``
     - every allocation cooperative; back-to-back streams of hints for the
       current ``H`` that run across a tick, two ticks of each lead, so that
       ``H`` is even at one and odd at the other: the last hint decided before
       ``hint_frame`` changes is admitted and taken by the pass of that tick,
       the first one decided in the cycle that shows the change is late and
       taken by no pass, and the two are decided in consecutive cycles. The
       tick's latency after the line's frame start is measured first and
       printed
     - admission at the tick
   * - ``hint_lead_change``
     - map lead 0, 2, 0, 1, 2, 1, 0, 2, three frames each, with hints for
       ``H`` to ``H + 3`` in every frame, so that some wait across ticks: a
       waiting hint that a raised lead passes is late, hints admitted for
       frames that no pass builds stay until the next pass of their parity
       empties them (hint window read at word 33,000 of every frame), and at
       each lowered lead the last port, disabled two frames before, is
       enabled again at the tick while 96 back-to-back hints for ``H`` and
       ``H + 1`` run across it; none of them may wait, because the passes of
       a lowered lead use no hint slot
     - H5, K2
   * - ``hint_stale``
     - one port, one hint of 1,234 words for allocation 0, then 300 frames
       without hints for it: the hint is granted in its own frame and nothing
       is granted 256 frames later, when the stamp comes round, although
       passes of both parities run again from map frame ``H + 250``. The
       frames in which the scheduler is stopped (283 of them) are made a few
       dozen words long by line resets of 16 line cycles. Then a stored
       double-bit error (kind 4 on record 12) taken by the write of a hint for
       allocation 3: one ``DOUBLE_BIT`` UE with the slot's index and parity in
       ``ADDR`` and no OF, allocation 3 suppressed in that frame and granted
       its fixed 40 words at the next pass of the slot's parity
     - H1
   * - ``hint_rate``
     - every allocation of the build cooperative, scrubber enabled at its
       reset interval, map lead 1: hints for all of them for one frame, sent
       back to back as soon as ``hint_frame`` advances, twice. Every hint
       admitted within ``NUM_PORTS * ALLOCS_PER_PORT`` plus 64 cycles of the
       first handshake (and within 10,000), and the next pass uses all of
       them (``HINT_USE``). The measured cycles are printed
     - hint rate target, K3
   * - ``table_scrub_dba`` (unit test)
     - single- and double-bit errors planted in both SLA banks and the DBA
       state table through the RAM models: idle walks at intervals 5 and 9
       with the read pacing checked, then DBA reads and pass-2 writes, host
       writes of whole shadow entries and commits with copy-back at
       intervals 5, 6, 8 and 7; every single error corrected with a CE,
       every double error reported and left, ``COPY_FORCED`` for every double
       error copied, write-backs that met a newer write cancelled
     - scrubber on the SLA and state tables
   * - ``sla_coop_frame``
     - one allocation in eight cooperative, with about four times the
       guaranteed words of the others and no data but its fronthaul, which
       reaches the queue after the ONU's report of the frame before. The
       worst credit of every allocation fills 80% of the budget, so pass 1
       defers nothing, and the others' best-effort excess brings the offered
       load to 150%. 5% of reports corrupted and 5% missing; of the hints, 5%
       sent after their frame's tick, 5% not sent, 2% sent twice with new
       words and 1% extra ones out of range. Over 24 passes (64 at ``max``)
       after 16 frames of warm-up: no allocation short, every admitted hint
       taken by the pass that builds its frame, its words up to fixed plus
       assured in the design's map of that frame and in the model's ``Pg``,
       and each hint's outcome the one the source meant. The share of hinted
       words granted in their own frame is printed. In a closed loop of the
       model and population without RTL, kept outside the repository, the
       same population with the coop bits clear got 30% of those words in
       their own frame
     - H3
   * - ``sla_coop``
     - every allocation of every port loaded with at least its fixed plus
       assured, in the classes of ``sla_mixed``, fixed plus assured at 70% of
       the budget left after the report words of 512 allocations and every
       burst's overhead (minimum grant 16 beyond 512 allocations). One in
       eight is cooperative and hinted with its fixed plus assured in every
       frame, which is all its data. No report is lost, so the figures show
       the demand that hints and reports give to an allocation that pass 1
       defers, apart from the losses that ``sla_mixed`` and ``lost_reports``
       cover. 64 passes after
       24 frames of warm-up; beyond 512 allocations pass 1 must defer. Every
       allocation must be offered in full, and is judged as in SLA
       accounting; the figures are printed for all allocations and for the
       cooperative ones. In the closed loop without RTL, a copy of the model
       that took the hint alone as demand gave the cooperative allocations
       with excess 50% of what their passes owed at ``max``. At ``min`` and
       ``mid`` pass 1 defers nothing. On the release 1.2 RTL
       ``sla_coop@max.1`` failed: one cooperative allocation, assured 16 and
       offered exactly that, got 0.9844 of fixed plus assured, because a
       fresh report subtracted only the latest pass's grant (review row K1).
       With grant accounting by map frame and the four-frame credit cap,
       ``make test-top-sla_coop@max.1-vl`` passed with every allocation at
       100.00%, the 2,064 without excess weight lowest and highest
     - H2
   * - ``hint_errors``
     - 32 allocations a port, all cooperative, hinted every frame. Kind 2
       and then kind 1 on record 12, armed after a pass: a ``DOUBLE_BIT``
       UE or a ``SINGLE_BIT`` CE at the first slot that the next pass reads,
       with the slot parity in bit 16 of ``ADDR``, the allocation not granted
       in that frame after the UE and granted after the CE, and granted in
       the next frame. Kinds 3 and 4 on one slot, taken by the write of a
       hint sent once ``PENDING`` shows, so that no write of the slot comes
       near the countdown's zero: a host read of the hint window (the data
       as written and a CE, or SLVERR, zero data and ``HOST_READ``), then the
       pass that builds the frame (the hint granted, or ``DOUBLE_BIT`` and
       the allocation suppressed). Kinds 3 and 4 on an empty slot, taken by
       the next pass's clear: the scrubber at interval 5 before the next pass
       of that parity (a CE and the write-back, or a UE in each walk), then
       that pass (nothing, or ``DOUBLE_BIT`` and suppression). Records, maps,
       hint window and counters as the model gives
     - H4, K5
   * - ``hint_resets``
     - light traffic that ends by word 20,000, half of the allocations
       cooperative and hinted every frame: a line reset of 16 line cycles at
       word 36,500, after which the pass of the frame it starts takes hints
       and its reports are discarded; a commit that sets coop on every plain
       allocation and clears it on the others, with all of them hinted; a
       port disabled, then the scheduler stopped, three frames each, with
       the hint window compared; a core reset in a back-to-back stream whose
       ``tvalid`` is held through it, with no handshake and no ``tready``
       from the first edge after ``rst`` rises to ``INIT_DONE`` and every
       held hint decided afterwards; then port 0 alone with every allocation
       and its boundary at 3,000 words, a hint for ``H + 1`` waiting for the
       running pass and one or two line resets just before the boundary,
       the overrun of each tick read from ``DBA_STATS``: the hint waits for
       the pass after one overrun tick and is late after two
     - K6, K7, resets and modes
   * - ``grant_once``, ``grant_once_lead1``, ``grant_once_lead2``
     - map lead 0, 1 and 2, 32 allocations a port on every port, one to an
       ONU, each granted from its assured words alone (fixed 0, assured 160 to
       256, no excess weight, a poll every frame, minimum grant 16), so that
       every pass grants it and every burst carries a report. Each allocation
       takes one volume of 64 to 1,168 words, a multiple of 16, in one of
       ``LEAD + 3`` consecutive frames and at a random port offset. Half of the
       allocations are plain. The other half are cooperative, and the volume
       is hinted for its map frame a frame ahead, in the last cycle before
       ``hint_frame`` passes the frame, or late. The last-cycle hint is the
       last admitted of a stream of 48 hints run across the tick, whose words
       fall by 16, so that an earlier hint taken in its place would grant words
       that never arrive. One, two or three reports in a row from the first
       burst after the volume are lost to a bad CRC or a missing burst. Every
       map holds a grant for the allocation, so each of these is a lost report.
       From the design's maps and the losses it placed, the test derives
       ``lost``, ``lgrant`` and ``floor`` for every pass as the specification
       defines them, and fails where the model's record of the pass (its
       ``lost``, ``floor`` and whether the grant was carried without a lost
       report) differs, or where a derived lost report is not one of the
       placed losses. The grant ledger takes every grant as the ONU
       fills it: each allocation must send its whole volume as data and fill no
       grant with idle words but a poll (16 words with nothing queued) and a
       lost-report grant (a grant of at most ``floor`` words in a map whose
       pass has ``lgrant`` set, as the fixed credit is 0). It must be granted
       exactly its volume, 16 words for each poll, the grants of its missing
       bursts and the idle words of its lost-report grants beyond the 16 that
       a poll would carry to an empty queue. A word granted twice, or idle
       words in any other grant, fail the run. Granted, offered, polls,
       missing-burst words and lost-report grants with their words are printed
       per class, and the passes with ``lgrant`` set, those of them without a
       lost report and the widest ``floor`` in frames in all.
       Pass 1 must leave no allocation short, the maps are compared with the
       model, and the test fails unless every hint timing, every loss and the
       tick of each stream was reached. Run on the release 1.2 RTL, lead 0
       passed and leads 1 and 2 failed (see Known issues)
     - review rows K1 and T2, grant accounting by map frame

SLA accounting
~~~~~~~~~~~~~~

``sla_mixed`` draws per port up to 128 allocations of every kind (fixed only,
assured only, fixed plus assured), each with no excess weight, with
non-assured excess, with non-assured and best-effort excess, or with
best-effort excess only. Fixed plus assured ranges from the minimum grant to
5,000 words and adds up to 88% of the port's budget after the overhead of every
allocation and burst. Weights are drawn from 1 to 255, poll intervals from 0
to 8 (1 to 4 for assured-only allocations, which would never report
otherwise), and each ONU owns one to three consecutive allocations. At the
``min`` set the ONUs run out before the allocations, and the last ONU owns
the rest (nine allocations on seed 1). Guard (16 to 24), minimum grant (16
to 48), capacity (36,000 to 38,880) and offset are drawn per port.
Allocations without excess weight are offered 1.5 to 2.5 times fixed plus
assured, a third of the smaller ones with excess offer less than fixed plus
assured, and the rest share what is left of 150% of the usable frame. The window is the 64 passes
that follow 16 frames of warm-up, in which every allocation has reported and
the initial credit is spent.

The grants are those of the reference model's passes, which record for every
allocation ``Pg`` (the guaranteed part), the total and the pass-1 demand that
they were computed from. Every map is compared with the model's, so these are
the design's grants. The ONU population counts the words that arrive in each
allocation's queue in each of the window's 64 frames (its offered rate, and
the fronthaul words of a hint source), so the offered load is the
testbench's own and not what the design or the model saw of it. The
judgement is made in ``dv/harness/eld_sla_window.*``, which ``sla_mixed``
(at every lead), ``sla_dual``, ``sla_coop`` and ``sla_64`` share:

* An allocation offered at least fixed plus assured in every frame of the
  window is owed ``64 * (fixed + assured)``. It is judged on every word it
  was granted in the window, guaranteed and excess, plus the fixed and
  assured credit that it carries out of the window less the credit that it
  carried in. It must receive at least 99% of what it is owed, and an
  allocation without excess weight must stay within 1% of it either way.
* An allocation offered less in some frame of the window is owed, in each
  pass, ``fixed + min(assured, sat0(demand - fixed))``, where ``demand`` is
  the pass-1 demand, and must be granted at least 99% of the sum over the
  window as guaranteed words.

The carried credit is counted because an allocation that pass 1 defers every
other pass takes two frames' credit at a time, so 64 passes can hold one
frame's credit more or less than they accrued, and pass 2 can grant as excess
what a later pass owes as guaranteed. An allocation offered in full is not
judged against its passes' demand, because after a bad or missing report the
pass-1 demand is the old occupancy less everything granted since, often 0,
and such a pass would owe the fixed words alone while the ONU still holds
the words. An allocation offered less is not judged against its offered load,
because that would count as shortfall the grants that a missing report moved
past the end of the window.

A run fails when an allocation was not in 64 passes of the window or its
arrivals were not counted in 64 frames. It prints, for all allocations and
again for the cooperative ones, the count judged each way and the worst of
each (the lowest and highest for those without excess weight), and the
offered-in-full figures without the carried credit beside them.

An allocation that is offered exactly its fixed plus assured and loses
reports is judged instead on the words that wait for a grant (``QueueGrowth``
in the same files), because the window would count as owed the credit that
it parked while it had nothing queued. After the burst of each map frame,
the waiting words are the words that have arrived less those that grants
have covered. A grant covers waiting words also when the ONU leaves its
burst missing, because the allocation received the bandwidth. The waiting
words are averaged over a period of the allocation's grants, from a grant
up to the frame before the next, once over the last whole period that ends
by its first lost burst and once over the last whole period of the run,
which must start at least 64 frames after the first lost burst and 16
frames after the last. The second average may exceed the first by at most
1% of 64 frames of fixed plus assured. Words that an event leaves waiting
for good raise the second average, and credit that the allocation could not
use while no words waited is owed nothing. A run fails when either period is
missing or lacks a sample.

Cover points
~~~~~~~~~~~~

Every run ends with ``COVER`` lines counted by the model: each burst class,
each error code by severity and record kind (which includes the report
outcomes, FEC-corrected codewords, poisoned packets, withheld maps, rogue
declarations, injected errors and table errors), packets closed with poison,
maps withheld and reports written, bursts by received rate and 25G payload
words whose bytes fall in two beats. The plan expects, over the suite, a nonzero
count for every burst class (rate mismatch included), bursts at each rate, 25G
words across beats, every report code, every ranging outcome code
(``RNG_NONE``, ``RNG_ONU``, ``RNG_CRC``, ``RNG_LOST``), ``FEC_CORRECTED``,
``POISONED``, ``MAP_WITHHELD``, ``ROGUE``, ``INJECTED`` of each kind, and
``SINGLE_BIT`` and ``DOUBLE_BIT`` on each table (the hint table included), and
every outcome of a hint: admitted, late, out of range, waited, replaced (an
admitted hint written over a valid slot of the same allocation and parity),
ignored, suppressed (an allocation suppressed by an uncorrectable hint slot)
and passed by a raised lead (a waiting hint made late by a raised
``MAP_LEAD``). ``ranging@min.1`` provides the ranging codes. ``EV_LOST`` has no cover point, because no top-level stimulus
has been found that loses a lane error (see Known issues), and neither has
``RPT_DROPPED``, because the specification says that a report is never
dropped in operation. That makes 45 expected points. Partial grants,
deferrals and rotation moves are covered by the exact map comparison in
``sla_64`` and ``all_ports``, and are not counted
separately. So are the cases of the state entry's record, a fresh report
with ``LEAD + 1`` maps in the record, the running sums across lost reports
and the record cleared by ``gap``, which ``grant_once`` and
``report_gap_record`` check besides the map and state comparison. Their
stimulus reaches the counted points ``RPT_CRC``, the class missing and the
hints admitted, replaced and late. ``lost_reports`` and ``grant_once``
reach the rules of report age and lost reports in the same way, and the map
comparison checks their grants. ``make coverage`` runs the top-level
tests of ``COV_TOP_TESTS``
(every ``@min`` entry), and ``dv/coverage/cover_points.py`` fails it when an
expected point, taken from the encodings of the specification, has no count.
Line and branch coverage and the SystemVerilog cover properties of the
checkers are counted over the unit tests alone, so a cover property that only
a top-level run reaches is listed as not hit in its summary. On this RTL
``make coverage`` found every one of the 35 cover properties hit, among them
``c_skip_waits`` (once, in ``sup_lane``).

The ``dba`` unit test counts the cases of the report age, the lost-report
grant, the credit caps and ``gr3`` itself, and fails when any of them has no count. They are
not among the points that ``make coverage`` counts. The state checker
bound in the test has cover properties for the same rules
(``c_state_age_lost``, ``c_state_age_kept``, ``c_state_gr3_written`` and
``c_state_gr3_mark``), which the coverage summary lists. The cases that the
test counts are the following:

* a lost report granted the assured rate beyond the fixed credit on an empty
  estimate
* a lost report granted its floor of one, two, three and four frames
  (``t.since`` 0 to 3), and of four frames with ``t.since`` above 3
* fixed and assured credit held at the cap of four frames, and a grant that
  spends more than three frames of a credit
* a lost report owed through ``gr3`` at lead 2
* a lost report of an aged entry, without the floor
* a lost report at ``age`` 15 under ``AGE_LIMIT`` 15, which is never aged and
  is granted the floor (an allocation that falls silent)
* a missing report that no grant owed, with ``age`` kept, also where the
  owed entry holds the mark 65,535
* ``gr3`` written as no grant for the mark 65,535, and written for inactive
  and suppressed allocations
* an owed report lost to an uncorrectable report slot at leads 0 and 2, and
  the floor that the next pass with no grant in flight takes on the raised
  ``age``
* a good fresh report that an allocation suppressed by its SLA entry does not
  take, with ``age`` raised
* a suppressed allocation owed no report, and an inactive one owed a report,
  each with ``age`` kept
* assured credit granted on the estimate of an aged report
* the excess of an aged report held at the hinted words
* an aged report granted its fixed credit or a poll once its estimate has run
  out
* a sum at its limit, with both demands at the hinted words

Results
-------

The figures below are from the runs of ``make test`` and ``make regress`` on seed 1 under
Verilator, on the ``max`` set. Each is printed by the run on a line that
starts with ``RESULT``. Every figure of ``sla_mixed`` printed as 1.0000 at
map leads 0, 1 and 2, because the budget left after fixed plus assured
covered every pass (no pass granted less than it owed and none was deferred)
and some allocations with excess weight got no excess.

.. list-table::
   :header-rows: 1

   * - Measure
     - Run
     - Result
     - Target
   * - report-to-grant latency
     - ``latency@max.1``
     - 1.397 frames
     - 2 frames
   * - ``PASS_CYCLES``, every allocation cooperative and hinted
     - ``pass_cycles@max.1``
     - 25,999
     - 48,000
   * - cycles from the first handshake until every one of 8,192 hints for one
       frame is admitted, scrubber at its reset interval, worst of 2
     - ``hint_rate@max.1``
     - 8,207
     - 10,000 (8,256 by the specification)
   * - burst faults in the class the model gives and the injection intended
     - ``faults@max.1``
     - 1,056 of 1,056
     - 99.9%
   * - CRI after a stuck laser, worst of 10
     - ``rogue@max.1``
     - 1.931 frames
     - 2 frames
   * - total grant over 64 passes with the carried credit, allocations
       offered in full without excess weight, lowest and highest, as a share
       of fixed plus assured
     - ``sla_mixed@max.1``
     - 100.00% and 100.00%, 264 allocations, the same at map leads 0 and 2
     - 99% to 101%
   * - total grant over 64 passes with the carried credit, allocations
       offered in full with excess weight, worst, as a share of fixed plus
       assured
     - ``sla_mixed@max.1``
     - 100.00%, 504 allocations, the same at map leads 0 and 2
     - at least 99%
   * - guaranteed words over 64 passes, allocations offered less than fixed
       plus assured, worst, as a share of what their passes owed
     - ``sla_mixed@max.1``
     - 100.00%, 256 allocations, the same at map leads 0 and 2
     - at least 99%
   * - grants over 64 passes with the carried credit, excess included, worst
       allocation, as a share of fixed plus assured (one shared SLA class)
     - ``sla_64@max.1``
     - 126.5%
     - at least 99%
   * - frames from a burst to the first map with its drift correction,
       worst of 16,384
     - ``drift_full_load@max.1``
     - 2 frames
     - ``2 + LEAD`` frames
   * - payload at 150% load with 20% backpressure
     - ``all_ports@max.1``
     - 12,288 packets and 128,652 beats compared, none lost or reordered
     - nothing lost, order kept per port

Known issues
~~~~~~~~~~~~

``KNOWN_FAILING`` lists ``report_gap_record@max.1``, a timing fault of the
test (see the README's known issues).

``grant_once`` was run on the release 1.2 RTL and model, which agree on
every map. It passed at lead 0 and failed at leads 1 and 2 at every set,
because a fresh report subtracts only the latest pass's grant while
``LEAD + 1`` maps were built after the report's frame (review row K1). The
excess below is the words granted beyond the volume, the polls and the
grants of missing bursts, all of them filled with idle words.

.. list-table::
   :header-rows: 1

   * - Run
     - Volume offered
     - Granted
     - Polls (16 words)
     - Missing bursts
     - Excess
     - Allocations with idle words beyond a poll
   * - ``grant_once@min.1``
     - 17,136
     - 25,584
     - 360
     - 2,688
     - 0
     - 0 of 32
   * - ``grant_once_lead1@min.1``
     - 17,824
     - 34,880
     - 394
     - 2,688
     - 8,064
     - 30 of 32
   * - ``grant_once_lead2@min.1``
     - 18,400
     - 39,648
     - 478
     - 3,248
     - 10,352
     - 30 of 32
   * - ``grant_once@mid.1``
     - 68,784
     - 100,320
     - 1,432
     - 8,624
     - 0
     - 0 of 128
   * - ``grant_once_lead1@mid.1``
     - 69,472
     - 138,336
     - 1,717
     - 8,624
     - 32,768
     - 117 of 128
   * - ``grant_once_lead2@mid.1``
     - 70,048
     - 155,232
     - 2,062
     - 9,184
     - 43,008
     - 117 of 128
   * - ``grant_once@max.1``
     - 137,200
     - 200,624
     - 2,856
     - 17,728
     - 0
     - 0 of 256
   * - ``grant_once_lead1@max.1``
     - 137,888
     - 276,880
     - 3,433
     - 17,728
     - 66,336
     - 231 of 256
   * - ``grant_once_lead2@max.1``
     - 138,464
     - 310,032
     - 4,130
     - 18,288
     - 87,200
     - 231 of 256

At lead 1 the first allocation, a plain one with a volume of 64 words and no
lost report, was granted 32 words in map frame 12 with 16 queued. Most of
the allocations without excess were cooperative, with the hint admitted a
frame ahead and a volume within their credit, so the volume was granted whole
in its own map frame and no report showed it (both such allocations at
``min``, all 11 at ``mid`` and 21 of 25 at ``max``). The offered volumes
differ between leads because the frames of the stream hints differ.

``report_gap_record`` failed on the release 1.2 RTL with 104 of 736 grants
outside their queue and credit at ``min``, 421 of 2,944 at ``mid`` and 909
of 6,272 at ``max``, from the first map after each gap. There the
allocations with assured 160 were polled with 16 words while
1,000 hinted words were queued, because release 1.2 keeps no hinted words
that a pass could not grant. ``table_stored_dba`` failed on its reads of
the second state window, which release 1.2 answers with DECERR, and on the
CE count of the two host reads of a single-bit entry, one of which returned
DECERR.

``line_reset_short@mid.1`` and
``line_reset_walk@mid.1`` failed while a report of frame ``F + 1`` could
replace one of frame ``F - 1`` before pass ``F`` read it. After a reset of 16
line cycles at 16, 64, 250 and 499 words, the maps of the pass whose boundary
the reset took granted ports 1 to 3 only their fixed 40 words against the
model's 76, and the state entries showed those allocations at age 1. The
specification now has ingest discard every report of the frame that a line
reset starts, the design does so, and both tests pass on ``min`` and
``mid`` with the model unchanged in its passes. At the ``max`` set, where they
run in ``make regress``, both were run by hand once and passed
(``line_reset_short`` at all four offsets, ``line_reset_walk`` at all three
leads).

``report_gap@min.1`` was run on the design before the gap count was added. The
port's passes stopped at tick 8 and restarted at tick 261 (253 ticks without a
pass), and pass 262 kept the reports of frame 7 in the slots of parity 1,
whose stamp 7 matches frame 263. Pass 264 took them as fresh: the state entry
of allocation 0 read back at age 0 with occupancy 1,818 (frame 7's report),
where the model, with ``gap`` set in passes 261 and 262 and the slots emptied,
has age 4 and occupancy 1,373. The state entries after passes 261 to 263
matched the model. With the count the test passes.

The ``sup_lane_pend`` unit test places the next burst's delimiter 1 to 3
words after the search window of a missing burst of three or four allocations
with a preamble of 63, and the line goes on at its usual rate (the first case
sends the words up to that delimiter back to back). Before the entry queue, the
new walk waited behind the missing burst's drain while its first words arrived,
``a_no_pending_word`` failed, and that burst's reports and payload were taken
from the wrong words. Under the simulator, 4 entries arrived during 3 waits and
2,317 errors followed, and under Verilator the run stopped at the first failure
of the assertion. With the queue the test passes under both simulators with no
error: 3 walks waited and 3 entries were queued under the simulator, 2 and 2
under Verilator. The ``sup_lane`` phase of queued words held 5 falls and 2
walks behind earlier entries. With the queue's fall sent straight to the
parser instead, on a copy of the RTL, that phase failed on a report out of
order.

The ``sup_lane`` phase of queued words after a walk places the port's boundary
2,400 words after the line's frame start and sends the line back to back from
a missing burst's window end, so the entries of a walk's wait stay queued after
the walk ends. A second missing burst's drain is then handed into the queue,
and a line fall a few words later, which cuts the next frame, holds back the
tracker's drains of the remaining bursts and the line-reset marker until the
queue is empty. Further frames cut a walk that waits with the fall queued
behind its words. The phase fails unless each of these cases is reached and
three entries wait. The order checker bound into every entry queue compares
the parser's entries, falls and hands with those that the queue took, in
order and field by field, and bounds the queue at three entries.

The ``sup_lane`` overflow phase drives the entry queue past its room, which
operation never does. Three walks wait behind the drain of a walk that the
next delimiter ended short of its last allocation, with the reports held back
and the line running on, so the fourth entry of each wait finds three
waiting. The walks end truncated, rate mismatched and overlapping, the six
reports of their allocations record ``RPT_DROPPED``, and the burst after each
and the next frame are checked. The testbench clears the order checker's
``depth_check`` for that phase only, because ``a_entry_depth`` states that
operation never overflows. ``$assertoff`` would serve under the simulator, but
Verilator applies it to every assertion. On a copy of the RTL whose queue
pushed without a room check, as before, the phase failed at
``a_entry_overflow`` under both simulators. With the queue's checkers unbound
as well, it failed under Verilator on a report of the waiting burst's
allocation (3448) where that of the burst after it (3450) was due. With the
parser's report drops removed, it failed on an ``RPT_DROPPED`` not seen.

The weaknesses below are known and not yet covered.

* ``grant_once`` counts a grant of 16 words to an empty queue as a poll, so
  a design that overestimated the queue by exactly the minimum grant would
  pass its own check, and only the map comparison with the model catches
  that. In the same way, in a map whose pass has ``lgrant`` set a grant of up
  to ``floor`` words passes the test's own check whatever the queue, so an
  overestimate there is caught only by the map comparison. Every map of the
  test holds a grant for the allocation, so ``lgrant`` holds only with a lost
  report and ``floor`` is one frame of assured words. A lost-report grant
  carried into a pass after a deferral, a withheld map or a skipped pass, and
  a floor of more than one frame, are derived by the test but not reached by
  its stimulus. The population takes
  arrivals at frame granularity, so the volumes sweep the frame in which they
  arrive and, through the port offsets, the place of the burst in the line
  frame, not the word at which they arrive.
  Pass 1 defers nothing in the test, because a partial grant would leave
  queues that are not multiples of 16 and polls that are not decided, so a
  deferred hinted allocation (review row H2) is left to ``sla_coop``.
* ``report_gap_record`` can show a stale record only in a design that
  neither clears the record after a gap nor shifts it at every pass.
  A design that shifts it has moved every entry from before the gap out of
  the record by the first fresh report after it. The state entries read
  through both windows after each pass show a record that was not cleared,
  against the model's. No hints are sent for the maps of the two passes
  with ``hgap`` set after a gap, so the test does not show that a hint
  that ``hgap`` drops stays out of the record and ``hsince``.
* No test places a stored error in the state entry's record (bits 217 to
  128), because the injections flip data bits 0 and 1.

* The model supervises a frame at the next frame's hook, so a record read in
  mid-frame under traffic can show errors that the model has not yet logged.
  ``coop_hints`` therefore compares the records only after the traffic has
  stopped, and the hint counters, which do not depend on supervision, after
  each lead.
* The end of a pass's hint reads is known only from ``PASS_CYCLES``, within 4
  cycles, so a design that admitted a hint of the pass's parity up to 4
  cycles early, or kept it waiting up to 4 cycles late, would pass. While the
  scrubber is enabled every wait of up to 32 cycles is accepted as a full
  write queue, so ``hint_rate`` checks only its total. No test sends
  back-to-back hints while a stored injection on the hint table is taken,
  and no test reads the hint window during a back-to-back stream, so the
  write queue is never seen full.
* The frames of ``hint_stale`` without passes are made short by line resets,
  with the scheduler stopped. Passes of both parities run again from map
  frame ``H + 250``, so the hint gap count is low when the pass that builds
  ``H + 256`` reads the slot, and a design that kept the slot would grant the
  hint there.
* A host read of the hint window while a pass of the slot's parity may run on
  its port, or while an admitted hint for the slot is on its way, is not
  compared. Tests read the window at line word 33,000 and later.
* The tick came 10 core cycles after the line's frame start in every run, and
  the model would accept it anywhere up to 101 cycles after.

* The ``sup_lane`` overflow phase ends each waiting walk in the middle of the
  drain ahead of it. No test overflows the entry queue in the cycle in which
  that drain takes its last allocation, or while other drains are queued
  ahead of the waiting walk, so the parser's two other ways of queuing the
  walk's drain are unreached.

* A pass reads a port's ONU entries at times of its own, from the port's
  boundary to the end of ``PASS_CYCLES``, so a host write to an ONU entry of a
  port in the running pass may or may not reach that pass's map. The model
  reports such a write as an outcome it cannot predict, which fails the run,
  and tests write ONU entries of a running port only after ``PASS_CYCLES``.

* ``table_errors_busy`` checks that the other clients leave an armed read
  injection (kinds 1 and 2) to pass 1. No test arms one between a port's
  pass 1 and its pass 2, because the specification gives no time for either
  within the pass.
* ``table_stored`` reaches the copy-back, read-modify-write, host-read and
  scrubber paths through stored errors, on the SLA and ONU tables. Its
  boundaries lie past the tick's slack, because port 0 is left out of one
  tick, and the model takes the enable that the register holds at the
  boundary, not the one that the lane took at the tick. With port 0's
  boundary at the frame start the lane checked the frame of the map already
  sent while the model discarded it. The model does not predict when the scrubber
  reaches an entry: the test tells it that a walk happened in a span, and
  keeps single-bit errors that the scrubber may meet out of the entries that
  pass 1 reads. A scrubber write-back cancelled by a host write cannot be
  told from one made before that write, so the test shows only that no
  write-back ever replaced the newer write, and counts the scrubber reads
  that fell between the two writes. The model records ``COPY_FORCED`` with
  the index and bank of the active entry that failed the check, as the
  specification's "recorded with its index" is read here. The specification
  gives no time for a drift update's write, and the model takes it as made
  within 1,000 words of its burst's end, so that a host write to the ONU
  entry later than that replaces it.
* ``table_stored_dba`` meets stored errors in the report table only where
  the model can place them. The model takes a frame's reports at the next
  frame's hook, together with the pass that reads and empties them, so a
  host read or a scrubber walk over a slot that ingest's write made bad
  between those two points is not run. Host reads and the scrubber meet
  errors that a pass's clear stored, in the slots of an allocation that is
  never enabled, which no report rewrites. The pass's read of such a slot
  records ``DOUBLE_BIT`` but changes no map, because the allocation is not
  granted anyway, and suppression in the map is shown for a slot that ingest
  made bad and for the state table. With fixed grants only, the correction
  of a single-bit report slot shows only in the state entry's occupancy,
  while that of a state entry shows in the map through the fixed credit.
  The scrubber spans hold at least two walks of every table: two frames for
  a slot that no pass reads in between, and for a state entry, which every
  pass writes while its allocation is granted, a frame in which port 0 is
  left out of the tick. The delay that a ranging write dropped with
  ``RMW_DROPPED`` leaves cannot be seen from the ports, because the entry
  answers SLVERR until it is rewritten and no pass reads the entry of an
  ONU without allocations. The test checks the record, ``RANGING`` and the
  bad entry instead. A scrubber write-back that takes an injection is not
  run at the top level, because the model does not know how many of the
  span's later walks meet the error that the write-back stores. The
  ``table_ctrl`` unit test runs it, with and without a write that cancels
  the write-back.
* No payload error was lost in ``payload_storm``: a port's allocations end at
  least 18 words apart, and the record kept up with one ``POISONED`` and one
  ``ALLOC_DROPPED`` error each time beside a run of corrected codewords. This
  is what the specification states, and the payload path's ``EV_LOST`` is
  therefore reached in no test. Every run asserts that the payload path loses
  no error (``a_no_payload_loss``).
* The class check leaves open a frame whose port was disabled at its tick
  while the port's boundary lies within the tick's slack (64 words), because
  the lane may find the port still enabled at the boundary and check the
  frame of the map already sent.
* Line resets are placed after ``FRAME`` shows the tick of the frame being
  cut, because a frame start sampled in the last 4 line cycles before the
  reset may or may not reach the core (and every lane with it). A boundary
  nearer the frame start than that (8 or 9 line words in the runs) is not
  cut before it. The ``up_input`` unit test covers resets at each core cycle
  around a frame start.
* ``line_reset_short`` and ``line_reset_short_lead0`` place the reset in the
  cut frame's quiet window. A reset that cuts a burst leaves the samples of
  its last 4 line cycles free to be lost with the input FIFOs. The model
  takes every earlier word as received and reports a burst that reaches into
  those 4 words, or a monitored position with signal among them, as
  undecided, which fails the run. ``line_reset_walk`` cuts inside a burst,
  with every report word and allocation end at least 8 words from the
  reset. It tells the model that it settles cut packets itself. The model
  then lists, instead of an undecided burst, the packet of a burst whose last
  4 words before the reset hold only payload words of one allocation, with
  at least one of its words before them and no delimiter or codeword mark,
  together with the fewest words that the design may forward. The test takes
  the design's packet when it lies within that bound. A reset with a report word among
  the last 4 words, where the lane may hand the report or discard it, is
  not run at the top level.
* A drift step of 1.5 guard cannot be found in one step, because the search
  margin must stay below the guard. ``drift_tracking`` applies it in steps no
  larger than the margin.
* The class check assumes that the design records a burst's class within
  40 words of the burst's expected end plus ``margin`` and ``release``,
  because the specification gives no latency for it. Its other-CE count
  comes from the model, so it also fails wherever the model supervises a
  frame other than the design's.
* Only ``ranging``, ``map_lead`` and ``windows`` run windows longer than the
  frame.
* The model does not predict which lane errors are lost, because the
  specification gives no rate at which a record takes a lane's errors. A
  test whose stimulus can fill a lane's queue allows losses on the port.
  ``LOST_EVENTS`` must then never fall, and the test checks each quiet
  interval: the lane CEs that the model expects equal the rise of the CE
  counter plus the rise of ``LOST_EVENTS``, and the record holds ``EV_LOST``
  exactly when the count rose. Once the stimulus ends, the test settles the
  count, which must then hold. On every other port ``LOST_EVENTS`` must read
  0, the final counter check of a run reads it, and a port record that holds
  ``EV_LOST`` fails the run with a message that names it. In ``event_storm``
  at ``min`` and ``mid`` no lane error was lost: a run of one-word codewords
  brings one error a line word, about 0.65 a core cycle, and the lane kept
  up. A nonzero
  ``LOST_EVENTS`` and ``EV_LOST`` are therefore reached only in the
  ``sup_events`` unit test, which counts the events that find their queue
  full and checks the lane's count against it, and in the ``regs`` unit test,
  which checks that the register reads that count. The balance was shown to
  fail on a copy of the model that expects one CE more per interval:
  ``event_storm@min.1`` then failed (exit 1) in each of its 6 storm
  intervals.
* ``IN_OVERFLOW`` and ``RPT_DROPPED`` do not happen in operation, and the
  model never expects them, so a design that records one fails the record
  comparison. An input FIFO fills only with the core clock below its rate,
  which the harness does not run. ``IN_OVERFLOW`` is reached in the
  ``up_input`` unit test, which slows the core clock. No test reaches
  ``RPT_DROPPED``.
* ``MAP_TRIMMED`` is modelled (trim at ``U`` with at least 16 words left,
  otherwise drop, and drop past 512 allocations or 256 bursts). The DBA's
  accounting rules such a grant out and no port stimulus reaches it, so the
  harness fails a run in which the model's own DBA produces one. The ``map``
  unit test reaches it.
* ``buffer_overflow`` opens the output only in a long quiet window, and only
  with one port receiving. With several ports receiving at once, which port's
  beats the output stage holds is left to the round-robin, so a full buffer
  there is undecided for the model.
* The model takes window responses, discovery entries and ranging outcomes
  when it supervises a frame, after the frame has ended. Tests read the
  discovery FIFO, ``RANGING`` and the ranged ONU entries only after the
  window's frames have been supervised, and a ranged ONU stays inactive until
  the host writes its entry, so the time of the ranging write against the next
  pass is not checked.
* ``RNG_LOST`` is modelled for a withheld own map, a remainder that no pass
  maps and a line reset during the window. Its time in the model is that of
  the next frame's supervision, not the moment the lane takes the next header.
  A window whose own frame the lane finds stale is not modelled. One whose
  port is disabled at its boundary is modelled and not tested, and only the
  unmapped remainder is tested.

Open questions
--------------

The specification gives the enable that a lane uses at a boundary: the one
that the latest tick took before the lane reached it, which at offset 0 is
that of the tick before. The model takes the register as it stands at the
boundary instead. The two agree unless an enable is written between a tick
and a boundary, or changes at a tick with the port's boundary at offset 0.
``report_gap`` writes the enables in the middle of a frame with every
boundary 200 words or more after the frame start, so both readings agree
there, and no test writes an enable between a tick and a boundary.
``map_lead`` and ``port_disable`` change an enable at a tick with port 0's
boundary at the frame start, and what they check has not been traced to
show which enable the lane took there, so the model's reading is a known
weakness there. The readings that were open before, among them the report of frame
``F + 1`` that could replace one of frame ``F - 1`` before pass ``F`` read
it, are settled in the specification, and the model follows them, including
an injected uncorrectable read of a slot, which empties a report of frame
``F + 1``.

The hint rules leave a few points to reading, and the model takes these:

* The specification gives no latency from a frame start to the core tick.
  The model takes the first cycle in which ``hint_frame`` shows the new value
  as the cycle after the tick, and accepts the old value for up to 101 core
  cycles after the line's frame start (64 words and a margin). Only ticks
  that advance ``H`` matter for hints, and those are visible.
* ``PASS_CYCLES`` is taken as the number of cycles from the tick to the cycle
  in which the pass stops reading its hint parity, within 4 cycles either
  way, since the specification does not say whether the tick's cycle or the
  cycle in which ``STATUS`` bit 2 clears is counted.
* A register read is "accepted" at the AXI4-Lite address handshake, which the
  harness does not record. The model takes the cycle in which the harness
  raised ``arvalid`` as the earliest acceptance, so a hint decided from 2
  cycles before that cycle to the response leaves ``HINTS`` and
  ``HINT_DISCARDS`` [31:0] uncompared.
* The specification bounds neither how often nor how long a full write queue
  makes a hint wait. The model allows such a wait only while the scrubber is
  enabled, a host access to the hint window is in flight or ended within 16
  cycles, or a stored injection on record 12 is waiting or was taken within 8
  cycles, and fails a run of more than 32 such cycles in a row.
* An allocation that is not suppressed but inactive (``enable`` clear or its
  ONU inactive) with a hinted slot counts as ignored, because the rule counts
  as used only an allocation that is active and cooperative.
* ``HINT_USE`` [31:0] is the sum over every port of the latest pass, and a
  pass that visits no port but advances ``H`` ends with 0 used.
* A hint taken in the cycle before the first clock edge of a core reset is
  lost with the reset and counted nowhere.
* The figure of ``hint_rate`` runs from the first handshake of the batch to
  the decision of its last hint, so a batch with no wait measures exactly
  the number of hints.
