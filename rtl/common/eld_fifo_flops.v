// Show-ahead FIFO in flops

module eld_fifo_flops #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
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

  reg  [  WIDTH-1:0] mem          [0:DEPTH-1];
  reg  [ ADDR_W-1:0] wr_ptr_reg;
  wire [ ADDR_W-1:0] wr_ptr_next;
  reg  [ ADDR_W-1:0] rd_ptr_reg;
  wire [ ADDR_W-1:0] rd_ptr_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;
  reg                m_valid_reg;
  wire               m_valid_next;
  reg                s_ready_reg;
  wire               s_ready_next;
  wire               push;
  wire               pop;

  assign s_ready = !rst && s_ready_reg;
  assign push = s_valid && s_ready;
  assign pop = m_valid_reg && m_ready;

  // Step the pointers with wrap
  assign wr_ptr_next = !push ? wr_ptr_reg : (wr_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : wr_ptr_reg + ONE_ADDR;
  assign rd_ptr_next = !pop ? rd_ptr_reg : (rd_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : rd_ptr_reg + ONE_ADDR;

  // Update the occupancy
  always @(*) begin
    case ({
      push, pop
    })
      2'b10:   count_next = count_reg + ONE_COUNT;
      2'b01:   count_next = count_reg - ONE_COUNT;
      default: count_next = count_reg;
    endcase
  end

  assign m_valid_next = (count_next != {COUNT_W{1'b0}});
  assign s_ready_next = (count_next != FULL_COUNT);

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg  <= {ADDR_W{1'b0}};
      rd_ptr_reg  <= {ADDR_W{1'b0}};
      count_reg   <= {COUNT_W{1'b0}};
      m_valid_reg <= 1'b0;
      s_ready_reg <= 1'b1;
    end else begin
      wr_ptr_reg  <= wr_ptr_next;
      rd_ptr_reg  <= rd_ptr_next;
      count_reg   <= count_next;
      m_valid_reg <= m_valid_next;
      s_ready_reg <= s_ready_next;
    end
  end

  // Store the word
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= s_data;
    end
  end

  assign m_valid = m_valid_reg;
  // Select the head word, keeping the mux inside the array for odd depths
  generate
    if (DEPTH == (2 ** ADDR_W)) begin : g_full_mux
      assign m_data = mem[rd_ptr_reg];
    end else begin : g_partial_mux
      reg [WIDTH-1:0] head;
      integer i;

      always @(*) begin
        head = mem[0];
        for (i = 1; i < DEPTH; i = i + 1) begin
          if (rd_ptr_reg == i[ADDR_W-1:0]) begin
            head = mem[i];
          end
        end
      end

      assign m_data = head;
    end
  endgenerate
  assign count = count_reg;

endmodule
