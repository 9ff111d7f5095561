# Line frame timer with line_up_reg reset to one, against its original

# The timer is compared with the input crossing that drives its line_up in the
# top, wired as there. That crossing holds line_up low for two cycles after a
# core reset, so line_up_reg, line_up and its synchronizer are kept out of the
# match points and are compared inside the partitions that read them. The input
# FIFOs are the same on both sides, so they are compared at their pins. One
# port keeps the run short, and nothing on the line_up path depends on it.

[gold]
read_verilog -lib -Igold/rtl/include gold/rtl/common/eld_async_fifo.v
read_verilog -sv -Igold/rtl/include gold/rtl/common/eld_sync_bit.v gold/rtl/common/eld_sync_pulse.v gold/rtl/common/eld_sync_handshake.v
read_verilog -sv -Igold/rtl/include gold/rtl/frame/eld_frame_line.v gold/rtl/up/eld_up_capture.v gold/rtl/up/eld_up_input.v
read_verilog -sv -Igold/rtl/include <<EOT
`include "eld_defs.vh"
module eld_frame_input_pair #(
parameter NUM_PORTS = 8
) (
input  wire                                     clk,
input  wire                                     rst,
input  wire                                     line_clk,
input  wire                                     line_rst,
input  wire [    `ELD_OFFSET_W*NUM_PORTS-1:0]   port_offset,
input  wire [  `ELD_PHY_DATA_W*NUM_PORTS-1:0]   phy_data,
input  wire [                  NUM_PORTS-1:0]   phy_valid,
input  wire [                  NUM_PORTS-1:0]   phy_burst_start,
input  wire [                  NUM_PORTS-1:0]   phy_delim_found,
input  wire [                  NUM_PORTS-1:0]   phy_signal_detect,
input  wire [                  NUM_PORTS-1:0]   phy_fec_valid,
input  wire [  `ELD_FEC_CORR_W*NUM_PORTS-1:0]   phy_fec_corrected,
input  wire [                  NUM_PORTS-1:0]   phy_fec_uncorrectable,
input  wire                                     ev_ready,
output wire                                     frame_start,
output wire [                  NUM_PORTS-1:0]   line_boundary,
output wire                                     line_running,
output wire [                  NUM_PORTS-1:0]   line_valid,
output wire [`ELD_LINE_ENTRY_W*NUM_PORTS-1:0]   line_entry,
output wire                                     ev_valid,
output wire [                            3:0]   ev_record,
output wire [                            1:0]   ev_sev,
output wire [                            7:0]   ev_ierr,
output wire [                           63:0]   ev_addr,
output wire                                     ev_covered
);
wire line_up;
eld_frame_line #(
.NUM_PORTS(NUM_PORTS)
) u_frame_line (
.clk          (clk),
.rst          (rst),
.port_offset  (port_offset),
.line_up      (line_up),
.line_clk     (line_clk),
.line_rst     (line_rst),
.frame_start  (frame_start),
.line_boundary(line_boundary),
.line_running (line_running)
);
eld_up_input #(
.NUM_PORTS(NUM_PORTS)
) u_input (
.line_clk             (line_clk),
.line_rst             (line_rst),
.line_running         (line_running),
.frame_start          (frame_start),
.line_boundary        (line_boundary),
.phy_data             (phy_data),
.phy_valid            (phy_valid),
.phy_burst_start      (phy_burst_start),
.phy_delim_found      (phy_delim_found),
.phy_signal_detect    (phy_signal_detect),
.phy_fec_valid        (phy_fec_valid),
.phy_fec_corrected    (phy_fec_corrected),
.phy_fec_uncorrectable(phy_fec_uncorrectable),
.clk                  (clk),
.rst                  (rst),
.line_up              (line_up),
.line_valid           (line_valid),
.line_entry           (line_entry),
.ev_valid             (ev_valid),
.ev_ready             (ev_ready),
.ev_record            (ev_record),
.ev_sev               (ev_sev),
.ev_ierr              (ev_ierr),
.ev_addr              (ev_addr),
.ev_covered           (ev_covered)
);
endmodule
EOT
chparam -set NUM_PORTS 1 eld_frame_input_pair
prep -flatten -top eld_frame_input_pair

[gate]
read_verilog -lib -Igate/rtl/include gate/rtl/common/eld_async_fifo.v
read_verilog -sv -Igate/rtl/include gate/rtl/common/eld_sync_bit.v gate/rtl/common/eld_sync_pulse.v gate/rtl/common/eld_sync_handshake.v
read_verilog -sv -Igate/rtl/include gate/rtl/frame/eld_frame_line.v gate/rtl/up/eld_up_capture.v gate/rtl/up/eld_up_input.v
read_verilog -sv -Igate/rtl/include <<EOT
`include "eld_defs.vh"
module eld_frame_input_pair #(
parameter NUM_PORTS = 8
) (
input  wire                                     clk,
input  wire                                     rst,
input  wire                                     line_clk,
input  wire                                     line_rst,
input  wire [    `ELD_OFFSET_W*NUM_PORTS-1:0]   port_offset,
input  wire [  `ELD_PHY_DATA_W*NUM_PORTS-1:0]   phy_data,
input  wire [                  NUM_PORTS-1:0]   phy_valid,
input  wire [                  NUM_PORTS-1:0]   phy_burst_start,
input  wire [                  NUM_PORTS-1:0]   phy_delim_found,
input  wire [                  NUM_PORTS-1:0]   phy_signal_detect,
input  wire [                  NUM_PORTS-1:0]   phy_fec_valid,
input  wire [  `ELD_FEC_CORR_W*NUM_PORTS-1:0]   phy_fec_corrected,
input  wire [                  NUM_PORTS-1:0]   phy_fec_uncorrectable,
input  wire                                     ev_ready,
output wire                                     frame_start,
output wire [                  NUM_PORTS-1:0]   line_boundary,
output wire                                     line_running,
output wire [                  NUM_PORTS-1:0]   line_valid,
output wire [`ELD_LINE_ENTRY_W*NUM_PORTS-1:0]   line_entry,
output wire                                     ev_valid,
output wire [                            3:0]   ev_record,
output wire [                            1:0]   ev_sev,
output wire [                            7:0]   ev_ierr,
output wire [                           63:0]   ev_addr,
output wire                                     ev_covered
);
wire line_up;
eld_frame_line #(
.NUM_PORTS(NUM_PORTS)
) u_frame_line (
.clk          (clk),
.rst          (rst),
.port_offset  (port_offset),
.line_up      (line_up),
.line_clk     (line_clk),
.line_rst     (line_rst),
.frame_start  (frame_start),
.line_boundary(line_boundary),
.line_running (line_running)
);
eld_up_input #(
.NUM_PORTS(NUM_PORTS)
) u_input (
.line_clk             (line_clk),
.line_rst             (line_rst),
.line_running         (line_running),
.frame_start          (frame_start),
.line_boundary        (line_boundary),
.phy_data             (phy_data),
.phy_valid            (phy_valid),
.phy_burst_start      (phy_burst_start),
.phy_delim_found      (phy_delim_found),
.phy_signal_detect    (phy_signal_detect),
.phy_fec_valid        (phy_fec_valid),
.phy_fec_corrected    (phy_fec_corrected),
.phy_fec_uncorrectable(phy_fec_uncorrectable),
.clk                  (clk),
.rst                  (rst),
.line_up              (line_up),
.line_valid           (line_valid),
.line_entry           (line_entry),
.ev_valid             (ev_valid),
.ev_ready             (ev_ready),
.ev_record            (ev_record),
.ev_sev               (ev_sev),
.ev_ierr              (ev_ierr),
.ev_addr              (ev_addr),
.ev_covered           (ev_covered)
);
endmodule
EOT
chparam -set NUM_PORTS 1 eld_frame_input_pair
prep -flatten -top eld_frame_input_pair

# The FIFO box keeps its own pin names
[match eld_async_fifo]
gold-match *

[match eld_frame_input_pair]
nodefault
gold-nomatch line_up
gate-nomatch line_up
gold-nomatch u_frame_line.line_up
gate-nomatch u_frame_line.line_up
gold-nomatch u_frame_line.line_up_reg
gate-nomatch u_frame_line.line_up_reg
gold-nomatch u_input.line_up
gate-nomatch u_input.line_up
gold-nomatch u_input.u_line_up_sync.*
gate-nomatch u_input.u_line_up_sync.*

# Match only the ports, the registers, the FIFO pins and the cut nets of the partitions
# that read line_up. Each partition then takes in a register's whole next-state logic,
# and far fewer partitions are sent to sby.
gold-match /[^.]*/
gold-match *_reg
gold-match u_frame_line.resend_next
gold-match u_frame_line.send_ready
gold-match u_frame_line.word_next
gold-match u_frame_line.u_core_rst_sync.sync_next
gold-match u_frame_line.u_offset_sync.src_accept
gold-match u_frame_line.u_offset_sync.src_data
gold-match u_frame_line.u_offset_sync.src_idle
gold-match u_frame_line.u_offset_sync.src_request_next
gold-match u_frame_line.u_offset_sync.u_sync_acknowledge.sync_next
gold-match u_input.ev_load
gold-match u_input.hold_long
gold-match u_input.hold_next
gold-match u_input.line_entry
gold-match u_input.overflow_pending_next
gold-match u_input.overflow_second_next
gold-match u_input.u_hold_ack_sync.sync_next
gold-match u_input.u_hold_sync.sync_next
gold-match u_input.g_port*.u_overflow_sync.dst_rst
gold-match u_input.g_port*.u_overflow_sync.u_sync.q
gold-match u_input.g_port*.u_overflow_sync.u_sync.sync_next

# Input FIFO pins
gold-match u_input.g_port*.u_fifo
gold-match u_input.write_down
gold-match u_input.g_port*.write_valid
gold-match u_input.write_ready
gold-match u_input.g_port*.capture_entry
gold-match u_input.g_port*.write_overflow
gold-match u_input.read_rst
gold-match u_input.read_valid
gold-match u_input.read_all_valid
gold-match u_input.g_port*.read_entry

# Prove every wide net as one
[collect eld_frame_input_pair]
join *

# No sat strategy: it passes a register whose reset value alone differs
[strategy pdr]
use sby
engine abc pdr
