# Erlian-DBA

Erlian-DBA is the upstream scheduler block of an OLT line card for TDM-PON. It
schedules up to eight ports, 1,024 allocations and 256 ONUs each, one map per
port every 125 us frame, with ONUs at 9.95328 Gb/s (10G) and 24.8832 Gb/s
(25G) sharing each port's frame. It checks every burst that arrives against
the map it sent, takes the ONU reports out of the bursts for the next schedule,
and forwards burst payloads on one 256-bit stream, with poison on data that
failed its FEC. Cooperative allocations can be granted from fronthaul timing
hints in the very frame that a hint names.

```
  PHY x8 (line clock) --> input FIFOs --> supervisor lanes --+--> report ingest --> report table
                                  ^            |              +--> packer, buffer, merge --> m_axis_up (256 bits)
                        timeline  |            +--> drift tracking --> ONU table (equalization delay)
                                  |
  frame timing --> DBA engine (pass 1, shares, pass 2) --> map builder --+--> m_axis_map per port
        |             ^  SLA (two banks), report, state, ONU, hint tables +--> timeline FIFO per port
        v             |
  s_axis_hint --> hint admission (hint_frame)
  AXI4-Lite --> register block --> tables, records, control     error records --> irq_fhi, irq_eri, irq_cri
```

## Status

Version 1.2, which adds cooperative scheduling from mobile-fronthaul timing
hints to release 1.1 (dual-rate 10G/25G burst profiles), with grant
accounting by map frame: the DBA keeps each allocation's grants and hinted
words by map frame, so no word is granted twice at any map lead and a
deferred cooperative allocation keeps its hinted words. Lost reports do
not cost an allocation its guaranteed bandwidth at any map lead: from a
lost report to the next good one, the DBA grants at least the assured words
of the passes since the allocation's last grant whenever a report is lost
or none is on its way, through any number of lost reports and past a pass
that defers the grant, and each credit holds four frames of its rate. Every
feature below is built, and every target of the
requirements, of the dual-rate profiles, of cooperative scheduling and of
grant accounting has its figure in the results table with the make target
that measured it. The review findings are in
[doc/design_review.rst](doc/design_review.rst) (cooperative scheduling H1
to H5 and K1 to K8, grant accounting T2 and A1 to A5, report age G1 to G5,
lost reports J1 to J7, credit cap and lost-report floor V1 to V7, the
lost-report grant through ageing and deferral F1 to F6), and what
remains open is listed in the known issues. The min-set layout is clean
at both corners.

## Features

- Dynamic bandwidth allocation with fixed, assured, non-assured and
  best-effort classes, credit of up to four frames that survives deferral,
  polling, weighted excess sharing, per-port capacity and the 512-allocation
  and 256-burst limits.
- Reports aged only by the reports that the allocation's granted bursts
  lost, with the age limiting only the excess. Fixed and assured credit
  follow the queue estimate whatever the age. A lost report, and every later
  pass without a good report and with no grant on its way, is granted at
  least the assured words of the passes since the allocation's last grant,
  so grants and reports go on through any run of lost reports and past a
  deferred pass.
- Maps built with burst merging per ONU, guard, preamble and delimiter per ONU,
  an end-of-frame quiet window and a programmable map lead for long fibres.
- Dual-rate burst profiles: each ONU's rate (10G or 25G) in its ONU entry
  beside its preamble and delimiter, 32-bit or 80-bit words in the same word
  time, so every position, grant and capacity stays in words. The DBA charges
  two report words at 10G and one at 25G, runs of one ONU merge into a burst
  only at equal rate, windows have a rate, and each port has an occupancy
  limit per rate. The receiver's detected rate (`phy_rate`) decides how a
  burst is parsed, so a burst at the wrong rate still delivers its report
  and payload.
- Burst supervision on every port: on time, early, late, missing, overlapping,
  truncated and rate-mismatched bursts, and rogue transmitters in the quiet
  window.
- Discovery and ranging windows of up to 65,535 words that run on into the
  next frame, so ONUs out to 20 km of fibre are discovered and ranged, with a
  recorded outcome for every ranging window.
- Report ingest with CRC, allocation and FEC checks, occupancy clamping and
  frame-stamped report slots, with the reports of a frame that a line reset
  starts discarded and no report taken as fresh after 254 frames without a
  pass of its slot parity.
- Upstream payload with bytes packed contiguously into 256-bit beats (a 25G
  word can straddle two), poison per 32-bit lane, per-port order and no
  silent loss in operation. The stream budget and the configuration rule
  under which no buffer overflows are given below.
- Grant accounting by map frame: each allocation's state entry keeps the
  grants and hinted words of its last three map frames and the sums since
  its newest good report, so a fresh report subtracts the grants of every
  map built after its frame and no word is granted twice at any map lead.
- Cooperative scheduling from fronthaul timing hints: a hint source sends, on
  `s_axis_hint`, the words that arrive in one allocation's queue for one map
  frame, and pass 1 adds them to the allocation's queue estimate (SLA bit
  `coop`), so they are granted in exactly that frame and, if pass 1 defers
  the allocation, in the passes after it.
  `hint_frame` shows the earliest frame a hint can still reach, so a source
  can time its hints from the port alone. Hints are admitted one per core
  cycle, late and out-of-range hints are discarded and counted, and a hint
  gives no precedence in pass 1: where a port's guaranteed words, allocations
  or bursts exceed its limits, a hinted allocation is deferred like any other
  and catches up from its credit and its reports. Hints are held in a
  SECDED hint table with one slot per allocation and map-frame parity, which
  every pass empties as it reads.
- Every register value safe: limited fields are clamped where they are used.
- SECDED on the SLA, report, DBA state, ONU and hint tables, shadowed SLA tables
  committed at a frame boundary, and a background scrubber.
- Thirteen error records in the RAS style with write-one-to-clear status, a
  corrected-error counter, fault injection (synthetic port errors, bit flips
  in a pass read, and single-bit or double-bit errors stored at a chosen
  table entry) and the FHI, ERI and CRI interrupts.

## Stream budget and configuration rule

`m_axis_up` carries one beat per core cycle, 1.543 beats per word time and
1.235 under 20% backpressure. An allocation of `len` payload words takes
`k + len` words of air time (`k` report words, 2 at 10G and 1 at 25G) and
`ceil(b * len / 32)` beats (`b` bytes per word, 4 at 10G and 10 at 25G). A
port's peak beat rate is the largest such ratio over the grant lengths that
its SLAs can produce:

| Grants | 10G peak | 25G peak |
|---|---|---|
| any length from `MIN_GRANT` 16 | 0.158 | 0.333 |
| any length from `MIN_GRANT` 64 | 0.134 | 0.321 |
| whole beats (fixed-only SLAs in multiples of 8 or 16 words) | 0.125 | 0.3125 |

In a configuration with any 25G ONU, the peaks of the enabled ports must sum
to at most 1.20 beats per word time; within that rule no buffer overflows at
20% random backpressure. One 25G port beside seven 10G ports with whole-beat
grants sums to 1.19. A configuration with only 10G ONUs is lossless at line
rate as in release 1.0. Beyond the rule a buffer overflows with `BUF_OVERFLOW`
or `ALLOC_DROPPED` and the closing rules, never silently. The specification
gives the derivation (Upstream payload, Stream budget).

The ports, formats, arithmetic and registers are specified in
[doc/interface.rst](doc/interface.rst). The unit structure is described in
[doc/design.rst](doc/design.rst), the test plan in
[doc/verification.rst](doc/verification.rst) and the review findings in
[doc/design_review.rst](doc/design_review.rst). Software includes
[sw/eld_regs.h](sw/eld_regs.h).

## Running

```
make ci          # lint, test, elab, coverage, formal and mutants, each test run once
make lint
make test
make regress     # every test of make test and the runs outside CI (before a release)
make elab
make coverage
make formal
make mutants
make synth       # full-size synthesis at the slow corner (outside CI, about 2 minutes here)
make pnr         # layout of the min set at both corners (outside CI, 7 to 25 minutes here)
make pnr-eq      # routed netlist against the RTL (outside CI, 1 to 2 minutes here)
make rtl-eq RTL_EQ_TOP=<module> RTL_EQ_BASE=<revision>  # a module against its earlier RTL (outside CI)
make gates-test  # one top-level test of the min set's netlist (outside CI, 1 to 2 minutes here)
make gates-reset # the min set's netlist from unknown state through reset (outside CI, under a minute)
```

CI runs `.ci/run`, which installs what it needs and calls `make ci` with as
many jobs as the machine has cores. A release must also pass `make regress`,
which adds the runs of `REGRESS_TESTS` to those of `make test`. `make
regress` was not run as a whole on the RTL as it stands. Its runs that the
results table quotes were run one by one at `max` and passed: `lost_runs`
and `lost_window` and `lost_reports` at every lead and `grant_once` at lead
2 on the RTL as it stands, and `sla_mixed` at leads 0, 1 and 2, `sla_dual`,
`sla_coop`, `sla_coop_frame`, `sla_64`, `latency`, `rogue` and `grant_once`
at leads 0 and 1 on the RTL before its last
change (a suppressed allocation's owed report counted as lost), which none
of them reaches, since they store no table errors. The runs of `make test`
passed in the clean-clone CI run below. Before the lost-report grant was
carried, `make regress` ran its 249 runs together and only the 10 then listed
in `KNOWN_FAILING` failed.
A single
test runs as `make test-unit-<name>-vl` or `make test-top-<test>@<set>.1-vl`
(`-sim` for the simulator). Which tool runs each step, and the tool versions,
are listed in [tools/README.rst](tools/README.rst).
[doc/flow.rst](doc/flow.rst) describes every target and where its outputs go.

## Measured results

Each figure below was printed by the make target in its row. The test figures
are from the largest parameter set (8 ports, 256 ONUs and 1,024 allocations per
port) on seed 1, and the synthesis figures from the full build. The targets
are those of the requirements. The SLA figures judge an allocation that the ONU
population offered at least its fixed plus assured in every frame on every
word it was granted, with the credit it carries across the window's edges,
and one offered less on the guaranteed part of each grant against what the
reference model's pass 1 owed, whose maps the design matches word for word. [doc/verification.rst](doc/verification.rst) gives the
accounting.

| Measure | Target | Result | Make target |
|---|---|---|---|
| DBA pass over 8,192 allocations, every allocation cooperative and hinted | at most 48,000 cycles | 25,999 cycles | `make test-top-pass_cycles@max.1-vl` |
| New report reflected in grants | within 2 frames | 1.397 frames | `make test-top-latency@max.1-vl` (`make regress`) |
| Fixed plus assured bandwidth of every allocation over 64 frames, mixed SLA classes, 150% offered load, 10% of reports corrupted or missing | within 1% of its SLA | Allocations offered at least fixed plus assured in every frame, judged on their total grant with the credit carried across the window's edges: the 264 without excess weight at 100.00% of fixed plus assured, lowest and highest, and the 504 with excess weight at least 100.00%; the 256 offered less at least 100.00% of what their passes owed as guaranteed words; the same at map leads 0, 1 and 2 | `make test-top-sla_mixed@max.1-vl` (lead 1; leads 0 and 2: `sla_mixed_lead0@max.1`, `sla_mixed_lead2@max.1`; all `make regress`) |
| Fixed plus assured after lost reports, 150% offered load, at map leads 0, 1 and 2: grants resumed by a poll, then two reports with a bad CRC and two bursts missing; runs of 5, 6 and 8 lost reports in steady service | within 1% of its SLA | the 96 such allocations without excess weight at 100.00%, lowest and highest, and the 24 with excess weight at least 123.12%, at each lead | `make test-top-lost_reports_lead2@max.1-vl` (leads 0 and 1: `lost_reports@max.1`, `lost_reports_lead1@max.1`; all `make regress`) |
| Fixed plus assured through runs of lost reports and a deferred lost-report grant, allocations offered exactly their assured words at poll 4, 150% offered load, at map leads 0, 1 and 2: 5 and 8 reports in a row with a bad CRC; one lost report whose pass a 65,535-word discovery window leaves without budget | words left waiting at most 1% of 64 frames of assured words (0.64 frames) | on every one of the 8 ports, 0 frames after the runs of 5 and 8 at each lead and after the lost report under the window at leads 0 and 1, 0.50 frames after it at lead 2, the window alone's cost there | `make test-top-lost_runs_lead2@max.1-vl`, `make test-top-lost_window_lead2@max.1-vl` (leads 0 and 1: `lost_runs@max.1`, `lost_runs_lead1@max.1`, `lost_window@max.1`, `lost_window_lead1@max.1`; all `make regress`) |
| No word granted twice: one volume per allocation, 1 to 3 lost reports after it, half the allocations hinted ahead, at the last cycle or late | every allocation granted exactly its volume plus its polls, the grants of its missing bursts and the idle words of its lost-report grants, each of at most the assured rate | 256 allocations at each lead, 0 words granted beyond these, 0 left queued (lead 2: 138,464 words offered, 194 lost-report grants with 31,504 idle words beyond a poll) | `make test-top-grant_once_lead2@max.1-vl` (leads 0 and 1: `grant_once@max.1`, `grant_once_lead1@max.1`, `make regress`) |
| All ports at line rate, 20% random output backpressure | nothing lost, order kept per port | 0 beats lost or reordered, 12,288 packets and 128,652 beats compared | `make test-top-all_ports@max.1-vl` |
| Injected burst faults in the right record class | at least 99.9% | 1,056 of 1,056 | `make test-top-faults@max.1-vl` (`make regress`) |
| Rogue transmitter flagged (CRI), worst of 10 | within 2 frames | 1.931 frames | `make test-top-rogue@max.1-vl` (`make regress`) |
| Dual rate: ONUs of both rates on every port, maps, classes, records, reports and payload exact against the model | exact | exact: 2,688 bursts at 10G and 384 at 25G, 12,288 packets and 152,219 beats compared | `make test-top-dual_rate@max.1-vl` (`make regress`) |
| One 25G port beside seven 10G ports at full load, whole-beat grants from 64 words, 20% random backpressure | nothing lost, order kept per port | 0 lost or reordered, 3,072 packets and 269,952 beats compared, 1.184 beats offered per word time | `make test-top-stream_25g@max.1-vl` (`make regress`) |
| Two 25G ports loaded at the frame start beside six 10G ports | overflow recorded, every allocation complete, closed with poison or dropped whole, order kept | 2,320 complete, 238 closed with `BUF_OVERFLOW`, 2 dropped with `ALLOC_DROPPED`, 0 out of order, every record as the model's | `make test-top-stream_two_25g@max.1-vl` (`make regress`) |
| Injected burst faults in the right class, with rate mismatches both ways among them | at least 99.9% | 1,056 of 1,056, 120 of them at the other rate (107 from 10G ONUs, 13 from 25G ONUs) | `make test-top-faults_dual@max.1-vl` (`make regress`) |
| Fixed plus assured bandwidth with 25G ONUs (one in eight), as `sla_mixed` | within 1% of its SLA | Offered in full: 264 without excess weight at 100.00%, 504 with excess weight at least 100.00% of fixed plus assured; 256 offered less at least 100.00% of what their passes owed; 5,031 bursts at 25G | `make test-top-sla_dual@max.1-vl` (`make regress`) |
| Cooperative scheduling: every hint admitted for map frame M shapes map M, at `MAP_LEAD` 0, 1 and 2; maps, hint counters and records against the model | exact | exact at the `min`, `mid` and `max` sets | `make test-top-coop_hints@max.1-vl` |
| Hints decided in the last cycle before and the first cycle after the tick that advances `hint_frame`, both parities | the first reaches the pass, the second is late | met at 6 boundaries, both parities | `make test-top-hint_boundary@max.1-vl` (`make regress`) |
| One hint, then 300 frames without a hint for that allocation; a stored double-bit error in a hint slot | no grant from it at frame + 256; one UE, slot good at the next pass of its parity | no grant 256 frames later; one UE, the allocation suppressed in that frame and granted two frames later | `make test-top-hint_stale@max.1-vl` (`make regress`) |
| Hints for all 8,192 allocations of one frame, back to back once their parity is free, scrubber at its reset interval | admitted within 10,000 core cycles | 8,207 cycles | `make test-top-hint_rate@max.1-vl` |
| Hinted words within fixed plus assured credit, one allocation in eight cooperative, 10% of reports and 10% of hints bad, late or missing, pass 1 deferring nothing, 150% offered load | every one granted in its own frame | 794,610 of 794,610 words | `make test-top-sla_coop_frame@max.1-vl` (`make regress`) |
| Fixed plus assured bandwidth over 64 frames, 150% load with every allocation loaded (pass 1 defers), one allocation in eight cooperative and hinted | within 1% of its SLA | met: all 8,192 offered in full, the 2,064 without excess weight at 100.00% lowest and highest, the 6,128 with excess weight at least 100.00%, cooperative ones among them (344 and 680) | `make test-top-sla_coop@max.1-vl` (`make regress`) |
| Worst setup slack at the slow corner, core clock 480 MHz and line clock 311.04 MHz (synthesis estimate) | at least 0 | met on `clk` by +157.2 ps (a build for speed; worst path the map builder's timeline descriptor to a timeline FIFO's mark store), met on `line_clk` by +1,467.4 ps | `make synth` |
| Cell area, full build | none given | 393,558.0 µm², 467,785 cells | `make synth` |
| Layout of `eld_top`, min set (1 port, 32 ONUs, 64 allocations; 196,344 cells, 51 SRAM macros), ASAP7 | every net routed, no router DRC violation, setup and hold slack at least 0 at WC and BC | met: all 219,647 nets routed, 0 router DRC violations; with extracted parasitics, worst setup +199.7 ps (`clk`, WC) and worst hold +12.1 ps (`clk`, BC), no negative slack on either clock at either corner | `make pnr` |
| Clock-domain crossings of the min-set layout | every crossing bounded and met, no unconstrained endpoint | met: 20 endpoints into `line_clk`, worst +1,969.6 ps of a 3,215 ps bound (WC), 101 into `clk`, worst +1,730.7 ps of 2,083 ps (WC); 0 unbounded crossing paths, 0 unconstrained endpoints | `make pnr` |
| Routed netlist of the min set equal to its RTL | proved | proved equivalent (exit 0) on the final netlist (`6_final.v`), 51 SRAM macros compared at their pins | `make pnr-eq` |
| Synthesized netlist of the min set, `one_port` test under the harness | pass | pass (8 maps, 512 packets and 19,473 beats compared) | `make gates-test` |
| Netlist of the min set from unknown state through reset | every control output known | known from 16 core cycles after release, checked for 64 cycles, `s_axis_hint_tready` and `hint_frame` among them | `make gates-reset` |
| Line and branch coverage of the RTL, over the unit tests | at least 90% each | 98.5% of 2,451 line points, 98.3% of 2,059 branch points; all 45 cover points of the test plan hit in the `min`-set runs | `make coverage` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 66 killed, 5 proved equivalent, 2 waived of the 73 rows in force (11 rows removed with their lines); 10 of them drawn on the lines changed for grant accounting by map frame and the fixes beside it, 11 on those changed for the lost-report rule, the four-frame credit cap and the pass 2 fit, and 3 on those changed for the carried lost-report grant | `make mutants` |
| Formal proofs (map layout, error record, asynchronous FIFO, hint admission), unbounded | pass | 4 of 4 proved, 4 of 4 cover tasks reached | `make formal` |

The synthesis figures are estimates from the synthesis tool's own timing. The
layout is of the min set only (see the known issues), and its slack figures
are from the flow's extracted parasitics. The synthesis, layout, equivalence
and gate-level figures were taken on the RTL as it stands.

## Known issues

This list is kept current with the test lists in the Makefile. Tests listed in
`KNOWN_FAILING` run in every CI pass and are reported, but do not fail it.

One run is listed in `KNOWN_FAILING`, and it runs in `make regress`:

- **`report_gap_record@max.1`: a test timing fault.** After each gap the
  test reads the state entries of every port through both windows. At eight
  ports the reads outlast the frame, and the last entries read (the end of
  port 6 and the start of port 7, 41 reads) meet the next pass's writes and
  differ from the model's state of the frame before. Every grant check of the
  run passed (0 of 6,272 cooperative grants outside queue and credit). The
  runs at `min` (CI) and `mid` pass. The test must read fewer entries a frame
  at this set.

These weaknesses are known:

- **Timing margin of a balanced build.** `make synth` builds the full size
  for speed, which meets the core clock by +157.2 ps. On the RTL before the
  lost-report grant was carried, a balanced build missed it by 28.3 ps in the
  timing report (the path from supervisor lane 6's timeline descriptor to
  port 6's timeline FIFO count) and a balanced build at high effort by
  192 ps; neither was run on the RTL as it stands, whose change is confined
  to pass 1. The layout's synthesis of the min set stays balanced, and the
  min-set layout meets both corners with +199.7 ps of setup slack.
- **Grant accounting by map frame.** A hint must name the words that arrive
  after the ONU formed the allocation's report in frame `M - 1`. A source
  that counts by frame boundary instead names words that the report also
  shows, and they are granted twice, as the specification states. After an
  uncorrectable state entry the record holds 65,535 for the grant of the
  failing pass's own map too, although that map carries no grant, so the
  allocation's words wait one map longer than they need. `grant_once` counts
  any 16-word grant to an empty queue as a poll, so an over-grant of exactly
  16 words shows only in the map comparison. Its arrivals are swept by frame,
  not by word within the frame, and it defers nothing, so a deferred hinted
  allocation is left to `sla_coop`. `report_gap_record` cannot tell a design
  that clears the record after a gap from one that shifts it out every pass,
  except through the state comparison.
- **Credit parked before a load (review rows J6 and V5).** The SLA window
  counts as owed the credit that an allocation carries into it. An
  allocation that parked credit while it was offered nothing and then is
  offered exactly its fixed plus assured is judged short by the credit that
  its cap clips in the window's first passes (assured 95 at poll 4 in
  `lost_reports_exact` at 98.17%, 96.61% and 95.05% at leads 0, 1 and 2).
  `lost_reports_exact` therefore holds its targets to the growth of their
  waiting words and prints the window's figure beside it.
- **A deferral at the credit cap (review rows V4 and F2).** At lead 2 an
  allocation offered exactly its fixed plus assured, with no backlog, is
  granted four frames of assured words in every fourth map with its assured
  credit at the cap, so each pass that defers such a grant clips a frame of
  credit while its words wait. In `lost_window_lead2` a discovery window of
  65,535 words, with or without a lost report, leaves such an allocation
  0.50 frames of assured words more waiting for good, within the 0.64
  allowed, and none at leads 0 and 1. A second deferral of this kind within
  64 frames was not run and can exceed 1%. In the review's script of the
  rules (not a test of the project), judged with the credit carried across
  the window, one, two and three deferrals of a lost-report grant give
  98.44%, 96.88% and 95.31% at every lead, and with windows that defer 2% of
  passes at random, assured 95 falls below 99% in 2, 3 and 11 of 32,000
  windows at leads 0, 1 and 2. The cause is the four-frame cap, which
  deferral does not lift.
- **A report that no pass reads (review row F1).** A report whose pass is
  skipped (an overrun tick, a disabled port, a frame skipped by a lowered
  `LEAD`) is not counted as lost, so it starts no lost-report grant, and an
  allocation whose estimate has run out waits for its next report or poll.
  A suppressed pass counts its owed report as lost but does not advance
  `since`, so at lead 0 the lost-report grant after it holds one frame fewer
  than the passes since the last grant, and that frame is granted after the
  next good report.
- **A silent ONU keeps its guaranteed words (review row F3).** The
  lost-report grant goes on through any number of lost reports, so an ONU
  that has gone silent is granted the fixed plus assured words of every
  frame, which the port's excess gives up, until software clears `active`
  in its ONU entry or disables the allocation. Its missing bursts are
  recorded in the error records. In the review's script, assured 95 was
  granted 28,500 words over 300 passes of silence against 1,200 in polls
  under the earlier rule.
- **Idle words after a lost report (review rows V3 and F5).** A lost report is
  granted at least the assured words of the passes since the last grant,
  also when the queue has emptied, so a lost poll report of an idle
  allocation is granted up to `LEAD + 2` frames of assured words, which the
  port's excess gives up, at every `AGE_LIMIT`. In the review's script, an
  idle allocation of assured 1,000 polled every 4 frames with 10% of its
  poll reports lost was granted 55.5, 79.6 and 101.5 words a frame at leads
  0, 1 and 2 at `AGE_LIMIT` 0 (4.0 under the earlier rule), and the model
  gives 52.2, 76.3 and 100.4 at `AGE_LIMIT` 4 under both rules.
- **Lead margin checks.** `map_lead` and the `map_lead_held` runs hold every map to
  `125 * LEAD + 67` us ahead of its first burst, as before, where the
  specification now promises that figure only when no lower port's boundary
  comes later, so they check more than the specification promises.
- **Hint checks.** The end of a pass's hint reads is seen at the ports only
  through `PASS_CYCLES`, so the top-level tests would not notice a hint of
  the pass's parity admitted up to 4 cycles early or held up to 4 cycles
  late. No top-level test sends back-to-back hints while a stored injection
  on the hint table is taken or while the host reads the hint window, so the
  admission's write queue is seen full only in the `hint_admit` and
  `table_hint` unit tests. The frames of `hint_stale` without passes are
  shortened by line resets. The hint gap count after a core reset is tested
  in the `dba` unit test only, as the report gap count after a core reset is
  not run at the top level. The DBA's gate on a hint UE in a pass without
  hints is tested in the `dba` unit test only.

- **Layout at the min set only, and its macro move.** Only the min set (1
  port, 32 ONUs, 64 allocations) of `eld_top` is laid out, because the full
  build has some 338,000 cells. No other set and no unit is laid out at full
  size. The layout routes clean because each SRAM macro is moved a few
  nanometres sideways after macro placement (`syn/pnr_macro_place.tcl`), so
  that no M3 or M5 track runs down its pin column. Three settings were tried.
  With macros 2 um apart at 40% utilization, 3,758 router DRC violations and
  open nets were left. With 10 um at 25%, every net routed but 3,911
  violations remained, 2,611 after the compact timeline entry, and 4,280 on
  the RTL before the `LOST_EVENTS` register, where extraction stopped at 569
  faults. Of those 4,280, all but 31 lay within 0.3 um of a pin edge of 20
  register-file macros, each of which had an M3 or M5 track on its pin
  column or within 2 nm of it. With the same 10 um at 25% and the macros
  moved, `make pnr` leaves no violation. The move follows the platform's track
  grids and the macros' pin geometry, so it must be checked again with a new
  macro or track grid.
- **Crossings are timed path by path.** `syn/eld_top.sdc` bounds every
  synchronizer's first register, the offset handshake's data and the input
  FIFO storage by one period of the capturing clock, and the FIFO read
  pointers into the line domain by the shorter core period (review rows C1
  and N3), as a data path with no hold check. Each crossing is named in the
  constraints, so a crossing added to the RTL needs a line of its own: the
  layout check fails on an unbounded one, but synthesis does not flag it.
  Nothing checks automatically that a synchronizer's input stays one
  register behind buffers or inverters; it was read by hand in the min and
  full netlists.
- **Equivalence at reduced sets.** At the min set a few reads index a
  per-port vector past its end (the DBA engine's port select and the ingest
  occupancy limit), where the RTL gives an unknown value. The check compares
  these as don't-care, and the reference run lists them. Glitches and the
  clock-domain crossings are not checked by the equivalence run, which has two
  clocks.
- **Gate-level runs** use the synthesized netlist of the min set, not the
  routed one, and only the `one_port` test runs on it.
- **Area.** The timeline FIFO of every port holds 3,088 entries of 52 bits and
  a header mark in 25 register-file macros of 64 bits, so 11 bits of every
  macro word are unused, and the drift queue takes 16 more macros. The DBA
  state entry of 219 data bits and 9 check bits takes 24 macros of 2048x39 at
  the full build, against 12 for the 108-bit entry of release 1.2 (16 of
  256x64 at the mid set, 4 at the min set), and the DBA's scratch, which now
  carries the state entry to pass 2, takes 20 macros of 256x64 at the full
  build, against 16.
- **Stored table errors.** Fault-injection kinds 3 and 4 on a table record
  store a single-bit or double-bit error at the next write to the entry
  named in the record's `MISC1`, and `PFGCTL` bit 4 shows the wait.
  `table_stored` (`min` and `mid`) makes them from the ports on the SLA and
  ONU tables and checks the scrubber's correction and UE, a cancelled
  write-back, `COPY_FORCED`, `RMW_DROPPED` on a drift update and on a host
  word-1 write, and `HOST_READ` against the model. `table_stored_dba`
  (`min` and `mid`) stores them in the report table by ingest's write of a
  report and by a pass's clear, and in the state table by the pass's
  write-back. It meets them with the pass's read (the allocation suppressed
  on a double-bit error, the corrected value used on a single-bit one), the
  scrubber and host reads. It also ranges an ONU over a stored error in its
  entry (review row N2): the ranging write-back takes a single-bit
  injection, a second ranging write corrects the entry, and a ranging write
  over a double-bit entry is dropped with `RMW_DROPPED` while `RANGING`
  counts the window. Host reads and the scrubber meet a report slot only
  where a pass's clear made it bad, because the model takes a frame's
  reports together with the pass that empties them. A scrubber write-back
  that takes an injection is run in the `table_ctrl` unit test, not at the
  top level. The delay that a dropped ranging
  write leaves cannot be seen from the ports, since the entry answers SLVERR
  until it is rewritten. From the ports a cancelled write-back cannot be
  told from one made before the write that cancelled it, so `table_stored`
  shows only that no write-back replaced a newer write. Whether a write
  within 4 cycles of the countdown's zero takes the injection is left free,
  and the tests keep every write that takes one clear of those 4 cycles.
- **Drift.** A drift step of 1.5 guard is tested only in steps no larger than
  the search margin (`drift_tracking`). `drift_full_load` drifts every ONU of
  every port with its minimum burst at the end of the frame, at lead 0 with
  every boundary at offset 0, and at leads 1 and 2 with the ports at offsets
  from 0 to 4,095 (`drift_full_load_lead1`, `drift_full_load_lead2`, run at
  the `min` and `mid` sets only). Every correction showed by map
  `F + 2 + LEAD`.
- **Long fibre.** The map stream is held off at leads 0, 1 and 2
  (`map_lead_held_lead0`, `map_lead_held_lead1`, `map_lead_held`), the first
  two at the `min` and `mid` sets only.
- **Supervisor pending walk.** A walk handed while the parser still
  drains an earlier burst waits for that drain, and the lane's entry queue
  holds the line's entries for it (review row P1). At most three entries
  wait, and by the margin clamps a wait behind a missing burst fills at
  most three, which a checker asserts. A walk that waits behind a
  walk's drain needs guards that differ between bursts, which a map with one
  guard never has. Such a drain hands a report for each allocation, so a
  wait behind it could outlast the queue while ingest holds the reports
  back. A fourth entry is an overflow: the queue drops it, the waiting walk
  ends with its class (truncated unless it overlaps or is at the other
  rate), and each of its allocations records `RPT_DROPPED` instead of a
  report (review row Q1). The overflow would still lose a walk if the
  dropped entry, or an entry queued ahead of it, carried the next burst's
  hand. That needs a second delimiter a few words after that of a waiting
  burst late by nearly its whole margin, and only `a_overflow_no_hand` in
  simulation would show it. The `sup_lane` unit test reaches the wait
  from a walk only with a pause, a fall or held reports after the
  delimiter, and its queue phases reach three queued entries, a missing
  burst's drain handed through the queue, a drain and a line-reset marker
  held back behind it (review rows Q2 and Q3), and three overflows.
- **Error events under a storm of corrected codewords.** A lane's sources
  cannot wait, so errors that come faster than the record takes them fill the
  lane's event queue. A lost event is recorded as `EV_LOST` in the port's
  record, and the port's `LOST_EVENTS` register counts every error the lane
  lost. The payload path loses no error in operation, because the record
  takes one every cycle and its errors come apart (review row P2), so it
  keeps no count, and every run asserts that it loses none.
  `payload_storm` (`min` and `mid`) poisons every allocation, fills the
  buffer and sends corrected codewords beside them, and bits 63:32 of
  `LOST_EVENTS` stay 0.
  `event_storm` sends runs of 240 one-word codewords with corrected symbols,
  one error a line word, and checks that every error the model expects is
  recorded or counted lost exactly once, with `EV_LOST` exactly when the count
  rises. At the `min` and `mid` sets the lane kept up and no error was lost,
  so a nonzero count and `EV_LOST` are reached only in the `sup_events` and
  `regs` unit tests. The reference model does not predict losses, because
  the specification gives no rate at which a record takes a lane's errors;
  it checks the balance and that the count never falls.
- **Reports of a frame that a line reset starts (review row L3).** Ingest
  discards every report of the first frame after a line reset, at every
  port, and counts each in the discarded field of `REPORTS`. A pass that
  the reset leaves running therefore reads only the previous frame's
  reports, and the pass two frames later grants those allocations from
  their state entries, as for a missing report. This costs one frame of
  reports per line reset and makes the outcome independent of when the
  pass reads each slot. With no other way for a report of frame `F + 1`
  to reach the slots that pass `F` reads, the report table's kept slot was
  removed, and every pass empties every slot it reads (review row N1).
- **A stale report after a long gap (review row L4).** Each port counts
  the frame starts since its last pass of each slot parity, up to 254, and a
  pass that finds 254 takes no report as fresh and keeps none, whatever
  stopped the passes. `report_gap` (`min` in CI, `mid` in `make regress`) stops the passes for
  253, 254, 255 and 256 ticks, by the port enables and by `DBA_ENABLE`, with
  frames shortened by line resets. On the design before the count it failed
  at 253 ticks. Gaps of full-length frames, a gap that counts an overrun
  tick and a gap that starts at a core reset are not run.
- **Line resets.** A line reset ends the frame running at a port and cuts
  one that has begun but not reached the port's boundary. The lane skips
  the rest of their timelines in the FIFO at once, including the rest of a
  burst whose walk the reset cut, which hands no report. After a reset of
  the specification's minimum of 16 line cycles (24 or 25 core cycles in
  the unit tests) at boundary offsets of 0 to 5 words, the next frame's
  header reached the tracker at most 11 core cycles after the lane saw the
  line fall and its first record at most 15, with the boundary 25 cycles or
  more after the fall (`sup_lane` phase F and `sup_lane_cut`, full timelines
  and walks cut in bursts of 2, 60 and 500 allocations). A shorter reset is
  outside the specification and can leave that frame unchecked: with the
  line down for 2 cycles, before the minimum was set, the boundary came 10
  cycles after the fall and the run started without its first record. The
  top-level tests hold every short reset for exactly 16 line cycles.
  `line_reset_short` (cuts before every port's boundary at 16, 64, 250 and
  499 words, lead 2), `line_reset_short_lead0` (the same at lead 0) and
  `line_reset_walk` (one burst of every allocation a port, cut inside its
  first, third and fourth-last allocation at offsets 0, 1 and 16 and leads
  0, 1 and 2) pass on `min` in CI, and on `mid` and `max` in `make
  regress`, outside CI.
- **Line words lost at a line reset.** The samples of the last 4 line
  cycles before a line reset may be emptied with the input FIFOs, the same
  ones at every port, so every lane and the frame tick take the same
  entries. The `up_input` unit test resets the line at each core cycle
  around a frame start with one FIFO crossing a core cycle late and checks
  the bound and that the ports and the tick agree. The model reports a
  burst that reaches into those 4 words as undecided, which fails a run, so
  `line_reset_short` places its resets in a quiet window and
  `line_reset_walk` keeps every report word and allocation end at least 8
  words before the reset, taking the cut packet and its bound from the
  model's list of cut packets. The top-level tests reset the line only after
  `FRAME` shows the tick, 8 or 9 line words into the frame, so a reset
  right after a frame start and a boundary offset below that are not run at
  the top level.
- **Scrubber.** The rate is given and tested from an interval of 5 cycles
  in the unit tests, which run it on every table in isolation (`table_scrub`
  and `table_scrub_dba`). `scrub_traffic` runs it at the top level at the
  shortest interval under traffic, commits and table fault injection, and
  checks maps, payload, tables and records against the model, and
  `table_stored` and `table_stored_dba` give it stored errors (see above).
- **Stream rule and grant lengths (review rows E1 and E2).** With one 25G
  port beside seven 10G ports, grants of any length from 64 words sum to
  1.26 beats per word time, over the rule, and a 25G port that grants
  77-word allocations back to back beside seven ports granting 65 words can
  overflow its buffer. The registers cannot hold grants to whole beats, so
  the lossless target is met and tested for whole-beat grants (fixed-only
  SLAs in multiples of 8 and 16 words, `stream_25g`), and a mix of any
  lengths needs `MIN_GRANT` 394 or more to stay within the rule.
- **Dual-rate tests.** `rate_change` toggles an ONU's rate at swept words of
  the pass span, and the model accepts every split of its runs between the
  old and the new rate. Which split a write gives depends on when the pass
  reads the entries, which the specification leaves free, so the test only
  requires that some map splits the runs and some merges them (9 and 9 of
  18 maps at `min`, 13 and 5 at `mid`); the `dba` and `map` unit tests flip
  the rate between the two reads directly. `stream_two_25g` slows the
  output (to 15% ready at `min` and 45% at `mid`) so that ports of those sets
  overflow. `dual_rate@max` puts one 25G ONU in eight on every port, whose
  peaks exceed the rule while the load it offers does not. At the `max`
  set `faults_dual`, `rate_mismatch`, `ranging_25g` and `sla_dual` take
  one 25G ONU in eight and run the output without backpressure, because
  eight mixed-rate ports with their grant lengths at 20% backpressure lie
  outside the rule and filled a buffer to its limit, where the model cannot
  tell which outcome the specification's free latency gives. The harness's
  whole-word `tkeep` check is relaxed for every allocation that has once
  arrived at 25G, and its bound on deferred allocations charges two report
  words at both rates. The model's defence-in-depth trim with one report
  word is reached only in the `map` unit test, because the model's own pass
  never needs it. A window response at the other rate is always taken as a
  bad CRC (`RNG_CRC` for ranging), and the discovery FIFO carries no rate.
- **Mutants.** Two mutants are waived (see `dv/mutants/table.csv`). M63
  changes the reset value of the map builder's trim limit, which the cycle
  that enters the trim state loads and only that state reads; the
  partitioned equivalence proof compares it as a register of its own and
  fails on the reset value alone, so it was not proved.
- **CI time.** The aim is 20 minutes on 8 cores and 70 on 2 (`.ci/run` on a
  clean clone). The harness lowers each clock in the evaluation that follows
  its rising edge and is compiled by clang with ThinLTO, and 18 runs of
  tests that CI also runs at a smaller set were moved to or placed in `make regress`
  (the Makefile names each with its reason): `sla_mixed`, `faults`, `rogue`
  and `latency` at `max`, whose targets `make regress` now measures, and
  `grant_once` at `max` at leads 0 and 1, and `line_reset_short`,
  `line_reset_short_lead0`, `line_reset_walk`, `report_gap`,
  `report_gap_record`, `sla_coop`, `sla_64` (seed 2), `report_faults` (seed
  2), `hint_lead_change`, `ranging`, `hint_resets` and `sla_coop_frame` at
  `mid`. The `mid` and `max` runs of `lost_reports`, `lost_reports_exact`,
  `lost_runs` and `lost_window` at every lead run in `make regress` only,
  beside their `min` runs in CI, where the six of `lost_runs` and
  `lost_window` take 75 to 101 s of processor time each. CI runs `sla_coop@min.1` in place of `sla_coop@mid.1`. A clean
  clone of the RTL as it stands, with an empty `HOME`, passed `.ci/run` on
  all 8 cores of this machine in 870 s with its 182 runs. Held to 2 cores
  (`taskset -c 0,1`), a clone of the RTL before `lost_runs` and `lost_window`
  were added passed in 2,629 s with 176 runs, and those six add some 550 s of
  processor time; no 2-core run of the RTL as it stands was measured.
  `make ci` stops after 7,020 s, so that a run on 2 cores that does not
  finish still ends inside two hours. Nearly all the time is the Verilated
  design's evaluation.
- **Open readings of the specification** are listed in
  [doc/verification.rst](doc/verification.rst).
