// Error record

`include "eld_defs.vh"

module eld_err_record #(
    parameter RECORD  = 0,
    parameter COUNT_W = 3,
    parameter CLASSES = 6
) (
    input  wire                       clk,
    input  wire                       rst,
    // Merged events
    input  wire                       merged_any,
    input  wire                       merged_multiple,
    input  wire [                3:0] merged_sev_set,
    input  wire [                1:0] merged_best_sev,
    input  wire [                7:0] merged_best_ierr,
    input  wire [               63:0] merged_best_addr,
    input  wire [                7:0] merged_first_ierr,
    input  wire [               63:0] merged_first_addr,
    input  wire                       merged_uncovered_ue,
    input  wire [        COUNT_W-1:0] merged_ce_count,
    input  wire [CLASSES*COUNT_W-1:0] merged_class_count,
    // Register access
    input  wire                       write_en,
    input  wire [                2:0] reg_index,
    input  wire [               63:0] wdata,
    input  wire [                7:0] wstrb,
    output reg  [               63:0] rdata,
    // Status
    output wire                       valid,
    output wire                       fhi_cond,
    output wire                       eri_cond,
    output wire                       cri_cond,
    // Fault injection
    output reg                        inject_valid,
    output reg  [                1:0] inject_sev,
    output reg                        inject_arm,
    output reg                        inject_double,
    output wire                       store_wait,
    output wire                       store_double,
    output wire [               16:0] store_target,
    input  wire                       store_taken
);

  localparam PORT_RECORD = (RECORD < `ELD_REC_SLA);
  localparam [7:0] SERR_VALUE = (RECORD == `ELD_REC_SLA) ? `ELD_SERR_SLA :
                                (RECORD == `ELD_REC_REPORT) ? `ELD_SERR_REPORT :
                                (RECORD == `ELD_REC_STATE) ? `ELD_SERR_STATE :
                                (RECORD == `ELD_REC_ONU) ? `ELD_SERR_ONU :
                                (RECORD == `ELD_REC_HINT) ? `ELD_SERR_HINT : `ELD_SERR_PORT;
  localparam [63:0] FR_VALUE = PORT_RECORD ? 64'h3AD : 64'h1AD;
  localparam [9:0] CTLR_MASK = 10'h30D;
  localparam [9:0] CTLR_RESET = 10'h30D;

  // Register indices
  localparam [5:0] OFFSET_FR = `ELD_RREG_FR;
  localparam [5:0] OFFSET_CTLR = `ELD_RREG_CTLR;
  localparam [5:0] OFFSET_STATUS = `ELD_RREG_STATUS;
  localparam [5:0] OFFSET_ADDR = `ELD_RREG_ADDR;
  localparam [5:0] OFFSET_MISC0 = `ELD_RREG_MISC0;
  localparam [5:0] OFFSET_MISC1 = `ELD_RREG_MISC1;
  localparam [5:0] OFFSET_PFGCTL = `ELD_RREG_PFGCTL;
  localparam [5:0] OFFSET_PFGCDN = `ELD_RREG_PFGCDN;
  localparam [2:0] INDEX_FR = OFFSET_FR[5:3];
  localparam [2:0] INDEX_CTLR = OFFSET_CTLR[5:3];
  localparam [2:0] INDEX_STATUS = OFFSET_STATUS[5:3];
  localparam [2:0] INDEX_ADDR = OFFSET_ADDR[5:3];
  localparam [2:0] INDEX_MISC0 = OFFSET_MISC0[5:3];
  localparam [2:0] INDEX_MISC1 = OFFSET_MISC1[5:3];
  localparam [2:0] INDEX_PFGCTL = OFFSET_PFGCTL[5:3];
  localparam [2:0] INDEX_PFGCDN = OFFSET_PFGCDN[5:3];

  // MISC0 fields
  localparam MISC0_COUNT_LSB = 32;
  localparam MISC0_OFO = 47;

  // MISC1 class counters of a port record
  localparam CLASS_W = 8 * CLASSES;

  // Injection kinds
  localparam [2:0] KIND_CE = 3'd1;
  localparam [2:0] KIND_UE = 3'd2;
  localparam [2:0] KIND_DE = 3'd3;
  localparam [2:0] KIND_CI = 3'd4;
  localparam [2:0] KIND_STORE_SINGLE = 3'd3;
  localparam [2:0] KIND_STORE_DOUBLE = 3'd4;

  // Record state
  reg     [        9:0] ctlr_reg;
  reg     [        9:0] ctlr_next;
  reg                   av_reg;
  reg                   av_next;
  reg                   v_reg;
  reg                   v_next;
  reg                   ue_reg;
  reg                   ue_next;
  reg                   of_reg;
  reg                   of_next;
  reg                   mv_reg;
  reg                   mv_next;
  reg                   ce_reg;
  reg                   ce_next;
  reg                   de_reg;
  reg                   de_next;
  reg     [        1:0] uet_reg;
  reg     [        1:0] uet_next;
  reg                   ci_reg;
  reg                   ci_next;
  reg     [        7:0] ierr_reg;
  reg     [        7:0] ierr_next;
  reg     [        7:0] serr_reg;
  reg     [        7:0] serr_next;
  reg     [       63:0] addr_reg;
  reg     [       63:0] addr_next;
  reg     [        7:0] ce_count_reg;
  reg     [        7:0] ce_count_next;
  reg                   ofo_reg;
  reg                   ofo_next;
  reg     [CLASS_W-1:0] class_reg;
  reg     [CLASS_W-1:0] class_next;
  reg                   armed_reg;
  reg                   armed_next;
  reg     [        2:0] kind_reg;
  reg     [        2:0] kind_next;
  reg     [       31:0] countdown_value_reg;
  reg     [       31:0] countdown_value_next;
  reg     [       31:0] countdown_reg;
  reg     [       31:0] countdown_next;
  reg                   pending_reg;
  reg                   pending_next;
  reg     [       16:0] target_reg;
  reg     [       16:0] target_next;

  wire    [       63:0] byte_mask;
  wire    [       63:0] ctlr_image;
  wire    [       63:0] misc0_image;
  wire    [       63:0] misc1_image;
  wire    [       63:0] pfgctl_image;
  wire    [       63:0] pfgcdn_image;
  // Only the bits of each register are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       63:0] ctlr_write;
  wire    [       63:0] addr_write;
  wire    [       63:0] misc0_write;
  wire    [       63:0] misc1_write;
  wire    [       63:0] pfgctl_write;
  wire    [       63:0] pfgcdn_write;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the clearable STATUS bits are looked at
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [       63:0] status_write;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [       31:0] status_image;
  wire                  write_ctlr;
  wire                  write_status;
  wire                  write_addr;
  wire                  write_misc0;
  wire                  write_misc1;
  wire                  write_target;
  wire                  write_pfgctl;
  wire                  write_pfgcdn;
  wire                  status_ignored;
  wire                  fire;
  reg     [        1:0] recorded_rank;
  reg                   recorded_any;
  reg     [        8:0] ce_sum;
  reg     [        8:0] class_sum;
  integer               k;

  genvar b;
  generate
    for (b = 0; b < 8; b = b + 1) begin : g_mask
      assign byte_mask[8*b+:8] = {8{wstrb[b]}};
    end
  endgenerate

  // Register images, as read back
  assign ctlr_image = {54'd0, ctlr_reg};
  assign misc0_image = {16'd0, ofo_reg, 7'd0, ce_count_reg, 32'd0};
  assign misc1_image = PORT_RECORD ? {{(64 - CLASS_W) {1'b0}}, class_reg} : {47'd0, target_reg};
  assign pfgctl_image = {59'd0, pending_reg, kind_reg, armed_reg};
  assign pfgcdn_image = {32'd0, countdown_value_reg};

  // Merge the strobed bytes into each register's own image. Taking the image
  // rather than rdata keeps the read mux, and its index fan-out, off the write path.
  assign ctlr_write = (wdata & byte_mask) | (ctlr_image & ~byte_mask);
  assign addr_write = (wdata & byte_mask) | (addr_reg & ~byte_mask);
  assign misc0_write = (wdata & byte_mask) | (misc0_image & ~byte_mask);
  assign misc1_write = (wdata & byte_mask) | (misc1_image & ~byte_mask);
  assign pfgctl_write = (wdata & byte_mask) | (pfgctl_image & ~byte_mask);
  assign pfgcdn_write = (wdata & byte_mask) | (pfgcdn_image & ~byte_mask);

  // Unstrobed bytes of a STATUS write act as zeros
  assign status_write = wdata & byte_mask;

  assign write_ctlr = write_en && (reg_index == INDEX_CTLR);
  assign write_status = write_en && (reg_index == INDEX_STATUS);
  assign write_addr = write_en && (reg_index == INDEX_ADDR);
  assign write_misc0 = write_en && (reg_index == INDEX_MISC0);
  assign write_misc1 = write_en && (reg_index == INDEX_MISC1) && PORT_RECORD;
  assign write_target = write_en && (reg_index == INDEX_MISC1) && !PORT_RECORD;
  assign write_pfgctl = write_en && (reg_index == INDEX_PFGCTL);
  assign write_pfgcdn = write_en && (reg_index == INDEX_PFGCDN);

  // Ignore a clear that would leave a syndrome bit set
  assign status_ignored = (v_reg && !status_write[`ELD_ST_V]) ||
                          (ue_reg && !status_write[`ELD_ST_UE]) ||
                          (de_reg && !status_write[`ELD_ST_DE]) ||
                          (of_reg && !status_write[`ELD_ST_OF]) ||
                          (ci_reg && !status_write[`ELD_ST_CI]) ||
                          (ce_reg && !status_write[`ELD_ST_CE_MSB]);

  assign fire = armed_reg && (countdown_reg == 32'd0);

  always @* begin
    ctlr_next            = ctlr_reg;
    av_next              = av_reg;
    v_next               = v_reg;
    ue_next              = ue_reg;
    of_next              = of_reg;
    mv_next              = mv_reg;
    ce_next              = ce_reg;
    de_next              = de_reg;
    uet_next             = uet_reg;
    ci_next              = ci_reg;
    ierr_next            = ierr_reg;
    serr_next            = serr_reg;
    addr_next            = addr_reg;
    ce_count_next        = ce_count_reg;
    ofo_next             = ofo_reg;
    class_next           = class_reg;
    armed_next           = armed_reg;
    kind_next            = kind_reg;
    countdown_value_next = countdown_value_reg;
    countdown_next       = countdown_reg;
    pending_next         = pending_reg;
    target_next          = target_reg;
    recorded_rank        = 2'd0;
    recorded_any         = 1'b0;
    ce_sum               = 9'd0;
    class_sum            = 9'd0;

    // Apply the register write first
    if (write_ctlr) begin
      ctlr_next = ctlr_write[9:0] & CTLR_MASK;
    end
    if (write_status && !status_ignored) begin
      if (status_write[`ELD_ST_AV]) av_next = 1'b0;
      if (status_write[`ELD_ST_V]) v_next = 1'b0;
      if (status_write[`ELD_ST_UE]) ue_next = 1'b0;
      if (status_write[`ELD_ST_OF]) of_next = 1'b0;
      if (status_write[`ELD_ST_MV]) mv_next = 1'b0;
      if (status_write[`ELD_ST_CE_MSB]) ce_next = 1'b0;
      if (status_write[`ELD_ST_DE]) de_next = 1'b0;
      if (status_write[`ELD_ST_UET_MSB]) uet_next[1] = 1'b0;
      if (status_write[`ELD_ST_UET_LSB]) uet_next[0] = 1'b0;
      if (status_write[`ELD_ST_CI]) ci_next = 1'b0;
      if (status_write[`ELD_ST_V]) begin
        ierr_next = 8'd0;
        serr_next = 8'd0;
        uet_next  = 2'b00;
      end
    end
    if (write_addr) begin
      addr_next = addr_write;
    end
    if (write_misc0) begin
      ce_count_next = misc0_write[MISC0_COUNT_LSB+:8];
      ofo_next      = misc0_write[MISC0_OFO];
    end
    if (write_misc1) begin
      class_next = misc1_write[CLASS_W-1:0];
    end
    if (write_target) begin
      target_next = misc1_write[16:0];
    end
    if (write_pfgcdn) begin
      countdown_value_next = pfgcdn_write[31:0];
    end

    // Run the injection countdown; a write that arms reloads it
    if (armed_reg) begin
      if (fire) begin
        armed_next = 1'b0;
      end else begin
        countdown_next = countdown_reg - 32'd1;
      end
    end

    // Wait for the target entry's write; a PFGCTL write drops the wait
    if (store_taken) begin
      pending_next = 1'b0;
    end
    if (fire && !PORT_RECORD &&
        ((kind_reg == KIND_STORE_SINGLE) || (kind_reg == KIND_STORE_DOUBLE))) begin
      pending_next = 1'b1;
    end
    if (write_pfgctl) begin
      pending_next = 1'b0;
      kind_next = pfgctl_write[3:1];
      if (wstrb[0]) begin
        armed_next = wdata[0];
        if (wdata[0]) begin
          countdown_next = countdown_value_reg;
        end
      end
    end

    // Then record the merged events in lane order
    recorded_any = ci_next || ue_next || de_next || ce_next;
    if (ci_next) begin
      recorded_rank = `ELD_SEV_CI;
    end else if (ue_next) begin
      recorded_rank = `ELD_SEV_UE;
    end else if (de_next) begin
      recorded_rank = `ELD_SEV_DE;
    end else begin
      recorded_rank = `ELD_SEV_CE;
    end
    if (merged_any && ctlr_next[`ELD_CTLR_ED]) begin
      if (!v_next) begin
        v_next    = 1'b1;
        mv_next   = 1'b1;
        av_next   = 1'b1;
        of_next   = merged_multiple;
        serr_next = SERR_VALUE;
        uet_next  = merged_uncovered_ue ? 2'b00 : 2'b01;
        // The first event is written; a later one of this cycle replaces it only when
        // it is more severe than a CI bit that a clear left behind as well
        if (!recorded_any || (merged_best_sev > recorded_rank)) begin
          ierr_next = merged_best_ierr;
          addr_next = merged_best_addr;
        end else begin
          ierr_next = merged_first_ierr;
          addr_next = merged_first_addr;
        end
      end else begin
        of_next = 1'b1;
        mv_next = 1'b1;
        if (merged_best_sev > recorded_rank) begin
          av_next   = 1'b1;
          ierr_next = merged_best_ierr;
          serr_next = SERR_VALUE;
          addr_next = merged_best_addr;
        end
        if (merged_uncovered_ue) begin
          uet_next = 2'b00;
        end
      end
      if (merged_sev_set[`ELD_SEV_CE]) ce_next = 1'b1;
      if (merged_sev_set[`ELD_SEV_DE]) de_next = 1'b1;
      if (merged_sev_set[`ELD_SEV_UE]) ue_next = 1'b1;
      if (merged_sev_set[`ELD_SEV_CI]) ci_next = 1'b1;
    end

    // Count corrected errors whether or not they are recorded
    ce_sum = {1'b0, ce_count_next} + {{(9 - COUNT_W) {1'b0}}, merged_ce_count};
    ce_count_next = ce_sum[7:0];
    if (ce_sum[8]) begin
      ofo_next = 1'b1;
    end

    // Count burst classes, saturating
    if (PORT_RECORD) begin
      for (k = 0; k < CLASSES; k = k + 1) begin
        class_sum = {1'b0, class_next[8*k+:8]} +
                    {{(9 - COUNT_W) {1'b0}}, merged_class_count[COUNT_W*k+:COUNT_W]};
        class_next[8*k+:8] = class_sum[8] ? 8'hFF : class_sum[7:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ctlr_reg            <= CTLR_RESET;
      av_reg              <= 1'b0;
      v_reg               <= 1'b0;
      ue_reg              <= 1'b0;
      of_reg              <= 1'b0;
      mv_reg              <= 1'b0;
      ce_reg              <= 1'b0;
      de_reg              <= 1'b0;
      uet_reg             <= 2'b00;
      ci_reg              <= 1'b0;
      ierr_reg            <= 8'd0;
      serr_reg            <= 8'd0;
      addr_reg            <= 64'd0;
      ce_count_reg        <= 8'd0;
      ofo_reg             <= 1'b0;
      class_reg           <= {CLASS_W{1'b0}};
      armed_reg           <= 1'b0;
      kind_reg            <= 3'd0;
      countdown_value_reg <= 32'd0;
      countdown_reg       <= 32'd0;
      pending_reg         <= 1'b0;
      target_reg          <= 17'd0;
    end else begin
      ctlr_reg            <= ctlr_next;
      av_reg              <= av_next;
      v_reg               <= v_next;
      ue_reg              <= ue_next;
      of_reg              <= of_next;
      mv_reg              <= mv_next;
      ce_reg              <= ce_next;
      de_reg              <= de_next;
      uet_reg             <= uet_next;
      ci_reg              <= ci_next;
      ierr_reg            <= ierr_next;
      serr_reg            <= serr_next;
      addr_reg            <= addr_next;
      ce_count_reg        <= ce_count_next;
      ofo_reg             <= ofo_next;
      class_reg           <= class_next;
      armed_reg           <= armed_next;
      kind_reg            <= kind_next;
      countdown_value_reg <= countdown_value_next;
      countdown_reg       <= countdown_next;
      pending_reg         <= pending_next;
      target_reg          <= target_next;
    end
  end

  // Hold a stored error for the table until its write is taken
  assign store_wait   = pending_reg;
  assign store_double = (kind_reg == KIND_STORE_DOUBLE);
  assign store_target = target_reg;

  // Inject at the end of the countdown
  always @(posedge clk) begin
    if (rst) begin
      inject_valid  <= 1'b0;
      inject_sev    <= `ELD_SEV_CE;
      inject_arm    <= 1'b0;
      inject_double <= 1'b0;
    end else begin
      inject_valid  <= 1'b0;
      inject_arm    <= 1'b0;
      inject_double <= 1'b0;
      if (fire && PORT_RECORD) begin
        inject_valid <= (kind_reg >= KIND_CE) && (kind_reg <= KIND_CI);
        case (kind_reg)
          KIND_UE: inject_sev <= `ELD_SEV_UE;
          KIND_DE: inject_sev <= `ELD_SEV_DE;
          KIND_CI: inject_sev <= `ELD_SEV_CI;
          default: inject_sev <= `ELD_SEV_CE;
        endcase
      end
      if (fire && !PORT_RECORD) begin
        inject_arm    <= (kind_reg == KIND_CE) || (kind_reg == KIND_UE);
        inject_double <= (kind_reg == KIND_UE);
      end
    end
  end

  // Read the addressed register
  assign status_image = {
    av_reg,
    v_reg,
    ue_reg,
    1'b0,
    of_reg,
    mv_reg,
    ce_reg,
    1'b0,
    de_reg,
    1'b0,
    uet_reg,
    ci_reg,
    3'b000,
    ierr_reg,
    serr_reg
  };

  always @* begin
    case (reg_index)
      INDEX_FR: rdata = FR_VALUE;
      INDEX_CTLR: rdata = ctlr_image;
      INDEX_STATUS: rdata = {32'd0, status_image};
      INDEX_ADDR: rdata = addr_reg;
      INDEX_MISC0: rdata = misc0_image;
      INDEX_MISC1: rdata = misc1_image;
      INDEX_PFGCTL: rdata = pfgctl_image;
      INDEX_PFGCDN: rdata = pfgcdn_image;
      default: rdata = 64'd0;
    endcase
  end

  // Interrupt conditions
  assign valid = v_reg;
  assign fhi_cond = (v_reg && (ue_reg || de_reg) && ctlr_reg[`ELD_CTLR_FI]) ||
                    (ofo_reg && ctlr_reg[`ELD_CTLR_CFI]);
  assign eri_cond = v_reg && ue_reg && (uet_reg == 2'b00) && ctlr_reg[`ELD_CTLR_UI];
  assign cri_cond = ci_reg && ctlr_reg[`ELD_CTLR_CRI];

endmodule
