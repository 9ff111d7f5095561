# Buffer drop flag, reset to one, against its original
# Each port has its own buffer, so one port keeps the run short

# The FIFOs are the same on both sides, so they are compared at their pins
[gold]
read_verilog -lib -Igold/rtl/include gold/rtl/common/eld_fifo.v gold/rtl/common/eld_fifo_flops.v
read_verilog -sv -Igold/rtl/include gold/rtl/up/eld_up_pack.v gold/rtl/up/eld_up_buffer.v gold/rtl/up/eld_up_event.v gold/rtl/up/eld_up_merge.v gold/rtl/up/eld_up_payload.v
chparam -set NUM_PORTS 1 eld_up_payload
prep -flatten -top eld_up_payload

[gate]
read_verilog -lib -Igate/rtl/include gate/rtl/common/eld_fifo.v gate/rtl/common/eld_fifo_flops.v
read_verilog -sv -Igate/rtl/include gate/rtl/up/eld_up_pack.v gate/rtl/up/eld_up_buffer.v gate/rtl/up/eld_up_event.v gate/rtl/up/eld_up_merge.v gate/rtl/up/eld_up_payload.v
chparam -set NUM_PORTS 1 eld_up_payload
prep -flatten -top eld_up_payload

# The FIFO boxes keep their own pin names
[match eld_fifo]
gold-match *

[match eld_fifo_flops]
gold-match *

# Keep the drop flag and the packer's packet state inside the same partitions. After a
# reset the first beat that reaches the buffer is a first beat, which sets the flag
# whatever it held, and a cut at the beat valid or first flag would lose that. The
# packer's skid beat is never an allocation's first and follows a full beat of its own
# allocation, so the skid state stays inside too, or a cut would let a skid beat reach
# the buffer first. The fill count is left matched, as the first flag does not depend on it.
[match eld_up_payload]
nodefault
gold-nomatch *u_buffer.dropping_reg
gold-nomatch *u_buffer.dropping_next
gold-nomatch *u_buffer.s_beat_valid
gold-nomatch *u_buffer.s_beat_first
gold-nomatch *pack_valid
gold-nomatch *pack_first
gold-nomatch *u_pack.m_beat_valid
gold-nomatch *u_pack.m_beat_first
gold-nomatch *u_pack.beat_valid_reg
gold-nomatch *u_pack.beat_first_reg
gold-nomatch *u_pack.open_reg
gold-nomatch *u_pack.open_next
gold-nomatch *u_pack.first_pending_reg
gold-nomatch *u_pack.first_pending_next
gold-nomatch *u_pack.start
gold-nomatch *u_pack.restart
gold-nomatch *u_pack.accept
gold-nomatch *u_pack.ends
gold-nomatch *u_pack.word_ends
gold-nomatch *u_pack.close_alone
gold-nomatch *u_pack.emit
gold-nomatch *u_pack.spill
gold-nomatch *u_pack.spill_reg
gold-nomatch *u_pack.spill_close_reg
gold-nomatch *u_pack.close_held
gold-nomatch *u_pack.word_beat

# Match only the ports, the registers, the FIFO pins and the cut nets of the partitions
# that hold the packet state. Each partition then takes in a register's whole next-state
# logic, and far fewer partitions are sent to sby.
gold-match /[^.]*/
gold-match *_reg
gold-match g_port*.u_pack.fill_next
gold-match g_port*.u_pack.beat_close_next
gold-match g_port*.u_pack.beat_user_next
gold-match g_port*.u_pack.beat_halves_next
gold-match g_port*.u_pack.span_cover
gold-match g_port*.u_pack.low_lanes
gold-match g_port*.u_pack.high_lanes
gold-match g_port*.u_pack.packet_ends
gold-match g_port*.u_pack.packet_poison
gold-match g_port*.u_pack.poison_seen_next
gold-match g_port*.u_buffer.data_room
gold-match g_port*.u_buffer.drop_whole
gold-match g_port*.u_buffer.write_beat
gold-match g_port*.u_buffer.write_close

# Buffer and output FIFO pins
gold-match g_port*.u_buffer.u_fifo
gold-match g_port*.u_buffer.push
gold-match g_port*.u_buffer.push_ready
gold-match g_port*.u_buffer.push_entry
gold-match g_port*.u_buffer.pop_entry
gold-match g_port*.u_buffer.count
gold-match u_merge.u_output
gold-match u_merge.push
gold-match u_merge.out_ready
gold-match u_merge.push_entry
gold-match u_merge.out_entry
gold-match u_merge.out_count

# Prove every wide net as one
[collect eld_up_payload]
join *

# No sat strategy: it passes a register whose reset value alone differs
[strategy pdr]
use sby
engine abc pdr
