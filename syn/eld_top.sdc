# Erlian-DBA timing constraints

# Times are in picoseconds, the unit of the ASAP7 cell libraries
set core_period 2083
set line_period 3215

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name line_clk -period $line_period [get_ports line_clk]

# Port budgets as shares of the period. The logic outside is given 30% of the
# period at most and 5% at least, on inputs and outputs alike.
set delay_max 0.30
set delay_min 0.05

# Core ports
set core_inputs [get_ports {
    rst
    s_axil_awvalid s_axil_awaddr s_axil_awprot
    s_axil_wvalid s_axil_wdata s_axil_wstrb
    s_axil_bready
    s_axil_arvalid s_axil_araddr s_axil_arprot
    s_axil_rready
    m_axis_map_tready
    m_axis_up_tready
    s_axis_hint_tvalid s_axis_hint_tdata
}]
set core_outputs [get_ports {
    s_axil_awready s_axil_wready
    s_axil_bvalid s_axil_bresp
    s_axil_arready
    s_axil_rvalid s_axil_rdata s_axil_rresp
    m_axis_map_tvalid m_axis_map_tdata m_axis_map_tlast
    m_axis_up_tvalid m_axis_up_tdata m_axis_up_tkeep m_axis_up_tlast
    m_axis_up_tdest m_axis_up_tid m_axis_up_tuser
    s_axis_hint_tready hint_frame
    irq_fhi irq_eri irq_cri
}]

set_input_delay -max [expr {$delay_max * $core_period}] -clock clk $core_inputs
set_input_delay -min [expr {$delay_min * $core_period}] -clock clk $core_inputs
set_output_delay -max [expr {$delay_max * $core_period}] -clock clk $core_outputs
set_output_delay -min [expr {$delay_min * $core_period}] -clock clk $core_outputs

# Line ports
set line_inputs [get_ports {
    line_rst
    phy_data phy_valid phy_burst_start phy_delim_found phy_signal_detect
    phy_fec_valid phy_fec_corrected phy_fec_uncorrectable phy_rate
}]
set line_outputs [get_ports {frame_start}]

set_input_delay -max [expr {$delay_max * $line_period}] -clock line_clk $line_inputs
set_input_delay -min [expr {$delay_min * $line_period}] -clock line_clk $line_inputs
set_output_delay -max [expr {$delay_max * $line_period}] -clock line_clk $line_outputs
set_output_delay -min [expr {$delay_min * $line_period}] -clock line_clk $line_outputs

# Both resets are asserted asynchronously and only reach the reset
# synchronizers, whose release is retimed to the local clock.
set_false_path -from [get_ports {rst line_rst}]

# Clock-domain crossings
#
# The clocks are asynchronous but not grouped, so every path between them is
# timed. Each crossing is bounded by one period of the capturing clock, or of
# the launching clock where that is shorter and a bus can change every
# launching cycle, as a data path without clock latency, so that the routed skew of a Gray-coded
# pointer or of held handshake data stays within one sampling interval. The
# paths are found from the capturing side (the first register of each
# synchronizer and the handshake's data register) or, for the input FIFOs,
# from their storage, because synthesis may merge the top bit of a Gray
# pointer into its binary register. Hold is not checked across the clocks,
# because their edges have no fixed relation. Any other path between the
# clocks keeps the default timing between their edges and fails.

# Synchronizers into the line domain: the input hold, the offset request and
# the core reset
set line_sync_inputs [get_pins {
    u_input.u_hold_sync.sync_reg[0]*/D
    u_frame_line.u_offset_sync.u_sync_request.sync_reg[0]*/D
    u_frame_line.u_core_rst_sync.sync_reg[0]*/D
}]
set_max_delay $line_period -ignore_clock_latency -from [get_clocks clk] -to $line_sync_inputs
set_false_path -hold -from [get_clocks clk] -to $line_sync_inputs

# Read pointers of the input FIFOs into the line domain. A pointer can step in
# two successive core cycles, so its bits are bounded by the core period, the
# shorter one, or a line edge could see the second step without the first.
set line_pointer_inputs [get_pins {
    u_input.g_port[*].u_fifo.u_sync_rd_ptr.g_bit[*].u_sync.sync_reg[0]*/D
}]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk] -to $line_pointer_inputs
set_false_path -hold -from [get_clocks clk] -to $line_pointer_inputs

# Offset handshake data, held from the request until the acknowledgement
set line_handshake_data [get_pins {u_frame_line.u_offset_sync.dst_data_reg[*]*/D}]
set_max_delay $line_period -ignore_clock_latency -from [get_clocks clk] -to $line_handshake_data
set_false_path -hold -from [get_clocks clk] -to $line_handshake_data

# Synchronizers into the core domain: the hold acknowledgement, the line state,
# the write pointers and overflow toggles of the input FIFOs and the offset
# acknowledgement
set core_sync_inputs [get_pins {
    u_input.u_hold_ack_sync.sync_reg[0]*/D
    u_input.u_line_up_sync.sync_reg[0]*/D
    u_input.g_port[*].u_fifo.u_sync_wr_ptr.g_bit[*].u_sync.sync_reg[0]*/D
    u_input.g_port[*].u_overflow_sync.u_sync.sync_reg[0]*/D
    u_frame_line.u_offset_sync.u_sync_acknowledge.sync_reg[0]*/D
}]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks line_clk] -to $core_sync_inputs
set_false_path -hold -from [get_clocks line_clk] -to $core_sync_inputs

# Input FIFO words, read in the core domain two synchronizer stages after their
# write pointer
set fifo_storage [get_cells {u_input.g_port[*].u_fifo.mem[*]*}]
set_max_delay $core_period -ignore_clock_latency -from $fifo_storage -to [get_clocks clk]
set_false_path -hold -from $fifo_storage -to [get_clocks clk]
