// DBA pass 1 table fetch

`include "eld_defs.vh"

module eld_dba_fetch #(
    parameter ONUS_PER_PORT   = 256,
    parameter ALLOCS_PER_PORT = 1024,
    parameter INDEX_W         = $clog2(ALLOCS_PER_PORT)
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         start,
    input  wire [          INDEX_W-1:0] rotation,
    input  wire                         hint_enable,
    input  wire                         hint_open,
    // SLA table
    output wire                         sla_rd_valid,
    input  wire                         sla_rd_ready,
    output wire [     `ELD_ALLOC_W-1:0] sla_rd_index,
    input  wire                         sla_rsp_valid,
    input  wire [  `ELD_SLA_DATA_W-1:0] sla_rsp_data,
    input  wire                         sla_rsp_ue,
    // Report table
    output wire                         rpt_rd_valid,
    input  wire                         rpt_rd_ready,
    output wire [     `ELD_ALLOC_W-1:0] rpt_rd_index,
    input  wire                         rpt_rsp_valid,
    input  wire [ `ELD_SLOT_DATA_W-1:0] rpt_rsp_data,
    input  wire                         rpt_rsp_ue,
    // State table
    output wire                         state_rd_valid,
    input  wire                         state_rd_ready,
    output wire [     `ELD_ALLOC_W-1:0] state_rd_index,
    input  wire                         state_rsp_valid,
    input  wire [`ELD_STATE_DATA_W-1:0] state_rsp_data,
    input  wire                         state_rsp_ue,
    // ONU table
    output wire                         onu_rd_valid,
    input  wire                         onu_rd_ready,
    output wire [       `ELD_ONU_W-1:0] onu_rd_index,
    input  wire                         onu_rsp_valid,
    input  wire [  `ELD_ONU_DATA_W-1:0] onu_rsp_data,
    input  wire                         onu_rsp_ue,
    // Hint table
    output wire                         hint_rd_valid,
    input  wire                         hint_rd_ready,
    output wire [     `ELD_ALLOC_W-1:0] hint_rd_index,
    input  wire                         hint_rsp_valid,
    input  wire [   `ELD_HSLOT_VALID:0] hint_rsp_data,
    input  wire                         hint_rsp_ue,
    // Allocation records in rotation order
    output wire                         rec_valid,
    output wire [          INDEX_W-1:0] rec_index,
    output wire [      `ELD_SLA_COOP:0] rec_sla,
    output wire                         rec_sla_ue,
    output wire [ `ELD_SLOT_DATA_W-1:0] rec_slot,
    output wire                         rec_slot_ue,
    output wire [`ELD_STATE_DATA_W-1:0] rec_state,
    output wire                         rec_state_ue,
    output wire [   `ELD_HSLOT_VALID:0] rec_hint,
    output wire                         rec_hint_ue,
    output wire [  `ELD_ONU_DATA_W-1:0] rec_onu,
    output wire                         rec_onu_ue,
    output wire                         rec_run_start,
    output wire                         rec_in_run
);

  localparam ONU_INDEX_W = $clog2(ONUS_PER_PORT);
  localparam COUNT_W = INDEX_W + 1;
  localparam SLA_USED_W = `ELD_SLA_COOP + 1;
  localparam HINT_W = `ELD_HSLOT_VALID + 1;
  localparam integer ALLOCS_VALUE = ALLOCS_PER_PORT;
  localparam [COUNT_W-1:0] ALLOC_COUNT = ALLOCS_VALUE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE_COUNT = 1;
  localparam CHANNEL_DEPTH = 8;
  localparam RECORD_DEPTH = 8;
  localparam ONU_QUEUE_DEPTH = 4;
  localparam RECORD_W = INDEX_W + SLA_USED_W + `ELD_SLOT_DATA_W + `ELD_STATE_DATA_W + HINT_W + 6;

  // Issue counters, one per table
  reg  [                 COUNT_W-1:0] sla_count_reg;
  reg  [                 COUNT_W-1:0] rpt_count_reg;
  reg  [                 COUNT_W-1:0] state_count_reg;
  reg  [                 COUNT_W-1:0] hint_count_reg;
  reg  [                 COUNT_W-1:0] join_count_reg;
  wire                                sla_issue_valid;
  wire                                sla_issue_ready;
  wire                                rpt_issue_valid;
  wire                                rpt_issue_ready;
  wire                                state_issue_valid;
  wire                                state_issue_ready;
  wire                                hint_issue_valid;
  wire                                hint_issue_ready;
  wire [                 INDEX_W-1:0] sla_issue_index;
  wire [                 INDEX_W-1:0] rpt_issue_index;
  wire [                 INDEX_W-1:0] state_issue_index;
  wire [                 INDEX_W-1:0] hint_issue_index;
  wire [                 INDEX_W-1:0] sla_channel_index;
  wire [                 INDEX_W-1:0] rpt_channel_index;
  wire [                 INDEX_W-1:0] state_channel_index;
  wire [                 INDEX_W-1:0] hint_channel_index;

  // Response heads
  wire                                sla_out_valid;
  wire [         `ELD_SLA_DATA_W-1:0] sla_out_data;
  wire                                sla_out_ue;
  wire                                rpt_out_valid;
  wire [        `ELD_SLOT_DATA_W-1:0] rpt_out_data;
  wire                                rpt_out_ue;
  wire                                state_out_valid;
  wire [       `ELD_STATE_DATA_W-1:0] state_out_data;
  wire                                state_out_ue;
  wire                                hint_out_valid;
  wire [                  HINT_W-1:0] hint_out_data;
  wire                                hint_out_ue;
  wire                                hint_present;
  wire [                  HINT_W-1:0] join_hint;
  wire                                join_hint_ue;

  // Join and run detection
  reg                                 first_reg;
  reg                                 no_run_reg;
  reg  [             ONU_INDEX_W-1:0] prev_onu_reg;
  wire [             ONU_INDEX_W-1:0] join_onu;
  wire                                join_run_start;
  wire                                join_need_onu;
  wire                                join_ready;
  wire                                join_fire;
  wire [                 INDEX_W-1:0] join_index;
  wire [                RECORD_W-1:0] join_record;

  // Record queue
  wire                                record_in_ready;
  wire                                record_out_valid;
  wire [                RECORD_W-1:0] record_out;
  wire                                record_pop;
  wire [                 INDEX_W-1:0] head_index;
  wire [              SLA_USED_W-1:0] head_sla;
  wire                                head_sla_ue;
  wire [        `ELD_SLOT_DATA_W-1:0] head_slot;
  wire                                head_slot_ue;
  wire [       `ELD_STATE_DATA_W-1:0] head_state;
  wire                                head_state_ue;
  wire [                  HINT_W-1:0] head_hint;
  wire                                head_hint_ue;
  wire                                head_run_start;
  wire                                head_in_run;

  // ONU requests and responses
  wire                                onu_queue_ready;
  wire                                onu_queue_valid;
  wire [             ONU_INDEX_W-1:0] onu_queue_index;
  wire                                onu_issue_ready;
  wire [             ONU_INDEX_W-1:0] onu_channel_index;
  wire                                onu_out_valid;
  wire [         `ELD_ONU_DATA_W-1:0] onu_out_data;
  wire                                onu_out_ue;

  // Output record
  reg                                 rec_valid_reg;
  reg  [                 INDEX_W-1:0] rec_index_reg;
  reg  [              SLA_USED_W-1:0] rec_sla_reg;
  reg                                 rec_sla_ue_reg;
  reg  [        `ELD_SLOT_DATA_W-1:0] rec_slot_reg;
  reg                                 rec_slot_ue_reg;
  reg  [       `ELD_STATE_DATA_W-1:0] rec_state_reg;
  reg                                 rec_state_ue_reg;
  reg  [                  HINT_W-1:0] rec_hint_reg;
  reg                                 rec_hint_ue_reg;
  reg  [         `ELD_ONU_DATA_W-1:0] rec_onu_reg;
  reg                                 rec_onu_ue_reg;
  reg                                 rec_run_start_reg;
  reg                                 rec_in_run_reg;

  // Unused queue counts and padding bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                         3:0] record_count;
  wire [                         2:0] onu_count;
  wire [`ELD_SLA_DATA_W-1:SLA_USED_W] sla_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sla_pad = sla_out_data[`ELD_SLA_DATA_W-1:SLA_USED_W];

  // Step each issue counter through the port
  always @(posedge clk) begin
    if (rst) begin
      sla_count_reg   <= ALLOC_COUNT;
      rpt_count_reg   <= ALLOC_COUNT;
      state_count_reg <= ALLOC_COUNT;
      hint_count_reg  <= ALLOC_COUNT;
    end else if (start) begin
      sla_count_reg   <= {COUNT_W{1'b0}};
      rpt_count_reg   <= {COUNT_W{1'b0}};
      state_count_reg <= {COUNT_W{1'b0}};
      hint_count_reg  <= hint_enable ? {COUNT_W{1'b0}} : ALLOC_COUNT;
    end else begin
      if (sla_issue_valid && sla_issue_ready) begin
        sla_count_reg <= sla_count_reg + ONE_COUNT;
      end
      if (rpt_issue_valid && rpt_issue_ready) begin
        rpt_count_reg <= rpt_count_reg + ONE_COUNT;
      end
      if (state_issue_valid && state_issue_ready) begin
        state_count_reg <= state_count_reg + ONE_COUNT;
      end
      if (hint_issue_valid && hint_issue_ready) begin
        hint_count_reg <= hint_count_reg + ONE_COUNT;
      end
    end
  end

  assign sla_issue_valid   = (sla_count_reg != ALLOC_COUNT);
  assign rpt_issue_valid   = (rpt_count_reg != ALLOC_COUNT);
  assign state_issue_valid = (state_count_reg != ALLOC_COUNT);
  assign hint_issue_valid  = (hint_count_reg != ALLOC_COUNT) && hint_open;
  assign sla_issue_index   = rotation + sla_count_reg[INDEX_W-1:0];
  assign rpt_issue_index   = rotation + rpt_count_reg[INDEX_W-1:0];
  assign state_issue_index = rotation + state_count_reg[INDEX_W-1:0];
  assign hint_issue_index  = rotation + hint_count_reg[INDEX_W-1:0];

  eld_dba_read_channel #(
      .INDEX_W(INDEX_W),
      .DATA_W (`ELD_SLA_DATA_W),
      .DEPTH  (CHANNEL_DEPTH)
  ) u_sla_channel (
      .clk        (clk),
      .rst        (rst),
      .issue_valid(sla_issue_valid),
      .issue_ready(sla_issue_ready),
      .issue_index(sla_issue_index),
      .rd_valid   (sla_rd_valid),
      .rd_ready   (sla_rd_ready),
      .rd_index   (sla_channel_index),
      .rsp_valid  (sla_rsp_valid),
      .rsp_data   (sla_rsp_data),
      .rsp_ue     (sla_rsp_ue),
      .out_valid  (sla_out_valid),
      .out_ready  (join_fire),
      .out_data   (sla_out_data),
      .out_ue     (sla_out_ue)
  );

  eld_dba_read_channel #(
      .INDEX_W(INDEX_W),
      .DATA_W (`ELD_SLOT_DATA_W),
      .DEPTH  (CHANNEL_DEPTH)
  ) u_rpt_channel (
      .clk        (clk),
      .rst        (rst),
      .issue_valid(rpt_issue_valid),
      .issue_ready(rpt_issue_ready),
      .issue_index(rpt_issue_index),
      .rd_valid   (rpt_rd_valid),
      .rd_ready   (rpt_rd_ready),
      .rd_index   (rpt_channel_index),
      .rsp_valid  (rpt_rsp_valid),
      .rsp_data   (rpt_rsp_data),
      .rsp_ue     (rpt_rsp_ue),
      .out_valid  (rpt_out_valid),
      .out_ready  (join_fire),
      .out_data   (rpt_out_data),
      .out_ue     (rpt_out_ue)
  );

  eld_dba_read_channel #(
      .INDEX_W(INDEX_W),
      .DATA_W (`ELD_STATE_DATA_W),
      .DEPTH  (CHANNEL_DEPTH)
  ) u_state_channel (
      .clk        (clk),
      .rst        (rst),
      .issue_valid(state_issue_valid),
      .issue_ready(state_issue_ready),
      .issue_index(state_issue_index),
      .rd_valid   (state_rd_valid),
      .rd_ready   (state_rd_ready),
      .rd_index   (state_channel_index),
      .rsp_valid  (state_rsp_valid),
      .rsp_data   (state_rsp_data),
      .rsp_ue     (state_rsp_ue),
      .out_valid  (state_out_valid),
      .out_ready  (join_fire),
      .out_data   (state_out_data),
      .out_ue     (state_out_ue)
  );

  // Hint reads wait for the pass's interlock
  eld_dba_read_channel #(
      .INDEX_W(INDEX_W),
      .DATA_W (HINT_W),
      .DEPTH  (CHANNEL_DEPTH)
  ) u_hint_channel (
      .clk        (clk),
      .rst        (rst),
      .issue_valid(hint_issue_valid),
      .issue_ready(hint_issue_ready),
      .issue_index(hint_issue_index),
      .rd_valid   (hint_rd_valid),
      .rd_ready   (hint_rd_ready),
      .rd_index   (hint_channel_index),
      .rsp_valid  (hint_rsp_valid),
      .rsp_data   (hint_rsp_data),
      .rsp_ue     (hint_rsp_ue),
      .out_valid  (hint_out_valid),
      .out_ready  (join_fire),
      .out_data   (hint_out_data),
      .out_ue     (hint_out_ue)
  );

  assign sla_rd_index = {{(`ELD_ALLOC_W - INDEX_W) {1'b0}}, sla_channel_index};
  assign rpt_rd_index = {{(`ELD_ALLOC_W - INDEX_W) {1'b0}}, rpt_channel_index};
  assign state_rd_index = {{(`ELD_ALLOC_W - INDEX_W) {1'b0}}, state_channel_index};
  assign hint_rd_index = {{(`ELD_ALLOC_W - INDEX_W) {1'b0}}, hint_channel_index};

  // Detect run starts on the ONU index
  assign join_onu = sla_out_data[`ELD_SLA_ONU_LSB+:ONU_INDEX_W];
  assign join_run_start = first_reg || no_run_reg || (join_onu != prev_onu_reg);
  assign join_need_onu = !sla_out_ue && join_run_start;

  // Join the four responses of one allocation. A pass without hints reads no
  // hint slot and joins an empty one.
  assign hint_present = hint_out_valid || !hint_enable;
  assign join_hint = hint_enable ? hint_out_data : {HINT_W{1'b0}};
  assign join_hint_ue = hint_enable && hint_out_ue;
  assign join_ready = record_in_ready && (!join_need_onu || onu_queue_ready);
  assign join_fire = sla_out_valid && rpt_out_valid && state_out_valid && hint_present && join_ready;
  assign join_index = rotation + join_count_reg[INDEX_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      join_count_reg <= {COUNT_W{1'b0}};
      first_reg <= 1'b1;
      no_run_reg <= 1'b0;
    end else if (start) begin
      join_count_reg <= {COUNT_W{1'b0}};
      first_reg <= 1'b1;
      no_run_reg <= 1'b0;
    end else if (join_fire) begin
      join_count_reg <= join_count_reg + ONE_COUNT;
      first_reg <= 1'b0;
      no_run_reg <= sla_out_ue;
    end
  end

  always @(posedge clk) begin
    if (join_fire && !sla_out_ue) begin
      prev_onu_reg <= join_onu;
    end
  end

  assign join_record = {
    join_index,
    sla_out_data[SLA_USED_W-1:0],
    sla_out_ue,
    rpt_out_data,
    rpt_out_ue,
    state_out_data,
    state_out_ue,
    join_hint,
    join_hint_ue,
    join_need_onu,
    !sla_out_ue
  };

  eld_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(RECORD_DEPTH)
  ) u_record_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(join_fire),
      .s_ready(record_in_ready),
      .s_data (join_record),
      .m_valid(record_out_valid),
      .m_ready(record_pop),
      .m_data (record_out),
      .count  (record_count)
  );

  // Queue ONU reads of run starts
  eld_fifo #(
      .WIDTH(ONU_INDEX_W),
      .DEPTH(ONU_QUEUE_DEPTH)
  ) u_onu_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(join_fire && join_need_onu),
      .s_ready(onu_queue_ready),
      .s_data (join_onu),
      .m_valid(onu_queue_valid),
      .m_ready(onu_issue_ready),
      .m_data (onu_queue_index),
      .count  (onu_count)
  );

  eld_dba_read_channel #(
      .INDEX_W(ONU_INDEX_W),
      .DATA_W (`ELD_ONU_DATA_W),
      .DEPTH  (CHANNEL_DEPTH)
  ) u_onu_channel (
      .clk        (clk),
      .rst        (rst),
      .issue_valid(onu_queue_valid),
      .issue_ready(onu_issue_ready),
      .issue_index(onu_queue_index),
      .rd_valid   (onu_rd_valid),
      .rd_ready   (onu_rd_ready),
      .rd_index   (onu_channel_index),
      .rsp_valid  (onu_rsp_valid),
      .rsp_data   (onu_rsp_data),
      .rsp_ue     (onu_rsp_ue),
      .out_valid  (onu_out_valid),
      .out_ready  (record_pop && head_run_start),
      .out_data   (onu_out_data),
      .out_ue     (onu_out_ue)
  );

  generate
    if (`ELD_ONU_W > ONU_INDEX_W) begin : g_onu_pad
      assign onu_rd_index = {{(`ELD_ONU_W - ONU_INDEX_W) {1'b0}}, onu_channel_index};
    end else begin : g_onu_full
      assign onu_rd_index = onu_channel_index;
    end
  endgenerate

  // Split the queue head
  assign {
    head_index,
    head_sla,
    head_sla_ue,
    head_slot,
    head_slot_ue,
    head_state,
    head_state_ue,
    head_hint,
    head_hint_ue,
    head_run_start,
    head_in_run
  } = record_out;

  // Release a record once its run's ONU entry is here
  assign record_pop = record_out_valid && (!head_run_start || onu_out_valid);

  always @(posedge clk) begin
    if (rst) begin
      rec_valid_reg <= 1'b0;
    end else begin
      rec_valid_reg <= record_pop;
    end
  end

  always @(posedge clk) begin
    if (record_pop) begin
      rec_index_reg <= head_index;
      rec_sla_reg <= head_sla;
      rec_sla_ue_reg <= head_sla_ue;
      rec_slot_reg <= head_slot;
      rec_slot_ue_reg <= head_slot_ue;
      rec_state_reg <= head_state;
      rec_state_ue_reg <= head_state_ue;
      rec_hint_reg <= head_hint;
      rec_hint_ue_reg <= head_hint_ue;
      rec_run_start_reg <= head_run_start;
      rec_in_run_reg <= head_in_run;
    end
    if (record_pop && head_run_start) begin
      rec_onu_reg <= onu_out_data;
      rec_onu_ue_reg <= onu_out_ue;
    end
  end

  assign rec_valid = rec_valid_reg;
  assign rec_index = rec_index_reg;
  assign rec_sla = rec_sla_reg;
  assign rec_sla_ue = rec_sla_ue_reg;
  assign rec_slot = rec_slot_reg;
  assign rec_slot_ue = rec_slot_ue_reg;
  assign rec_state = rec_state_reg;
  assign rec_state_ue = rec_state_ue_reg;
  assign rec_hint = rec_hint_reg;
  assign rec_hint_ue = rec_hint_ue_reg;
  assign rec_onu = rec_onu_reg;
  assign rec_onu_ue = rec_onu_ue_reg;
  assign rec_run_start = rec_run_start_reg;
  assign rec_in_run = rec_in_run_reg;

endmodule
