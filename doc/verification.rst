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
       outcomes, report ingest, payload packets, error records and interrupts
   * - ONU population
     - ``dv/harness/onu_population.*``
     - per-port ONUs and allocations from a seed, queues with offered load,
       bursts at the mapped positions, reports with the real occupancy, logged
       burst faults, discovery and ranging responses at each ONU's round trip
       (into the next frame where they reach it), and ranging answers that are
       missing, from another ONU, with a bad CRC or cut short
   * - Harness
     - ``dv/harness/eld_harness.*``
     - clocks, resets, AXI4-Lite master, map and payload receivers with random
       ``tready``, stream rule checks, cycle watchdog, and a failure for every
       bound assertion that fires after the power-on reset has reached the
       flops
   * - Port setup
     - ``dv/harness/eld_setup.*``
     - one description of a port's ONUs, allocations (a shared SLA class or
       one given per allocation, offered rates, owners) and port registers,
       written by one function that every test calls
   * - Tests
     - ``dv/harness/eld_tests.cpp``, ``eld_tests_review.cpp``,
       ``eld_tests_reports.cpp``, ``eld_tests_ranging.cpp``,
       ``eld_tests_behaviours.cpp``
     - named scenarios with fixed seeds

The core clock (480 MHz) and the line clock (311.04 MHz) are generated from one
time base with half periods of 81 and 125 units, which is their exact ratio, so
a frame is exactly 60,000 core cycles. The line clock starts at an odd phase so
that the two rising edges never coincide.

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
* A record's IERR, SERR and ADDR must match one of the errors of the highest
  severity recorded, taken among those within 6,000 line words of the first
  one, because the relative delay of different sources is not specified.
  ADDR is compared only where the specification defines it.
* Where the specification can be read two ways (see Open questions), the
  record model keeps one copy per reading and accepts the design if it matches
  either.

Host writes that change pass inputs are made only while the scheduler is
stopped, or for tick-sampled registers (``COMMIT``, ``CTRL``, port ``CTRL``,
``WINDOW``) away from frame starts. The host master holds every access between
line word 37,500 and word 900 of the next frame for this reason.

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
Verilator and those of ``TOP_TESTS_SIM`` under the simulator as well, together
with the model's own programs ``model_tests`` and ``model_loop``. One run by
hand looks like this:

.. code-block:: sh

   make build/harness/max-vl/eld_harness
   build/harness/max-vl/eld_harness +test=one_port +seed=1

Every run prints its progress and ends with ``TEST PASSED`` (exit 0) or
``TEST FAILED`` (exit 1). A run stops with an error when the cycle watchdog
(400 frames, ``ELD_WATCHDOG_FRAMES`` overrides it) or a wait limit expires.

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
       address 0x070 (answered DECERR)
   * - ``ELD_AXI_W_SKEW=N``
     - the write data leads (N < 0) or trails (N > 0) the write address by N
       cycles instead of a random skew from -2 to 2
   * - ``ELD_LINE_RELEASE_DELAY=N``
     - power-on releases the line reset N core cycles after the core reset
       (2,000 by default; ``resets`` also checks a release after 8 cycles)
   * - ``ELD_TRACE_AXI``, ``ELD_TRACE_FRAMES``
     - print every host transaction, or stream counts at every frame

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
       outcome with its address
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
     - ``PASS_CYCLES`` with every allocation of every port enabled, fails above
       48,000
     - pass-time target
   * - ``resets``
     - line reset alone in the quiet window, ``LINE_UP`` clear during it and a
       read right after it; core reset alone in mid-traffic with ready and
       ``tvalid`` low while it is asserted and a read presented at its release;
       traffic checked again afterwards
     - reset requirement
   * - ``sla_64``
     - 64 frames at 150% load with 5% corrupted and 5% missing reports, every
       allocation granted at least 99% of fixed plus assured
     - SLA target, R4
   * - ``faults``
     - burst fault campaign (missing, early and late swept across the window,
       truncated, laser on through the guard, second delimiter); class counts
       per port and frame compared exactly with the model, fraction of
       injected faults in the right class printed and held to 99.9%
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
   * - ``sla_uncorrectable``
     - a double-bit error on a pass-1 SLA read: the allocation is not granted
       and a UE with its index is recorded
     - R9, in part
   * - ``port_disable``
     - a port disabled and re-enabled in mid-traffic, every other port's maps
       arrive every frame
     - R10
   * - ``buffer_overflow``
     - payload output held off across several allocations: each allocation is
       complete, closed with poison, or dropped whole, with a UE in the port
       record
     - R11
   * - ``axil_rules``
     - DECERR, SLVERR, read-only writes, ignored address bits, SLA staging,
       write-back clear racing an injected error, injected UE and CI raising
       FHI and CRI, a write and a read presented in the same cycle
     - records and register map
   * - ``table_errors``
     - single- and double-bit injections into each table's pass-1 read: CE or
       UE with the entry index, suppression, state zeroed
     - table errors
   * - ``sla_commit``
     - SLA rewrites and commits on every port under traffic, model-exact maps
     - commit corner case
   * - ``windows``
     - discovery and ranging windows and a larger quiet interval in the layout,
       and the ``RNG_NONE`` outcome of an unanswered ranging window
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
       ``DISCOVERY_SN`` and ``DISCOVERY_INFO``), and a window of 60,000 words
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
   * - ``rogue_stays_on``
     - a laser switched on at word 20,000 and left on for four frames under
       full load, at ``rogue_count`` 1 and 2: a ``ROGUE`` CI in every marked
       frame from the count-th one with the ADDR the model gives, a
       write-back clear while it stays on clears CI and ``irq_cri`` until the
       next frame's declaration; after the laser stops, no declaration, and
       CI and ``irq_cri`` held until the record is cleared
     - rogue detection, R6
   * - ``table_scrub_dba`` (unit test)
     - single- and double-bit errors planted in both SLA banks and the DBA
       state table through the RAM models: idle walks at intervals 5 and 9
       with the read pacing checked, then DBA reads and pass-2 writes, host
       writes of whole shadow entries and commits with copy-back at
       intervals 5, 6, 8 and 7; every single error corrected with a CE,
       every double error reported and left, ``COPY_FORCED`` for every double
       error copied, write-backs that met a newer write cancelled
     - scrubber on the SLA and state tables

Cover points
~~~~~~~~~~~~

Every run ends with ``COVER`` lines counted by the model: each burst class,
each error code by severity and record kind (which includes the report
outcomes, FEC-corrected codewords, poisoned packets, withheld maps, rogue
declarations, injected errors and table errors), packets closed with poison,
maps withheld and reports written. The plan expects, over the suite, a nonzero
count for every burst class, every report code, every ranging outcome code
(``RNG_NONE``, ``RNG_ONU``, ``RNG_CRC``, ``RNG_LOST``), ``FEC_CORRECTED``,
``POISONED``, ``MAP_WITHHELD``, ``ROGUE``, ``INJECTED`` of each kind, and
``SINGLE_BIT`` and ``DOUBLE_BIT`` on each table. ``ranging@min.1`` provides the
ranging codes. Partial grants, deferrals and rotation moves are covered by the
exact map comparison in ``sla_64`` and ``all_ports``, and are not counted
separately. ``make coverage`` runs the top-level tests of ``COV_TOP_TESTS``
(every ``@min`` entry), and ``dv/coverage/cover_points.py`` fails it when an
expected point, taken from the encodings of the specification, has no count.

Results
-------

The figures below are from the runs of ``make test`` on seed 1 under
Verilator, on the ``max`` set. Each is printed by the run on a line that starts
with ``RESULT``.

.. list-table::
   :header-rows: 1

   * - Measure
     - Run
     - Result
     - Target
   * - report-to-grant latency
     - ``latency@max.1``
     - 1.262 frames
     - 2 frames
   * - ``PASS_CYCLES``
     - ``pass_cycles@max.1``
     - 17,697
     - 48,000
   * - burst faults in the class the model gives and the injection intended
     - ``faults@max.1``
     - 1,055 of 1,055
     - 99.9%
   * - CRI after a stuck laser, worst of 10
     - ``rogue@max.1``
     - 1.931 frames
     - 2 frames
   * - grants over 64 frames, worst allocation, as a share of fixed plus
       assured
     - ``sla_64@max.1``
     - 121.5%
     - at least 99%
   * - payload at 150% load with 20% backpressure
     - ``all_ports@max.1``
     - 12,288 packets and 129,727 beats compared, none lost or reordered
     - nothing lost, order kept per port

Known issues
~~~~~~~~~~~~

``ranging`` (every set), ``windows@min`` and ``map_lead`` (every set) fail,
and are listed in ``KNOWN_FAILING``, until the RTL follows the window rules of
the specification: a window longer than the frame runs into the next frame as
a remainder, responses are taken across the frame boundary, and every ranging
window records its outcome. The weaknesses below are known and not yet
covered.

* Fault injection into a table record reaches only the next pass-1 read, so
  the copy-back, read-modify-write and host-read uncorrectable paths cannot be
  reached from the ports. They are tested in the ``table_sla`` and
  ``table_ctrl`` unit tests only.
* A drift step of 1.5 guard cannot be found in one step, because the search
  margin must stay below the guard. ``drift_tracking`` applies it in steps no
  larger than the margin.
* ONUs beyond the reach of leads 1 and 0 are inactive in those phases of
  ``map_lead``. ``map_lead_held`` holds the map stream at lead 2 only.
* ``drift_all_onus`` runs at light load. With minimum bursts on every port at
  the end of a frame, several hundred ONUs can still wait for their drift
  write at the next pass, so a correction may show later than map
  ``F + 2 + LEAD``. This was found by reasoning and is not tested.
* ``rogue_stays_on`` sees each frame's declaration through a record cleared
  the frame before, so it cannot tell one declaration per marked frame from
  several, and no register counts declarations.
* The model has no buffer. ``buffer_overflow`` tells it which allocations the
  design closed with poison or dropped, and the model then expects the
  matching ``BUF_OVERFLOW`` or ``ALLOC_DROPPED`` record, so the choice between
  the two is checked only for consistency with the records.
* The model takes window responses, discovery entries and ranging outcomes
  when it supervises a frame, after the frame has ended. Tests read the
  discovery FIFO, ``RANGING`` and the ranged ONU entries only after the
  window's frames have been supervised, and a ranged ONU stays inactive until
  the host writes its entry, so the time of the ranging write against the next
  pass is not checked.
* ``RNG_LOST`` is modelled for a withheld own map, a remainder that no pass
  maps and a line reset during the window. Its time in the model is that of
  the next frame's supervision, not the moment the lane takes the next header.
  A window whose own frame the lane does not check (port disabled at its
  boundary, stale header) is not modelled, and only the unmapped remainder is
  tested.

Open questions
--------------

These readings of the specification are not settled. The model accepts either
where noted.

* The scrub rate is read per table, with the two SLA banks sharing one read
  every ``SCRUB.INTERVAL`` cycles, so a walk of the SLA table takes twice as
  long as a walk of the state table. ``table_scrub_dba`` holds the design to
  this reading.
* The position in a ``FEC_CORRECTED`` address is read as the timeline
  position of the codeword's first word, as for the burst classes. The bursts
  of ``fec_corrected`` arrive on time, where it equals the received position,
  so the reading is not tested for an early or late burst.
