// Show-ahead FIFO in RAM that skips to a marked word

module eld_fifo_skip #(
    parameter WIDTH      = 32,
    parameter DEPTH      = 256,
    parameter MARK_DEPTH = 4,
    parameter COUNT_W    = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst,
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [  WIDTH-1:0] s_data,
    input  wire               s_mark,
    output wire               m_valid,
    input  wire               m_ready,
    output wire [  WIDTH-1:0] m_data,
    output wire               m_mark,
    input  wire               skip,
    output wire [COUNT_W-1:0] count
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam WORD_W = WIDTH + 1;
  localparam MARK_W = ADDR_W + COUNT_W;
  localparam MARK_COUNT_W = $clog2(MARK_DEPTH + 1);
  localparam integer LAST_ADDR_VALUE = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_VALUE[ADDR_W-1:0];
  localparam [ADDR_W-1:0] ONE_ADDR = 1;
  localparam integer DEPTH_VALUE = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_COUNT = 1;
  localparam [COUNT_W-1:0] ZERO_COUNT = 0;

  // Three output slots, as in the plain RAM FIFO
  localparam OUTPUT_DEPTH = 3;
  localparam OUTPUT_COUNT_W = 2;
  localparam OUTPUT_W = OUTPUT_DEPTH * WORD_W;
  localparam [OUTPUT_COUNT_W-1:0] OUTPUT_FULL = OUTPUT_DEPTH;
  localparam [OUTPUT_COUNT_W:0] OUTPUT_ISSUE_LIMIT = OUTPUT_DEPTH - 1;
  localparam [OUTPUT_COUNT_W-1:0] ONE_MARK = 1;
  localparam [OUTPUT_COUNT_W-1:0] ONE_OUTPUT = 1;

  reg  [        ADDR_W-1:0] ram_wr_ptr_reg;
  wire [        ADDR_W-1:0] ram_wr_ptr_next;
  reg  [        ADDR_W-1:0] ram_rd_ptr_reg;
  reg  [        ADDR_W-1:0] ram_rd_ptr_next;
  reg  [       COUNT_W-1:0] wr_seq_reg;
  reg  [       COUNT_W-1:0] rd_seq_reg;
  reg  [       COUNT_W-1:0] rd_seq_next;
  reg  [       COUNT_W-1:0] ram_count_reg;
  reg  [       COUNT_W-1:0] ram_count_next;
  reg                       inflight_reg;
  wire                      inflight_next;
  reg  [       COUNT_W-1:0] count_reg;
  reg  [       COUNT_W-1:0] count_next;
  reg  [       COUNT_W-1:0] count_kept;
  reg                       s_ready_reg;
  wire                      s_ready_next;
  wire                      push;
  wire                      pop;
  wire                      bypass;
  wire                      ram_write;
  wire                      ram_read;
  wire [        WORD_W-1:0] ram_rd_data;
  wire                      output_push;
  wire [        WORD_W-1:0] output_data;
  wire [        WORD_W-1:0] output_head;
  wire [OUTPUT_COUNT_W-1:0] output_count;
  wire [  OUTPUT_COUNT_W:0] output_claimed;

  // Output slots in flops, the head in the lowest
  reg  [      OUTPUT_W-1:0] output_words_reg;
  wire [      OUTPUT_W-1:0] output_words_next;
  wire [      OUTPUT_W-1:0] output_words_shifted;
  reg  [OUTPUT_COUNT_W-1:0] output_count_reg;
  reg  [OUTPUT_COUNT_W-1:0] output_count_next;
  reg                       output_valid_reg;

  // Skip state
  reg                       skip_reg;
  reg  [OUTPUT_COUNT_W-1:0] output_marks_reg;
  reg  [OUTPUT_COUNT_W-1:0] output_marks_next;
  wire                      drop;
  wire                      settled;
  wire                      jump_all;
  wire                      jump_arm;
  reg                       jump_armed_reg;
  reg  [       COUNT_W-1:0] jump_skipped_reg;

  wire                      head_mark;

  // Marked words in the RAM, oldest first
  wire                      mark_push;
  wire                      mark_pop;
  wire                      mark_valid;
  wire [        MARK_W-1:0] mark_head;
  wire [        ADDR_W-1:0] mark_addr;
  wire [       COUNT_W-1:0] mark_seq;
  wire                      at_mark;

  // The queues have room by construction, so their ready is not used, and
  // only the bound checker reads the output's room and the mark count
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      output_s_ready;
  wire                      mark_s_ready;
  wire [  MARK_COUNT_W-1:0] mark_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_ready = !rst && s_ready_reg;
  assign push = s_valid && s_ready;

  // Drop unmarked words at the head while a skip is pending
  assign drop = skip_reg && m_valid && !head_mark;
  assign pop = m_valid && (m_ready || drop);

  // Send a word straight to the output when nothing older is in the RAM
  assign bypass = push && (ram_count_reg == {COUNT_W{1'b0}}) && !inflight_reg && (output_count != OUTPUT_FULL);
  assign ram_write = push && !bypass;

  // Hold reads during a skip until the read pointer is at a marked word
  assign mark_addr = mark_head[COUNT_W+:ADDR_W];
  assign mark_seq = mark_head[COUNT_W-1:0];
  assign at_mark = mark_valid && (rd_seq_reg == mark_seq);
  assign output_claimed = {1'b0, output_count} + {{OUTPUT_COUNT_W{1'b0}}, inflight_reg};
  assign ram_read = (ram_count_reg != {COUNT_W{1'b0}}) && (output_claimed <= OUTPUT_ISSUE_LIMIT) &&
      (!skip_reg || at_mark);

  // Jump once no read is in flight and no marked word waits at the output. With a
  // marked word in the RAM, jump in two steps to the oldest one, so the subtraction
  // of the skipped count has a cycle of its own, while the output still drops what
  // it holds. Without one, wait until the output is empty and jump to the write
  // pointer.
  assign settled = skip_reg && !inflight_reg && (output_marks_reg == {OUTPUT_COUNT_W{1'b0}}) &&
      (ram_count_reg != {COUNT_W{1'b0}}) && !at_mark;
  assign jump_all = settled && !mark_valid && (output_count == {OUTPUT_COUNT_W{1'b0}});
  assign jump_arm = settled && mark_valid && !jump_armed_reg;

  // Count the marked words in the output
  always @(*) begin
    output_marks_next = output_marks_reg;
    if (output_push && output_data[WIDTH] && !(pop && head_mark)) begin
      output_marks_next = output_marks_reg + ONE_MARK;
    end else if (!(output_push && output_data[WIDTH]) && pop && head_mark) begin
      output_marks_next = output_marks_reg - ONE_MARK;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      skip_reg <= 1'b0;
      jump_armed_reg <= 1'b0;
      output_marks_reg <= {OUTPUT_COUNT_W{1'b0}};
    end else begin
      output_marks_reg <= output_marks_next;
      skip_reg <= (skip_reg || skip) && !(pop && head_mark);
      jump_armed_reg <= jump_arm;
    end
  end

  always @(posedge clk) begin
    if (jump_arm) begin
      jump_skipped_reg <= mark_seq - rd_seq_reg;
    end
  end

  // Step the pointers
  assign ram_wr_ptr_next = !ram_write ? ram_wr_ptr_reg : (ram_wr_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : ram_wr_ptr_reg + ONE_ADDR;
  assign inflight_next = ram_read;

  always @(*) begin
    ram_rd_ptr_next = ram_rd_ptr_reg;
    rd_seq_next = rd_seq_reg;
    if (jump_all) begin
      ram_rd_ptr_next = ram_wr_ptr_reg;
      rd_seq_next = wr_seq_reg;
    end else if (jump_armed_reg) begin
      ram_rd_ptr_next = mark_addr;
      rd_seq_next = mark_seq;
    end else if (ram_read) begin
      ram_rd_ptr_next = (ram_rd_ptr_reg == LAST_ADDR) ? {ADDR_W{1'b0}} : ram_rd_ptr_reg + ONE_ADDR;
      rd_seq_next = rd_seq_reg + ONE_COUNT;
    end
  end

  // Count words in the RAM and in total. No read happens in a jump cycle, every
  // word pushed then goes to the RAM, and only a jump to the write pointer needs
  // the output empty.
  always @(*) begin
    if (jump_all) begin
      ram_count_next = ram_write ? ONE_COUNT : ZERO_COUNT;
    end else if (jump_armed_reg) begin
      ram_count_next = ram_count_reg - jump_skipped_reg + {{(COUNT_W - 1) {1'b0}}, ram_write};
    end else begin
      case ({
        ram_write, ram_read
      })
        2'b10:   ram_count_next = ram_count_reg + ONE_COUNT;
        2'b01:   ram_count_next = ram_count_reg - ONE_COUNT;
        default: ram_count_next = ram_count_reg;
      endcase
    end
  end

  always @(*) begin
    if (jump_all) begin
      count_next = push ? ONE_COUNT : ZERO_COUNT;
    end else if (jump_armed_reg) begin
      count_next = count_reg - jump_skipped_reg + {{(COUNT_W - 1) {1'b0}}, push} -
          {{(COUNT_W - 1) {1'b0}}, pop};
    end else begin
      case ({
        push, pop
      })
        2'b10:   count_next = count_reg + ONE_COUNT;
        2'b01:   count_next = count_reg - ONE_COUNT;
        default: count_next = count_reg;
      endcase
    end
  end

  // Count as if nothing were popped
  always @(*) begin
    if (jump_all) begin
      count_kept = push ? ONE_COUNT : ZERO_COUNT;
    end else if (jump_armed_reg) begin
      count_kept = count_reg - jump_skipped_reg + {{(COUNT_W - 1) {1'b0}}, push};
    end else begin
      count_kept = push ? count_reg + ONE_COUNT : count_reg;
    end
  end

  // Keep the late pop out of the adders. A push needs room, so the count
  // before the pop is at most full and a pop always leaves room.
  assign s_ready_next = pop || (count_kept != FULL_COUNT);

  always @(posedge clk) begin
    if (rst) begin
      ram_wr_ptr_reg <= {ADDR_W{1'b0}};
      ram_rd_ptr_reg <= {ADDR_W{1'b0}};
      wr_seq_reg <= {COUNT_W{1'b0}};
      rd_seq_reg <= {COUNT_W{1'b0}};
      ram_count_reg <= {COUNT_W{1'b0}};
      inflight_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      s_ready_reg <= 1'b1;
    end else begin
      ram_wr_ptr_reg <= ram_wr_ptr_next;
      ram_rd_ptr_reg <= ram_rd_ptr_next;
      if (ram_write) begin
        wr_seq_reg <= wr_seq_reg + ONE_COUNT;
      end
      rd_seq_reg <= rd_seq_next;
      ram_count_reg <= ram_count_next;
      inflight_reg <= inflight_next;
      count_reg <= count_next;
      s_ready_reg <= s_ready_next;
    end
  end

  eld_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(ram_wr_ptr_reg),
      .wr_data({s_mark, s_data}),
      .rd_en  (ram_read),
      .rd_addr(ram_rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // Note where each marked word lies in the RAM
  assign mark_push = ram_write && s_mark;
  assign mark_pop  = ram_read && at_mark;

  eld_fifo_flops #(
      .WIDTH  (MARK_W),
      .DEPTH  (MARK_DEPTH),
      .COUNT_W(MARK_COUNT_W)
  ) u_marks (
      .clk    (clk),
      .rst    (rst),
      .s_valid(mark_push),
      .s_ready(mark_s_ready),
      .s_data ({ram_wr_ptr_reg, wr_seq_reg}),
      .m_valid(mark_valid),
      .m_ready(mark_pop),
      .m_data (mark_head),
      .count  (mark_count)
  );

  // Fill the output queue from the RAM or the bypass
  assign output_push = inflight_reg || bypass;
  assign output_data = inflight_reg ? ram_rd_data : {s_mark, s_data};

  // Keep the head in a flop of its own, so the reader's decode of the head
  // starts from a register rather than from a select by read pointer. Every
  // slot takes the word above it on a pop, and a pushed word goes behind the
  // rest. The pop comes late from the reader, so it selects last.
  assign output_words_shifted = {{WORD_W{1'b0}}, output_words_reg[OUTPUT_W-1:WORD_W]};

  genvar slot;
  generate
    for (slot = 0; slot < OUTPUT_DEPTH; slot = slot + 1) begin : g_output_slot
      localparam [OUTPUT_COUNT_W-1:0] SLOT_INDEX = slot;
      localparam [OUTPUT_COUNT_W-1:0] ABOVE_INDEX = slot + 1;
      wire [WORD_W-1:0] kept;
      wire [WORD_W-1:0] shifted;

      assign kept = (output_push && (output_count_reg == SLOT_INDEX)) ? output_data :
          output_words_reg[slot*WORD_W+:WORD_W];
      assign shifted = (output_push && (output_count_reg == ABOVE_INDEX)) ? output_data :
          output_words_shifted[slot*WORD_W+:WORD_W];
      assign output_words_next[slot*WORD_W+:WORD_W] = pop ? shifted : kept;
    end
  endgenerate

  always @(posedge clk) begin
    output_words_reg <= output_words_next;
  end

  // Count the output words
  always @(*) begin
    case ({
      output_push, pop
    })
      2'b10:   output_count_next = output_count_reg + ONE_OUTPUT;
      2'b01:   output_count_next = output_count_reg - ONE_OUTPUT;
      default: output_count_next = output_count_reg;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      output_count_reg <= {OUTPUT_COUNT_W{1'b0}};
      output_valid_reg <= 1'b0;
    end else begin
      output_count_reg <= output_count_next;
      output_valid_reg <= (output_count_next != {OUTPUT_COUNT_W{1'b0}});
    end
  end

  assign output_count = output_count_reg;
  assign output_s_ready = (output_count_reg != OUTPUT_FULL);
  assign output_head = output_words_reg[WORD_W-1:0];
  assign head_mark = output_head[WIDTH];
  assign m_valid = output_valid_reg;

  assign m_data = output_head[WIDTH-1:0];
  assign m_mark = output_head[WIDTH];
  assign count = count_reg;

endmodule
