# Erlian-DBA

Erlian-DBA is the upstream scheduler block of an OLT line card for TDM-PON. It
schedules up to eight 10-Gb/s ports, 1,024 allocations and 256 ONUs each, one
map per port every 125 us frame. It checks every burst that arrives against
the map it sent, takes the ONU reports out of the bursts for the next schedule,
and forwards burst payloads on one 256-bit stream, with poison on data that
failed its FEC.

```
  PHY x8 (line clock) --> input FIFOs --> supervisor lanes --+--> report ingest --> report table
                                  ^            |              +--> packer, buffer, merge --> m_axis_up (256 bits)
                        timeline  |            +--> drift tracking --> ONU table (equalization delay)
                                  |
  frame timing --> DBA engine (pass 1, shares, pass 2) --> map builder --+--> m_axis_map per port
                      ^  SLA (two banks), report, state, ONU tables      +--> timeline FIFO per port
  AXI4-Lite --> register block --> tables, records, control     error records --> irq_fhi, irq_eri, irq_cri
```

## Features

- Dynamic bandwidth allocation with fixed, assured, non-assured and
  best-effort classes, credit that survives deferral, polling, weighted excess
  sharing, per-port capacity and the 512-allocation and 256-burst limits.
- Maps built with burst merging per ONU, guard, preamble and delimiter per ONU,
  an end-of-frame quiet window and a programmable map lead for long fibres.
- Burst supervision on every port: on time, early, late, missing, overlapping
  and truncated bursts, and rogue transmitters in the quiet window.
- Report ingest with CRC, allocation and FEC checks, occupancy clamping and
  frame-stamped report slots.
- Upstream payload at line rate on all ports with per-word poison, per-port
  order and no silent loss.
- SECDED on the SLA, report, DBA state and ONU tables, shadowed SLA tables
  committed at a frame boundary, and a background scrubber.
- Twelve error records in the RAS style with write-one-to-clear status, a
  corrected-error counter, fault injection and the FHI, ERI and CRI
  interrupts.

The ports, formats, arithmetic and registers are specified in
[doc/interface.rst](doc/interface.rst). The unit structure is described in
[doc/design.rst](doc/design.rst), the test plan in
[doc/verification.rst](doc/verification.rst) and the review findings in
[doc/design_review.rst](doc/design_review.rst). Software includes
[sw/eld_regs.h](sw/eld_regs.h).

## Running

```
make ci          # lint, test, elab, coverage, formal and mutants
make lint
make test
make elab
make coverage
make formal
make mutants
make synth       # full-size synthesis at the slow corner (outside CI)
```

CI runs `.ci/run`, which installs what it needs and calls `make ci`. A single
test runs as `make test-unit-<name>-vl` or `make test-top-<test>@<set>.1-vl`
(`-sim` for the simulator). Which tool runs each step, and the tool versions,
are listed in [tools/README.rst](tools/README.rst).
[doc/flow.rst](doc/flow.rst) describes every target and where its outputs go.

## Measured results

Each figure below was printed by the make target in its row. The test figures
are from the largest parameter set (8 ports, 256 ONUs and 1,024 allocations per
port) on seed 1, and the synthesis figures from the full build. The targets
are those of the requirements. The SLA figure counts every grant, excess
included, against fixed plus assured words, because a map does not tell the
guaranteed part of a grant from the excess.

| Measure | Target | Result | Make target |
|---|---|---|---|
| DBA pass over 8,192 allocations | at most 48,000 cycles | 17,697 cycles | `make test-top-pass_cycles@max.1-vl` |
| New report reflected in grants | within 2 frames | 1.262 frames | `make test-top-latency@max.1-vl` |
| Grants over 64 frames at 150% load, 10% of reports corrupted or missing, worst allocation, as a share of fixed plus assured | at least 99% | 121.5% | `make test-top-sla_64@max.1-vl` |
| All ports at line rate, 20% random output backpressure | nothing lost, order kept per port | 0 beats lost or reordered, 12,288 packets compared | `make test-top-all_ports@max.1-vl` |
| Injected burst faults in the right record class | at least 99.9% | 1,055 of 1,055 | `make test-top-faults@max.1-vl` |
| Rogue transmitter flagged (CRI), worst of 10 | within 2 frames | 1.931 frames | `make test-top-rogue@max.1-vl` |
| Worst setup slack at the slow corner, core clock 480 MHz and line clock 311.04 MHz (synthesis estimate) | at least 0 | +83.1 ps over both clocks | `make synth` |
| Cell area, full build | none given | 316,556 µm², 320,639 cells | `make synth` |
| Line and branch coverage of the RTL | at least 90% each | 98.3% of 1,973 line points, 98.0% of 1,652 branch points; all 26 cover points of the test plan hit | `make coverage` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 25 killed, 4 proved equivalent, 1 waived | `make mutants` |
| Formal proofs (map layout, error record, asynchronous FIFO), unbounded | pass | 3 of 3 proved, 3 of 3 cover tasks reached | `make formal` |

The synthesis figures are estimates from the synthesis tool's own timing, not
from a placed and routed layout (see the known issues).

## Known issues

This list is kept current with the test lists in the Makefile. Tests listed in
`KNOWN_FAILING` run in every CI pass and are reported, but do not fail it.

These tests are listed in `KNOWN_FAILING`:

- **Windows beyond the frame.** `ranging` (every set), `windows@min` and
  `map_lead` (every set) fail until the RTL follows the window specification.
  It places no remainder of a window longer than the frame, grants into the
  next frame's part of such a window, takes no response across the frame
  boundary, and keeps neither the ranging outcome records (`RNG_NONE`,
  `RNG_ONU`, `RNG_CRC`, `RNG_LOST`) nor the `RANGING` register.

These weaknesses are known:

- **Layout and sign-off not run.** `make pnr` (placement and routing of each
  block, equivalence of the routed netlist, a top-level test of the
  synthesized netlist, and the netlist's reset from unknown state) does not
  exist yet. The timing figures are synthesis estimates only. The worst paths
  (DBA state writes into the table RAMs, the map builder's cursor) keep under
  100 ps of margin, and the estimate moves by tens of picoseconds between runs.
- **Area.** The timeline FIFO of every port holds 3,088 entries of 51 bits in
  25 register-file macros of 64 bits, so 13 bits of every macro word are
  unused, and the drift queue takes 16 more macros.
- **Table fault injection reaches only pass-1 reads.** The copy-back,
  read-modify-write and host-read uncorrectable paths are tested in the
  `table_sla` and `table_ctrl` unit tests only.
- **Drift.** A drift step of 1.5 guard is tested only in steps no larger than
  the search margin (`drift_tracking`). With minimum bursts on every port at
  the end of a frame, a drift correction can show later than map
  `F + 2 + LEAD`; this was found by reasoning and is not tested.
- **Long fibre.** The map stream is held off at lead 2 only (`map_lead_held`).
- **Supervisor walk outside the margin rule.** The lane's pending-walk path
  is reached only with a search margin larger than the specification allows.
  A probe there found a missing report's words returned as zero and a bound
  check firing. The specification leaves that case open, and no test runs it.
- **Scrubber.** The rate is given and tested from an interval of 5 cycles.
  The unit tests run it on every table in isolation (`table_scrub` and
  `table_scrub_dba`), and no top-level test enables it.
- **Mutants.** One mutant is waived (see `dv/mutants/table.csv`).
- **Open readings of the specification** are listed in
  [doc/verification.rst](doc/verification.rst).
