// Top-level smoke test

`include "eld_defs.vh"

module tb_top_smoke;

  localparam NUM_PORTS = 2;
  localparam ONUS = 32;
  localparam ALLOCS = 64;

  reg clk = 1'b0;
  reg line_clk = 1'b0;
  reg rst = 1'b1;
  reg line_rst = 1'b1;
  always #1.0417 clk = ~clk;
  always #1.6075 line_clk = ~line_clk;

  // Host port
  reg         awvalid = 1'b0;
  wire        awready;
  reg  [19:0] awaddr = 20'd0;
  reg         wvalid = 1'b0;
  wire        wready;
  reg  [63:0] wdata = 64'd0;
  reg  [7:0]  wstrb = 8'hFF;
  wire        bvalid;
  reg         bready = 1'b0;
  wire [1:0]  bresp;
  reg         arvalid = 1'b0;
  wire        arready;
  reg  [19:0] araddr = 20'd0;
  wire        rvalid;
  reg         rready = 1'b0;
  wire [63:0] rdata;
  wire [1:0]  rresp;

  wire [NUM_PORTS-1:0]    map_tvalid;
  wire [64*NUM_PORTS-1:0] map_tdata;
  wire [NUM_PORTS-1:0]    map_tlast;
  wire                    up_tvalid;
  wire                    frame_start;
  wire                    irq_fhi;
  wire                    irq_eri;
  wire                    irq_cri;

  eld_top #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS),
      .ALLOCS_PER_PORT(ALLOCS)
  ) dut (
      .clk                  (clk),
      .rst                  (rst),
      .line_clk             (line_clk),
      .line_rst             (line_rst),
      .frame_start          (frame_start),
      .s_axil_awvalid       (awvalid),
      .s_axil_awready       (awready),
      .s_axil_awaddr        (awaddr),
      .s_axil_awprot        (3'd0),
      .s_axil_wvalid        (wvalid),
      .s_axil_wready        (wready),
      .s_axil_wdata         (wdata),
      .s_axil_wstrb         (wstrb),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (bready),
      .s_axil_bresp         (bresp),
      .s_axil_arvalid       (arvalid),
      .s_axil_arready       (arready),
      .s_axil_araddr        (araddr),
      .s_axil_arprot        (3'd0),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (rready),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .phy_data             ('0),
      .phy_valid            ('0),
      .phy_burst_start      ('0),
      .phy_delim_found      ('0),
      .phy_signal_detect    ('0),
      .phy_fec_valid        ('0),
      .phy_fec_corrected    ('0),
      .phy_fec_uncorrectable('0),
      .m_axis_map_tvalid    (map_tvalid),
      .m_axis_map_tready    ({NUM_PORTS{1'b1}}),
      .m_axis_map_tdata     (map_tdata),
      .m_axis_map_tlast     (map_tlast),
      .m_axis_up_tvalid     (up_tvalid),
      .m_axis_up_tready     (1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .m_axis_up_tdata      (),
      .m_axis_up_tkeep      (),
      .m_axis_up_tlast      (),
      .m_axis_up_tdest      (),
      .m_axis_up_tid        (),
      .m_axis_up_tuser      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .irq_fhi              (irq_fhi),
      .irq_eri              (irq_eri),
      .irq_cri              (irq_cri)
  );

  int errors = 0;

  task automatic axil_write(input [19:0] addr, input [63:0] data, output [1:0] resp);
    @(posedge clk);
    awvalid <= 1'b1;
    awaddr <= addr;
    wvalid <= 1'b1;
    wdata <= data;
    wstrb <= 8'hFF;
    fork
      begin
        do @(posedge clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic axil_read(input [19:0] addr, output [63:0] data, output [1:0] resp);
    @(posedge clk);
    arvalid <= 1'b1;
    araddr <= addr;
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic write_ok(input [19:0] addr, input [63:0] data);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != 2'b00) begin
      $error("write %05h answered %0d", addr, resp);
      errors++;
    end
  endtask

  // Collect port 0's maps
  longint unsigned map_words[$];
  always @(posedge clk) begin
    if (!rst && map_tvalid[0]) map_words.push_back(map_tdata[63:0]);
  end

  initial begin
    logic [63:0] value;
    logic [1:0]  resp;
    longint unsigned expected[$];
    longint unsigned frame_map[$];
    int frame;
    int timeout;
    int grant_maps;

    // Hold the checkers off until the reset synchronizers have reached every flop
    $assertoff(0, dut);
    repeat (5) @(posedge clk);
    $asserton(0, dut);
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    line_rst <= 1'b0;

    // Read identification in the first cycle after reset
    axil_read(20'h00000, value, resp);
    $display("tb_top_smoke: ID %016h", value);
    if (value[63:32] != 32'h454C4442 || value[23:20] != NUM_PORTS) begin
      $error("ID %016h", value);
      errors++;
    end

    // Wait for table initialization
    timeout = 0;
    do begin
      axil_read(20'h00010, value, resp);
      timeout++;
    end while (!value[0] && timeout < 10000);
    $display("tb_top_smoke: tables initialized, status %0h", value);

    // Configure ONU 0 and allocation 0 of port 0
    write_ok(`ELD_REGION_ONU + 20'h0, {32'd0, 5'd0, 1'b1, 2'd1, 6'd8, 18'd100});
    write_ok(`ELD_REGION_SLA_SHADOW + 20'h0, {16'd0, 16'd0, 16'd0, 16'd100});
    write_ok(`ELD_REGION_SLA_SHADOW + 20'h8, {32'd0, 6'd0, 1'b1, 1'b0, 8'd0, 8'd0, 8'd0});
    axil_read(`ELD_REGION_SLA_SHADOW + 20'h8, value, resp);
    if (value[25] != 1'b1) begin
      $error("SLA word 1 reads %016h", value);
      errors++;
    end
    write_ok(20'h00400, 64'd1);
    write_ok(20'h00038, 64'd1);
    write_ok(20'h00008, 64'd1);

    // Take the second map of port 0 that holds a grant
    timeout = 0;
    grant_maps = 0;
    while (grant_maps < 2 && timeout < 3000000) begin
      @(posedge clk);
      timeout++;
      if (map_words.size() != 0 && map_words[$][63:60] == 4'hF) begin
        frame_map = map_words;
        map_words.delete();
        if (frame_map.size() > 3) grant_maps++;
      end
    end
    if (grant_maps < 2) $fatal(1, "tb_top_smoke: no map with a grant");
    if (frame_map.size() != 5) $fatal(1, "tb_top_smoke: map of %0d words", frame_map.size());
    frame = frame_map[0][31:0];
    expected.push_back({4'h1, 3'd0, 1'b0, 2'd0, 22'd0, 32'(frame)});
    expected.push_back({4'h3, 8'd0, 16'd16, 6'd8, 2'd1, 10'd0, 18'd100});
    expected.push_back({4'h4, 2'd0, 10'd0, 16'd26, 16'd0, 16'd100});
    expected.push_back({4'h2, 2'd0, 8'd0, 2'd0, 16'd38784, 16'd0, 16'd96});
    expected.push_back({4'hF, 2'd0, 10'd1, 7'd0, 9'd1, 16'd0, 16'd128});
    for (int i = 0; i < 5; i++) begin
      $display("tb_top_smoke: map word %0d %016h", i, frame_map[i]);
      if (frame_map[i] != expected[i]) begin
        $error("map word %0d: got %016h expected %016h", i, frame_map[i], expected[i]);
        errors++;
      end
    end

    // The bursts never came, so port 0's record holds a missing burst
    axil_read(`ELD_REGION_ERR + 20'h10, value, resp);
    $display("tb_top_smoke: port 0 record status %016h", value);
    if (!value[30] || value[25:24] != 2'b10) begin
      $error("port 0 record status %016h", value);
      errors++;
    end
    axil_read(`ELD_REGION_ERR + 20'h28, value, resp);
    $display("tb_top_smoke: port 0 class counters %016h", value);
    if (value[7:0] == 8'd0) begin
      $error("no missing burst counted");
      errors++;
    end

    axil_read(20'h00020, value, resp);
    $display("tb_top_smoke: pass cycles %0d", value[31:0]);
    if (errors != 0) $fatal(1, "tb_top_smoke: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
