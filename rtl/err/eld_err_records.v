// Error record unit

`include "eld_defs.vh"

module eld_err_records #(
    parameter NUM_EVENT_CHANNELS = 4
) (
    input  wire                             clk,
    input  wire                             rst,
    // Event channels
    input  wire [   NUM_EVENT_CHANNELS-1:0] ev_valid,
    output wire [   NUM_EVENT_CHANNELS-1:0] ev_ready,
    input  wire [ 4*NUM_EVENT_CHANNELS-1:0] ev_record,
    input  wire [ 2*NUM_EVENT_CHANNELS-1:0] ev_sev,
    input  wire [ 8*NUM_EVENT_CHANNELS-1:0] ev_ierr,
    input  wire [64*NUM_EVENT_CHANNELS-1:0] ev_addr,
    input  wire [   NUM_EVENT_CHANNELS-1:0] ev_covered,
    // Register access
    input  wire                             rec_req_valid,
    input  wire                             rec_req_write,
    input  wire [                      3:0] rec_req_record,
    input  wire [                      2:0] rec_req_offset,
    input  wire [                     63:0] rec_req_wdata,
    input  wire [                      7:0] rec_req_wstrb,
    output reg                              rec_rsp_valid,
    output reg  [                     63:0] rec_rsp_rdata,
    // Status and interrupts
    output wire [     `ELD_NUM_RECORDS-1:0] errgsr,
    output reg                              irq_fhi,
    output reg                              irq_eri,
    output reg                              irq_cri,
    // Table fault injection: SLA, report, state, ONU, hint
    output wire [                      4:0] inject_arm,
    output wire [                      4:0] inject_double,
    output wire [                      4:0] store_wait,
    output wire [                      4:0] store_double,
    output wire [                     84:0] store_target,
    input  wire [                      4:0] store_taken
);

  localparam CHANNELS = NUM_EVENT_CHANNELS;
  localparam RECORDS = `ELD_NUM_RECORDS;
  localparam COUNT_W = $clog2(CHANNELS + 2);
  localparam CLASSES = 6;

  // Input stage
  reg     [   CHANNELS-1:0] in_valid_reg;
  reg     [ 4*CHANNELS-1:0] in_record_reg;
  reg     [ 2*CHANNELS-1:0] in_sev_reg;
  reg     [ 8*CHANNELS-1:0] in_ierr_reg;
  reg     [64*CHANNELS-1:0] in_addr_reg;
  reg     [   CHANNELS-1:0] in_covered_reg;

  wire    [    RECORDS-1:0] record_valid;
  wire    [    RECORDS-1:0] record_fhi;
  wire    [    RECORDS-1:0] record_eri;
  wire    [    RECORDS-1:0] record_cri;
  wire    [    RECORDS-1:0] record_inject_valid;
  wire    [  2*RECORDS-1:0] record_inject_sev;
  // Port records never arm a table
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [    RECORDS-1:0] record_inject_arm;
  wire    [    RECORDS-1:0] record_inject_double;
  wire    [    RECORDS-1:0] record_store_wait;
  wire    [    RECORDS-1:0] record_store_double;
  wire    [ 17*RECORDS-1:0] record_store_target;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [    RECORDS-1:0] record_store_taken;
  wire    [           63:0] record_rdata         [0:RECORDS-1];
  reg     [           63:0] record_read;
  integer                   k;

  // Take every event; none is ever refused outside reset
  assign ev_ready = {CHANNELS{!rst}};

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= {CHANNELS{1'b0}};
    end else begin
      in_valid_reg <= ev_valid;
    end
  end

  always @(posedge clk) begin
    in_record_reg  <= ev_record;
    in_sev_reg     <= ev_sev;
    in_ierr_reg    <= ev_ierr;
    in_addr_reg    <= ev_addr;
    in_covered_reg <= ev_covered;
  end

  // One merge and one record per index
  genvar r;
  generate
    for (r = 0; r < RECORDS; r = r + 1) begin : g_record
      wire                       merged_any;
      wire                       merged_multiple;
      wire [                3:0] merged_sev_set;
      wire [                1:0] merged_best_sev;
      wire [                7:0] merged_best_ierr;
      wire [               63:0] merged_best_addr;
      wire [                7:0] merged_first_ierr;
      wire [               63:0] merged_first_addr;
      wire                       merged_uncovered_ue;
      wire [        COUNT_W-1:0] merged_ce_count;
      wire [CLASSES*COUNT_W-1:0] merged_class_count;

      eld_err_merge #(
          .RECORD  (r),
          .CHANNELS(CHANNELS),
          .COUNT_W (COUNT_W),
          .CLASSES (CLASSES)
      ) u_merge (
          .clk                (clk),
          .rst                (rst),
          .ev_valid           (in_valid_reg),
          .ev_record          (in_record_reg),
          .ev_sev             (in_sev_reg),
          .ev_ierr            (in_ierr_reg),
          .ev_addr            (in_addr_reg),
          .ev_covered         (in_covered_reg),
          .inject_valid       (record_inject_valid[r]),
          .inject_sev         (record_inject_sev[2*r+:2]),
          .merged_any         (merged_any),
          .merged_multiple    (merged_multiple),
          .merged_sev_set     (merged_sev_set),
          .merged_best_sev    (merged_best_sev),
          .merged_best_ierr   (merged_best_ierr),
          .merged_best_addr   (merged_best_addr),
          .merged_first_ierr  (merged_first_ierr),
          .merged_first_addr  (merged_first_addr),
          .merged_uncovered_ue(merged_uncovered_ue),
          .merged_ce_count    (merged_ce_count),
          .merged_class_count (merged_class_count)
      );

      eld_err_record #(
          .RECORD (r),
          .COUNT_W(COUNT_W),
          .CLASSES(CLASSES)
      ) u_record (
          .clk                (clk),
          .rst                (rst),
          .merged_any         (merged_any),
          .merged_multiple    (merged_multiple),
          .merged_sev_set     (merged_sev_set),
          .merged_best_sev    (merged_best_sev),
          .merged_best_ierr   (merged_best_ierr),
          .merged_best_addr   (merged_best_addr),
          .merged_first_ierr  (merged_first_ierr),
          .merged_first_addr  (merged_first_addr),
          .merged_uncovered_ue(merged_uncovered_ue),
          .merged_ce_count    (merged_ce_count),
          .merged_class_count (merged_class_count),
          .write_en           (rec_req_valid && rec_req_write && (rec_req_record == r)),
          .reg_index          (rec_req_offset),
          .wdata              (rec_req_wdata),
          .wstrb              (rec_req_wstrb),
          .rdata              (record_rdata[r]),
          .valid              (record_valid[r]),
          .fhi_cond           (record_fhi[r]),
          .eri_cond           (record_eri[r]),
          .cri_cond           (record_cri[r]),
          .inject_valid       (record_inject_valid[r]),
          .inject_sev         (record_inject_sev[2*r+:2]),
          .inject_arm         (record_inject_arm[r]),
          .inject_double      (record_inject_double[r]),
          .store_wait         (record_store_wait[r]),
          .store_double       (record_store_double[r]),
          .store_target       (record_store_target[17*r+:17]),
          .store_taken        (record_store_taken[r])
      );
    end
  endgenerate

  // Answer register reads one cycle later
  always @(posedge clk) begin
    if (rst) begin
      rec_rsp_valid <= 1'b0;
    end else begin
      rec_rsp_valid <= rec_req_valid;
    end
  end

  // Select the addressed record
  always @* begin
    record_read = 64'd0;
    for (k = 0; k < RECORDS; k = k + 1) begin
      if ({28'd0, rec_req_record} == k) begin
        record_read = record_rdata[k];
      end
    end
  end

  always @(posedge clk) begin
    if (rec_req_valid && !rec_req_write) begin
      rec_rsp_rdata <= record_read;
    end else begin
      rec_rsp_rdata <= 64'd0;
    end
  end

  // Register the interrupt outputs
  always @(posedge clk) begin
    if (rst) begin
      irq_fhi <= 1'b0;
      irq_eri <= 1'b0;
      irq_cri <= 1'b0;
    end else begin
      irq_fhi <= |record_fhi;
      irq_eri <= |record_eri;
      irq_cri <= |record_cri;
    end
  end

  assign errgsr = record_valid;
  assign inject_arm = record_inject_arm[`ELD_REC_HINT:`ELD_REC_SLA];
  assign inject_double = record_inject_double[`ELD_REC_HINT:`ELD_REC_SLA];
  assign store_wait = record_store_wait[`ELD_REC_HINT:`ELD_REC_SLA];
  assign store_double = record_store_double[`ELD_REC_HINT:`ELD_REC_SLA];
  assign store_target = record_store_target[17*`ELD_REC_HINT+17-1:17*`ELD_REC_SLA];

  // Only the table records wait for a stored write
  assign record_store_taken = {store_taken, {`ELD_REC_SLA{1'b0}}};

endmodule
