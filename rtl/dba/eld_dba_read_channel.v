// DBA table read channel

module eld_dba_read_channel #(
    parameter INDEX_W = 10,
    parameter DATA_W  = 32,
    parameter DEPTH   = 8
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               issue_valid,
    output wire               issue_ready,
    input  wire [INDEX_W-1:0] issue_index,
    output wire               rd_valid,
    input  wire               rd_ready,
    output wire [INDEX_W-1:0] rd_index,
    input  wire               rsp_valid,
    input  wire [ DATA_W-1:0] rsp_data,
    input  wire               rsp_ue,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [ DATA_W-1:0] out_data,
    output wire               out_ue
);

  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_COUNT = 1;

  reg  [COUNT_W-1:0] outstanding_reg;
  reg  [COUNT_W-1:0] outstanding_next;
  wire               credit;
  wire               accept;
  wire               pop;
  wire [ DATA_W : 0] fifo_out;

  // The response FIFO has room for every request in flight, so a response
  // is never refused. rsp_room is watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               rsp_room;
  wire [COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue only with a free response slot
  assign credit = (outstanding_reg != FULL_COUNT);
  assign rd_valid = issue_valid && credit;
  assign issue_ready = rd_ready && credit;
  assign rd_index = issue_index;

  assign accept = rd_valid && rd_ready;
  assign pop = out_valid && out_ready;

  // Count requests until their response is taken
  always @(*) begin
    case ({
      accept, pop
    })
      2'b10:   outstanding_next = outstanding_reg + ONE_COUNT;
      2'b01:   outstanding_next = outstanding_reg - ONE_COUNT;
      default: outstanding_next = outstanding_reg;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      outstanding_reg <= {COUNT_W{1'b0}};
    end else begin
      outstanding_reg <= outstanding_next;
    end
  end

  // Hold responses in order
  eld_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(DEPTH)
  ) u_rsp_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rsp_valid),
      .s_ready(rsp_room),
      .s_data ({rsp_ue, rsp_data}),
      .m_valid(out_valid),
      .m_ready(out_ready),
      .m_data (fifo_out),
      .count  (fifo_count)
  );

  assign out_ue   = fifo_out[DATA_W];
  assign out_data = fifo_out[DATA_W-1:0];

endmodule
