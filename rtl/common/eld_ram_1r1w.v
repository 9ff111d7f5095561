// One-read one-write RAM

module eld_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam BEHAVIOURAL_MAX_BITS = 4096;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_W = 7;

  localparam USE_MACRO = (DEPTH * WIDTH) > BEHAVIOURAL_MAX_BITS;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ROW_SLOTS = 2 ** ROW_W;
  localparam FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;

  generate
    if (!USE_MACRO) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Write one word
      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // Read the old word on an address collision
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros

      // The array is tiled from 128x64 register files, in rows of 128 words
      // and columns of 64 bits. Unused top bits and rows are left idle. A read
      // of the word written on the same edge is taken to return the old word,
      // which the register file's Liberty view does not state.
      wire [FULL_ADDR_W-1:0] wr_addr_full;
      wire [FULL_ADDR_W-1:0] rd_addr_full;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      wire [PAD_WIDTH-1:0] wr_data_pad;
      wire [PAD_WIDTH-1:0] row_rd_data[0:ROW_SLOTS-1];
      reg read_reg;
      reg [ROW_W-1:0] read_row_reg;
      reg [WIDTH-1:0] hold_reg;

      // Split the addresses into row and macro address
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign wr_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr_full
        assign wr_addr_full = wr_addr;
        assign rd_addr_full = rd_addr;
      end

      assign wr_row = wr_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];
      assign rd_row = rd_addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];

      // Pad the write data to whole columns
      if (PAD_WIDTH > WIDTH) begin : g_data_pad
        assign wr_data_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wr_data};
      end else begin : g_data_full
        assign wr_data_pad = wr_data;
      end

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row_index;
        wire row_wr_en;
        wire row_rd_en;

        assign row_wr_en = wr_en && (wr_row == ROW_ID);
        assign row_rd_en = rd_en && (rd_row == ROW_ID);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (rd_addr_full[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rd_data[row_index][col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[MACRO_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end

      // Read zeros from the unused row slots
      for (row_index = ROWS; row_index < ROW_SLOTS; row_index = row_index + 1) begin : g_unused_row
        assign row_rd_data[row_index] = {PAD_WIDTH{1'b0}};
      end

      // Track the row of the last read
      always @(posedge clk) begin
        if (rd_en) begin
          read_row_reg <= rd_row;
        end
      end

      // Hold the last read word in flops because the Liberty view does not
      // define the macro output between reads. The flags only delay the
      // inputs and need no reset, since rd_data is undefined before the
      // first read.
      always @(posedge clk) begin
        read_reg <= rd_en;
        hold_reg <= rd_data;
      end

      // Unused pad bits of the read rows
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_WIDTH-1:0] selected_rd_data;
      /* verilator lint_on UNUSEDSIGNAL */

      assign selected_rd_data = row_rd_data[read_row_reg];
      assign rd_data = read_reg ? selected_rd_data[WIDTH-1:0] : hold_reg;

    end
  endgenerate

endmodule
