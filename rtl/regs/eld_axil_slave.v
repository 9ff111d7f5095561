// AXI4-Lite register slave

`include "eld_defs.vh"

module eld_axil_slave #(
    parameter ADDR_W = `ELD_AXIL_ADDR_W,
    parameter DATA_W = `ELD_AXIL_DATA_W,
    parameter STRB_W = DATA_W / 8
) (
    input  wire              clk,
    input  wire              rst,
    // AXI4-Lite
    input  wire              s_axil_awvalid,
    output wire              s_axil_awready,
    input  wire [ADDR_W-1:0] s_axil_awaddr,
    input  wire [       2:0] s_axil_awprot,
    input  wire              s_axil_wvalid,
    output wire              s_axil_wready,
    input  wire [DATA_W-1:0] s_axil_wdata,
    input  wire [STRB_W-1:0] s_axil_wstrb,
    output wire              s_axil_bvalid,
    input  wire              s_axil_bready,
    output wire [       1:0] s_axil_bresp,
    input  wire              s_axil_arvalid,
    output wire              s_axil_arready,
    input  wire [ADDR_W-1:0] s_axil_araddr,
    input  wire [       2:0] s_axil_arprot,
    output wire              s_axil_rvalid,
    input  wire              s_axil_rready,
    output wire [DATA_W-1:0] s_axil_rdata,
    output wire [       1:0] s_axil_rresp,
    // Register request
    output wire              m_req_valid,
    input  wire              m_req_ready,
    output wire              m_req_write,
    output wire [ADDR_W-1:0] m_req_addr,
    output wire [DATA_W-1:0] m_req_wdata,
    output wire [STRB_W-1:0] m_req_wstrb,
    // Register response
    input  wire              s_rsp_valid,
    input  wire [DATA_W-1:0] s_rsp_rdata,
    input  wire [       1:0] s_rsp_resp
);

  // Write channel holding registers
  reg               aw_full_reg;
  reg               aw_full_next;
  reg  [ADDR_W-1:0] aw_addr_reg;
  reg  [ADDR_W-1:0] aw_addr_next;
  reg               w_full_reg;
  reg               w_full_next;
  reg  [DATA_W-1:0] w_data_reg;
  reg  [DATA_W-1:0] w_data_next;
  reg  [STRB_W-1:0] w_strb_reg;
  reg  [STRB_W-1:0] w_strb_next;
  reg               wr_issued_reg;
  reg               wr_issued_next;
  reg               b_valid_reg;
  reg               b_valid_next;
  reg  [       1:0] b_resp_reg;
  reg  [       1:0] b_resp_next;

  // Read channel holding registers
  reg               ar_full_reg;
  reg               ar_full_next;
  reg  [ADDR_W-1:0] ar_addr_reg;
  reg  [ADDR_W-1:0] ar_addr_next;
  reg               rd_issued_reg;
  reg               rd_issued_next;
  reg               r_valid_reg;
  reg               r_valid_next;
  reg  [DATA_W-1:0] r_data_reg;
  reg  [DATA_W-1:0] r_data_next;
  reg  [       1:0] r_resp_reg;
  reg  [       1:0] r_resp_next;

  // Request in flight to the register block
  reg               busy_reg;
  reg               busy_next;
  reg               busy_write_reg;
  reg               busy_write_next;

  wire              aw_take;
  wire              w_take;
  wire              ar_take;
  wire              b_done;
  wire              r_done;
  wire              write_waiting;
  wire              read_waiting;
  wire              pick_write;
  wire              issue;

  // Ready only outside reset and with an empty holding register
  assign s_axil_awready = !rst && !aw_full_reg;
  assign s_axil_wready = !rst && !w_full_reg;
  assign s_axil_arready = !rst && !ar_full_reg;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;
  assign b_done = b_valid_reg && s_axil_bready;
  assign r_done = r_valid_reg && s_axil_rready;

  // Pick the write first when both wait
  assign write_waiting = aw_full_reg && w_full_reg && !wr_issued_reg;
  assign read_waiting = ar_full_reg && !rd_issued_reg;
  assign pick_write = write_waiting;
  assign issue = !busy_reg && (write_waiting || read_waiting);

  assign m_req_valid = issue;
  assign m_req_write = pick_write;
  assign m_req_addr = pick_write ? aw_addr_reg : ar_addr_reg;
  assign m_req_wdata = w_data_reg;
  assign m_req_wstrb = pick_write ? w_strb_reg : {STRB_W{1'b0}};

  always @* begin
    aw_full_next    = aw_full_reg;
    aw_addr_next    = aw_addr_reg;
    w_full_next     = w_full_reg;
    w_data_next     = w_data_reg;
    w_strb_next     = w_strb_reg;
    wr_issued_next  = wr_issued_reg;
    b_valid_next    = b_valid_reg;
    b_resp_next     = b_resp_reg;
    ar_full_next    = ar_full_reg;
    ar_addr_next    = ar_addr_reg;
    rd_issued_next  = rd_issued_reg;
    r_valid_next    = r_valid_reg;
    r_data_next     = r_data_reg;
    r_resp_next     = r_resp_reg;
    busy_next       = busy_reg;
    busy_write_next = busy_write_reg;

    // Capture address and data
    if (aw_take) begin
      aw_full_next = 1'b1;
      aw_addr_next = s_axil_awaddr;
    end
    if (w_take) begin
      w_full_next = 1'b1;
      w_data_next = s_axil_wdata;
      w_strb_next = s_axil_wstrb;
    end
    if (ar_take) begin
      ar_full_next = 1'b1;
      ar_addr_next = s_axil_araddr;
    end

    // Hand one request to the register block
    if (issue && m_req_ready) begin
      busy_next       = 1'b1;
      busy_write_next = pick_write;
      if (pick_write) begin
        wr_issued_next = 1'b1;
      end else begin
        rd_issued_next = 1'b1;
      end
    end

    // Route the response to its channel
    if (s_rsp_valid && busy_reg) begin
      busy_next = 1'b0;
      if (busy_write_reg) begin
        b_valid_next = 1'b1;
        b_resp_next  = s_rsp_resp;
      end else begin
        r_valid_next = 1'b1;
        r_data_next  = s_rsp_rdata;
        r_resp_next  = s_rsp_resp;
      end
    end

    // Free the channel when its response is taken
    if (b_done) begin
      b_valid_next   = 1'b0;
      aw_full_next   = 1'b0;
      w_full_next    = 1'b0;
      wr_issued_next = 1'b0;
    end
    if (r_done) begin
      r_valid_next   = 1'b0;
      ar_full_next   = 1'b0;
      rd_issued_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      aw_full_reg    <= 1'b0;
      w_full_reg     <= 1'b0;
      wr_issued_reg  <= 1'b0;
      b_valid_reg    <= 1'b0;
      ar_full_reg    <= 1'b0;
      rd_issued_reg  <= 1'b0;
      r_valid_reg    <= 1'b0;
      busy_reg       <= 1'b0;
      busy_write_reg <= 1'b0;
    end else begin
      aw_full_reg    <= aw_full_next;
      w_full_reg     <= w_full_next;
      wr_issued_reg  <= wr_issued_next;
      b_valid_reg    <= b_valid_next;
      ar_full_reg    <= ar_full_next;
      rd_issued_reg  <= rd_issued_next;
      r_valid_reg    <= r_valid_next;
      busy_reg       <= busy_next;
      busy_write_reg <= busy_write_next;
    end
  end

  // Payload registers need no reset
  always @(posedge clk) begin
    aw_addr_reg <= aw_addr_next;
    w_data_reg  <= w_data_next;
    w_strb_reg  <= w_strb_next;
    ar_addr_reg <= ar_addr_next;
    b_resp_reg  <= b_resp_next;
    r_data_reg  <= r_data_next;
    r_resp_reg  <= r_resp_next;
  end

  assign s_axil_bvalid = b_valid_reg;
  assign s_axil_bresp  = b_resp_reg;
  assign s_axil_rvalid = r_valid_reg;
  assign s_axil_rdata  = r_data_reg;
  assign s_axil_rresp  = r_resp_reg;

  // Protection bits carry no meaning here
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
