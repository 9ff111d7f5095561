Build and test flow
===================

The Makefile at the top of the repository lints, elaborates, tests and
synthesizes the block. Every target writes its logs and results under
``build/``, which git ignores, and ``make clean`` removes it. ``make help``
lists the targets. The commands of the simulator and the synthesis tool are
kept in ``tools/``, whose ``README.rst`` names each tool and its version.

Make runs as many jobs as the machine has cores unless you give ``-j``
yourself.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
     - Output
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang on each shipped build,
       slang on every unit testbench and on the gate-level reset testbench,
       and Verible's format check of the RTL
     - ``build/lint/``
   * - ``make elab``
     - The synthesis tool's elaboration check of the full build
     - ``build/elab/``
   * - ``make test``
     - Every unit test under the simulator and under Verilator, every
       top-level test under Verilator and those of ``TOP_TESTS_SIM`` under
       the simulator
     - ``build/test/``, ``build/unit/``, ``build/harness/``
   * - ``make regress``
     - Every test of ``make test`` and the runs of ``REGRESS_TESTS`` and
       ``REGRESS_TESTS_SIM``, which CI leaves out, outside CI
     - as above
   * - ``make ci``
     - ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and ``mutants``
       in one make, each test run once
     - as above
   * - ``make coverage``
     - Line and branch coverage of the RTL over the unit tests and a chosen
       set of top-level tests, and the test plan's cover points
     - ``build/coverage/``
   * - ``make formal``
     - The SymbiYosys proofs and covers of ``dv/formal``
     - ``build/formal/``
   * - ``make mutants``
     - Every mutant of ``dv/mutants/table.csv`` against its test, and the
       equivalence proofs of the rows that have one
     - ``build/mutants/``
   * - ``make synth``
     - Synthesis of the full build at the ASAP7 slow corner, outside CI
     - ``build/synth/``
   * - ``make pnr``
     - Layout of ``eld_top`` at a reduced parameter set, at both corners,
       outside CI
     - ``build/pnr/<set>/``
   * - ``make pnr-eq``
     - Equivalence of each routed netlist with the RTL, outside CI
     - ``build/pnr/<set>/equiv/``
   * - ``make rtl-eq``
     - Equivalence of one module with its RTL at an earlier revision, at
       each shipped build, outside CI
     - ``build/rtl_eq/<module>/``
   * - ``make gates-test``
     - A top-level test of the min set's synthesized netlist, outside CI
     - ``build/gates/``, ``build/test/``
   * - ``make gates-reset``
     - The min set's netlist from unknown state through reset, outside CI
     - ``build/test/``
   * - ``make check-tools``
     - Checks that the tools are on ``PATH`` and prints their versions
     -

CI runs ``.ci/run``, which installs the Debian packages that the flow needs,
checks the tools, and runs ``make -k ci`` from an empty home folder with as
many jobs as the machine has cores.

``make ci`` runs every step in one make, so that each test runs once and serves
both the test summary and the coverage figures. It starts the harness builds
first. The ``mid`` and ``max`` harnesses wait for the ``min`` harness, whose
build puts the harness's own objects and the Verilator runtime into the
compiler cache, so that the three builds do not each compile them at the same
time. Each set's runs start once its harness is built.
Every Verilator build compiles its C++ in the job slots of that make, through
ccache with its cache in ``build/ccache`` where ccache is installed, so that
the Verilator runtime is compiled once for all builds. The unit testbenches are
compiled without optimization and as one file each, because most run for
seconds and their build time went to starting the compiler per file, except
those of ``UNIT_OPTIMIZED``, which run for minutes. The harness builds are
compiled by clang (``HARNESS_CXX``) with ThinLTO and linked by lld, and the
optimized unit testbenches by gcc with link-time optimization, so that the
runtime's assertion-control check, called twice for every assertion in every
evaluation, is inlined into the model. Clang's code runs the harness faster
than gcc's and compiles in less time, but clang does not build the Verilator
runtime's timing support, which the unit testbenches use. The simulator's
harness is compiled without optimization, because its runs spend their time in
the simulator. Each harness folder keeps the compile options of its objects in
``options``, and a build under other options removes the old objects first,
which make would otherwise link. The harness's tests include the
Verilated top's header only where they use its ports, so that they compile
alike for every parameter set and the cache serves every harness build.

A release must also pass ``make regress``, which runs every test of the
project: those of ``make test`` and the runs of ``REGRESS_TESTS``. These are
the ``max``-set runs other than those of ``all_ports``, ``pass_cycles``,
``hint_rate``, ``coop_hints`` and ``grant_once_lead2``, every run of
``sla_dual``, a few ``mid`` runs of the dual-rate tests, ``sla_mixed`` at map
leads 0 and 2 at ``max`` (CI runs lead 2 at ``mid``), and the runs moved out
of CI to keep its time (``sla_mixed``, ``faults``, ``rogue`` and ``latency`` at
``max`` and twelve of the longest ``mid`` runs), each of a test that CI still
runs at a smaller set. The Makefile gives the reason for each. No run is left
out of both.

Lint
----

Two builds of ``eld_top`` are shipped, and both are linted.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NUM_PORTS``
     - ``ONUS_PER_PORT``
     - ``ALLOCS_PER_PORT``
   * - full
     - 8
     - 256
     - 1024
   * - small
     - 2
     - 32
     - 64

Verilator reads ``rtl/eld_top.f`` with the SRAM macro models. Slang reads the
same files together with the bound checkers of ``dv/checkers.f``, and treats
every warning as an error. Each testbench is compiled by slang on its own
``tb.f``, where only errors fail. The gate-level reset testbench
``dv/gates/tb_gates_reset.sv`` is compiled against the RTL top at the full
build, and any warning fails, so that a port of ``eld_top`` that it leaves
unconnected fails the lint.

Every RTL file of ``rtl/eld_top.f`` and ``rtl/macro_models.f``, and every
header in their include folders, must be in the format that
``verible-verilog-format`` gives at its default settings. The check formats a
copy of each file and compares it with the file. It names every file that
differs or that Verible cannot read, and fails if there is one. To format a
file, run ``verible-verilog-format --inplace`` on it.

Verilator waivers go in ``rtl/lint_waivers.vlt``, each with its reason in a
comment on the line above it. A slang waiver is a ``-Wno-`` option, and needs a
reason in the same way.

Elaboration check
-----------------

``make elab`` reads the full build with the synthesis tool and fails on any
latch, combinational loop, undriven net or multiply driven net. The SRAM macros
are black boxes: their ports are taken from the models in
``rtl/macro_models.f`` and their bodies are not read. Another module can be
kept as a black box by adding it to ``ELAB_BLACKBOXES``.

Tests
-----

A unit test lives in ``dv/unit/<name>/`` with its top ``tb_<name>`` and its
file list ``tb.f``. It is compiled and run by the simulator, and built by
Verilator with ``--main --timing --assert`` and line and branch coverage and run
with a random initial state. A top-level test is a run of the C++ harness,
which is built with Verilator for each parameter set that a test names, and
with the simulator for the ``min`` set, from ``dv/harness/*.cpp`` and
``dv/model/*.cpp`` around ``eld_top`` with its bound checkers. The ``min``
harness of Verilator is built with coverage. Each run is
started as follows, where ``NAME`` and ``SEED`` come from the test's entry::

   eld_harness +test=NAME +seed=SEED +verilator+rand+reset+2 +verilator+seed+SEED

Tests are listed in the Makefile, one a line. A unit test is entered in
``UNIT_TESTS`` as ``name`` or ``name.seed``, and a top-level test in
``TOP_TESTS`` as ``test@set.seed``, where the set is ``min``, ``mid`` or
``max`` (see ``doc/verification.rst``). Top-level tests run under Verilator,
and those also entered in ``TOP_TESTS_SIM`` run under the simulator too, and
those of ``REGRESS_TESTS_SIM`` under the simulator in ``make regress`` only,
because the simulator's harness runs ten to twenty times slower. The
seed is 1 where none is given, and must not be 0. To add a test, you add one
line:

.. code-block:: make

   UNIT_TESTS += common_fifo.7
   TOP_TESTS += one_port@mid.3

A test passes when it exits with 0 and its log contains ``TEST PASSED``. A run
that takes longer than ``TEST_TIMEOUT`` seconds (1,800 by default) fails.
Every run writes ``build/test/<id>.log``, where the id is ``unit-<entry>-sim``,
``unit-<entry>-vl``, ``top-<entry>-sim`` or ``top-<entry>-vl``. You can run
one test by its id, for example ``make test-unit-common_fifo-vl``.

``make test`` runs all tests, prints a summary of every result and fails if
any test has failed or was not run that is not listed in ``KNOWN_FAILING``.
Each result line gives the run's wall time and, where ``/usr/bin/time`` is
installed, its processor time. A listed test
still runs and is reported as a known failure. Give each entry of
``KNOWN_FAILING`` its reason in a comment above it, as an id or as a pattern
such as ``top-smoke.1-%``. A build that fails leaves no binary, so the tests
that need it fail and the others still run.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL with Verilator.
The Verilator builds of the unit tests carry ``--coverage-line
--coverage-user``, so their runs in ``make test`` write the coverage files, and
every unit test counts. The harness is built without coverage: a ``min``
harness built with it took its runs a quarter longer, and the unit tests alone
pass the minimum by far (see the README for the figures). ``make coverage`` runs the unit tests and the top-level tests of
``COV_TOP_TESTS`` (the entries of the ``min`` set) that have not yet run. A run keeps its coverage file
only when it passes. The coverage files of the runs are merged with
``verilator_coverage``,
and the figures are printed and written to ``build/coverage/summary.txt``.
``dv/coverage/cover_points.py`` then checks the test plan's cover points in the
logs of the top-level runs (see ``doc/verification.rst``) and writes
``build/coverage/cover_points.txt``.

Only the files under ``rtl/`` are counted. Testbenches, checkers and the SRAM
models of ``rtl/macro_models.f`` are left out. So that code which no test
reaches counts as missed, every module under ``rtl/`` is also built with its
default parameters, and its points are merged with a count of zero.

Verilator places a coverage point on each block of statements and on each arm
of a decision. A point is identified by its file, line, column and kind, and is
hit when any instance of any parameter set reaches it. The two figures are
counted as follows:

* Lines: every point, blocks and arms alike.
* Branches: the arms of decisions, which are the ``if``, ``else if`` and
  ``else`` arms (an ``else`` that is not written has its own point), every
  ``case`` item and both sides of ``?:``.

Verilator labels some arms as line points, for example in combinational
blocks, so the kind of a point decides whether it is a branch, not its label.
A continuous assignment without ``?:`` has no point.

The target fails in the following cases:

* A build fails, or a run fails, times out or leaves no coverage file. Every
  build and run is still tried first, and no figures are printed.
* The total line or branch figure is below ``COV_MIN`` (90%).
* A cover point of the test plan has no count, or a top-level log has no
  ``COVER`` lines.
* An exclusion has no reason or matches no point, or the coverage file holds a
  line or a point kind that the summary cannot read.

.. list-table::
   :header-rows: 1

   * - File in ``build/coverage/``
     - Contents
   * - ``summary.txt``
     - Figures per file and in total, user cover points, and every point of
       the RTL and every user point that was never hit
   * - ``annotated/``
     - Sources annotated with the count of each point
   * - ``merged.dat``
     - Merged coverage of all runs
   * - ``<id>.dat``
     - Coverage of each run (``unit-<entry>-vl`` or ``top-<entry>-vl``), whose
       log is ``build/test/<id>.log``
   * - ``reference/build.log``
     - Build log of the reference points

A top-level run writes its coverage through the harness, which must call the
coverage write of the Verilated context at the end of every run when it is
built with coverage (``VM_COVERAGE``). The file is named by the
``+verilator+coverage+file+`` option, which the target passes.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions``, one a line, as a file, a
line or range of lines and an optional point kind (``block``, ``if``,
``elsif``, ``else``, ``case``, ``cond_then`` or ``cond_else``), followed by the
reason:

.. code-block:: text

   rtl/regs/eld_regs.v:360:case states 6 and 7 of the 3-bit state register are unused

An excluded point counts neither as hit nor as missed. Only code that cannot be
reached by design is excluded, such as a constant function that runs during
elaboration or the default arm of a state machine whose unused encodings are
never loaded. An exclusion that no longer matches a point, for example after
the lines have moved, fails the target until it is corrected.

User cover points
~~~~~~~~~~~~~~~~~

The ``cover property`` statements of the checkers and the bins of any
covergroup are counted from the merged file, because ``get_coverage()``
returns 0 under Verilator. The summary lists their hits per file, and those
never hit. They do not fail the target. The cover points of the test plan are
counted by the model in the top-level runs (see ``doc/verification.rst``).

Formal proofs
-------------

``make formal`` runs each task of ``FORMAL_TASKS`` with SymbiYosys from
``dv/formal`` and fails unless every task ends in PASS. A task that times out
(``FORMAL_TIMEOUT``) or ends undecided fails. Each proof is run at a small size
that the ``.sby`` file names, and its properties are also bound as concurrent
assertions in the unit and top-level tests.

.. list-table::
   :header-rows: 1

   * - Task
     - Design and size
     - Properties
   * - ``map_builder.prove``, ``.cover``
     - map builder, 2 ports, k-induction (unbounded)
     - layout of every map: order, guard, no overlap, capacity, slot limits,
       trailer last
   * - ``err_record.prove``, ``.cover``
     - one error record, k-induction (unbounded)
     - recording, replacement by severity, write-one-to-clear racing a new
       error, group status
   * - ``async_fifo.prove``, ``.cover``
     - asynchronous FIFO of depth 4 with two free clocks, k-induction with
       lemmas in the harness (unbounded)
     - nothing lost, duplicated or reordered, no overflow or underflow,
       progress within the synchronizer depth
   * - ``hint_admit.prove``, ``.cover``
     - hint admission, 2 ports and 8 allocations, the DBA and the hint table
       as free inputs kept to their rules, k-induction at depth 4 with lemmas
       on the write queue and register (unbounded)
     - no hint write reaches the slot parity that a running pass reads or
       whose clears are open, the pass's reads wait for the writes owed to
       its parity, the stream rule and the counts of every decision

Mutants
-------

``dv/mutants/table.csv`` holds one-line faults drawn by ``dv/mutants/draw.py``,
which picks the lines with ``shuf`` and each fault from a fixed list of
operators. The first 30 were drawn across the units (``make mutants-table``).
Later rows replace removed ones (``draw.py --refill``) or are drawn on the RTL
lines changed since a given revision (``make mutants-table-changed``), half of
them in control logic, and a draw only adds rows. A row gives the file and
line, the old and new text and the unit test that must catch it. ``make
mutants`` runs ``dv/mutants/run.py``, which first runs every named test
unchanged, then applies each mutant to a copy of the tree and runs its test
there under the simulator, after elaborating the testbench on its own. A row
passes when the test fails on the mutant. An elaboration error or a wall-clock
time-out is not a kill. ``run.py --simulator vl`` runs the tests under
Verilator instead. A row whose status is ``equivalent (eqy): FILE`` is instead
proved equal to the original by eqy with the file in ``dv/mutants/proofs``. At
most two rows may be waived, each with its reason. The table must be committed
before a run.

A proof is only worth its pass if it can fail. The M11 and M46 proofs were
run as ``run.py`` runs them, against a copy of the RTL with one more line
changed in the partition that the proof keeps whole, and eqy found the designs
not equivalent each time. Each planted change also fails the row's unit test
under Verilator on its own (``up_pack`` for M11, ``map`` for M46), so it does
change the behaviour. The unchanged mutants still prove, M11 in about 45 s and
M46 in about 40 s. The M11 proof's cut nets name the packer that packs
halfwords (``fill_next``, ``beat_halves_next``, ``span_cover`` and the lane
masks), and eqy warns of a cut net that no longer exists, so check its log
after a change to the packer.

.. list-table:: Planted changes against the M11 and M46 proofs
   :header-rows: 1

   * - Row
     - File and line
     - Old text
     - New text
     - How the proof ended
   * - M11
     - ``rtl/up/eld_up_buffer.v``, 102
     - ``dropping_next = !s_beat_last;``
     - ``dropping_next = 1'b0;``
     - FAIL (exit 2), with and without the mutant. The buffer's
       ``write_beat`` and ``write_close`` partitions failed, each with a
       counterexample at step 4
   * - M11
     - ``rtl/up/eld_up_pack.v``, 255
     - ``if (word_beat) begin``
     - ``if (word_ends) begin``
     - FAIL (exit 2), with the mutant. The buffer's ``drop_whole``,
       ``write_beat`` and ``write_close`` partitions failed, with
       counterexamples at steps 3 and 4
   * - M46
     - ``rtl/map/eld_map_builder.v``, 457
     - ``prev_valid_reg    <= 1'b0;``
     - ``prev_valid_reg    <= 1'b1;``
     - FAIL (exit 2), with and without the mutant. The builder's
       ``alloc_desc_reg`` partition failed, with a counterexample at step 2
       with the mutant and step 3 without
   * - M46
     - ``rtl/map/eld_map_builder.v``, 166
     - ``wire plan_new = !prev_valid_reg || (grant_onu_reg != prev_onu_reg) || (grant_rate_reg != prev_rate_reg);``
     - ``wire plan_new = !prev_valid_reg || (grant_onu_reg != prev_onu_reg);``
     - FAIL (exit 2), with and without the mutant. The builder's
       ``alloc_desc_reg`` partition failed, with a counterexample at step 1

A third change on line 166, which drops ``!prev_valid_reg ||``, also failed
the M46 proof (``alloc_desc_reg`` at step 1, with and without the mutant), but
the ``map`` unit test passed on it under Verilator, so that test does not
catch it. Such a change lays the first grant after a reset or a frame start
into a burst that was never opened whenever its ONU and rate equal those of the
previous grant. The top-level runs do catch it: ``one_port``, ``all_ports``,
``resets`` and ``sla_mixed`` at ``min`` each failed on the layout checker's
``a_alloc_in_burst``.

Synthesis
---------

``make synth`` synthesizes ``eld_top`` for speed with the RVT cell libraries
of the ASAP7 slow corner, followed by the Liberty files of the SRAM macros,
under ``syn/eld_top.sdc``. A build for speed goes on past the synthesis tool's
own estimate of the clock, which a balanced build stops at, so the timing
report keeps a margin. The reduced sets of ``make pnr`` are synthesized
balanced, because the layout's own timing decides there. It needs the ASAP7 platform of OpenROAD-flow-scripts,
which it finds through ``FLOW_HOME``. You can name it directly with
``PLATFORM_DIR``.

.. list-table::
   :header-rows: 1

   * - Clock
     - Period
     - Ports timed against it
   * - ``clk``
     - 2.083 ns (480 MHz)
     - ``rst``, ``s_axil_*``, ``m_axis_*``, ``irq_*``
   * - ``line_clk``
     - 3.215 ns (311.04 MHz)
     - ``line_rst``, ``phy_*``, ``frame_start``

Every input and output has a maximum delay of 30% and a minimum delay of 5% of
its clock period. Both reset inputs are false paths, because they only reach
the reset synchronizers.

The two clocks are asynchronous to each other, but they are not put in clock
groups, because a clock group would also take the crossings out of timing.
Each crossing has a maximum delay of one period of the capturing clock, or of
the launching clock where a pointer can change in every launching cycle and
that period is the shorter, measured without clock latency (``set_max_delay -ignore_clock_latency``, the
data-path-only bound that OpenROAD and the synthesis tool take), and a false
path for hold, because the edges of the two clocks have no fixed
relation. The bound keeps the routed skew of a Gray-coded pointer, and of the
data that a handshake or FIFO holds, within one sampling interval.

.. list-table::
   :header-rows: 1

   * - Crossing
     - Into
     - Paths found by
   * - Input FIFO hold, offset request, core reset
     - ``line_clk``
     - first register of each synchronizer (``sync_reg[0]``)
   * - Input FIFO read pointers, bounded by the core period
     - ``line_clk``
     - first register of each synchronizer (``sync_reg[0]``)
   * - Offset handshake data
     - ``line_clk``
     - ``u_frame_line.u_offset_sync.dst_data_reg``
   * - Hold acknowledgement, ``line_up``, FIFO write pointers, overflow
       toggles, offset acknowledgement
     - ``clk``
     - first register of each synchronizer (``sync_reg[0]``)
   * - Input FIFO words
     - ``clk``
     - the FIFO storage (``u_input.g_port[*].u_fifo.mem``), as start points

The patterns name the flattened registers, which keep their names through
synthesis and layout, for example
``u_input.g_port[0].u_fifo.u_sync_wr_ptr.g_bit[3].u_sync.sync_reg[0]``. A
pointer crossing is found by its capturing register, because synthesis can
merge the top bit of a Gray-coded pointer with the same bit of its binary
register. Any other path between the clocks is timed between their edges, for
which the timer finds no common period, and fails the layout check. A crossing
that is added to the RTL therefore needs its own constraint in
``syn/eld_top.sdc``.

.. list-table::
   :header-rows: 1

   * - File in ``build/synth/``
     - Contents
   * - ``eld_top.v``
     - Netlist
   * - ``summary.rpt``
     - Area, worst setup slack and the synthesis estimate
   * - ``area.rpt``, ``cells.rpt``
     - Area and cell usage
   * - ``setup.rpt``, ``timing.rpt``
     - Worst and total negative slack, and the 20 worst paths
   * - ``synth.log``, ``report.log``
     - Logs of synthesis and of the timing run

The target fails if a constraint matches no port or clock, or if the worst
setup slack is negative.

The synthesis summary also gives the worst setup slack of each clock, taken
from the worst path that ends at a register or port of that clock.

Layout
------

``make pnr`` lays out ``eld_top`` on ASAP7 with OpenROAD-flow-scripts from
the settings in ``syn/config.mk`` and the constraints in
``syn/eld_top.sdc``, which synthesis uses too. The full build has some
317,000 cells, so the top is laid out at a reduced parameter set. Each set
named in ``LAYOUT_SETS`` (``min`` by default) is synthesized with its
parameters, placed, routed and timed at the slow (WC) and fast (BC) corners.

.. list-table::
   :header-rows: 1

   * - Set
     - ``NUM_PORTS``
     - ``ONUS_PER_PORT``
     - ``ALLOCS_PER_PORT``
     - Cells
     - SRAM macros
   * - ``min``
     - 1
     - 32
     - 64
     - 135,861
     - 47

The SRAM macros are read from the platform's LEF and Liberty files
(``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``), which have a single corner, so
both corners time the macros alike. Each macro is kept 10 um clear of cells
and other macros (``MACRO_PLACE_HALO``), because its signal pins sit on M4 at
one edge between M4 supply straps. The platform's fake macros have no GDS,
which ``GDS_ALLOW_EMPTY`` allows. The core is sized for 25% utilization.

After macro placement, ``syn/pnr_macro_place.tcl`` (``POST_MACRO_PLACE_TCL``)
moves each macro sideways by a few nanometres, 144 at most. On a floorplan of
the ``min`` set the largest move was 46 nm. The signal pins of a macro are
0.024 um wide and end 0.024 um short of the macro's own M4 supply straps,
which are wide metal. The register-file macros leave M4 open above that strip.
Where an M3 or M5 track ran down the pin column, the router entered their pins
with vias whose M4 landings reached the straps, which left 125 to 401
violations at each such macro. The script reads the track grids of the layers
below and above the pin layer, and keeps every track from half a pin width
outside the column's edge to 70% of a pin width inside it. With a quarter of
a pin width outside, two M5 end-of-line faults were left where two adjacent
pins were entered from the same track just outside the edge. A macro whose
pins are not in one column at its left or right edge is left in place, and the
script says so.

Right after detailed routing, ``syn/pnr_route.tcl`` writes the routed
netlist (``5_route.v``) and the count of routed nets, so that a layout whose
router leaves violations, and whose flow therefore stops there, can still be
checked and proved.

After the final report, ``syn/pnr_report.tcl`` writes
``6_signoff.rpt`` into the flow's reports, with the routed nets, the worst
setup and hold slack of each clock at each corner, the paths between the
clocks with the worst slack against their bound, and the endpoints that the
timer finds unconstrained. ``syn/pnr_check.py`` then
reads that report (or, where the flow stopped earlier, the net counts of
detailed routing) and the router's violation count, writes
``build/pnr/<set>/signoff.txt`` and fails unless all of the following hold:

* Every signal net with two or more pins has wires, and the wiring check finds
  no open.
* The detailed router ends with no DRC violation.
* Setup and hold slack are at least 0 on both clocks at both corners, and so
  is the setup slack of the bounded crossings (the ``path delay`` group).
* At both corners, every path between the clocks ends at a crossing bound
  and meets it, and each direction has at least one such path.
* The timer finds no unconstrained endpoint, and its slack reports give no
  warning, such as clocks without a common period.

A missing report, section, clock or corner, or a line that cannot be read,
also fails the check, as does a flow that stopped before its final report.

.. list-table::
   :header-rows: 1

   * - File in ``build/pnr/<set>/``
     - Contents
   * - ``synth/``
     - Netlist, reports and the synthesis stages that guide the equivalence
       check
   * - ``flow/``
     - The flow's ``results/``, ``reports/``, ``logs/`` and ``objects/``
   * - ``flow.log``
     - Log of the flow
   * - ``signoff.txt``
     - Routed nets, router DRC count, the slack table and the crossings
   * - ``equiv/``
     - Reference, job file and logs of the equivalence check

The flow runs on ``LAYOUT_CORES`` cores (3 by default), which is also the
router's thread count (``NUM_CORES``). A layout of the ``min`` set took 12
minutes here, 2 of them in detailed routing, with other jobs sharing the
machine. Before the macros were moved off the tracks, it took 26 minutes, 13
of them in detailed routing. Synthesis of the set adds under a minute.

Where the router leaves shorts, the flow's extraction refuses the layout and
the final report stops before timing, so the check fails with no slack table.
To time such a layout, you can load ``6_final.odb`` with both corners' Liberty
files and the SDC, estimate the wires from the placement and source
``syn/pnr_report.tcl``.

Routed-netlist equivalence
--------------------------

``make pnr-eq`` proves the routed netlist of each set (``6_final.v``, or
``5_route.v`` where the flow stopped after detailed routing) equal to the RTL
at the same parameters. The RTL is written as a flat word-level
reference, the SRAM macros are compared at their pins, and the stages kept by
synthesis guide the search. Only a proof passes: a difference, an undecided
run or a time-out (``EQUIV_WALL_S``, one hour by default) fails.

Both clocks are listed, and because there are two, glitches on clocks and
resets and the clock-domain crossings are not checked here. The crossings are
covered by the synchronizer wrappers, the asynchronous FIFO proof and the
timing exceptions. At the reduced sets a few RTL reads can index past the end
of a per-port vector (the port select of the DBA engine and the ingest
limit), where the RTL gives an unknown value. These are listed in the run's
output and compared as don't-care. The check of the ``min`` set took
2 minutes here.

RTL equivalence after a refactor
--------------------------------

``make rtl-eq RTL_EQ_TOP=<module> RTL_EQ_BASE=<revision>`` proves that a
module still behaves as it did at an earlier revision, which you run after a
change that must not alter behaviour, such as moving shared logic into a
module of its own. The RTL at ``RTL_EQ_BASE`` is taken from git into
``build/rtl_eq/<module>/base``. For the full and the small build, each side is
synthesized and its netlist is proved against the other side's RTL, with the
same reference and rules as ``make pnr-eq``, the core clock alone and a
time-out of half an hour (``RTL_EQ_WALL_S``). Both directions must pass at both
builds. The module must take the
parameters of the shipped builds, as the table controllers do. Each direction
of a table controller took under a minute here.

Gate-level runs
---------------

Both runs take the synthesized netlist of the ``min`` set, with the ASAP7
cell models of the platform and the SRAM models of ``rtl/macro_models.f``.

``make gates-test`` builds the harness around the netlist in place of the RTL,
without the bound checkers, which need the RTL hierarchy, and runs each test of
``GATES_TESTS`` (``one_port.1``) as ``make test`` would. The kit's flip-flop
models are tables that a two-state simulator does not read, so the harness
takes the flow's plain flip-flops and the set-reset cell of
``dv/gates/eld_gate_cells.v``. The build took 1 to 2 minutes and the run 1 to 2
minutes here.

``make gates-reset`` runs ``dv/gates/tb_gates_reset.sv`` in four states,
with the kit's own cell models and their timing paths and checks off. Every
register starts unknown. The testbench holds both resets for 64 core cycles
with every input known, releases them and, from 16 core cycles after the
release, checks at each of 64 core cycles that every handshake valid and
ready, ``frame_start``, ``hint_frame`` and each interrupt is known, and that
the data of any asserted valid is known. It took 4 seconds here.
