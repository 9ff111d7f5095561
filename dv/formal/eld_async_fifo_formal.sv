// Asynchronous FIFO proof

module eld_async_fifo_formal #(
    parameter int WIDTH  = 4,
    parameter int DEPTH  = 4,
    parameter int STAGES = 2
) (
    input logic             wr_clk,
    input logic             rd_clk,
    input logic             wr_valid,
    input logic [WIDTH-1:0] wr_data,
    input logic             rd_ready
);

  logic             rst;
  logic             wr_ready;
  logic             wr_overflow;
  logic             rd_valid;
  logic [WIDTH-1:0] rd_data;

  eld_async_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .STAGES(STAGES)
  ) u_fifo (
      .wr_clk     (wr_clk),
      .wr_rst     (rst),
      .wr_flush   (1'b0),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_overflow(wr_overflow),
      .rd_clk     (rd_clk),
      .rd_rst     (rst),
      .rd_flush   (1'b0),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data)
  );

  // Reset both sides together until each side's synchronizers have taken STAGES + 1
  // samples of the other side's cleared pointer. This is what the FIFO's rule of
  // 3 * (STAGES + 1) cycles of the slower clock provides. The clocks are free inputs,
  // so every ratio and phase between them is covered.
  localparam int RESET_EDGES = STAGES + 1;

  logic       wr_seen_reg = 1'b0;
  logic       rd_seen_reg = 1'b0;
  logic [2:0] wr_edges_reg = '0;
  logic [2:0] rd_edges_reg = '0;

  always_ff @(posedge wr_clk) begin
    wr_seen_reg <= 1'b1;
    if (rd_seen_reg && (wr_edges_reg != 3'(RESET_EDGES))) wr_edges_reg <= wr_edges_reg + 3'd1;
  end

  always_ff @(posedge rd_clk) begin
    rd_seen_reg <= 1'b1;
    if (wr_seen_reg && (rd_edges_reg != 3'(RESET_EDGES))) rd_edges_reg <= rd_edges_reg + 3'd1;
  end

  assign rst = (wr_edges_reg != 3'(RESET_EDGES)) || (rd_edges_reg != 3'(RESET_EDGES));

  // Lemmas that make the proof inductive. They hold once both sides leave reset, and
  // tie the FIFO's pointers, synchronizer stages and storage to the checker's counts.
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    for (int i = PTR_W - 1; i >= 0; i--) begin
      gray_to_bin[i] = (i == PTR_W - 1) ? gray[i] : gray_to_bin[i+1] ^ gray[i];
    end
  endfunction

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] rd_ptr_seen[STAGES];
  logic [PTR_W-1:0] wr_ptr_seen[STAGES];
  logic [PTR_W-1:0] held;

  assign wr_ptr = u_fifo.wr_ptr_bin_reg;
  assign rd_ptr = u_fifo.rd_ptr_bin_reg;
  assign held   = wr_ptr - rd_ptr;

  // Decode each synchronizer stage, the first stage at index 0
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic [PTR_W-1:0] rd_gray;
    logic [PTR_W-1:0] wr_gray;

    for (genvar b = 0; b < PTR_W; b++) begin : g_bit
      assign rd_gray[b] = u_fifo.u_sync_rd_ptr.g_bit[b].u_sync.sync_reg[stage];
      assign wr_gray[b] = u_fifo.u_sync_wr_ptr.g_bit[b].u_sync.sync_reg[stage];
    end

    assign rd_ptr_seen[stage] = gray_to_bin(rd_gray);
    assign wr_ptr_seen[stage] = gray_to_bin(wr_gray);
  end

  // Each side clears at its first reset edge, and its synchronizer stages fill with
  // the other side's cleared pointer one edge at a time
  always_comb begin
    assert (wr_edges_reg <= 3'(RESET_EDGES));
    assert (rd_edges_reg <= 3'(RESET_EDGES));
    if (wr_edges_reg != '0) assert (rd_seen_reg);
    if (rd_edges_reg != '0) assert (wr_seen_reg);
    if (rst && wr_seen_reg) begin
      assert (wr_ptr == '0);
      assert (u_fifo.wr_ptr_gray_reg == '0);
      assert (!u_fifo.wr_full_reg);
      assert (u_fifo.u_order_checker.accepted_reg == '0);
      assert (u_fifo.u_order_checker.untracked_reg == 1'b0);
      assert (u_fifo.u_order_checker.wr_wait_reg == '0);
    end
    if (rst && rd_seen_reg) begin
      assert (rd_ptr == '0);
      assert (u_fifo.rd_ptr_gray_reg == '0);
      assert (u_fifo.rd_empty_reg);
      assert (u_fifo.u_order_checker.popped_reg == '0);
      assert (u_fifo.u_order_checker.rd_wait_reg == '0);
    end
    for (int stage = 0; stage < STAGES; stage++) begin
      if (rst && (wr_edges_reg > stage)) assert (rd_ptr_seen[stage] == '0);
      if (rst && (rd_edges_reg > stage)) assert (wr_ptr_seen[stage] == '0);
    end
  end

  always_comb begin
    if (!rst) begin
      assert (u_fifo.wr_ptr_gray_reg == (wr_ptr ^ (wr_ptr >> 1)));
      assert (u_fifo.rd_ptr_gray_reg == (rd_ptr ^ (rd_ptr >> 1)));
      assert (u_fifo.u_order_checker.accepted_reg[PTR_W-1:0] == wr_ptr);
      assert (u_fifo.u_order_checker.popped_reg[PTR_W-1:0] == rd_ptr);
      assert (u_fifo.u_order_checker.occupancy == COUNT_W'(held));
      assert (u_fifo.u_order_checker.untracked_reg == 1'b0);
      assert (held <= PTR_W'(DEPTH));

      // Each stage holds a pointer no newer than the stage before it, measured back
      // from the write pointer
      assert (held <= (wr_ptr - rd_ptr_seen[0]));
      assert ((wr_ptr - rd_ptr_seen[STAGES-1]) <= PTR_W'(DEPTH));
      assert ((wr_ptr - wr_ptr_seen[STAGES-1]) <= held);
      for (int stage = 0; stage < STAGES - 1; stage++) begin
        assert ((wr_ptr - rd_ptr_seen[stage]) <= (wr_ptr - rd_ptr_seen[stage+1]));
        assert ((wr_ptr - wr_ptr_seen[stage]) <= (wr_ptr - wr_ptr_seen[stage+1]));
      end

      // Flags agree with the last stage
      if (!u_fifo.wr_full_reg) assert ((wr_ptr - rd_ptr_seen[STAGES-1]) < PTR_W'(DEPTH));
      if (!u_fifo.rd_empty_reg) assert (wr_ptr_seen[STAGES-1] != rd_ptr);

      // A waiting side has already sampled the other side's move
      for (int stage = 0; stage < STAGES; stage++) begin
        if (u_fifo.u_order_checker.rd_wait_reg > stage) assert (wr_ptr_seen[stage] != rd_ptr);
        if (u_fifo.u_order_checker.wr_wait_reg > stage) begin
          assert ((wr_ptr - rd_ptr_seen[stage]) < PTR_W'(DEPTH));
        end
      end
      if (u_fifo.u_order_checker.rd_wait_reg > STAGES) assert (!u_fifo.rd_empty_reg);
      if (u_fifo.u_order_checker.wr_wait_reg > STAGES) assert (!u_fifo.wr_full_reg);
    end
  end

  // Held words match the checker's copy
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [PTR_W-1:0] position;

    assign position = rd_ptr + PTR_W'(slot);

    always_comb begin
      if (!rst && (PTR_W'(slot) < held)) begin
        assert (u_fifo.mem[position[ADDR_W-1:0]] == u_fifo.u_order_checker.shadow_reg[position]);
      end
    end
  end

endmodule
