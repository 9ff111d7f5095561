// Checkers for the error record unit

`include "eld_defs.vh"

module eld_err_record_checker #(
    parameter int RECORD = 0
) (
    input logic        clk,
    input logic        rst,
    input logic [ 9:0] ctlr_reg,
    input logic        av_reg,
    input logic        v_reg,
    input logic        ue_reg,
    input logic        of_reg,
    input logic        mv_reg,
    input logic        ce_reg,
    input logic        de_reg,
    input logic [ 1:0] uet_reg,
    input logic        ci_reg,
    input logic [ 7:0] ierr_reg,
    input logic [ 7:0] serr_reg,
    input logic        ofo_reg,
    input logic [47:0] class_reg,
    input logic        armed_reg,
    input logic [ 2:0] kind_reg,
    input logic [31:0] countdown_reg,
    input logic        write_en,
    input logic [ 2:0] reg_index,
    input logic        valid,
    input logic        fhi_cond,
    input logic        eri_cond,
    input logic        cri_cond,
    input logic        inject_valid,
    input logic        inject_arm,
    input logic        inject_double,
    input logic        store_wait,
    input logic        store_taken
);

  localparam bit PORT_RECORD = RECORD < `ELD_REC_SLA;
  localparam logic [7:0] SOURCE = (RECORD == `ELD_REC_SLA) ? `ELD_SERR_SLA :
                                  (RECORD == `ELD_REC_REPORT) ? `ELD_SERR_REPORT :
                                  (RECORD == `ELD_REC_STATE) ? `ELD_SERR_STATE :
                                  (RECORD == `ELD_REC_ONU) ? `ELD_SERR_ONU :
                                  (RECORD == `ELD_REC_HINT) ? `ELD_SERR_HINT : `ELD_SERR_PORT;

  logic fire;
  logic pfgctl_write;
  assign fire = armed_reg && countdown_reg == 32'd0;
  assign pfgctl_write = write_en && reg_index == 3'd6;

  logic misc1_write;
  assign misc1_write = write_en && reg_index == 3'd5;

  // Group status bit is the record's V
  a_errgsr_is_v :
  assert property (@(posedge clk) disable iff (rst) valid == v_reg);

  // An empty record holds no syndrome
  a_empty_syndrome :
  assert property (@(posedge clk) disable iff (rst) !v_reg |-> ierr_reg == 8'd0 &&
                   serr_reg == 8'd0 && uet_reg == 2'b00);

  // A valid record has a severity, its source and MISC valid
  a_valid_syndrome :
  assert property (@(posedge clk) disable iff (rst) v_reg |-> (ce_reg || de_reg || ue_reg ||
                   ci_reg) && serr_reg == SOURCE && mv_reg);

  // Syndrome bits only appear with V
  a_bits_need_v :
  assert property (@(posedge clk) disable iff (rst) (ue_reg || de_reg || ce_reg || of_reg) |->
                   v_reg);

  // UET takes only its two defined values
  a_uet_values :
  assert property (@(posedge clk) disable iff (rst) uet_reg == 2'b00 || uet_reg == 2'b01);

  // Interrupt conditions as specified
  a_fhi_cond :
  assert property (@(posedge clk) disable iff (rst) fhi_cond == ((v_reg && (ue_reg || de_reg) &&
                   ctlr_reg[`ELD_CTLR_FI]) || (ofo_reg && ctlr_reg[`ELD_CTLR_CFI])));
  a_eri_cond :
  assert property (@(posedge clk) disable iff (rst) eri_cond == (v_reg && ue_reg &&
                   uet_reg == 2'b00 && ctlr_reg[`ELD_CTLR_UI]));
  a_cri_cond :
  assert property (@(posedge clk) disable iff (rst) cri_cond == (ci_reg &&
                   ctlr_reg[`ELD_CTLR_CRI]));

  // Only defined CTLR bits exist
  a_ctlr_bits :
  assert property (@(posedge clk) disable iff (rst) (ctlr_reg & ~10'h30D) == 10'd0);

  // Injection follows the end of the countdown by one cycle
  if (PORT_RECORD) begin : g_port
    a_inject_port :
    assert property (@(posedge clk) disable iff (rst) inject_valid |-> !$past(
        rst
    ) && $past(
        fire && kind_reg >= 3'd1 && kind_reg <= 3'd4
    ));
    a_no_arm :
    assert property (@(posedge clk) disable iff (rst) !inject_arm);
  end else begin : g_table
    a_inject_table :
    assert property (@(posedge clk) disable iff (rst) inject_arm |-> !$past(
        rst
    ) && $past(
        fire && (kind_reg == 3'd1 || kind_reg == 3'd2)
    ));
    a_no_event :
    assert property (@(posedge clk) disable iff (rst) !inject_valid);
  end
  // Class counters only count up, and saturate, between MISC1 writes
  if (PORT_RECORD) begin : g_classes
    for (genvar k = 0; k < 6; k++) begin : g_class
      a_class_counts_up :
      assert property (@(posedge clk) disable iff (rst) !misc1_write |=>
                       class_reg[8*k+:8] >= $past(
          class_reg[8*k+:8]
      ));
    end
  end else begin : g_no_classes
    a_no_class_count :
    assert property (@(posedge clk) disable iff (rst) class_reg == 48'd0);
  end
  a_inject_double :
  assert property (@(posedge clk) disable iff (rst) inject_double |-> inject_arm && $past(
      kind_reg
  ) == 3'd2);

  // Only a table record waits for a stored write, and a take ends the wait
  if (PORT_RECORD) begin : g_port_store
    a_no_store_wait :
    assert property (@(posedge clk) disable iff (rst) !store_wait);
  end else begin : g_table_store
    a_store_wait_starts :
    assert property (@(posedge clk) disable iff (rst) !$past(
        store_wait
    ) && store_wait |-> $past(
        fire && (kind_reg == 3'd3 || kind_reg == 3'd4)
    ));
    a_store_take_ends_wait :
    assert property (@(posedge clk) disable iff (rst)
        store_taken && !(fire && (kind_reg == 3'd3 || kind_reg == 3'd4)) |=> !store_wait);
  end
  a_fire_disarms :
  assert property (@(posedge clk) disable iff (rst) fire && !pfgctl_write |=> !armed_reg);
  a_countdown_step :
  assert property (@(posedge clk) disable iff (rst) armed_reg && !fire && !pfgctl_write |=>
                   countdown_reg == $past(
      countdown_reg
  ) - 32'd1);

endmodule

module eld_err_checker #(
    parameter int NUM_EVENT_CHANNELS = 4
) (
    input logic                          clk,
    input logic                          rst,
    input logic [NUM_EVENT_CHANNELS-1:0] ev_ready,
    input logic                          rec_req_valid,
    input logic                          rec_rsp_valid,
    input logic [  `ELD_NUM_RECORDS-1:0] errgsr,
    input logic [  `ELD_NUM_RECORDS-1:0] record_valid,
    input logic [  `ELD_NUM_RECORDS-1:0] record_fhi,
    input logic [  `ELD_NUM_RECORDS-1:0] record_eri,
    input logic [  `ELD_NUM_RECORDS-1:0] record_cri,
    input logic                          irq_fhi,
    input logic                          irq_eri,
    input logic                          irq_cri,
    input logic [  `ELD_NUM_RECORDS-`ELD_REC_SLA-1:0] inject_arm,
    input logic [  `ELD_NUM_RECORDS-`ELD_REC_SLA-1:0] inject_double,
    input logic [  `ELD_NUM_RECORDS-`ELD_REC_SLA-1:0] store_wait,
    input logic [                `ELD_NUM_RECORDS-1:0] record_inject_arm,
    input logic [                `ELD_NUM_RECORDS-1:0] record_store_wait
);

  // Table vectors run from the SLA record to the hint record, the last one
  a_table_arm :
  assert property (@(posedge clk) disable iff (rst)
      {inject_arm, {`ELD_REC_SLA{1'b0}}} == record_inject_arm);
  a_table_wait :
  assert property (@(posedge clk) disable iff (rst)
      {store_wait, {`ELD_REC_SLA{1'b0}}} == record_store_wait);

  // Events are always taken outside reset and never in it
  a_ready :
  assert property (@(posedge clk) ev_ready == {NUM_EVENT_CHANNELS{!rst}});

  // Group status mirrors the records
  a_errgsr :
  assert property (@(posedge clk) disable iff (rst) errgsr == record_valid);

  // Interrupt outputs are the registered OR of the record conditions
  a_irq_fhi :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> irq_fhi == $past(|record_fhi));
  a_irq_eri :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> irq_eri == $past(|record_eri));
  a_irq_cri :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> irq_cri == $past(|record_cri));

  // Every register request is answered in the next cycle
  a_response :
  assert property (@(posedge clk) disable iff (rst) rec_req_valid |=> rec_rsp_valid);
  a_no_stray_response :
  assert property (@(posedge clk) disable iff (rst) rec_rsp_valid |-> $past(rec_req_valid));

  // A double flip comes only with an arm
  a_double_with_arm :
  assert property (@(posedge clk) disable iff (rst) (inject_double & ~inject_arm) == '0);

endmodule
