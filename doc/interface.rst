Erlian-DBA interface specification
===================================

Erlian-DBA schedules and supervises the upstream of up to eight TDM-PON ports.
Every 125 us frame it computes grants for every allocation, sends one map per
port, checks the bursts that arrive against that map, takes the ONU reports out
of the bursts for the next schedule, and forwards burst payloads on one 256-bit
stream. This document specifies everything that is visible at the ports and
registers, fully enough to build a reference model and tests without reading
the RTL. Where two requests can meet on one address or resource, the outcome is
given, or the order is stated to be free.

All numbers are decimal unless written with a ``0x`` prefix. A word is one
line cycle of upstream data: 32 bits from an ONU at 9.95328 Gb/s (10G) and 80
bits from an ONU at 24.8832 Gb/s (25G). Positions, lengths and times are
counted in words, so they mean the same air time at both rates.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_PORTS``
     - 8
     - 1 to 8
     - number of PON ports
   * - ``ONUS_PER_PORT``
     - 256
     - 32 to 256, power of two
     - ONU table entries per port
   * - ``ALLOCS_PER_PORT``
     - 1024
     - 64 to 1024, power of two
     - allocations per port

Formats and register offsets do not depend on the parameters. A port's
allocations are numbered locally from 0 to ``ALLOCS_PER_PORT`` - 1 and its ONUs
from 0 to ``ONUS_PER_PORT`` - 1. Where a global index is used (stream ``tid``,
report allocation field, record addresses), it is ``port * 1024 + local`` for an
allocation (13 bits) and ``port * 256 + local`` for an ONU (11 bits). An ONU
field wider than the build uses is taken modulo ``ONUS_PER_PORT`` wherever it
selects or names an ONU: in forming runs, in choosing the ONU table entry that
is read or written, in burst descriptors, in record addresses (the ranging
outcome's included) and in comparing a ranging response with the window's ONU.
Only the window descriptor carries the ``WINDOW`` register's ONU field as
written.

Ports
-----

Ports of several lanes are flat vectors, lane ``p`` in bits
``[W*p + W-1 : W*p]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Function
   * - ``clk``
     - in
     - 1
     - core
     - core clock, 480 MHz
   * - ``rst``
     - in
     - 1
     - core
     - core reset, active high, asserted asynchronously
   * - ``line_clk``
     - in
     - 1
     - line
     - line clock, 311.04 MHz
   * - ``line_rst``
     - in
     - 1
     - line
     - line reset, active high, asserted asynchronously, held for at least
       ``LINE_RESET_MIN`` (see Resets)
   * - ``frame_start``
     - out
     - 1
     - line
     - one-cycle pulse at word 0 of every global frame
   * - ``s_axil_*``
     - in/out
     -
     - core
     - AXI4-Lite slave: ``awvalid``, ``awready``, ``awaddr[19:0]``,
       ``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[63:0]``, ``wstrb[7:0]``,
       ``bvalid``, ``bready``, ``bresp[1:0]``, ``arvalid``, ``arready``,
       ``araddr[19:0]``, ``arprot[2:0]``, ``rvalid``, ``rready``,
       ``rdata[63:0]``, ``rresp[1:0]``
   * - ``phy_data``
     - in
     - 80 x P
     - line
     - upstream word, bits 31:0 at 10G (bits 79:32 are ignored), bits 79:0
       at 25G
   * - ``phy_rate``
     - in
     - P
     - line
     - rate that the receiver detected for the current burst (0 10G, 1 25G),
       stable from ``phy_burst_start`` until ``phy_signal_detect`` falls
   * - ``phy_valid``
     - in
     - P
     - line
     - ``phy_data`` holds a burst data word (after the delimiter)
   * - ``phy_burst_start``
     - in
     - P
     - line
     - pulse on the first preamble word of a burst (rise of signal)
   * - ``phy_delim_found``
     - in
     - P
     - line
     - pulse on the last word of a burst's delimiter
   * - ``phy_signal_detect``
     - in
     - P
     - line
     - optical energy present
   * - ``phy_fec_valid``
     - in
     - P
     - line
     - the word is the first data word of an FEC codeword and the two status
       fields below are valid
   * - ``phy_fec_corrected``
     - in
     - 4 x P
     - line
     - symbols corrected in the codeword, saturating at 15
   * - ``phy_fec_uncorrectable``
     - in
     - P
     - line
     - the codeword could not be corrected
   * - ``m_axis_map_*``
     - out
     -
     - core
     - per port: ``tvalid[P]``, ``tready[P]``, ``tdata[64 x P]``, ``tlast[P]``
   * - ``m_axis_up_tvalid``, ``tready``
     - out, in
     - 1
     - core
     - upstream payload stream handshake
   * - ``m_axis_up_tdata``
     - out
     - 256
     - core
     - 32 payload bytes, byte ``k`` in bits ``[8k+7:8k]`` in arrival order
       (see Upstream payload)
   * - ``m_axis_up_tkeep``
     - out
     - 32
     - core
     - byte enables, contiguous from byte 0 upward
   * - ``m_axis_up_tlast``
     - out
     - 1
     - core
     - last beat of one allocation's payload
   * - ``m_axis_up_tdest``
     - out
     - 3
     - core
     - port
   * - ``m_axis_up_tid``
     - out
     - 13
     - core
     - global allocation index
   * - ``m_axis_up_tuser``
     - out
     - 8
     - core
     - poison, one bit per 32-bit lane (bytes ``4i`` to ``4i+3``)
   * - ``s_axis_hint_tvalid``, ``tready``
     - in, out
     - 1
     - core
     - fronthaul hint stream handshake (see Cooperative scheduling)
   * - ``s_axis_hint_tdata``
     - in
     - 64
     - core
     - one hint
   * - ``hint_frame``
     - out
     - 16
     - core
     - earliest map frame that a hint can still reach
   * - ``irq_fhi``, ``irq_eri``, ``irq_cri``
     - out
     - 1 each
     - core
     - fault handling, error recovery and critical error interrupts, level

Every AXI4-Stream output follows the AXI4-Stream rules: once ``tvalid`` is
asserted, it and the payload hold until ``tready``.

Clocks, frames and reset
------------------------

Line domain
~~~~~~~~~~~

A frame is 38,880 line words (125 us at 311.04 MHz). The line frame timer counts
words 0 to 38,879 and asserts ``frame_start`` on word 0. Each port has a
boundary offset (``PORT_OFFSET``, 0 to 4,095). Word position 0 of port ``p``'s
frame is the line cycle ``offset_p`` cycles after the global word 0, and every
position in this document is relative to that boundary. Offsets are quasi-static
and take effect at the next global word 0 after the write reaches the line
domain.

The PHY inputs are sampled on every line cycle. Each sample of each port, with a
port-boundary flag and a global frame-start flag, enters the port's input FIFO,
whether the port is enabled or not. The FIFOs of all ports are written in the
same line cycle and read in the same core cycle, so every lane and the core
frame tick see exactly the same sequence of line entries, also around a line
reset. The core takes one entry per core cycle, so a FIFO never fills in
operation. When any FIFO is full, the sample is dropped at every port, and
each port records a UE (``IN_OVERFLOW``, not covered, ``ADDR`` 0) in its own
record. Each dropped sample is one error, except that a drop that arrives while
two ``IN_OVERFLOW`` errors of the port are still waiting to be recorded merges
with them. One drop therefore records one error, and two or more drops record
at least two (the record shows OF).

Frame numbers
~~~~~~~~~~~~~

The core keeps a 32-bit frame number that wraps from 0xFFFFFFFF to 0. The first
global frame start seen after a core reset is frame 0 and each later one adds 1.
The input FIFOs restart during the first 64 core cycles after a core reset ends,
so a frame start in that time may or may not be seen. Either outcome is
correct, and every later frame start is seen.
A port's frame ``F`` begins at its own boundary after global frame start ``F``.
The low 8 bits of the frame number are the frame stamp.

Core frame tick and the pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the core frame tick of frame ``F``, if ``CTRL.DBA_ENABLE`` is set and table
initialization has finished:

1. pending SLA commits are applied (each such port's active bank flips),
2. the window request of each port that is enabled for this pass is taken
   (and its request register cleared), unless the port carries the remainder of
   a window into this pass (see Ranging and discovery windows). A request that
   is not taken stays pending, and a request written in the cycle that a tick
   takes the previous one stays pending for the next tick. A tick that is an
   overrun runs no pass and takes no request,
3. the DBA runs pass ``F``, port 0 first, and builds each enabled port's map for
   frame ``F + 1 + LEAD``, where ``LEAD`` is ``CTRL.MAP_LEAD`` (0, 1 or 2).

A port's pass starts only after every report that arrived on that port before
its own boundary of frame ``F`` has been written to the report table. Disabled
ports are skipped and never waited for. A boundary of a later frame also lets
the port's pass start. A line reset that ends frame ``F`` before a port's
boundary takes the place of that boundary, so the port's pass then starts once
every report that arrived before the line reset has been written, and a pass
never waits for the line to come back. A tick that arrives while a pass is
still running is an overrun: the pass continues, no new pass starts for the
frame, ``DBA_STATS`` counts it, and a UE (``PASS_OVERRUN``, not covered) is
recorded in port 0's record with ``ADDR`` the frame number ``F`` of the tick that
found the pass running. Every overrun records one error. An overrun tick takes
no commit and no window request, so both stay pending for the next tick.

``LEAD`` lets the map travel to distant ONUs. A map for frame ``F + 1 + LEAD``
leaves during frame ``F``. It is at least ``125 * LEAD + 67`` us ahead of its
first burst when no lower-numbered port's boundary comes later than the port's
own. A lower port whose boundary comes later delays the map by up to the
difference of the two offsets, because the passes run from port 0 and each
waits for its own port's boundary. With any offsets the map is therefore at
least ``125 * LEAD + 67`` us less 4,095 words ahead of its first burst. A lead
of 2 covers a 20 km round trip.

Resets
~~~~~~

Each reset input is asserted asynchronously and released through a
synchronizer, two cycles of its own clock after the input falls. ``line_rst``
must be held high for at least ``LINE_RESET_MIN``, which is 16 line cycles.

.. list-table::
   :header-rows: 1

   * - Event
     - Behaviour
   * - core reset asserted
     - All core state returns to its reset value at the first rising edge of
       ``clk`` after ``rst`` rises. From that edge on ``s_axil_awready``,
       ``wready``, ``arready`` and ``s_axis_hint_tready`` are low and every
       stream ``tvalid`` is low,
       so a ``tvalid`` stays high for at most one core cycle after ``rst``
       rises. The synchronizer asserts its output as soon as ``rst`` rises and
       adds no cycle. A rise of ``rst`` at the same instant as a rising edge of
       ``clk`` counts as a rise after that edge. The line side discards PHY
       samples and holds its input FIFOs empty until the core has left reset.
   * - core reset released
     - Register accesses are accepted from the first cycle after release and
       return reset values. The table controllers write every entry of every
       table with zero data and valid check bits (``STATUS.INIT_DONE`` is
       clear meanwhile). A host access to a table window during
       initialization is accepted and answered when that table's
       initialization ends, which can be before ``INIT_DONE`` sets. No
       pass starts before ``INIT_DONE`` sets. The supervisor checks only
       frames whose map was built after the reset.
   * - line reset asserted
     - The frame timer stops, ``frame_start`` is low, PHY samples are
       discarded and the input FIFOs are emptied. The core sees it through a
       synchronized status (``STATUS.LINE_UP`` clear). Each lane closes an open
       burst as truncated, discards the timeline of every frame that has
       already begun and ends the port's frame for the pass (see Core frame
       tick and the pass). The samples of the last 4 line cycles before
       ``line_rst`` rises may be emptied with the FIFOs, the same ones at
       every port, and every earlier sample reaches every lane. Where a rule
       refers to the last position before the line went down, that position
       may therefore lie up to 4 words before the reset. A burst is open from
       its delimiter until its end ``E + d`` or until the next burst's
       delimiter is found, whichever comes first, also when a truncation or a
       second delimiter has already ended its parsing. An allocation of the
       open burst whose first report word position ``A + d`` came before the
       reset is handed to ingest as usual, flagged missing when a word was not
       received. For an allocation whose ``A + d`` lies in those last 4
       words, the lane may hand the report or discard it. The burst's later
       allocations are discarded with the rest of the timeline and hand no
       report, so they record no ``RPT_TRUNC`` and are not counted in
       ``REPORTS``. Host accesses continue.
   * - line reset released
     - The frame timer starts at word 0 with a ``frame_start`` pulse. The core
       continues its frame numbering from where it was. Ticks, passes and maps
       resume with the first frame start. After a reset of at least
       ``LINE_RESET_MIN``, each enabled port's lane checks the port's next
       frame after those that the reset ended, provided that frame's header
       was written to the port's timeline before the reset. This holds
       whatever the port's offset, however full the timelines of the ended
       frames and wherever the reset cut a burst. The frame of the first
       frame start after the release is the one that the reset starts, and
       ingest writes none of its reports (see Report ingest).

A shorter line reset is outside this specification. The frame that follows it
at a port may then be found stale and discarded unchecked, but no lane stops,
and every later frame is checked.

No port accepts a transfer while the logic behind it is in reset.

Upstream bursts
---------------

Burst profiles
~~~~~~~~~~~~~~

Every ONU transmits at one of two rates, 10G or 25G, and ONUs of both rates
share a port's frame in time. The line clock and the word time are the same at
both rates: a 10G word carries 32 bits and a 25G word 80 bits. An ONU's burst
profile is its rate, preamble length and delimiter code, all held in its ONU
entry. The rate sets the number of report words ``k`` of each allocation:

.. list-table::
   :header-rows: 1

   * - Rate
     - ONU entry ``rate``
     - Report words ``k``
     - Payload bytes per word
   * - 10G
     - 0
     - 2
     - 4
   * - 25G
     - 1
     - 1
     - 10

Every other quantity stays in words and is rate-blind: SLA rates, occupancy,
grants, ``MIN_GRANT``, capacity, guard, preamble, delimiter, windows, the quiet
interval, the equalization delay and drift. An ONU reports its occupancy in its
own words, so software converts a bit-rate SLA of a 25G ONU into 25G words per
frame. A configuration whose ONU entries and ``WINDOW`` registers all have
``rate`` 0 behaves exactly as one built for 10G only, apart from the wider
``phy_data`` and the new ``OCC_MAX25`` register. The DBA's state counts
granted words (``len``) whatever the received rate, so an ONU that
transmits at the wrong rate, whose payload differs from ``len``, is
accounted for as if it had sent ``len``.

Burst layout
~~~~~~~~~~~~

Each burst in a map belongs to one ONU and contains one or more allocations of
that ONU. In word positions, with the burst's start ``S`` taken from its map
descriptor:

.. list-table::
   :header-rows: 1

   * - Words
     - Content
   * - ``S - guard`` to ``S - 1``
     - guard, no transmission expected
   * - ``S`` to ``S + pre - 1``
     - preamble (``pre`` words from the ONU entry)
   * - ``S + pre`` to ``X``
     - delimiter (``dw`` words, ``dw = delim_code + 1``), with
       ``X = S + pre + dw - 1``
   * - allocation start ``A`` to ``A + k - 1``
     - the allocation's report words (``k`` by the burst's rate)
   * - ``A + k`` to ``A + k - 1 + len``
     - the allocation's payload (``len`` words)

The first allocation starts at ``X + 1`` and each further allocation starts right
after the one before it. The expected end ``E`` of the burst is one past the last
payload word of its last allocation. The span ``A`` to ``A + k - 1 + len`` is the
allocation's air time.

An ONU always fills each of its allocations' air time in its own format,
whatever rate its map burst carries. An ONU whose real rate differs from the
burst's rate therefore sends ``k'`` report words at ``A`` (``k'`` for its own
rate) and payload words from ``A + k'`` to the end of the air time, so its
payload has ``len + k - k'`` words.

Receiver behaviour
~~~~~~~~~~~~~~~~~~

The block expects the burst-mode receiver to behave as follows for a burst that
arrives ``d`` words later than its map placed it (``d`` is negative for an early
burst): ``phy_burst_start`` pulses at ``S + d`` when the signal rises;
``phy_delim_found`` pulses at ``X + d``; ``phy_valid`` is high on every data
word, ``X + 1 + d`` to ``E - 1 + d``; ``phy_signal_detect`` is high from
``S + d`` to at most ``release`` words after the last word received.
``phy_rate`` gives the rate at which the burst really arrives, detected by the
receiver. The block samples it only with ``phy_delim_found``, so it must be
valid on every delimiter word and give the rate of the burst that the
delimiter belongs to, also when the signal did not fall between two bursts.
The FEC
status of a codeword is given on its first data word, with ``phy_fec_valid``,
because the decoder releases the words of a codeword only after decoding all of
it. The first data word of every burst starts a codeword. A codeword extends to
the word before the next ``phy_fec_valid`` or to the end of the burst. FEC parity
does not occupy word positions on this interface.

ONU report
~~~~~~~~~~

The report of an allocation carries the ONU's queue occupancy for that
allocation, in the ONU's own words, after the payload of the same grant has been
sent. At 10G it is two words, word 0 then word 1. At 25G it is one word whose
bits 63:32 hold word 0 and bits 31:0 word 1, with bits 79:64 zero and ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 31:29
     - zero
   * - 0
     - 28:16
     - global allocation index
   * - 0
     - 15:0
     - occupancy bits 23:8
   * - 1
     - 31:24
     - occupancy bits 7:0
   * - 1
     - 23:16
     - zero
   * - 1
     - 15:0
     - CRC-16

The CRC is CRC-16/CCITT (polynomial 0x1021, initial value 0xFFFF, no reflection,
no final XOR) over the 48 bits word 0 bits 31 to 0 then word 1 bits 31 to 16,
most significant bit first, at both rates. The zero fields are covered by the
CRC and are not otherwise checked.

Window responses
~~~~~~~~~~~~~~~~

A discovery window is answered by ONUs that have no ONU index yet, each at its
round-trip delay plus a delay of its own choosing from 0 to 3,300 words. A
response is a preamble of 16
words, a delimiter of 2 words and three data words: ``SN[63:32]``, ``SN[31:0]``
and ``{16'h0000, crc}``, where ``crc`` is the CRC-16 above over the first two
words and the upper half of the third. A ranging window is answered by one
ONU, whose preamble arrives at the window start plus its round-trip delay
relative to a zero-length fibre. Its response is a preamble of 16 words, a
delimiter of 2 words and two data words: ``{24'h000000, onu}`` and
``{16'h0000, crc}``. ONUs answer only a window descriptor whose ``continued``
bit is clear. The zero fields of a response are covered by the CRC and not
otherwise checked, and its FEC status is ignored.

A window has a rate (see Ranging and discovery windows), and only ONUs of that
rate answer it. A 25G response has the same preamble and delimiter and packs
the data words above two to a word, the first in bits 63:32 and the second in
bits 31:0, an odd last one in bits 63:32 with bits 31:0 zero, and bits 79:64
zero. A 25G ranging response therefore has one data word and a 25G discovery
response two. The rules below name the 32-bit data words that a 25G response
carries in this way. The rules of reach take the 10G lengths, which also cover
the shorter 25G responses.

Map
---

Each enabled port's map for a frame is a sequence of 64-bit descriptors on the
port's ``m_axis_map`` stream, ending with a trailer on which ``tlast`` is
asserted. Bits 63 to 60 hold the type. Unlisted bits are zero.

.. list-table::
   :header-rows: 1

   * - Type
     - Descriptor
     - Fields
   * - 0x1
     - frame header
     - port [59:57], withheld [56], lead [55:54], frame number [31:0]
   * - 0x2
     - window
     - kind [59:58] (0 quiet, 1 discovery, 2 ranging), ONU [57:50],
       continued [49], rate [48], start [47:32], length [15:0]
   * - 0x3
     - burst
     - ONU [59:52], start ``S`` [51:36], preamble words [35:30], delimiter
       code [29:28], rate [27], equalization delay [17:0]
   * - 0x4
     - allocation
     - allocation [57:48], start ``A`` [47:32], payload length [15:0]
   * - 0xF
     - trailer
     - allocations [57:48], bursts [40:32], end cursor [15:0]

A map is, in order: the frame header; the ranging or discovery window if one
was requested, or the remainder of one begun in the previous frame; for each
burst its burst descriptor followed by its allocation descriptors; the quiet
window; the trailer. Bursts and allocations are in increasing position. The end
cursor is one past the last payload word of the frame, or, when nothing was
granted, the end of the window's part in the frame (``min(W, 38880)``, 0 without
a window).

The same descriptors, frame by frame, form the port's timeline, which the burst
supervisor follows. When a port's map FIFO lacks room for 772 descriptors at the
start of its pass 2, the map is withheld: nothing is sent on the stream, the
timeline receives a frame header with the withheld bit, the remainder of a
window begun in the previous frame if there is one, the quiet window and a
trailer, the pass grants nothing on that port (see DBA), and a UE
(``MAP_WITHHELD``, not covered) is recorded in the port's record.

Frame layout
~~~~~~~~~~~~

Let ``Q`` be the effective quiet interval, ``min(max(QUIET, 2 * filter + 2 *
margin), 38880)``, with ``filter`` the effective filter (see Rogue detection) and
``margin`` the register field. The quiet window is placed at ``38880 - Q`` with length ``Q``. The
usable end of port ``p`` is ``U = min(CAPACITY_p, 38880 - Q)``. A ranging or
discovery window is placed at position 0 and ``W`` is the length of its part in
this frame: the window's length for a window that starts in this frame, its
remainder for a continued window (see Ranging and discovery windows), and 0
when the frame has no window. The map builder places granted allocations in the
DBA's order with a cursor that starts at ``W``:

* An allocation whose ONU or ``rate`` differs from the previous placed
  allocation's, or the first allocation, opens a burst: the cursor advances by
  ``guard``, the burst starts there, and the cursor advances by ``pre + dw``.
* The allocation starts at the cursor, which then advances by ``k + len``,
  with ``k`` by its burst's rate.

Every placed allocation ends at or before ``U``. At most 512 allocations and 256
bursts are placed per port frame. The DBA never produces a grant that breaks
either rule, so the following is defence in depth. A grant that would end
after ``U`` is trimmed to end at ``U`` when at least 16 payload words remain
after its ``k`` report words
(its burst, if it opens one, is placed as usual), and is dropped otherwise. A
grant that would be the 513th allocation, or open the 257th burst, is dropped.
Each trimmed or dropped grant records one UE (``MAP_TRIMMED``, not covered) in
the port's record with ``ADDR`` the global allocation index. The grants of a
withheld map are not laid out and record nothing.

DBA
---

Tables
~~~~~~

.. list-table:: SLA entry (96 bits, two banks)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``fixed``
     - fixed words per frame, granted whenever served
   * - 31:16
     - ``assured``
     - assured words per frame, granted up to demand
   * - 47:32
     - ``nonassured``
     - largest non-assured excess per frame
   * - 63:48
     - ``max``
     - largest best-effort excess per frame
   * - 71:64
     - ``weight``
     - excess weight, 0 for none
   * - 79:72
     - ``onu``
     - owner ONU
   * - 87:80
     - ``poll``
     - poll interval in frames, 0 for none
   * - 88
     - ``be``
     - best-effort enable
   * - 89
     - ``enable``
     - allocation enabled
   * - 90
     - ``coop``
     - cooperative: pass 1 takes the allocation's hints (see Cooperative
       scheduling)
   * - 95:91
     - zero
     -

.. list-table:: Report slot (32 bits, one per frame parity)
   :header-rows: 1

   * - Bits
     - Field
   * - 21:0
     - occupancy
   * - 30:23
     - frame stamp
   * - 31
     - valid

.. list-table:: Hint slot (32 bits, one per map-frame parity)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - ``words``
   * - 23:16
     - frame stamp, the low 8 bits of the map frame
   * - 30:24
     - zero
   * - 31
     - valid

.. list-table:: DBA state entry (219 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 17:0
     - ``fc``
     - fixed credit
   * - 35:18
     - ``ac``
     - assured credit
   * - 57:36
     - ``occ``
     - occupancy of the newest good report
   * - 61:58
     - ``age``
     - lost reports since the newest good report (see Queue estimate),
       saturating at 15
   * - 83:62
     - ``gsince``
     - payload words granted in the maps built since that report, saturating
       at 4,194,303
   * - 99:84
     - ``g0``
     - payload words granted in map frame ``stamp``
   * - 107:100
     - ``since``
     - passes since the last grant, saturating at 255
   * - 129:108
     - ``hsince``
     - hinted words of the maps built since that report, saturating at
       4,194,303
   * - 137:130
     - ``stamp``
     - low 8 bits of the newest map frame in the record
   * - 153:138
     - ``h0``
     - hinted words of map frame ``stamp``
   * - 169:154
     - ``g1``
     - payload words granted in map frame ``stamp - 1``
   * - 185:170
     - ``h1``
     - hinted words of map frame ``stamp - 1``
   * - 201:186
     - ``g2``
     - payload words granted in map frame ``stamp - 2``
   * - 217:202
     - ``h2``
     - hinted words of map frame ``stamp - 2``
   * - 218
     - ``gr3``
     - 1 when map frame ``stamp - 3`` held a grant for the allocation

The fields ``g0`` to ``gr3`` and ``stamp`` are the allocation's record of its
last map frames. The sums and the record are described under Queue
estimate.

.. list-table:: ONU entry (32 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 17:0
     - equalization delay, in words
   * - 23:18
     - preamble words
   * - 25:24
     - delimiter code (delimiter words = code + 1)
   * - 26
     - active
   * - 27
     - ``rate`` (0 10G, 1 25G)
   * - 31:28
     - zero

Pass order and runs
~~~~~~~~~~~~~~~~~~~

Each port has a rotation point ``rot`` (reset 0). Pass ``F`` visits the port's
allocations in rotation order ``rot, rot + 1, ..., ALLOCS_PER_PORT - 1, 0, ...,
rot - 1`` twice, first in pass 1 and then in pass 2. A run is a maximal sequence
of consecutive allocations in rotation order with the same ``onu`` field. An
allocation whose SLA entry is uncorrectable belongs to no run, and the next
allocation starts a new one. The ONU entry is read once per run, when the run
starts. The overhead of a run is ``ovh = guard + pre + dw`` from that ONU entry,
and its report cost is ``k``, 2 or 1 by the entry's ``rate`` (see Burst
profiles). Both passes, the map and the layout of every allocation of the run
use the ``rate`` of that one read.

Per-allocation inputs
~~~~~~~~~~~~~~~~~~~~~

Pass 1 reads, for allocation ``a`` of port ``p``, the SLA entry ``s`` from the
active bank, the report slot ``r`` of parity ``(F - 1) mod 2``, the state entry
``t``, the hint slot ``h`` of parity ``M mod 2`` for its map frame ``M = F + 1 +
LEAD`` and, once per run, the ONU entry ``o``.

* The allocation is suppressed if any of ``s``, ``r``, ``t``, ``h`` or its run's ``o``
  is uncorrectable. A UE is recorded in that table's record with the entry's
  index, once per failing read (once per run for an ONU entry).
* Otherwise it is inactive if ``s.enable`` is 0 or ``o.active`` is 0.
* Otherwise it is active.

A suppressed or inactive allocation gets no grant and takes no part in any sum.
Its report slot and hint slot are emptied as for every allocation (see State
and report updates). Pass 2 writes its state entry as zero if the state entry was
uncorrectable (see Queue estimate for the fields it sets). Otherwise it writes
the entry with the record moved on to map frame ``M`` with no grant and no
hinted words, and every other field unchanged, except that a suppressed
allocation whose report was owed (``owed``, see Queue estimate) has ``age``
raised by 1, at most to 15. A suppressed allocation takes no report, so its
owed report is lost.

For an active allocation, pass 1 computes (all values unsigned, ``sat0(x)`` is
``max(x, 0)``):

.. code-block:: text

   fresh  = r.valid and r.stamp == (F - 1) mod 256 and not gap
   hw     = (s.coop and hinted) ? h.words : 0
   occ    = fresh ? r.occupancy : t.occ
   gs     = fresh ? rec_g        : t.gsince
   hs     = fresh ? rec_h        : t.hsince
   lost   = owed and not fresh
   age    = fresh ? 0 : (lost ? min(t.age + 1, 15) : t.age)
   aged   = age > AGE_LIMIT
   known  = gs < 4194303 and hs < 4194303
   est    = sat0(occ + hs + hw - gs)
   demand = known ? min(max(hw, est), 4194303) : hw
   xdem   = (aged or not known) ? hw : demand
   fc     = min(t.fc + s.fixed,   4 * s.fixed)
   ac     = min(t.ac + s.assured, 4 * s.assured)
   due    = s.poll != 0 and t.since + 1 >= s.poll
   need   = sat0(demand - fc)
   lgrant = not fresh and age > 0 and (owed or not flight)
   floor  = s.assured * min(t.since + 1, 4)
   need   = lgrant ? max(need, floor) : need
   want   = fc + min(ac, need)
   want   = (want > 0) ? max(want, MIN_GRANT) : (due ? MIN_GRANT : 0)

``rec_g`` and ``rec_h`` are the grants and hinted words that the record holds
for the maps built after the report's frame. ``owed`` is set when map frame
``F - 1`` held a grant for the allocation, so that its burst owed a report,
and ``flight`` when one of the map frames ``F`` to ``M - 1`` held a grant,
whose report is still to come (see Queue estimate). ``lgrant`` takes the
``age`` of this pass, so a lost report gives it.

The burst of map frame ``X`` carries a report that shapes map
``X + LEAD + 2`` at the earliest. At ``LEAD`` 2 an allocation whose grants
resume after a pause (its first grant, a poll, a deferral) therefore accrues
the credit of maps ``X + 1`` to ``X + 4`` before the first grant that its
report shapes, which is why the caps hold four frames. An allocation at
``LEAD`` 2 that is offered exactly its fixed plus assured with no backlog is
granted four frames of assured words in every fourth map, with its assured
credit at the cap at each grant. Each pass that defers such a grant
therefore clips a frame of its assured credit while its words wait.

``gap`` guards the 8-bit stamp against a report left in a slot from 256 frames
before. Each port counts, for each slot parity, the frame starts since the tick
of its last pass that read the slots of that parity, saturating at 254. Every
frame start counts, also one whose tick is an overrun, one at which
``CTRL.DBA_ENABLE`` is clear or initialization runs, and one at which the port
is disabled or skipped. A core reset sets both counts of every port to 0. Pass
``F`` takes the count of parity ``(F - 1) mod 2`` at the tick of frame ``F``,
with that frame start counted, and ``gap`` is set for the whole of the port's
pass when the count is 254. In frame numbers, ``gap`` is set when the port's
last pass that read parity ``(F - 1) mod 2`` was pass ``S`` with ``F - S`` at
least 254, or when the port has run no such pass since the core reset and
``F`` is at least 253. A port that runs no pass at 252 or more frame starts in
a row therefore finds no fresh report in its next pass of each parity, whatever
the reason.

``hinted`` is defined under Cooperative scheduling.

``MIN_GRANT`` is the port's minimum grant, never less than 16. The budget of a
port is ``B = max(U - W, 0)``, with ``W`` as in Frame layout, so a window that
covers the frame's usable part leaves no budget. A window kind of 3 counts as no
window.

Queue estimate
~~~~~~~~~~~~~~

The demand estimates the allocation's queue at its burst in map frame ``M``.
The newest good report, of frame ``Fr``, gives the queue after that frame's
burst. The maps ``Fr + 1`` to ``M - 1`` were built after that burst's report
left the ONU, or before it arrived, and their grants drain the queue that the
report shows. The hinted words of maps ``Fr + 1`` to ``M`` arrive after that
burst. The estimate is therefore

.. code-block:: text

   occupancy(Fr) + hinted words of maps Fr + 1 to M - grants of maps Fr + 1 to M - 1

and ``est`` above is this estimate. A fresh report has ``Fr = F - 1``, and
the ``LEAD + 1`` maps ``F`` to ``M - 1`` are in the record. Without a fresh
report, ``gsince`` and ``hsince`` carry the sums from the newest good report,
however old it is, so a report older than the record needs no record. The
demand is never below ``hw``, because the words a hint names arrive after
every burst that the subtracted grants belong to: a fixed grant or a poll
that found the queue empty lowers the estimate but not the queue. A sum at
its limit of 4,194,303 makes the estimate unknown, and the demand is then
``hw`` until the next fresh report.

A report is lost when the burst of map frame ``F - 1`` held a grant for
the allocation, and so owed its report, and pass ``F`` finds no fresh report
(a bad CRC, a missing or cut burst, a dropped or discarded report), or the
allocation is suppressed in pass ``F``. ``age``
counts the lost reports since the newest good report, so a frame whose map
held no grant for the allocation, in which it could send no report, does not
age it.

From a lost report to the next fresh report (``age`` above 0), the words
that arrived since the newest good report are not in the estimate. In that
time a pass grants beyond the fixed credit at least ``floor``, the assured
words of the passes since the last grant with this one, within the assured
credit, when the report is lost, and also when no map frame from ``F`` to
``M - 1`` holds a grant for the allocation, so that no report is on its way
(``flight`` clear). The second case takes up a lost-report grant that pass
1 deferred or that a withheld map, a skipped pass or a suppressed allocation
left out, in the first later pass that finds no grant in flight, although
map ``F - 1`` then held no grant and nothing is owed. While a grant is in
flight, the pass waits for its report, which shows the words that the left
out grant would have carried. A report that no pass reads, because the pass
that would read it is skipped (an overrun tick, a disabled port, a frame
skipped by a lowered ``LEAD``), is not counted as lost, and its words wait for
the allocation's next report or poll. The lost-report grant depends neither
on ``AGE_LIMIT`` nor on the sums, so it goes on through any number of lost reports in a row, and an
allocation that is offered at least its fixed plus assured is granted them
whether its grants come every frame or every second to fourth frame, and
keeps sending reports. The grant counts in ``gsince`` like any other, so no
word is granted twice. ``floor`` is at most four frames of ``s.assured``, and
a queue that emptied is granted at most ``floor`` idle words in such a pass
(after a lost poll report of an idle allocation, for example), which the
port's excess gives up.

The age limits only the excess. Pass 1 grants fixed and assured credit
against ``demand`` whatever the report's age, and an aged report (``age >
AGE_LIMIT``, more than ``AGE_LIMIT`` lost reports in a row) leaves ``xdem``,
the demand that the excess shares, at ``hw``. ``AGE_LIMIT`` 0 ages a report
at its first lost report, and ``AGE_LIMIT`` 15 ages none, because ``age``
saturates at 15. An ONU that has gone silent (every burst missing) is
granted the fixed plus assured words of every frame, because each
lost-report grant owes the next report, and its missing bursts are recorded,
until software clears ``active`` in its ONU entry or disables the
allocation. An allocation with no lost report since its newest good report,
whose estimate has run out, is granted its fixed credit, assured credit for
the hinted words ``hw`` beyond the fixed credit, and its polls, which carry its
next report. An allocation with neither a fixed rate nor a poll interval is
then granted nothing and sends no report until a hint or an SLA commit gives it
a grant, so an allocation with assured words and no fixed words needs a poll
interval.

The record holds map frames ``stamp``, ``stamp - 1`` and ``stamp - 2``, each
with its grant ``G`` and its hinted words ``hw``, and ``gr3``, whether map
frame ``stamp - 3`` held a grant. A map frame that no pass
built for the allocation (a skipped pass, a disabled port, an overrun tick, a
frame skipped by a raised ``LEAD``) holds 0 and 0. Pass 1 computes, with
entry ``i`` holding map frame ``t.stamp - i``:

.. code-block:: text

   stale  = both report gap counts of the port at 254, taken at the tick
            as gap takes its count
   d      = (M - t.stamp) mod 256
   keep_i = not stale and d >= 1 and d + i <= LEAD + 1     (i = 0, 1, 2)
   rec_g  = sum of t.g_i with keep_i
   rec_h  = sum of t.h_i with keep_i
   o      = LEAD + 2 - d
   held_i = 0 < t.g_i < 65535                             (i = 0, 1, 2)
   owed   = not stale and d >= 1 and o >= 0 and
            (o <= 2 ? held_o : t.gr3)
   flight = some i with keep_i and held_i                 (i = 0, 1, 2)

``keep_i`` selects the entries whose map frame lies in ``F`` to ``M - 1``,
whose reports no pass has read yet, and entry ``o`` (``gr3`` for ``o = 3``) is
map frame ``F - 1``, whose burst owed the report that pass ``F`` reads. With ``d`` above ``LEAD + 2`` no pass
built map frame ``F - 1`` for the allocation. A grant of 65,535 is the mark
that an uncorrectable state entry leaves (see the case table) and is taken
as no grant, since a grant is at most 38,880 words.

Pass 2 writes the record of every allocation whose state entry is correctable
(see State and report updates):

.. code-block:: text

   move_j  = not stale and d >= 1 and j >= d                (j = 1, 2)
   g_j     = move_j ? t.g_(j - d) : 0;   h_j = move_j ? t.h_(j - d) : 0
   g0      = G;                          h0  = hw
   gr3     = not stale and 1 <= d <= 3 and held_(3 - d)
   stamp   = M mod 256

with ``G`` and ``hw`` both 0 for an allocation that is suppressed or
inactive. ``stale`` clears the record because a port that runs no pass for
253 or more frame starts can leave a stamp that has wrapped. Every pass that
visits a port writes the record of every allocation of the port, so while
either gap count is below 254 the port has run a pass within 253 frame
starts, ``d`` is the true distance, and no stamp is 256 or more frames old.
The report gap counts are those that ``gap`` uses (see Per-allocation
inputs). ``gap`` alone, one parity unread, does not clear the record.

The following cases follow from the rules above:

.. list-table::
   :header-rows: 1

   * - Case
     - Demand and state
   * - fresh report, steady ``LEAD``
     - the occupancy, plus the hinted words of maps ``F`` to ``M``, less the
       grants of maps ``F`` to ``M - 1``. Each word of the report is granted
       once at every ``LEAD``.
   * - no fresh report
     - ``t.occ + t.hsince + hw - t.gsince``, the sums running since the
       newest good report, however many frames ago
   * - lost report
     - ``age`` rises by 1, and ``need`` is at least ``floor``
   * - no fresh report and none owed (map ``F - 1`` held no grant), ``age``
       above 0, no grant in maps ``F`` to ``M - 1``
     - ``age`` is kept, and ``need`` is at least ``floor``
   * - no fresh report and none owed, ``age`` 0 or a grant in maps ``F`` to
       ``M - 1``
     - ``age`` is kept, and there is no lost-report grant
   * - aged report (``age > AGE_LIMIT``)
     - ``xdem`` is ``hw``, and ``demand`` and the lost-report grant are as
       without ageing
   * - ``gs`` or ``hs`` at 4,194,303
     - ``demand`` and ``xdem`` are ``hw``. The sums keep running until the
       next fresh report.
   * - skipped pass, disabled port, overrun tick
     - the map frames that no pass built hold no grant and no hinted words,
       and ``d`` is 2 or more at the next pass
   * - ``LEAD`` raised at tick ``F``
     - ``d`` is 2 or more, and ``keep_i`` still takes every map built after
       the report. The frames that the raised lead skips hold 0.
   * - ``LEAD`` lowered at tick ``F``
     - the ports whose frames are already mapped are skipped (see Ranging and
       discovery windows), and their records are left as they are until a
       pass builds a later frame
   * - ``gap`` set (the count of the parity read at 254)
     - no report is fresh, so ``gs`` and ``hs`` come from ``gsince`` and
       ``hsince``. The record is kept unless ``stale`` is set too.
   * - ``stale`` set (both counts at 254)
     - no report is fresh and the record is cleared, so nothing is owed or in
       flight, and an allocation with ``age`` above 0 is granted ``floor``
   * - ``hgap`` set (hint gap count at 254)
     - ``hw`` is 0 for the pass, and the record is kept
   * - SLA commit that sets or clears ``coop``
     - takes effect at its tick. Hinted words already in the record and in
       ``hsince`` still count, and no new ones are added while ``coop`` is
       clear.
   * - suppressed or inactive allocation
     - no grant, and the record moves on to frame ``M`` with 0 and 0. A
       suppressed allocation whose report was owed counts it as lost
       (``age`` rises by 1).
   * - poll grant
     - counted in ``G`` like any other grant
   * - map withheld
     - ``G`` is 0, and ``hw`` is recorded as usual
   * - state entry uncorrectable
     - the allocation is suppressed and pass 2 writes the entry as zero,
       except ``stamp = M mod 256`` and ``g0``, ``g1`` and ``g2`` at 65,535.
       The next ``LEAD + 1`` fresh reports therefore subtract the unknown
       grants of the maps before, and words are granted late, never twice.
   * - hint missing after a fixed grant or a poll on an empty queue
     - ``est`` can fall below ``hw``, and the demand is ``hw``

Pass 1: guaranteed grants
~~~~~~~~~~~~~~~~~~~~~~~~~

Pass 1 keeps, per port, the remaining budget ``R`` (initially ``B``), the
allocation count ``n`` and the burst count ``m`` (both initially 0), and for the
current run whether it has been opened (``open``, cleared at each run start).
For each active allocation with ``want > 0``, in rotation order:

.. code-block:: text

   extra = k + (open ? 0 : ovh)
   if n == 512 or (not open and m == 256):      g = 0            (deferred)
   else if want + extra <= R:                    g = want
   else if R >= extra + MIN_GRANT:               g = R - extra    (partial)
   else:                                         g = 0            (deferred)
   if g > 0: R = R - (g + extra); n = n + 1; if not open: m = m + 1; open = 1

``g`` is the guaranteed payload ``Pg``. An allocation whose ``g`` is less than
``want`` is short. After pass 1, a run is reserved when ``open`` was set for it.

Pass 1 also forms the excess demands of every active allocation that is not
short:

.. code-block:: text

   rem    = sat0(xdem - Pg)
   na_dem = (s.weight > 0) ? min(rem, s.nonassured) : 0
   be_dem = (s.weight > 0 and s.be) ? min(sat0(rem - na_dem), s.max) : 0

and the sums ``Wna`` and ``Wbe`` (weights of allocations with ``na_dem > 0`` and
``be_dem > 0``) and ``Dna`` and ``Dbe`` (the sums of ``na_dem`` and ``be_dem``).
A short allocation has both demands 0.

Shares
~~~~~~

With ``E = R`` after pass 1:

.. code-block:: text

   if Wna == 0:        na_all = 0; share_na = 0;           E2 = E
   else if Dna <= E:   na_all = 1;                         E2 = E - Dna
   else:               na_all = 0; share_na = floor(E / Wna); E2 = 0
   if Wbe == 0:        be_all = 0; share_be = 0
   else if Dbe <= E2:  be_all = 1
   else:               be_all = 0; share_be = floor(E2 / Wbe)

Pass 2: excess grants
~~~~~~~~~~~~~~~~~~~~~

Pass 2 continues with ``R``, ``n`` and ``m`` from pass 1 and, for the current run,
whether it is reserved (from pass 1) or already charged in pass 2 (``paid``,
cleared at each run start). For each active allocation that is not short, in
rotation order:

.. code-block:: text

   xna = na_all ? na_dem : min(na_dem, s.weight * share_na)
   xbe = be_all ? be_dem : min(be_dem, s.weight * share_be)
   x   = xna + xbe
   if x > 0:
     new   = (Pg == 0)
     extra = new ? k + ((reserved or paid) ? 0 : ovh) : 0
     least = new ? MIN_GRANT : 1
     if new: x = max(x, MIN_GRANT)
     if new and (n == 512 or (not (reserved or paid) and m == 256)):  xg = 0
     else if x + extra <= R:              xg = x
     else if R >= extra + least:          xg = R - extra
     else:                                xg = 0
     if xg > 0: R = R - (xg + extra); if new: n = n + 1;
                if extra > k: m = m + 1; paid = 1
     refused = (xg < x)

The allocation's grant for the frame is ``G = Pg + xg``.

When the map is withheld (see Map), pass 2 sets ``G = 0`` for every
allocation, ``Pg`` included, and nothing is refused.

State and report updates
~~~~~~~~~~~~~~~~~~~~~~~~

Pass 2 writes, for every active allocation:

.. code-block:: text

   used_f = min(fc, Pg')          (Pg' is Pg, or 0 when the map is withheld)
   used_a = min(ac, Pg' - used_f)
   t.fc = fc - used_f;   t.ac = ac - used_a
   t.occ = occ;          t.age = age
   t.gsince = min(gs + G, 4194303)
   t.hsince = min(hs + hw, 4194303)
   t.since = (G > 0) ? 0 : min(t.since + 1, 255)

and the record as given under Queue estimate. For a suppressed or inactive
allocation whose state entry is correctable it writes the record alone, with
``G`` and ``hw`` 0, and every other field as read, but for the ``age`` of a
suppressed allocation whose report was owed (see Per-allocation inputs). The state entry of every
allocation of a visited port is therefore written once per pass.

The pass also empties (writes as all zero) the report slot of parity
``(F - 1) mod 2`` and the hint slot of parity ``M mod 2`` of every allocation
of the port. Every pass empties every
slot it reads, whatever the slot holds and whether or not ``gap`` or ``hgap``
is set,
including a slot that is uncorrectable when the pass reads it or that fault
injection makes uncorrectable.

The time at which the pass empties a slot lies between the port's pass start
and the end of its pass 2 and is not specified, and the outcome does not depend
on it. Frame ``F + 1`` can begin at a port while pass ``F`` still runs only
when a line reset starts it, for example a reset that ends frame ``F`` before
the port's boundary. Ingest writes none of that frame's reports (see Report
ingest), so no report reaches the slots of parity ``(F - 1) mod 2`` while pass
``F`` runs. Pass ``F`` therefore reads every slot as ingest left it at the
port's boundary of frame ``F`` (or at the line reset that took its place),
whatever the port, its offset and ``LEAD``, and pass ``F + 2`` finds no fresh
report of frame ``F + 1``, as for a missing report.

Rotation
~~~~~~~~

At the end of the port's pass 2, the rotation point moves to the start (in this
pass's rotation order) of the run that holds the first short allocation, if
any; otherwise to the start of the run that holds the first refused
allocation, if any; otherwise it stays.

Map order
~~~~~~~~~

The map builder receives the allocations with ``G > 0`` in rotation order, each
with its ONU and that run's ONU entry, and lays them out as in Frame layout.
The accounting above charges one overhead per granted run, so the layout always
fits in ``B``, at most 512 allocations and at most 256 bursts. Two runs of one
ONU that become adjacent in the layout form one burst with the first run's ONU
entry only when both runs read the same ``rate``. Otherwise the second run
opens a burst of its own, which the accounting has already paid for, because
an ONU entry can change between the reads of the two runs.

Timing
~~~~~~

A pass takes at most 48,000 core cycles from the tick to the end of the last
enabled port's pass 2 (``PASS_CYCLES``). ONU table writes by ranging or drift
tracking and host writes to the ONU table reach the map of the first pass that
reads the entry after them; a drift correction measured in frame ``F`` shows in
the map of frame ``F + 1 + LEAD`` or ``F + 2 + LEAD``, and either is correct.
A pass reads a port's ONU entries at times that are not specified, between the
port's boundary and the end of ``PASS_CYCLES``. A host write to an ONU entry of
a port in the running pass within that span therefore reaches either that
pass's map or the next one. Software that needs a given map writes the entry
outside that span.

Cooperative scheduling
----------------------

A hint source beside the OLT, such as the scheduler of a mobile distributed
unit, knows a slot or more ahead how many upstream words a radio unit will
send. It turns that into hints. A hint names one allocation and one map frame
``M`` and gives the number of words that arrive in the allocation's queue
after the ONU forms the allocation's report in frame ``M - 1``, at the start
of its grant in that map, and before it forms the report in frame ``M``.
Where map ``M - 1`` holds no grant for the allocation, a word that arrives in
frame ``M - 1`` can be named by either hint, but by one only. Map ``M - 1``
leaves on the map stream before the last cycle in which a hint for ``M`` is
admitted, at every ``LEAD``, so a source can place the start of the interval
from the map. The ONU sends in a grant only words that it held when it
formed the grant's report. A word named for the wrong frame, or named by a
hint and also shown by the report it precedes, is granted late or twice, because the
estimate takes every hint as written. Release 1.2 took the words waiting in
the queue instead. Pass 1 grants a cooperative allocation from its hint in exactly that
frame, so the grant does not wait up to 2 frames for the ONU's report.

Hints work at frame granularity. A hint names the frame whose map it shapes,
not a position in it, and the grant falls where the rotation places it. A hint
gives no precedence in pass 1. Where the guaranteed words, allocations or
bursts of a port exceed its limits, a hinted allocation is deferred like any
other and catches up later from its credit and its reports.

Hint format
~~~~~~~~~~~

``s_axis_hint`` carries one hint per beat and has no ``tlast``.

.. list-table:: Hint (``s_axis_hint_tdata``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``words``
     - words that arrive for map frame ``M`` (see above), in words of the
       ONU's own rate as for occupancy
   * - 31:16
     - ``frame``
     - the map frame ``M`` that the hint is for (the frame in which the ONU
       transmits), low 16 bits of its frame number
   * - 44:32
     - ``alloc``
     - global allocation index ``port * 1024 + local``
   * - 63:45
     - ignored
     -

The source holds ``tvalid`` and ``tdata`` until ``tready``, as AXI4-Stream
requires. It sends hints in non-decreasing frame order, because a hint that
waits holds back every hint behind it.

Hint frame
~~~~~~~~~~

``hint_frame`` shows ``H``, the earliest map frame that a hint can still
reach. A core reset sets ``H`` to 1. At the core frame tick of frame ``F``,
that is at every frame start that the core sees, whether or not a pass starts,
``H`` becomes ``(F + 2 + LEAD) mod 65536`` when that value is after ``H``,
and keeps its value otherwise. ``LEAD`` is the effective ``CTRL.MAP_LEAD``
at the tick, and a value ``v`` is after ``H`` when ``(v - H) mod 65536`` lies
between 1 and 32,767. With a steady lead, ``H`` is therefore the map frame of
the pass that the next tick starts, and a source can time its hints from the
output alone. A raised lead moves ``H`` forward by more than one frame. A
lowered lead holds it, so it never falls, while the following passes skip
the ports whose frames are already mapped (see Ranging and discovery windows).
``hint_frame`` changes only at ticks, in the cycle after the tick.

Admission
~~~~~~~~~

``tready`` is low while the core is in reset and until table initialization
has finished (``STATUS.INIT_DONE``). After that it is low exactly in the cycles
in which a hint taken earlier waits. A hint taken in cycle ``c`` is decided in
cycle ``c + 1`` against the value that ``hint_frame`` shows in that cycle. With
``d = (frame - H) mod 65536``, the first matching row gives the outcome:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - ``d`` is 32,768 or more (the frame is before ``H``)
     - late: discarded and counted in ``HINTS`` [63:32]
   * - ``d`` is 16 or more, or ``alloc`` names a port at or above
       ``NUM_PORTS`` or a local index at or above ``ALLOCS_PER_PORT``
     - out of range: discarded and counted in ``HINT_DISCARDS`` [31:0]
   * - ``d`` is 2 or more, or a running pass reads the slots of parity
       ``frame mod 2`` (below)
     - waits
   * - otherwise
     - admitted: the allocation's hint slot of parity ``frame mod 2`` is
       written as ``{valid = 1, stamp = frame[7:0], words}``, and the hint
       is counted in ``HINTS`` [31:0]

A hint that waits is decided again in each later cycle against that cycle's
``hint_frame``, until it is admitted or discarded. ``tready`` is high again in
the cycle in which it leaves, so the port takes one hint per core cycle
whenever no hint waits. A waiting hint becomes late when ``H`` moves past its
frame, which a raised lead does, and so do two or more ticks while it waits
(overrun ticks that line resets bring during one pass, for example).

A pass uses the hint table only when its tick advances ``H``. Pass ``F`` then
builds ``M = F + 1 + LEAD = H - 1`` and reads the hint slots of parity ``M mod
2``, from the cycle after its tick until the pass has ended (``STATUS`` bit 2
clear), whether or not it visits any port. A pass whose tick leaves ``H``
unchanged builds a frame before ``H`` after a lowered lead. It reads, uses and
empties no hint slot, blocks no admission and leaves the hint gap counts as
they are, so hints admitted for ``H`` and later wait for the passes that build
those frames. An overrun tick starts no pass and ends none.

The tick's own cycle belongs to the admission before it. A hint decided in a
cycle in which ``hint_frame`` still shows its value from before a tick is in
the table before the pass of that tick reads the slot. A hint for frame ``H``
decided in the last cycle before ``hint_frame`` advances past it therefore
reaches the pass that builds frame ``H``, and one decided in the first cycle
after is late.

Admitted hints go to the table through a queue of 4 writes. They come before
the pass, the host and the scrubber at their slot parity's RAMs, except that a
host or scrubber access that has waited 8 cycles behind them takes the next
cycle, and that the take of a stored fault injection (kinds 3 and 4) holds the
table's writes for up to 4 cycles. When the queue is full, the hint in the port
is not decided and waits with ``tready`` low, and it is decided in the first
cycle with room. This happens only when back-to-back hints meet such an access
or hold on one slot parity, so a hint is decided in the cycle after its
handshake whenever the hint window is not read, no injection is taken and the
scrubber is off or between reads of that parity.

The following cases follow from the rules above:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - steady lead, a pass every frame, after tick ``F``
     - ``H = F + 2 + LEAD``. A hint for ``H`` is admitted at once. A hint for
       ``H + 1`` waits until pass ``F`` ends, because that pass reads its
       parity, and is admitted then. Hints for ``H + 2`` to ``H + 15`` wait
       for later ticks.
   * - a second hint for the same allocation and frame
     - replaces the first, because the slot holds the last hint written
   * - a hint for the same allocation and slot parity but another frame,
       while the older one is still unread (for example on a disabled port)
     - replaces it
   * - lead raised at tick ``F``
     - ``H`` moves forward by up to 3 frames. A waiting hint whose frame is
       now before ``H`` is late. A hint already admitted for a frame that no
       pass builds stays in its slot until the next pass of that port and
       parity empties it, because its stamp never matches.
   * - lead lowered at tick ``F``
     - ``H`` is held, and so is the hint table: the passes of ticks that
       leave ``H`` unchanged read no hint slot, so a port that they do not
       skip (one disabled before, for example) is scheduled from its reports
       alone. The hints admitted for ``H`` and later are used by the passes
       that build those frames.
   * - overrun tick
     - no pass starts, ``H`` advances as usual, and a hint of the running
       pass's parity waits until that pass ends
   * - ``DBA_ENABLE`` clear, or table initialization running, at a tick
     - no pass starts, ``H`` advances as usual
   * - core reset
     - the hint in the port is lost, ``H`` returns to 1, the counters to 0,
       and initialization writes every hint slot empty
   * - line reset
     - no effect on hints, ``H`` or the hint table. The pass of a frame that a
       line reset starts uses the hints as written, while that frame's reports
       are discarded (see Report ingest).

Hint use in pass 1
~~~~~~~~~~~~~~~~~~

An allocation is cooperative when its SLA entry's ``coop`` bit is set. The bit
is shadowed and committed with the rest of the entry, so a commit that sets or
clears it takes effect at its tick, for the pass of that tick.

Pass ``F`` reads the hint slot ``h`` of every allocation that it visits, with
the other per-allocation inputs (see Per-allocation inputs), from the slots of
parity ``M mod 2``:

.. code-block:: text

   hinted = h.valid and h.stamp == M mod 256 and not hgap

For an active allocation with ``s.coop`` set and ``hinted``, the hint's words
are hinted arrivals ``hw``: they add to the queue estimate of this pass and,
through the record and ``hsince``, to that of every later pass until a report
shows them, and the demand of the pass is at least ``hw`` (see Queue
estimate). A hinted allocation that pass 1 defers or shortens therefore keeps
its hinted words in its demand. Credits, the minimum
grant, polling, capacity, the slot limits, excess sharing and the state update
are otherwise unchanged, so a hint above the fixed plus assured credit
competes for excess like any other demand. Without a hinted slot, ``hw`` is 0
and the allocation is scheduled from its reports and earlier hints.

``hgap`` guards the 8-bit stamp against a hint left in a slot from 256 frames
before, as ``gap`` does for reports. Each port counts, for each hint slot
parity, the frame starts since the tick of its last pass that read the hint
slots of that parity, saturating at 254. The counts follow the rules of the
report counts (every frame start counts, a core reset sets them to 0). Pass
``F`` takes the count of parity ``M mod 2`` at its tick, with that frame start
counted, and ``hgap`` is set for the whole of the port's pass when the count is
254.

Every pass empties the hint slot of parity ``M mod 2`` of every allocation of
every port that it visits, whatever the slot holds, as it does report slots
(see State and report updates). A port that the pass skips or that is disabled
reads and empties none of its hint slots, which keep their hints.

An uncorrectable hint slot suppresses the allocation for the pass and records a
UE (``DOUBLE_BIT``) in the hint table's record, with ``ADDR`` the global index
and the slot parity in bit 16. A corrected one records a CE (``SINGLE_BIT``).
The clear then writes the slot good.

Counters
~~~~~~~~

``HINTS`` and ``HINT_DISCARDS`` [31:0] count in the decision cycle, and a
register read accepted 2 or more cycles later shows the count. A hinted slot
of an allocation that is not suppressed counts as used when the allocation is
active and cooperative, and as ignored (``HINT_DISCARDS`` [63:32]) otherwise.
The pass adds its used and ignored hints to ``HINT_USE`` and ``HINT_DISCARDS``
[63:32] when it ends, all at once, so a register read accepted 2 or more
cycles after ``STATUS`` bit 2 clears shows the pass's counts.
Every count wraps from 0xFFFFFFFF to 0 and is reset to 0 by a core reset.

Hint table
~~~~~~~~~~

The hint table holds one slot per allocation and per slot parity, in the
format given under Tables, with SECDED check bits like every table. A slot
parity is kept in RAMs of its own, so the writes of admitted hints, which never
reach the parity that a running pass reads, never meet the pass's reads and
clears. The table is initialized, scrubbed and read through its window (see
Table windows) like the report table, and fault injection through record 12
works as for the other tables (see Fault injection).

A host read and the write of an admitted hint that meet on one slot are
ordered by the table's arbiter, and either order is allowed: the read returns
the slot as it was before or after the write. The same holds for a host read
and a pass's clear.

Admitted hints take one write cycle each. Hints for every allocation of the
build for one frame, sent back to back once their parity is free, are all
admitted within ``NUM_PORTS * ALLOCS_PER_PORT`` plus 64 core cycles when the
scrubber runs at its reset interval and the host does not read the hint
window. The pass
reads the hint slots in parallel with its other tables, so ``PASS_CYCLES``
keeps its bound.

Report ingest
-------------

For every allocation of every expected burst that is not missing, the supervisor
hands the report to ingest, with the frame number of the timeline frame, the
expected global allocation index and the received rate (see Parsing). At 10G
the report is the two words at positions ``A + d`` and ``A + 1 + d``. At 25G it
is the word at ``A + d``, taken as the two 10G words that its bits 63:32 and
31:0 carry, so every rule below reads the same at both rates.
The exceptions are an allocation of a burst cut by a line reset whose word
``A + d`` would have come after the reset, which hands no report (see Resets),
and an allocation of a burst that the lane does not parse, whose report is
dropped (see Parsing).
The report is bad, and is discarded with a CE in the port's record, when (first
match):

.. list-table::
   :header-rows: 1

   * - Condition
     - Code
   * - a report word was not received (a truncated or overlapping burst or
       a line reset cut it)
     - ``RPT_TRUNC``
   * - a report word lies in an uncorrectable codeword
     - ``RPT_FEC``
   * - the CRC fails
     - ``RPT_CRC``
   * - the allocation field differs from the expected allocation
     - ``RPT_ALLOC``

Each port has an occupancy limit per rate, ``OCC_MAX`` for 10G and
``OCC_MAX25`` for 25G, because one ONU queue holds 2.5 times as many 10G words
as 25G words. A good report whose occupancy exceeds the limit of its received
rate is clamped to that limit and records a CE (``RPT_CLAMP``). A good report is written to the
report slot of parity ``stamp mod 2`` of its allocation as ``{valid = 1, stamp,
occupancy}``. A report that the lane cannot queue for ingest is dropped with a
UE (``RPT_DROPPED``, not covered) in the port's record, with ``ADDR`` the
expected global allocation index. A dropped report is not checked, not written
and counted in neither ``REPORTS`` field. This does not happen in operation.

Ingest writes no report of a frame that a line reset starts. That frame is
the one of the first frame start that the core sees after the line went down
(frame ``F + 1`` when the reset ends frame ``F``), at every port, enabled or
not, whatever its offset, and whether or not a pass runs. Two resets with no
frame start between them start the same frame. Such a report is checked as
above, and a bad one records its CE as usual. A good one is discarded instead
of written, with no record and no clamp. Every report of the frame, good or
bad, counts once in the discarded field of ``REPORTS``. A frame start whose
sample lies in the last 4 line cycles before ``line_rst`` rises may be emptied
with the FIFOs (see Resets). If the core sees it, the reset ends that frame
and starts the next one.

Burst supervisor
----------------

Each enabled port's lane follows the port's timeline. It takes the next frame
header; a header whose frame has already begun at the port is stale, and that
frame's entries are discarded unchecked. Otherwise the lane checks that frame
from its boundary, if the port is enabled at that boundary by the enable that
the latest tick took before the lane reached it. At offset 0 that is the
enable of the tick before, and at any other offset the enable of the tick of
the frame start that the boundary follows.

Classification
~~~~~~~~~~~~~~

Each expected burst has its own margin ``m``, the register's ``margin`` clamped
to the burst's guard and preamble:

.. code-block:: text

   g = S - (the previous burst's E, or W for the first burst)
   m = min(margin, sat0(g - release - 1), pre + release + 18)

``g`` is the guard with which the map was built and ``pre`` is the burst
descriptor's preamble. The clamp is applied at the burst, because the fields
are written in any order and the guard and preamble change from burst to burst.
For each expected burst, with ``X`` its expected delimiter position and ``E``
its expected end, the search window is ``X - m`` to ``X + m``. The
first ``phy_delim_found`` in the window gives the offset ``d``, and
``phy_rate`` at that delimiter gives the burst's received rate. The burst gets
exactly one class, the first that applies:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
     - Code
   * - missing
     - no delimiter in the window
     - ``MISSING``
   * - overlapping
     - no sample with ``phy_signal_detect`` low from the previous burst's
       expected end plus ``release`` (or from ``W`` for the first burst) up to
       ``X + d``; or a second ``phy_delim_found`` before ``E + d``
     - ``OVERLAP``
   * - rate mismatch
     - the received rate differs from the burst descriptor's rate
     - ``RATE_MISMATCH``
   * - truncated
     - ``phy_valid`` low at some position from ``X + 1 + d`` to ``E - 1 + d``
     - ``TRUNCATED``
   * - early
     - ``d < -tolerance``
     - ``EARLY``
   * - late
     - ``d > tolerance``
     - ``LATE``
   * - on time
     - otherwise
     -

Signal present at the window start is not overlapping by itself, because an
early burst's own preamble causes it. A burst at the wrong rate that does not
overlap is rate mismatch whatever its timing, because its own format fills the
air time and a truncation or offset would only follow from the wrong rate. An
overlapping burst stays overlapping whatever its rate, because another
transmitter's delimiter or signal can decide its rate. A line reset that cuts
a rate-mismatched burst leaves it rate mismatch.

Every class except on time records a CE in the port's record with the code
above and ``ADDR = {frame[15:0], X, ONU global index}`` (bits 63:48, 47:32 and
31:0), and adds 1 to that class's counter in ``MISC1``. On-time bursts add 1 to
``BURST_COUNT``.

Parsing
~~~~~~~

Words at ``p + d`` are read as position ``p`` of the timeline. A missing burst
delivers nothing. A burst's parsing ends at ``E + d``, at the first position
where ``phy_valid`` is low, or at a second delimiter, whichever comes first.
A second delimiter that is not the next burst's ends the parse but not the
burst, so the burst's class is still decided when it closes (see Order of
recording).
The lane parses every burst at its received rate ``k'``, whatever its class:
each allocation's air time holds ``k'`` report words at ``A`` and payload words
from ``A + k'`` to the end of its air time (see Burst layout). An
allocation's payload words go to the payload path with their rate and their
poison, which is set for every word of an uncorrectable codeword. Each codeword with a nonzero
corrected count records a CE (``FEC_CORRECTED``) in the port's record.

For each on-time, early, late or rate-mismatched burst, the lane sends the ONU,
the offset ``d`` and the equalization delay from the burst descriptor to drift
tracking.

A burst whose delimiter comes while the lane is still finishing an earlier
burst's allocations waits for them, and the lane holds up to three line
entries for it. In operation no wait is longer. If a fourth entry arrives
while the burst still waits, the lane does not parse that burst. It records
the class that a line reset right after the delimiter would give
(``OVERLAP``, ``RATE_MISMATCH``, or otherwise ``TRUNCATED``), but sends no
drift sample, no payload and no ``FEC_CORRECTED``, and hands no report.
Instead each of the burst's allocations records a UE (``RPT_DROPPED``, not
covered) with ``ADDR`` the expected global allocation index, in allocation
order after the burst's class. The next burst is parsed as usual.

Rogue detection
~~~~~~~~~~~~~~~

A position is monitored when it lies in the quiet window or in no other part of
the frame: not in a ranging or discovery window (its part in this frame, or the
remainder of a continued window) and not in any burst's span ``S - m`` to
``E + m + release - 1`` (with that burst's ``m``, see Classification). The quiet
window stays monitored where a window runs through it. A counter counts
consecutive monitored positions with ``phy_signal_detect`` high and restarts at
0 on any other position and at the port boundary. When it exceeds ``filter``,
the frame is marked, except in a quiet window that a window runs through: there
the frame is marked only when the counter exceeds ``filter`` at the quiet
window's last position. This holds for the window's own part and for a
remainder alike. Window responses therefore mark a frame only when
several of them meet at the end of the frame. Here and wherever this document
uses ``filter`` (in ``Q`` too), it means the effective filter,
``max(filter, release + 21)``, because one window response lasts at most 21
words plus ``release``. A rogue is declared at the moment a frame is marked when the number of
consecutive marked frames, this one included, is at least ``rogue_count`` (1
or 2), so a laser that stays on is declared again in every frame it marks.
Each declaration records a critical error (CI, code ``ROGUE``) in the port's
record. Frames that the lane does not check are not marked.

Because the quiet window is at least twice the filter plus both margins, and
stays monitored in every checked frame, a laser that sticks on at any moment is
declared within 2 frames even with a count of 2.

Ranging and discovery windows
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A window is requested through the port's ``WINDOW`` register and taken at a
tick. It starts at position 0 of the frame whose map the pass builds
(``F + 1 + LEAD`` for pass ``F``) and lasts ``L`` words, the register's length,
up to 65,535. A window longer than the frame runs on into the port's next frame
for ``L - 38880`` words, its remainder. Every window position is measured from
the window's start: position ``x`` of the next frame is window position
``38880 + x``. A window of 65,535 words covers a response to a ranging window
from 20 km of fibre (a round trip of 62,208 words), or a discovery response from
that far with up to 3,300 words of the ONU's own delay.

A request with ``L`` below 21 is taken and places no window. A window reaches
an ONU when its response ends inside it: ``rtd + 20 < L`` for ranging, and
``rtd + delay + 21 <= L`` for discovery, where ``rtd`` is the ONU's round trip.
Software sizes ``L`` for the farthest ONU it looks for, because a response
beyond the window's end meets the grants that follow.

The window has the rate of the register's ``rate`` field, and its descriptors
carry it. The lane reads every response in the window at that rate: a 10G
response has three (discovery) or two (ranging) data words of 32 bits, a 25G
response two or one data words of 80 bits packed as in Window responses. A
response whose ``phy_rate`` at its delimiter differs from the window's rate is
complete when its data words at the window's rate have arrived, and its CRC is
taken as bad whatever its data, so its outcome never depends on bits that a
10G receiver leaves undefined. The quiet window's descriptor carries rate 0.

The window's own map carries a window descriptor with start 0 and length ``L``.
When ``L`` exceeds 38,880, the frame right after the window's frame holds the
remainder: that frame's map, whichever pass builds it, carries a window
descriptor with the same kind, ONU and rate, ``continued`` set, start 0 and
length ``L - 38880``, and lays out its grants after the remainder (``W = L -
38880``). The kind, ONU, rate and length are those latched when the request
was taken. A pass
that carries a remainder for a port leaves the port's window request pending.
Grants never fall in any part of a window. The quiet window of the window's own
frame stays in place and is monitored (see Rogue detection).

A pass never builds a port's map for a frame at or before one that it has
already mapped for that port, sent or withheld, comparing frame numbers modulo
2^32. Such a port
is skipped in that pass as if disabled. This keeps a lowered ``MAP_LEAD`` from
mapping a frame, or a window's remainder, a second time.

A ranging window that ends with no outcome records ``RNG_LOST`` (see Ranging).
The cases below follow from the rules above and from those of the timeline:

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on the window
   * - SLA commit at either tick
     - none
   * - the window's own map is withheld
     - nothing is sent, so no window is placed and no remainder follows. The
       timeline of the withheld map still holds the window descriptor, and the
       lane records ``RNG_LOST`` for a ranging window.
   * - the next map is withheld
     - the remainder is still placed in that frame's timeline, so responses in
       it are taken, and nothing is granted in that frame
   * - no map is built for the next frame (the port disabled at that tick, an
       overrun, ``DBA_ENABLE`` cleared)
     - the remainder is dropped and no response in it is taken. The lane
       records ``RNG_LOST`` for an undecided ranging window at the end of the
       window's own frame, because a response can still arrive in the own part
       after the lane has taken the next header.
   * - the lane does not check the window's own frame (the port disabled at
       its boundary, a stale header)
     - ``RNG_LOST`` for a ranging window, when the lane discards the frame
   * - line reset during the window
     - the lane discards the frames that have begun. ``RNG_LOST`` is recorded
       for a ranging window still undecided. A remainder in a later frame is
       kept clear of grants, and the lane takes no response from it, because
       it takes responses from a continued window only after checking the
       window's own frame.
   * - ``PORT_OFFSET`` changed during the window
     - window positions in the next frame are still ``38880 + x``, so a round
       trip measured there is wrong by the change. Software changes an offset
       only while its port is disabled.

Window responses are taken by the lane from the PHY inputs. A response belongs
to the window when its delimiter (``phy_delim_found``) lies at a window
position ``Xr`` inside the window, and its data words are the ``phy_valid``
words that follow (three, two or one by kind and rate), which may lie across
the port boundary. A response whose data
words end before it has all of them (``phy_valid`` low, a second delimiter, or
the end of the window's last checked part) is incomplete, and a second delimiter
starts a new response. A first response whose words run into a remainder that is
dropped is therefore incomplete, and its ranging window ends as ``RNG_CRC``
rather than ``RNG_LOST``.

Discovery
~~~~~~~~~

Every complete discovery response with a good CRC is pushed into the discovery
FIFO (16 entries) with its serial number, port, ``Xr`` and the frame number of
the window's own frame. Entries of one port enter in the order in which their
responses end, and the order between ports is free. A full FIFO drops the
response and counts it in ``DBA_STATS``. Incomplete responses and responses with a bad CRC are ignored. An entry carries no rate:
software that alternates discovery windows of both rates matches each entry to
its window by the frame number.

Ranging
~~~~~~~

A ranging window has exactly one outcome, decided by the first response in it:

.. list-table::
   :header-rows: 1

   * - First response
     - Outcome
   * - complete, good CRC, ONU field (data word 0 bits 7:0) equal to the
       window's ONU, both modulo ``ONUS_PER_PORT``
     - ranged: the round-trip delay is ``rtd = sat0(Xr - 17)``, the ranging unit
       writes ``sat0(EQD_TARGET - rtd)`` into the ONU entry's equalization
       delay, and ``RANGING`` counts it
   * - none in the window
     - CE ``RNG_NONE`` in the port's record
   * - complete with a good CRC, for another ONU
     - CE ``RNG_ONU``
   * - incomplete, or a bad CRC
     - CE ``RNG_CRC``
   * - none decided, because part of the window was not checked (see the
       events above)
     - CE ``RNG_LOST``

Every failed outcome adds 1 to the failed count in ``RANGING``, and the
equalization delay is left unchanged. Responses after the first are ignored. The
outcome is decided when the first response ends, or at the window's end when
there is none, and an outcome decided in the window's own frame stands whatever
happens to the remainder.

An ONU that holds ``EQD_TARGET - rtd`` arrives exactly where its maps place it,
and one whose delay is ``k`` words too large arrives ``k`` words late. A ranging
write and a drift write queued earlier for the same ONU may reach the table in
either order. The ranging write is a read-modify-write of the ONU entry through
the same port as drift tracking, so on an uncorrectable entry it is dropped and
records ``RMW_DROPPED`` as a drift update does (see Drift tracking), the delay
stays unchanged, and ``RANGING`` still counts the window as ranged.

Drift tracking
~~~~~~~~~~~~~~

Drift tracking writes ``sat0(eqd_sent - d)``, capped at 262,143, into the ONU
entry's equalization delay with a read-modify-write. The write is absolute,
because a correction added to the table's current value would be counted twice
while the next map, built before the write, is in flight. Drift tracking takes
every sample, and a newer sample for an ONU whose write is still waiting
replaces the waiting value. A read-modify-write that reads an uncorrectable entry is dropped
and records a UE (``RMW_DROPPED``) in the ONU table's record.

Upstream payload
----------------

Each allocation whose payload words arrive is one packet on ``m_axis_up``,
``tdest`` the port, ``tid`` the global allocation index, ``tlast`` on the last
beat. A packet is opened by the allocation's first payload word. Its words are
taken at the burst's received rate (see Parsing), 4 bytes from a 10G word (bits
31:0) and 10 bytes from a 25G word (bits 79:0), byte ``j`` of a word being its
bits ``[8j+7:8j]``. The packet's bytes are packed in arrival order with no gap
from byte 0 of its first beat, 32 bytes to a beat, so byte ``k`` of the packet
is byte ``k mod 32`` of beat ``floor(k / 32)``. A 25G word can therefore
straddle two beats. ``tkeep`` is all ones on every beat but the last, and on
the last beat marks its bytes from byte 0 upward. ``tuser`` bit ``i`` is the
poison of 32-bit lane ``i`` (bytes ``4i`` to ``4i + 3``): it is set when any
byte of the lane came from a poisoned word. Lanes that hold no byte have
``tuser`` clear, except on a closing beat.

A packet of ``n`` payload words of ``b`` bytes each (4 or 10) has
``ceil(b * n / 32)`` beats, its beat cost. With every word in its place, a
10G packet is the 1.0 packet: word ``i`` of a beat in bits ``[32i+31:32i]``.

When an allocation's payload ends before its expected length (truncated,
overlapping or a second delimiter), the packet is closed by a last beat with
every ``tuser`` bit set. That beat holds the bytes received since the previous
beat, or, if there are none, four bytes of zero data (``tkeep =
0x0000000F``). The expected length is ``len + k - k'`` words at the received
rate (see Burst layout).
An allocation that ends before its first payload word sends no packet. The
``PAYLOAD`` counters count complete packets as sent, and packets closed early
or dropped in the second half.

Every allocation with at least one poisoned payload word records a DE
(``POISONED``, ``ADDR`` the global allocation index) in the port's record. The
packer records it before the buffer, so an allocation that the buffer closes or
drops records it too. The set ``tuser`` bits of a closing beat mark the early
end and are not poisoned words, because the burst's class already records it.

Beats of different ports interleave in an order that is free; beats of one port
keep their order. Within the configuration rule below, with 20% random
backpressure, nothing is lost.

Each port has a packer and a buffer of 128 beats, and an output stage shared by
every port holds two more beats on their way to ``m_axis_up``. The packer
takes one word per core cycle and collects an allocation's bytes into a beat.
A beat is complete at its 32nd byte, at the allocation's last payload word or
at an early end, and it reaches the buffer in the core cycle after the word
(or the early end) that completes it. A 25G word that ends its allocation
after filling a beat with bytes left over completes two beats (the full one
and the last), and the second reaches the buffer one core cycle after the
first. A last word whose final byte is the 32nd byte of a beat completes only
that beat. A partly filled beat stays in the packer and takes no
buffer slot. Beats
leave a port's buffer for the output stage whenever the stage has a free slot,
ports taking turns in round-robin order, and the stage frees a slot at every
transfer on ``m_axis_up``.

The buffer keeps its last slot for a closing beat. A beat cannot be written
when the buffer holds 127 or more beats at the start of the core cycle in which
the beat reaches it. A beat that leaves the buffer in that same cycle does not
make room. When a beat cannot be written:

* If it is the allocation's first beat, the allocation is dropped whole: none
  of its beats is written, and a UE (``ALLOC_DROPPED``, not covered) is
  recorded.
* Otherwise a closing beat (one zero word, ``tkeep = 0x0000000F``, every
  ``tuser`` bit set, ``tlast``) is written in its place, the rest of the
  allocation is discarded, and a UE (``BUF_OVERFLOW``, covered) is recorded.

Both errors have ``ADDR`` the global allocation index. While ``m_axis_up_tready``
is held low from a time when every buffer and the output stage are empty, a
single receiving port thus has its first 129 beats written (two of them in the
output stage), and its 130th beat is the first that cannot be written. Every
allocation is thus delivered complete, delivered closed with poison and a UE,
or dropped whole with a UE.

Stream budget
~~~~~~~~~~~~~

The block does not shape the ingress: every port packs its grants from the
start of its frame, so the ports deliver their beats at the same time and a
budget must hold at every moment, not per frame. ``m_axis_up`` carries one beat
per core cycle, which is 1.543 beats per word time, and 1.235 beats per word
time under 20% backpressure. An allocation of ``len`` payload words with ``k`` report
words takes ``k + len`` words of air time and ``ceil(b * len / 32)`` beats, so
its beat rate is ``ceil(b * len / 32) / (k + len)``. A port's peak beat rate is
the largest beat rate of the grant lengths that its SLA settings can produce,
over the rates of its ONUs. The table gives the peaks of three settings:

.. list-table::
   :header-rows: 1

   * - Grants
     - 10G peak
     - 25G peak
   * - any length from ``MIN_GRANT`` 16
     - 0.158 (17 words)
     - 0.333 (17 words)
   * - any length from ``MIN_GRANT`` 64
     - 0.134 (65 words)
     - 0.321 (77 words)
   * - whole beats only: fixed-only SLAs in multiples of 8 words (10G) or 16
       words (25G), every want served in full
     - 0.125
     - 0.3125

Configuration rule: in a configuration with any 25G ONU, the sum over enabled
ports of their peak beat rates must not exceed 1.20 beats per word time.
Within the rule no buffer overflows at 20% random backpressure. The rule keeps
0.035 beats per word time of the drain spare, because at a load equal to the
drain the backlog of a random backpressure grows without bound. The backlog of
every port together is that of one queue (the output stage takes a beat
whenever any buffer holds one), and with a spare of at least 0.035 beats per
word and a variance of 0.247 beats squared per word, it exceeds 128 beats with
a probability of about ``exp(-36)`` at any moment and below ``10^-13`` over a
frame, so the 128-beat buffers need no more depth.

A configuration with only 10G ONUs is lossless at line rate as in release 1.0,
whatever its grant lengths. Its peaks can sum to 1.26 (eight ports with grants
from 16), but the limit of 512 allocations bounds a run of 17-word grants to
9,728 words of a frame, which leaves a backlog of about 35 beats per port.

Examples within the rule: one 25G port beside seven 10G ports with whole-beat
grants from 64 words (0.3125 + 7 * 0.125 = 1.19). With grants of any length
from 64 the same ports sum to 1.26 and are outside the rule: a 25G port that
grants 77-word allocations back to back beside seven ports granting 65-word
allocations offers 1.255 beats per word time, and its buffer overflows after
some 6,000 words. Such a mix needs a ``MIN_GRANT`` of 394 or more to keep
within the rule. Two 25G ports loaded at the start of the frame beside six 10G
ports are outside it (0.67 + 6 * 0.158 = 1.62 with grants from 16). Beyond
the rule buffers overflow with the records and closing rules above, never
silently.

A burst that arrives at the other rate than its profile (see Classification)
is counted at its received rate and is not covered by the rule.

Error records
-------------

There are 13 records: 0 to 7 for the ports, 8 for the SLA table, 9 for the
report table, 10 for the DBA state table, 11 for the ONU table and 12 for the
hint table. Records exist
for every port index whatever ``NUM_PORTS`` is.

Registers of record ``n`` at ``0x01000 + 0x40 * n``:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - FR
     - RO
     - 0x3AD
     - bit 0 ED, 2 UI, 3 FI, 5 fault injection, 7 CE counter, 8 CFI, 9 CRI
       (CRI only on port records: 0x1AD for table records)
   * - 0x08
     - CTLR
     - RW
     - 0x30D
     - bit 0 ED (record errors), 2 UI (ERI), 3 FI (FHI on UE or DE), 8 CFI
       (FHI on CE counter overflow), 9 CRI enable
   * - 0x10
     - STATUS
     - W1C
     - 0
     - see below
   * - 0x18
     - ADDR
     - RW
     - 0
     - address of the recorded error
   * - 0x20
     - MISC0
     - RW
     - 0
     - CE counter [39:32], counter overflow OFO [47]
   * - 0x28
     - MISC1
     - RW
     - 0
     - port records: class counters, 8 bits each, saturating: missing [7:0],
       overlapping [15:8], truncated [23:16], early [31:24], late [39:32],
       rate mismatch [47:40];
       table records: target entry of a stored error [16:0] (see Fault
       injection)
   * - 0x30
     - PFGCTL
     - RW
     - 0
     - fault injection: bit 0 armed, bits 3:1 kind, bit 4 ``PENDING`` (RO,
       table records only)
   * - 0x38
     - PFGCDN
     - RW
     - 0
     - countdown in core cycles [31:0]

.. list-table:: STATUS fields
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - AV, ADDR valid
   * - 30
     - V, valid
   * - 29
     - UE
   * - 27
     - OF, overflow
   * - 26
     - MV, MISC valid
   * - 25:24
     - CE (0b10 when a corrected error is recorded)
   * - 23
     - DE
   * - 21:20
     - UET: 0b01 while V is set and no uncovered UE has been recorded since V
       was set (also when no UE was recorded at all), 0b00 when an uncovered
       UE has been recorded or V is clear
   * - 19
     - CI, critical
   * - 15:8
     - IERR, error code
   * - 7:0
     - SERR, source: 1 port, 2 SLA, 3 report, 4 state, 5 ONU, 6 hint

Group status ``ERRGSR`` at 0x01E00 has bit ``n`` equal to record ``n``'s V.
``ERRDEVID`` at 0x01FC8 reads 13.

Recording
~~~~~~~~~

When ``CTLR.ED`` is set, an error of severity CE, DE, UE or CI is recorded:

* If V is clear, the record is written: V set, the severity's bit set (CE as
  0b10), IERR, SERR and ADDR (with AV) from the error, MV set, UET as above.
* If V is set, OF is set and the severity's bit is ORed in. IERR, SERR and ADDR
  are replaced only when the new error is more severe than every one recorded
  (CI above UE above DE above CE). UET becomes 0b00 if the new error is an
  uncovered UE.

The ADDR of a table error is the entry's global index (``port * 1024 +
local`` or ``port * 256 + onu``), with the bank in bit 16 for the SLA table and
the slot parity in bit 16 for the hint table.
Port records take these addresses:

.. list-table::
   :header-rows: 1

   * - Error
     - ADDR
   * - burst class
     - ``{frame[15:0], X, global ONU}`` (bits 63:48, 47:32, 31:0)
   * - ``FEC_CORRECTED``
     - ``{frame[15:0], timeline position of the codeword's first data word
       (received at that position plus d), global ONU}``
   * - ``ROGUE``
     - ``{frame[15:0], position where the frame was marked, 0}``
   * - ``RNG_NONE``, ``RNG_ONU``, ``RNG_CRC``, ``RNG_LOST``
     - ``{frame[15:0] of the window's own frame, Xr of the first response (0
       when there is none), global index of the window's ONU}``
   * - report errors, ``POISONED``, ``BUF_OVERFLOW``, ``ALLOC_DROPPED``
     - global allocation index
   * - ``RPT_DROPPED``, ``MAP_TRIMMED``
     - global allocation index
   * - ``MAP_WITHHELD``
     - frame number of the withheld map (``F + 1 + LEAD`` for pass ``F``)
   * - ``PASS_OVERRUN``
     - frame number ``F`` of the tick that found the pass running
   * - ``IN_OVERFLOW``, ``EV_LOST``, ``INJECTED``
     - 0

A port's lane and its payload path cannot hold back the line, so each keeps its
errors in a small queue on the way to the record. The lane holds two errors
for each of its sources, the one in entry included, and the payload path one
error of each kind. An error that finds its queue full is lost and recorded as a UE
(``EV_LOST``, not covered, ``ADDR`` 0) in the port's record. Each lost error
is one ``EV_LOST``, except that a loss that arrives while two ``EV_LOST``
errors of the unit are still waiting merges with them. The order of a lane's
``EV_LOST`` against the other errors of the lane is free.

The port's ``LOST_EVENTS`` register counts every error of the lane that found
its queue full, merged ones included, so it reads the exact number lost. The
count wraps from 0xFFFFFFFF to 0.

The payload path loses no error in operation, so it keeps no count. The
record takes an error from it in every cycle outside reset, a loss
(``BUF_OVERFLOW`` or ``ALLOC_DROPPED``) waits at most one cycle, and the
``POISONED`` errors of one port come several cycles apart, so an error never
finds its queue full. Every payload error is therefore recorded in the port's
record as it comes, and the payload path records no ``EV_LOST``.

Every CE, whether or not ED is set, adds 1 to the CE counter in ``MISC0``; when
it wraps from 255 to 0, OFO is set. Port records also count burst classes in
``MISC1``, whether or not ED is set.

Clearing
~~~~~~~~

STATUS is write-one-to-clear. A write is ignored as a whole when it would leave
any of V, UE, DE, OF, CI or a CE bit set: that is, when one of these is set and the
written value has a 0 in its place. Otherwise every bit written as 1 is cleared,
and clearing V also clears IERR, SERR and UET. Writing back the value read
therefore clears exactly what was read, and an error recorded in between
survives with OF set.

An error that arrives in the same cycle as a STATUS write is recorded after the
write: if the write is applied, the error is recorded into the cleared record
(V set, OF clear); if the write is ignored, it is recorded as usual (OF set).

Order of recording
~~~~~~~~~~~~~~~~~~

A record holds the first error of its highest severity in the order in which
errors are recorded. Errors of different severities therefore never compete,
and the order matters only between errors of one severity in one record. It is
fixed as follows, and free where this section says so.

Two errors that reach one record in the same core cycle are both counted. The
more severe one is held, and between equal severities the one from the earlier
source in this list: input FIFOs, ingest, DBA, map builder, SLA, report, state,
ONU and hint tables, payload path of port 0 to 7, lane of port 0 to 7, fault
injection.

The errors that a port's lane records are ordered by the position in the
port's frame at which each is decided. Errors decided at one position are
recorded in the order ``ROGUE``, ``MISSING``, burst class, ``RPT_DROPPED``,
``FEC_CORRECTED``.

.. list-table::
   :header-rows: 1

   * - Error
     - Position at which it is decided
   * - ``MISSING``
     - ``X + m``
   * - burst class (``RATE_MISMATCH``, ``OVERLAP``, ``TRUNCATED``,
       ``EARLY``, ``LATE``)
     - the burst's close: ``E - 1 + d``, or earlier the position of the
       next burst's delimiter or the last position before the line went
       down, also when a second delimiter that is not the next burst's ended
       the parse before it, or for a burst that is not parsed (see Parsing)
       the position of the fourth entry that arrived while it waited
   * - ``FEC_CORRECTED``
     - the codeword's first data word
   * - ``ROGUE``
     - the position where the frame is marked
   * - ``RPT_DROPPED``
     - the report's handover (below), or after the class of a burst that is
       not parsed

A report is handed to ingest at its last word ``A + k' - 1 + d`` (``k'`` by the
received rate), or, for an
allocation whose words the parse did not reach, at the end of the burst's
parse, in allocation order. When a second delimiter that is not the next
burst's ended the parse, those reports are handed at the delimiter's position,
which lies before the burst's close. A report error (``RPT_TRUNC``, ``RPT_FEC``,
``RPT_CRC``, ``RPT_ALLOC``, ``RPT_CLAMP``) is recorded after every lane error
of its port decided at or before its handover and before every lane error
decided 16 or more words after it. Against lane errors decided in between the
order is free. Report errors of one port are recorded in handover order.

A ranging outcome (``RNG_NONE``, ``RNG_ONU``, ``RNG_CRC``, ``RNG_LOST``) is
recorded when it is decided (see Ranging), in that order against the port's
other errors of the same severity, and the order is free against those decided
less than 64 words from it.

``POISONED`` errors of one port are recorded in the order in which the packets
end. ``BUF_OVERFLOW`` and ``ALLOC_DROPPED`` errors of one port are recorded in
the order in which their beats reach the buffer. ``MAP_WITHHELD`` and
``MAP_TRIMMED`` errors are recorded in the order in which the map builder lays
out its frames and grants. The order within a table record is given under
Table errors.

Between errors of one severity from different units (the input FIFOs, the map
builder, the DBA, the payload path, the lane as a whole against the payload
path, and fault injection) the order is that of the core cycles in which they
occur, and it is free for two that occur within 64 core cycles of each other.
A line event occurs when the sample of its position reaches the core.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Output
     - Asserted while any record has
   * - ``irq_fhi``
     - (V and (UE or DE) and CTLR.FI) or (MISC0.OFO and CTLR.CFI)
   * - ``irq_eri``
     - V and UE and UET == 0b00 and CTLR.UI
   * - ``irq_cri``
     - CI and CTLR.CRI

Fault injection
~~~~~~~~~~~~~~~

Writing PFGCTL with bit 0 set arms the record and loads its countdown from
PFGCDN. The countdown decrements every core cycle; at zero, bit 0 clears and the
error is injected. A port record records a synthetic error of the selected kind
(1 CE, 2 UE, 3 DE, 4 CI) with code ``INJECTED`` and ADDR 0; an injected UE is
not covered. Other kinds on a port record do nothing.

A table record injects into its own table instead, and records nothing itself.
The error is recorded later by the read that finds it, against the real index:

.. list-table::
   :header-rows: 1

   * - Kind
     - At the countdown's zero
   * - 1
     - the next read of the table by DBA pass 1 has data bit 0 flipped before
       the check, so the normal path records a CE
   * - 2
     - the same with data bits 0 and 1 flipped, recorded as a UE
   * - 3
     - the next write stored into the target entry has data bit 0 flipped
   * - 4
     - the same with data bits 0 and 1 flipped
   * - 0, 5 to 7
     - nothing

Kinds 3 and 4 store the flipped data with the check bits of the data as
written, so the entry then holds a real single-bit (kind 3) or double-bit
(kind 4) error until it is next written. Every later read of it follows Table
errors: a read of a kind 3 entry returns the written data and records a CE
(``SINGLE_BIT``), and a read of a kind 4 entry records a UE with the code of
its reader (``DOUBLE_BIT``, ``COPY_FORCED``, ``RMW_DROPPED`` or
``HOST_READ``). Data bit 0 is the entry's bit 0 in the table layouts (bit 0 of
``fixed``, of the occupancy, of ``fc``, of the equalization delay and of a
hint's ``words``).

The host names the target entry in the table record's MISC1, so that a test
knows the entry and the data stored without knowing the order in which the
table's clients reach it:

.. list-table::
   :header-rows: 1

   * - MISC1 bits
     - Field
   * - 15:0
     - global index of the entry, as in ADDR (``port * 1024 + local``, or
       ``port * 256 + onu`` for the ONU table)
   * - 16
     - SLA table: bank, as in ADDR (``COMMIT_STATUS`` bit 33 gives the active
       one); report and hint tables: slot; ignored by the state and ONU
       tables
   * - 63:17
     - zero

At the countdown's zero with kind 3 or 4, ``PENDING`` sets and the injection
waits for the target entry's next write. The first write that the table stores
into the entry takes it, whichever client makes it, and ``PENDING`` clears
within 2 core cycles after that write. Exactly one write takes an injection.
MISC1 is compared at each write, so writing it while ``PENDING`` is set moves
the target. A write to PFGCTL clears ``PENDING`` and drops a waiting
injection. A target outside the build's tables is never written, so its
injection waits until PFGCTL is written. Whether a write stored within 4 core
cycles after the countdown's zero takes the injection is free.

These writes are stored, and take a waiting injection:

.. list-table::
   :header-rows: 1

   * - Table
     - Writes
   * - SLA
     - a host write of a whole shadow entry (word 1 after a staged word 0),
       the write-back of a host word-1 read-modify-write, the copy engine's
       write of an entry that passed its check, the scrubber's write-back
   * - report
     - ingest's write of a report, a pass's clear of a slot, the scrubber's
       write-back
   * - state
     - the pass's state write-back, the scrubber's write-back
   * - ONU
     - a host window write, the write-back of a drift update or of a ranging
       write, the scrubber's write-back
   * - hint
     - the write of an admitted hint, a pass's clear of a slot, the
       scrubber's write-back

These are not stored with data, so the injection goes on waiting: the
initialization after reset, the copy engine's forced-uncorrectable pattern
(``COPY_FORCED``), a host word 0 write that is only staged, a host write
answered with SLVERR or DECERR, a read-modify-write dropped on a bad entry
(``RMW_DROPPED``) or whose write-back another write cancelled, and a scrubber
write-back that another write cancelled. When another write cancels a
write-back, that other write is stored and takes the injection.

Sources by record
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Record
     - CE
     - DE
     - UE
     - CI
   * - port
     - FEC corrected codeword, bad or clamped report, burst class, failed
       ranging window
     - payload forwarded poisoned
     - buffer overflow (covered), allocation dropped, input FIFO overflow,
       map withheld, map trimmed, report dropped, pass overrun (port 0)
     - rogue
   * - table
     - single-bit error corrected (DBA read, host read, copy-back, scrubber,
       read-modify-write)
     -
     - double-bit error (a host read answered with SLVERR is covered)
     -

Table errors
------------

Every table entry carries SECDED check bits. A functional read corrects a
single-bit error in flight and records a CE. A double-bit error is recorded as a
UE and the entry stays bad until it is written. Data from a read that failed
the check is never written back with fresh check bits:

* the SLA copy engine writes a forced-uncorrectable pattern to the shadow entry
  (``COPY_FORCED``),
* a read-modify-write (drift update, ranging write, host word-1 SLA write) that
  reads a bad entry is dropped (``RMW_DROPPED``) and a host write gets SLVERR,
* a host read of a bad entry returns SLVERR and zero data (``HOST_READ``,
  covered).

A DBA read of a bad entry suppresses the allocation (see DBA).

A stored error made by fault injection (kinds 3 and 4) is a real stored
error, and every rule of this section applies to it.

The errors of one table are recorded in the order in which the table reads the
entries, except that two errors found within 4 core cycles of each other may be
recorded in either order. Pass 1 reads a port's allocations in rotation order.
The order between the clients of one table (DBA, host, copy engine, scrubber,
read-modify-write) is that of the arbiter, which is free.

The scrubber walks every entry of every table, one read of each table every
``SCRUB.INTERVAL`` core cycles when enabled, in cycles that no other client
uses. The two banks of the SLA table share its reads, and so do the two slot
parities of the report table and of the hint table, so a walk of each of
these tables takes twice as long as a walk of the state table. An interval below 5 acts as 5, the longest that a scrub read and its
write-back hold the scrubber. It writes back corrected data for a single-bit error (CE) and records a UE
for a double-bit error, leaving the entry. Its write-back is cancelled when any
other write hit the same entry between its read and its write.

Register map
------------

The AXI4-Lite slave decodes ``addr[19:3]``; ``addr[2:0]`` are ignored. Reads and
writes are 64 bits wide. An access to an unmapped address answers DECERR. A
write to a read-only register is ignored and answers OKAY. When a read and a
write are both waiting in the same cycle, the write is performed first. A
register write takes effect before its response is sent.

Field limits
~~~~~~~~~~~~

Every value of every field is accepted, and no value breaks the block. A field
whose value the block limits reads back as written, and the block uses the
effective value below. Limits between fields of different registers are applied
where the value is used, because the fields are written in any order. Fields
not listed (``tolerance``, ``release``, ``EQD_TARGET``, ``guard``,
``AGE_LIMIT``, ``OFFSET``, ``OCC_MAX``, ``OCC_MAX25``, the window's rate and length) are used as
written over their whole range. The window's ONU is used as Parameters states.

.. list-table::
   :header-rows: 1

   * - Field
     - Effective value
     - Applied
   * - ``CTRL.MAP_LEAD``
     - 3 acts as 2. A lowered lead never maps a frame twice (see Ranging and
       discovery windows).
     - at the pass
   * - ``SUP_CFG.margin``
     - per burst, ``min(margin, sat0(g - release - 1), pre + release + 18)``
       (see Classification). The quiet interval uses the field as written.
     - per burst, when the lane reads the timeline
   * - ``SUP_CFG.filter``
     - ``max(filter, release + 21)``, also in the quiet interval
     - continuously
   * - ``SUP_CFG.rogue_count``
     - 1 means 1, any other value means 2
     - continuously
   * - ``QUIET``
     - ``min(max(QUIET, 2 * filter + 2 * margin), 38880)`` with the effective
       filter. At 38,880 the quiet window covers the frame and ``U`` is 0.
     - continuously, taken at the pass
   * - ``SCRUB.INTERVAL``
     - values below 5 act as 5
     - continuously
   * - port ``CAPACITY``
     - values above 38,880 act as 38,880
     - taken at the pass
   * - port ``BURST.MIN_GRANT``
     - values below 16 act as 16
     - taken at the pass
   * - port ``WINDOW.kind``
     - 3 acts as 0 (no window). The tick does not take it, so it reads back 3.
     - taken at the tick

Effective values follow a register write within two core cycles, before its
response is sent.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - see text
     - [63:32] 0x454C4442, [31:24] version 0x12 (release 1.2: major in
       [31:28], minor in [27:24]), [23:20] ``NUM_PORTS``,
       [19:16] log2 ``ONUS_PER_PORT``, [15:12] log2 ``ALLOCS_PER_PORT``
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ``DBA_ENABLE``, [2:1] ``MAP_LEAD`` (3 acts as 2)
   * - 0x010
     - STATUS
     - RO
     - 0
     - [0] ``INIT_DONE``, [1] ``LINE_UP``, [2] pass running
   * - 0x018
     - FRAME
     - RO
     - 0xFFFFFFFF
     - [31:0] frame number of the latest tick
   * - 0x020
     - PASS_CYCLES
     - RO
     - 0
     - [31:0] cycles of the latest complete pass, [63:32] largest since reset
   * - 0x028
     - SUP_CFG
     - RW
     - see text
     - [3:0] ``tolerance`` (2), [11:4] ``margin`` (8), [19:12] ``release`` (4),
       [31:20] ``filter`` (32), [33:32] ``rogue_count`` (2; 1 means 1, any other
       value means 2)
   * - 0x030
     - QUIET
     - RW
     - 96
     - [15:0] quiet interval in words
   * - 0x038
     - COMMIT
     - W1S
     - 0
     - [7:0] commit request per port; reads the pending requests. Bits of
       ports at or above ``NUM_PORTS`` are dropped. A request written in the
       cycle that a tick takes the previous one stays pending for the next
       tick.
   * - 0x040
     - SCRUB
     - RW
     - 0x01000000
     - [0] enable, [31:16] ``INTERVAL`` (256)
   * - 0x048
     - IRQ
     - RO
     - 0
     - [0] ``irq_fhi``, [1] ``irq_eri``, [2] ``irq_cri``
   * - 0x050
     - DISCOVERY_SN
     - RO
     - 0
     - serial number of the discovery FIFO's head entry, 0 while the FIFO is
       empty
   * - 0x058
     - DBA_STATS
     - RO
     - 0
     - [31:0] passes run, [47:32] overruns, [63:48] discovery responses dropped
   * - 0x060
     - DISCOVERY_INFO
     - RO, pops
     - 0
     - [63] valid, [50:48] port, [47:32] delimiter position ``Xr`` in the
       window, [31:0] frame of the window's own frame, all 0 while the FIFO
       is empty; a read with valid set pops the head entry
   * - 0x068
     - EQD_TARGET
     - RW
     - 0
     - [17:0] equalized delay for ranging
   * - 0x070
     - HINTS
     - RO
     - 0
     - [31:0] hints admitted, [63:32] hints late
   * - 0x078
     - HINT_DISCARDS
     - RO
     - 0
     - [31:0] hints out of range, [63:32] hints ignored
   * - 0x080
     - HINT_USE
     - RO
     - 0
     - [31:0] hints used by the latest pass that has ended, [63:32] hints
       used since reset

Port registers
~~~~~~~~~~~~~~

Port ``p`` has its block at ``0x00400 + 0x80 * p``. Blocks of ports at or above
``NUM_PORTS`` answer DECERR.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00
     - CTRL
     - RW
     - 0
     - [0] enable, taken at the next tick for the pass and for the lane's
       next boundary, which at offset 0 is that of the following frame (see
       Burst supervisor)
   * - 0x08
     - CAPACITY
     - RW
     - 38880
     - [15:0] capacity in words; larger values act as 38,880
   * - 0x10
     - BURST
     - RW
     - see text
     - [7:0] ``guard`` (16), [23:8] ``MIN_GRANT`` (16; smaller values act as
       16), [27:24] ``AGE_LIMIT`` (4)
   * - 0x18
     - OFFSET
     - RW
     - 0
     - [11:0] boundary offset in line words
   * - 0x20
     - OCC_MAX
     - RW
     - 0x3FFFFF
     - [21:0] largest plausible occupancy of a 10G report
   * - 0x28
     - WINDOW
     - RW
     - 0
     - [1:0] kind (0 none, 1 discovery, 2 ranging), [2] ``rate`` (0 10G, 1
       25G), [15:8] ranging ONU, [31:16] length ``L``; kind clears when the
       tick takes it, which it does not while the port carries a window's
       remainder
   * - 0x30
     - COMMIT_STATUS
     - RO
     - 0
     - [31:0] frame of the latest applied commit, [32] pending, [33] active
       bank, [34] copy-back running
   * - 0x38
     - ROTATION
     - RO
     - 0
     - [9:0] rotation point
   * - 0x40
     - BURST_COUNT
     - RO
     - 0
     - [31:0] on-time bursts
   * - 0x48
     - REPORTS
     - RO
     - 0
     - [31:0] reports written, [63:32] reports discarded
   * - 0x50
     - DRIFT
     - RO
     - 0
     - [31:0] drift samples taken, including samples replaced while waiting
       and samples whose write is dropped; [63:32] read as zero
   * - 0x58
     - MAPS
     - RO
     - 0
     - [31:0] maps sent, [63:32] maps withheld
   * - 0x60
     - PAYLOAD
     - RO
     - 0
     - [31:0] packets sent, [63:32] packets closed or dropped
   * - 0x68
     - RANGING
     - RO
     - 0
     - [31:0] ranging windows ranged, [63:32] ranging windows failed
   * - 0x70
     - LOST_EVENTS
     - RO
     - 0
     - [31:0] errors of the lane lost to a full queue, [63:32] read as zero
   * - 0x78
     - OCC_MAX25
     - RW
     - 0x3FFFFF
     - [21:0] largest plausible occupancy of a 25G report

Table windows
~~~~~~~~~~~~~

Entry ``e`` of a port-indexed table is at ``base + 16 * (1024 * p + local)``
(SLA, report, state, hint) or ``base + 8 * (256 * p + local)`` (ONU). Word 0 of an
entry holds data bits 63 to 0 and word 1 (at +8) holds the bits above, zero
filled. The DBA state entry has two windows: at 0x60000 word 0 holds bits 63
to 0 and word 1 bits 127 to 64, and at 0xE0000 word 0 holds bits 191 to 128
and word 1 bits 218 to 192, zero filled. Each read is a read of the whole
entry, so the four words of one entry can come from different passes. Entries beyond the build's size answer DECERR. Table window writes must
have every ``wstrb`` bit set; others answer SLVERR and do nothing.

.. list-table::
   :header-rows: 1

   * - Base
     - Table
     - Access
   * - 0x20000
     - SLA shadow bank
     - RW
   * - 0xA0000
     - SLA active bank
     - RO (writes answer SLVERR)
   * - 0x40000
     - report table: word 0 slot 0, word 1 slot 1
     - RO (writes answer SLVERR)
   * - 0x60000
     - DBA state, bits 127:0
     - RO (writes answer SLVERR)
   * - 0xE0000
     - DBA state, bits 218:128
     - RO (writes answer SLVERR)
   * - 0x80000
     - ONU table, data in bits 31:0
     - RW
   * - 0xC0000
     - hint table: word 0 slot 0, word 1 slot 1, data in bits 31:0
     - RO (writes answer SLVERR)

A write to word 0 of an SLA shadow entry is held in a staging register and does
not change the table. The next write to word 1 of the same entry writes the whole
entry, both words, with fresh check bits and without reading it, and clears the
staging register. A word 1 write with no staged word 0 for that entry is a
read-modify-write of bits 95 to 64. The block has one staging register, so a
word 0 write to any SLA entry replaces the staged one.
This lets the host rewrite an entry that holds a double-bit error.

A host write to the shadow bank of a port whose copy-back is running waits until
it ends. An ONU window write writes the whole 32-bit entry without reading it.
A host access and a hardware access to the same entry are ordered by the table's
arbiter, and either order is allowed, except that a host SLA write always sees
the copy-back finished.

SLA commit
~~~~~~~~~~

Writing 1 to ``COMMIT`` bit ``p`` requests a commit of port ``p``. At the next
tick the port's active bank flips, so the pass of that tick reads the new
entries. ``COMMIT_STATUS`` records the frame. The copy engine then copies every
entry of the new active bank into the new shadow bank, so the host edits a copy
of what is active. An entry that fails its check during the copy is written to
the shadow as the forced-uncorrectable pattern and a UE (``COPY_FORCED``) is
recorded with its index, because re-encoding it would make garbage look good.
A commit requested while the copy-back runs is applied at the first tick after it
ends.

Error codes
-----------

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Record, severity
   * - 0x01
     - ``FEC_CORRECTED`` / ``SINGLE_BIT``
     - port CE / table CE
   * - 0x02
     - ``RPT_CRC`` / ``DOUBLE_BIT``
     - port CE / table UE
   * - 0x03
     - ``RPT_CLAMP`` / ``RMW_DROPPED``
     - port CE / table UE
   * - 0x04
     - ``RPT_ALLOC`` / ``COPY_FORCED``
     - port CE / table UE
   * - 0x05
     - ``RPT_FEC`` / ``HOST_READ``
     - port CE / table UE (covered)
   * - 0x06
     - ``RPT_TRUNC``
     - port CE
   * - 0x10 to 0x14
     - ``MISSING``, ``OVERLAP``, ``TRUNCATED``, ``EARLY``, ``LATE``
     - port CE
   * - 0x15
     - ``RATE_MISMATCH``
     - port CE
   * - 0x18 to 0x1B
     - ``RNG_NONE``, ``RNG_ONU``, ``RNG_CRC``, ``RNG_LOST``
     - port CE
   * - 0x20
     - ``POISONED``
     - port DE
   * - 0x30
     - ``BUF_OVERFLOW``
     - port UE, covered
   * - 0x31
     - ``ALLOC_DROPPED``
     - port UE
   * - 0x32
     - ``IN_OVERFLOW``
     - port UE
   * - 0x33
     - ``MAP_WITHHELD``
     - port UE
   * - 0x34
     - ``RPT_DROPPED``
     - port UE
   * - 0x35
     - ``MAP_TRIMMED``
     - port UE
   * - 0x36
     - ``PASS_OVERRUN``
     - port 0 UE
   * - 0x37
     - ``EV_LOST``
     - port UE
   * - 0x40
     - ``ROGUE``
     - port CI
   * - 0x7F
     - ``INJECTED``
     - port, the injected kind
