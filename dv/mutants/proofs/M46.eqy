# Builder's previous-grant rate, reset to 25G, against its original
# The builder serves every port alike, so two ports (as in its unit test) keep the run short

# The FIFOs are the same on both sides, so they are compared at their pins
[gold]
read_verilog -lib -Igold/rtl/include gold/rtl/common/eld_fifo.v gold/rtl/common/eld_fifo_skip.v
read_verilog -sv -Igold/rtl/include gold/rtl/map/eld_map_builder.v gold/rtl/map/eld_map.v
chparam -set NUM_PORTS 2 eld_map
prep -flatten -top eld_map

[gate]
read_verilog -lib -Igate/rtl/include gate/rtl/common/eld_fifo.v gate/rtl/common/eld_fifo_skip.v
read_verilog -sv -Igate/rtl/include gate/rtl/map/eld_map_builder.v gate/rtl/map/eld_map.v
chparam -set NUM_PORTS 2 eld_map
prep -flatten -top eld_map

# The FIFO boxes keep their own pin names
[match eld_fifo]
gold-match *

[match eld_fifo_skip]
gold-match *

# Keep the rate and the valid flag of the previous grant inside one partition. The rate
# is read only when the flag is set, and every cycle that sets the flag also loads the
# rate, so the reset value alone differs; a cut at either register would let the proof
# start from a state that no reset reaches.
[match eld_map]
nodefault
gold-nomatch u_builder.prev_rate_reg
gold-nomatch u_builder.prev_valid_reg

# Match only the ports, the registers, the FIFO pins and the cut nets of the partition
# that holds the state. Each other partition then takes in a register's whole
# next-state logic, and far fewer partitions are sent to sby.
gold-match /[^.]*/
gold-match g_port*
gold-match *_reg
gold-match u_builder.desc_emit
gold-match u_builder.desc_next
gold-match u_builder.event_busy
gold-match u_builder.grant_accept
gold-match u_builder.grant_free
gold-match u_builder.grant_take
gold-match u_builder.header_desc
gold-match u_builder.map_grant_ready
gold-match u_builder.plan_alloc_start
gold-match u_builder.plan_burst_start
gold-match u_builder.plan_end
gold-match u_builder.plan_fits
gold-match u_builder.plan_go
gold-match u_builder.plan_limit
gold-match u_builder.plan_new
gold-match u_builder.plan_skip
gold-match u_builder.tl_count_sel
gold-match u_builder.trailer_desc
gold-match u_builder.trim_keep
gold-match u_builder.trim_len
gold-match u_builder.win_part
gold-match u_builder.win_present

# Give the frame handshake to its users as logic, not as a free input
[collect eld_map]
bind map_frame_ready
join *

# No sat strategy: it passes a register whose reset value alone differs
[strategy pdr]
use sby
engine abc pdr
