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
make ci          # lint, unit and top-level tests, elaboration check
make lint
make test
make elab
make synth       # full-size synthesis at the slow corner (outside CI)
```

CI runs `.ci/run`, which installs what it needs and calls `make ci`. Which tool
runs each step, and the tool versions, are listed in
[tools/README.rst](tools/README.rst). [doc/flow.rst](doc/flow.rst) describes
every target and where its outputs go.

## Measured results

Results are filled in from the targets that measure them.

## Known issues

The list below is kept current with the test lists in the Makefile.
