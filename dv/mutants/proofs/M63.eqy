# Builder trim limit register, reset to all ones, against its original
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

# Match only the ports, the registers and the FIFO pins, but not the trim limit, so
# that the partitions that read it take it in with the state that loads it. Each partition then takes in a
# register's whole next-state logic, and far fewer partitions are sent to sby.
[match eld_map]
nodefault
gold-match /[^.]*/
gold-match g_port*
gold-match *_reg
gold-nomatch *trim_limit_reg

# Prove every wide net as one
[collect eld_map]
join *

# No sat strategy: it passes a register whose reset value alone differs
[strategy pdr]
use sby
engine abc pdr
