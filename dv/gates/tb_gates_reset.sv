// Netlist reset from unknown state

`timescale 1ns / 1ps

`include "eld_defs.vh"

module tb_gates_reset;

  parameter int NUM_PORTS = 1;
  parameter int RESET_CYCLES = 64;
  parameter int SETTLE_CYCLES = 16;

  localparam real CORE_HALF = 1.0416;
  localparam real LINE_HALF = 1.6075;

  logic clk = 1'b0;
  logic line_clk = 1'b0;
  logic rst;
  logic line_rst;

  // Outputs
  wire frame_start;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire [1:0] s_axil_bresp;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire [`ELD_AXIL_DATA_W-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire [NUM_PORTS-1:0] m_axis_map_tvalid;
  wire [64*NUM_PORTS-1:0] m_axis_map_tdata;
  wire [NUM_PORTS-1:0] m_axis_map_tlast;
  wire m_axis_up_tvalid;
  wire [255:0] m_axis_up_tdata;
  wire [31:0] m_axis_up_tkeep;
  wire m_axis_up_tlast;
  wire [2:0] m_axis_up_tdest;
  wire [`ELD_GALLOC_W-1:0] m_axis_up_tid;
  wire [7:0] m_axis_up_tuser;
  wire s_axis_hint_tready;
  wire [`ELD_HINT_FRAME_W-1:0] hint_frame;
  wire irq_fhi;
  wire irq_eri;
  wire irq_cri;

  always #(CORE_HALF) clk = ~clk;
  always #(LINE_HALF) line_clk = ~line_clk;

  eld_top u_dut (
      .clk                  (clk),
      .rst                  (rst),
      .line_clk             (line_clk),
      .line_rst             (line_rst),
      .frame_start          (frame_start),
      .s_axil_awvalid       (1'b0),
      .s_axil_awready       (s_axil_awready),
      .s_axil_awaddr        ('0),
      .s_axil_awprot        (3'b000),
      .s_axil_wvalid        (1'b0),
      .s_axil_wready        (s_axil_wready),
      .s_axil_wdata         ('0),
      .s_axil_wstrb         (8'h00),
      .s_axil_bvalid        (s_axil_bvalid),
      .s_axil_bready        (1'b1),
      .s_axil_bresp         (s_axil_bresp),
      .s_axil_arvalid       (1'b0),
      .s_axil_arready       (s_axil_arready),
      .s_axil_araddr        ('0),
      .s_axil_arprot        (3'b000),
      .s_axil_rvalid        (s_axil_rvalid),
      .s_axil_rready        (1'b1),
      .s_axil_rdata         (s_axil_rdata),
      .s_axil_rresp         (s_axil_rresp),
      .phy_data             ('0),
      .phy_rate             ('0),
      .phy_valid            ('0),
      .phy_burst_start      ('0),
      .phy_delim_found      ('0),
      .phy_signal_detect    ('0),
      .phy_fec_valid        ('0),
      .phy_fec_corrected    ('0),
      .phy_fec_uncorrectable('0),
      .m_axis_map_tvalid    (m_axis_map_tvalid),
      .m_axis_map_tready    ({NUM_PORTS{1'b1}}),
      .m_axis_map_tdata     (m_axis_map_tdata),
      .m_axis_map_tlast     (m_axis_map_tlast),
      .m_axis_up_tvalid     (m_axis_up_tvalid),
      .m_axis_up_tready     (1'b1),
      .m_axis_up_tdata      (m_axis_up_tdata),
      .m_axis_up_tkeep      (m_axis_up_tkeep),
      .m_axis_up_tlast      (m_axis_up_tlast),
      .m_axis_up_tdest      (m_axis_up_tdest),
      .m_axis_up_tid        (m_axis_up_tid),
      .m_axis_up_tuser      (m_axis_up_tuser),
      .s_axis_hint_tvalid   (1'b0),
      .s_axis_hint_tready   (s_axis_hint_tready),
      .s_axis_hint_tdata    ('0),
      .hint_frame           (hint_frame),
      .irq_fhi              (irq_fhi),
      .irq_eri              (irq_eri),
      .irq_cri              (irq_cri)
  );

  int unknown_samples = 0;

  // Report one output that holds an unknown bit
  task automatic check_control(string name, logic [63:0] value, int width);
    logic [63:0] mask;
    mask = (width >= 64) ? '1 : ((64'd1 << width) - 1);
    if ($isunknown(value & mask)) begin
      $display("%t  unknown control output %s = %b", $time, name, value[31:0]);
      unknown_samples++;
    end
  endtask

  // Report a data output that holds an unknown bit while its valid is asserted
  task automatic check_data(string name, logic valid, logic [255:0] value);
    if (valid === 1'b1 && $isunknown(value)) begin
      $display("%t  unknown data output %s while valid", $time, name);
      unknown_samples++;
    end
  endtask

  // Check every control output, and the data outputs that a valid qualifies
  task automatic check_controls();
    check_control("frame_start", 64'(frame_start), 1);
    check_control("s_axil_awready", 64'(s_axil_awready), 1);
    check_control("s_axil_wready", 64'(s_axil_wready), 1);
    check_control("s_axil_bvalid", 64'(s_axil_bvalid), 1);
    check_control("s_axil_arready", 64'(s_axil_arready), 1);
    check_control("s_axil_rvalid", 64'(s_axil_rvalid), 1);
    check_control("m_axis_map_tvalid", 64'(m_axis_map_tvalid), NUM_PORTS);
    check_control("m_axis_up_tvalid", 64'(m_axis_up_tvalid), 1);
    check_control("s_axis_hint_tready", 64'(s_axis_hint_tready), 1);
    check_control("hint_frame", 64'(hint_frame), `ELD_HINT_FRAME_W);
    check_control("irq_fhi", 64'(irq_fhi), 1);
    check_control("irq_eri", 64'(irq_eri), 1);
    check_control("irq_cri", 64'(irq_cri), 1);
    check_data("s_axil_bresp", s_axil_bvalid, 256'(s_axil_bresp));
    check_data("s_axil_rdata", s_axil_rvalid, 256'({s_axil_rresp, s_axil_rdata}));
    for (int port = 0; port < NUM_PORTS; port++) begin
      check_data("m_axis_map_tdata", m_axis_map_tvalid[port],
                 256'({m_axis_map_tlast[port], m_axis_map_tdata[port*64+:64]}));
    end
    check_data("m_axis_up_tdata", m_axis_up_tvalid, m_axis_up_tdata);
    check_data("m_axis_up_tuser", m_axis_up_tvalid,
               256'({m_axis_up_tkeep, m_axis_up_tlast, m_axis_up_tdest, m_axis_up_tid, m_axis_up_tuser}));
  endtask

  initial begin
    // Hold both resets from an unknown start
    $display("hold both resets for %0d core cycles", RESET_CYCLES);
    rst = 1'b1;
    line_rst = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);

    // Release them and let the synchronizers pass the release on
    $display("release both resets, check the outputs after %0d core cycles", SETTLE_CYCLES);
    @(negedge clk);
    rst = 1'b0;
    @(negedge line_clk);
    line_rst = 1'b0;
    repeat (SETTLE_CYCLES) @(posedge clk);

    // Check at each core edge for a while, since a state machine may still move
    repeat (64) begin
      @(negedge clk);
      check_controls();
    end

    if (unknown_samples != 0) begin
      $error("TEST FAILED: %0d unknown output samples", unknown_samples);
    end else begin
      $display("TEST PASSED: every control output known from %0d core cycles after release",
               SETTLE_CYCLES);
    end
    $finish;
  end

endmodule
