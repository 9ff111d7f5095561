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

# Keep the drop flag and the packer's packet state inside the same partitions. After a
# reset the first beat that reaches the buffer is a first beat, which sets the flag
# whatever it held, and a cut at the beat valid or first flag would lose that.
[match eld_up_payload]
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
gold-nomatch *u_pack.count_reg
gold-nomatch *u_pack.count_next
gold-nomatch *u_pack.first_pending_reg
gold-nomatch *u_pack.first_pending_next
gold-nomatch *u_pack.start
gold-nomatch *u_pack.restart
gold-nomatch *u_pack.accept
gold-nomatch *u_pack.slot
gold-nomatch *u_pack.ends
gold-nomatch *u_pack.word_ends
gold-nomatch *u_pack.close_alone
gold-nomatch *u_pack.emit

# Prove every wide net as one
[collect eld_up_payload]
join *

# No sat strategy: it passes a register whose reset value alone differs
[strategy pdr]
use sby
engine abc pdr
