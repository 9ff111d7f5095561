// Single-port RAM

module eld_ram_1rw #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam BEHAVIOURAL_MAX_BITS = 4096;

  // Macro shapes and areas (um^2, rounded)
  localparam LARGE_DEPTH = 2048;
  localparam LARGE_WIDTH = 39;
  localparam LARGE_ADDR_W = 11;
  localparam LARGE_AREA = 3354;
  localparam SMALL_DEPTH = 256;
  localparam SMALL_WIDTH = 64;
  localparam SMALL_ADDR_W = 8;
  localparam SMALL_AREA = 688;

  // Pick the macro with the smaller tiled area
  localparam LARGE_ROWS = (DEPTH + LARGE_DEPTH - 1) / LARGE_DEPTH;
  localparam LARGE_COLS = (WIDTH + LARGE_WIDTH - 1) / LARGE_WIDTH;
  localparam SMALL_ROWS = (DEPTH + SMALL_DEPTH - 1) / SMALL_DEPTH;
  localparam SMALL_COLS = (WIDTH + SMALL_WIDTH - 1) / SMALL_WIDTH;
  localparam USE_SMALL = (SMALL_ROWS * SMALL_COLS * SMALL_AREA) < (LARGE_ROWS * LARGE_COLS * LARGE_AREA);

  localparam USE_MACRO = (DEPTH * WIDTH) > BEHAVIOURAL_MAX_BITS;
  localparam MACRO_WIDTH = USE_SMALL ? SMALL_WIDTH : LARGE_WIDTH;
  localparam MACRO_ADDR_W = USE_SMALL ? SMALL_ADDR_W : LARGE_ADDR_W;
  localparam ROWS = USE_SMALL ? SMALL_ROWS : LARGE_ROWS;
  localparam COLS = USE_SMALL ? SMALL_COLS : LARGE_COLS;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ROW_SLOTS = 2 ** ROW_W;
  localparam FULL_ADDR_W = MACRO_ADDR_W + ROW_W;
  localparam PAD_WIDTH = COLS * MACRO_WIDTH;

  generate
    if (!USE_MACRO) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write or read one word
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      // The array is tiled in rows of MACRO_DEPTH words and columns of
      // MACRO_WIDTH bits. Unused top bits and rows are left idle.
      wire [FULL_ADDR_W-1:0] addr_full;
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [ROW_W-1:0] row;
      wire [PAD_WIDTH-1:0] wdata_pad;
      wire [PAD_WIDTH-1:0] row_rdata[0:ROW_SLOTS-1];
      wire read;
      reg read_reg;
      reg [ROW_W-1:0] read_row_reg;
      reg [WIDTH-1:0] hold_reg;

      // Split the address into row and macro address
      if (FULL_ADDR_W > ADDR_W) begin : g_addr_pad
        assign addr_full = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_full
        assign addr_full = addr;
      end

      assign macro_addr = addr_full[MACRO_ADDR_W-1:0];
      assign row = addr_full[FULL_ADDR_W-1:MACRO_ADDR_W];

      // Pad the write data to whole columns
      if (PAD_WIDTH > WIDTH) begin : g_wdata_pad
        assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
      end else begin : g_wdata_full
        assign wdata_pad = wdata;
      end

      genvar row_index;
      genvar col_index;
      for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = row_index;
        wire row_en;

        assign row_en = en && (row == ROW_ID);

        for (col_index = 0; col_index < COLS; col_index = col_index + 1) begin : g_col
          if (USE_SMALL) begin : g_small
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][col_index*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_large
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[col_index*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[row_index][col_index*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      assign read = en && !we;

      // Read zeros from the unused row slots
      for (row_index = ROWS; row_index < ROW_SLOTS; row_index = row_index + 1) begin : g_unused_row
        assign row_rdata[row_index] = {PAD_WIDTH{1'b0}};
      end

      // Track the row of the last read
      always @(posedge clk) begin
        if (read) begin
          read_row_reg <= row;
        end
      end

      // Hold the last read word in flops because the macro output is not
      // defined after a write. The flags only delay the inputs and need no
      // reset, since rdata is undefined before the first read.
      always @(posedge clk) begin
        read_reg <= read;
        hold_reg <= rdata;
      end

      // Unused pad bits of the read rows
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_WIDTH-1:0] selected_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign selected_rdata = row_rdata[read_row_reg];
      assign rdata = read_reg ? selected_rdata[WIDTH-1:0] : hold_reg;

    end
  endgenerate

endmodule
