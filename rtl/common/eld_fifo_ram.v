// Show-ahead FIFO in RAM

module eld_fifo_ram #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 256,
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire [COUNT_W-1:0] count
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_ADDR_VALUE = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ONE_ADDR = 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_COUNT = 1;

  // Three output slots let a read be issued from registered state alone and
  // still give one word per cycle: one slot is popped, one is being read
  // and one covers the cycle in between.
  localparam OUTPUT_DEPTH = 3;
  localparam OUTPUT_COUNT_W = 2;
  localparam [OUTPUT_COUNT_W-1:0] OUTPUT_FULL = OUTPUT_DEPTH;
  localparam [OUTPUT_COUNT_W:0] OUTPUT_ISSUE_LIMIT = OUTPUT_DEPTH - 1;

  reg  [        ADDR_W-1:0] ram_wr_ptr_reg;
  wire [        ADDR_W-1:0] ram_wr_ptr_next;
  reg  [        ADDR_W-1:0] ram_rd_ptr_reg;
  wire [        ADDR_W-1:0] ram_rd_ptr_next;
  reg  [       COUNT_W-1:0] ram_count_reg;
  reg  [       COUNT_W-1:0] ram_count_next;
  reg                       inflight_reg;
  wire                      inflight_next;
  reg  [       COUNT_W-1:0] count_reg;
  reg  [       COUNT_W-1:0] count_next;
  reg                       s_ready_reg;
  wire                      s_ready_next;
  wire                      push;
  wire                      pop;
  wire                      bypass;
  wire                      ram_write;
  wire                      ram_read;
  wire [         WIDTH-1:0] ram_rd_data;
  wire                      output_push;
  wire [         WIDTH-1:0] output_data;
  wire [OUTPUT_COUNT_W-1:0] output_count;
  wire [  OUTPUT_COUNT_W:0] output_claimed;

  // The output queue has room by construction, so its ready is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      output_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_ready = !rst && s_ready_reg;
  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;

  // Send a word straight to the output when nothing older is in the RAM
  assign bypass = push && (ram_count_reg == {COUNT_W{1'b0}}) && !inflight_reg && (output_count != OUTPUT_FULL);
  assign ram_write = push && !bypass;

  // Read ahead while the output queue has a free slot for the word
  assign output_claimed = {1'b0, output_count} + {{OUTPUT_COUNT_W{1'b0}}, inflight_reg};
  assign ram_read = (ram_count_reg != {COUNT_W{1'b0}}) && (output_claimed <= OUTPUT_ISSUE_LIMIT);

  assign ram_wr_ptr_next = !ram_write ? ram_wr_ptr_reg : (ram_wr_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : ram_wr_ptr_reg + ONE_ADDR;
  assign ram_rd_ptr_next = !ram_read ? ram_rd_ptr_reg : (ram_rd_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : ram_rd_ptr_reg + ONE_ADDR;
  assign inflight_next = ram_read;

  // Count words in the RAM and in total
  always @(*) begin
    case ({
      ram_write, ram_read
    })
      2'b10:   ram_count_next = ram_count_reg + ONE_COUNT;
      2'b01:   ram_count_next = ram_count_reg - ONE_COUNT;
      default: ram_count_next = ram_count_reg;
    endcase
  end

  always @(*) begin
    case ({
      push, pop
    })
      2'b10:   count_next = count_reg + ONE_COUNT;
      2'b01:   count_next = count_reg - ONE_COUNT;
      default: count_next = count_reg;
    endcase
  end

  assign s_ready_next = (count_next != FULL_COUNT);

  always @(posedge clk) begin
    if (rst) begin
      ram_wr_ptr_reg <= {ADDR_W{1'b0}};
      ram_rd_ptr_reg <= {ADDR_W{1'b0}};
      ram_count_reg <= {COUNT_W{1'b0}};
      inflight_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      s_ready_reg <= 1'b1;
    end else begin
      ram_wr_ptr_reg <= ram_wr_ptr_next;
      ram_rd_ptr_reg <= ram_rd_ptr_next;
      ram_count_reg <= ram_count_next;
      inflight_reg <= inflight_next;
      count_reg <= count_next;
      s_ready_reg <= s_ready_next;
    end
  end

  eld_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(ram_wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (ram_read),
      .rd_addr(ram_rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // Fill the output queue from the RAM or the bypass
  assign output_push = inflight_reg || bypass;
  assign output_data = inflight_reg ? ram_rd_data : s_data;

  eld_fifo_flops #(
      .WIDTH  (WIDTH),
      .DEPTH  (OUTPUT_DEPTH),
      .COUNT_W(OUTPUT_COUNT_W)
  ) u_output (
      .clk    (clk),
      .rst    (rst),
      .s_valid(output_push),
      .s_ready(output_s_ready),
      .s_data (output_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (output_count)
  );

  assign count = count_reg;

endmodule
