// Error record clearing checkers

`include "eld_defs.vh"

module eld_err_clear_checker (
    input logic        clk,
    input logic        rst,
    input logic        merged_any,
    input logic        merged_multiple,
    input logic [ 9:0] ctlr_next,
    input logic        write_en,
    input logic [ 2:0] reg_index,
    input logic [63:0] wdata,
    input logic [ 7:0] wstrb,
    input logic [31:0] status_image,
    input logic [63:0] addr_reg,
    input logic        valid
);

  localparam logic [2:0] INDEX_STATUS = 3'(`ELD_RREG_STATUS >> 3);

  // Take the register access apart
  logic [31:0] written;
  logic        status_read;
  logic        status_write;
  logic        recorded;
  logic        ignore_rule;

  assign written = wdata[31:0] & {{8{wstrb[3]}}, {8{wstrb[2]}}, {8{wstrb[1]}}, {8{wstrb[0]}}};
  assign status_read = !write_en && (reg_index == INDEX_STATUS);
  assign status_write = write_en && (reg_index == INDEX_STATUS);
  assign recorded = merged_any && ctlr_next[`ELD_CTLR_ED];

  // Ignore a write that leaves a set V, UE, DE, OF or CE bit
  assign ignore_rule = |(status_image & ~written &
                         ((32'd1 << `ELD_ST_V) | (32'd1 << `ELD_ST_UE) | (32'd1 << `ELD_ST_DE) |
                          (32'd1 << `ELD_ST_OF) | (32'd1 << `ELD_ST_CE_MSB)));

  // Remember the latest STATUS read and what was recorded after it. Every cycle that
  // addresses STATUS without a write counts as a read, because the unit samples this
  // image for a read and the rules hold whichever such cycle software used.
  logic        read_valid_reg;
  logic [31:0] read_value_reg;
  logic        recorded_since_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_valid_reg     <= 1'b0;
      read_value_reg     <= '0;
      recorded_since_reg <= 1'b0;
    end else if (status_read) begin
      read_valid_reg     <= 1'b1;
      read_value_reg     <= status_image;
      recorded_since_reg <= recorded;
    end else begin
      if (status_write) begin
        read_valid_reg <= 1'b0;
      end
      recorded_since_reg <= recorded_since_reg || recorded;
    end
  end

  // Classify the first STATUS write after a read. A read that already showed OF is left
  // out of the late-error case, since a later error of a severity it showed is then
  // cleared along with the rest, as the clearing rule allows.
  logic write_back;
  logic read_v;
  logic read_of;
  logic clean_back;
  logic late_back;
  logic same_cycle_back;
  logic ignored_write;

  assign write_back      = status_write && read_valid_reg && (written == read_value_reg);
  assign read_v          = read_value_reg[`ELD_ST_V];
  assign read_of         = read_value_reg[`ELD_ST_OF];
  assign clean_back      = write_back && !recorded_since_reg && !recorded;
  assign late_back       = write_back && read_v && !read_of && recorded_since_reg;
  assign same_cycle_back = write_back && !recorded_since_reg && recorded;
  assign ignored_write   = status_write && ignore_rule && !recorded;

`ifdef FORMAL

  // Check in the next cycle
  logic        clean_back_reg;
  logic        late_back_reg;
  logic        same_cycle_back_reg;
  logic        multiple_reg;
  logic        ignored_write_reg;
  logic [31:0] status_before_reg;
  logic [63:0] addr_before_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      clean_back_reg      <= 1'b0;
      late_back_reg       <= 1'b0;
      same_cycle_back_reg <= 1'b0;
      ignored_write_reg   <= 1'b0;
    end else begin
      clean_back_reg      <= clean_back;
      late_back_reg       <= late_back;
      same_cycle_back_reg <= same_cycle_back;
      ignored_write_reg   <= ignored_write;
    end
    multiple_reg      <= merged_multiple;
    status_before_reg <= status_image;
    addr_before_reg   <= addr_reg;
  end

  always_comb begin
    if (!rst) begin
      assert (valid == status_image[`ELD_ST_V]);
      if (clean_back_reg) assert (status_image == 32'd0);
      if (late_back_reg) assert (status_image[`ELD_ST_V] && status_image[`ELD_ST_OF]);
      if (same_cycle_back_reg) begin
        assert (status_image[`ELD_ST_V] && (status_image[`ELD_ST_OF] == multiple_reg));
      end
      if (ignored_write_reg) begin
        assert ((status_image == status_before_reg) && (addr_reg == addr_before_reg));
      end
    end
  end

  // Invariants that make the proof inductive
  always_comb begin
    if (!rst) begin
      if (!status_image[`ELD_ST_V]) begin
        assert (status_image[`ELD_ST_IERR_MSB:`ELD_ST_SERR_LSB] == 16'd0);
        assert (status_image[`ELD_ST_UET_MSB:`ELD_ST_UET_LSB] == 2'b00);
      end
      if (read_valid_reg && !recorded_since_reg) assert (status_image == read_value_reg);
      if (read_valid_reg && recorded_since_reg && read_v) begin
        assert (status_image[`ELD_ST_V] && status_image[`ELD_ST_OF]);
      end
    end
  end

  // Show that each case can happen
  always_comb begin
    if (!rst) begin
      cover (clean_back_reg && read_v);
      cover (late_back_reg);
      cover (same_cycle_back_reg && read_v);
      cover (ignored_write_reg && status_before_reg[`ELD_ST_V]);
    end
  end

`else

  a_errgsr_is_v :
  assert property (@(posedge clk) disable iff (rst) valid == status_image[`ELD_ST_V]);

  a_clean_write_back :
  assert property (@(posedge clk) disable iff (rst) clean_back |=> status_image == 32'd0);

  a_late_error_survives :
  assert property (@(posedge clk) disable iff (rst)
      late_back |=> status_image[`ELD_ST_V] && status_image[`ELD_ST_OF]);

  a_same_cycle_error :
  assert property (@(posedge clk) disable iff (rst)
      same_cycle_back |=> status_image[`ELD_ST_V] && status_image[`ELD_ST_OF] == $past(
      merged_multiple
  ));

  a_ignored_write :
  assert property (@(posedge clk) disable iff (rst) ignored_write |=> status_image == $past(
      status_image
  ) && addr_reg == $past(
      addr_reg
  ));

  // An empty record holds no syndrome
  a_empty_syndrome :
  assert property (@(posedge clk) disable iff (rst)
      !status_image[`ELD_ST_V] |-> status_image[`ELD_ST_IERR_MSB:`ELD_ST_SERR_LSB] == 16'd0);
  a_empty_type :
  assert property (@(posedge clk) disable iff (rst)
      !status_image[`ELD_ST_V] |-> status_image[`ELD_ST_UET_MSB:`ELD_ST_UET_LSB] == 2'b00);

  // STATUS keeps the value read until an error is recorded, then shows V and OF
  a_read_unchanged :
  assert property (@(posedge clk) disable iff (rst)
      read_valid_reg && !recorded_since_reg |-> status_image == read_value_reg);
  a_read_then_error :
  assert property (@(posedge clk) disable iff (rst)
      read_valid_reg && recorded_since_reg && read_v |->
      status_image[`ELD_ST_V] && status_image[`ELD_ST_OF]);

  // Count the checked cases for the test log
  int unsigned clean_count = 0;
  int unsigned late_count = 0;
  int unsigned ignored_count = 0;

  always_ff @(posedge clk) begin
    if (!rst) begin
      clean_count   <= clean_count + 32'(clean_back && read_v);
      late_count    <= late_count + 32'(late_back);
      ignored_count <= ignored_count + 32'(ignored_write && status_image[`ELD_ST_V]);
    end
  end

  final begin
    if (clean_count + late_count + ignored_count > 0) begin
      $display("%m: write-backs checked %0d clean, %0d with a later error, %0d ignored writes",
               clean_count, late_count, ignored_count);
    end
  end

`endif

endmodule

module eld_err_gsr_checker (
    input logic                        clk,
    input logic                        rst,
    input logic                        rec_req_valid,
    input logic                        rec_req_write,
    input logic [                 3:0] rec_req_record,
    input logic [                 2:0] rec_req_offset,
    input logic [                63:0] rec_rsp_rdata,
    input logic [`ELD_NUM_RECORDS-1:0] errgsr
);

  localparam logic [2:0] INDEX_STATUS = 3'(`ELD_RREG_STATUS >> 3);

  // A STATUS read returns the V that ERRGSR showed at the request
  logic status_request;
  logic gsr_bit;

  assign status_request = rec_req_valid && !rec_req_write && (rec_req_offset == INDEX_STATUS) &&
                          (rec_req_record < `ELD_NUM_RECORDS);
  assign gsr_bit = errgsr[rec_req_record];

`ifdef FORMAL

  logic status_request_reg;
  logic gsr_bit_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      status_request_reg <= 1'b0;
    end else begin
      status_request_reg <= status_request;
    end
    gsr_bit_reg <= gsr_bit;
  end

  always_comb begin
    if (!rst && status_request_reg) assert (rec_rsp_rdata[`ELD_ST_V] == gsr_bit_reg);
  end

`else

  a_errgsr_read :
  assert property (@(posedge clk) disable iff (rst)
      status_request |=> rec_rsp_rdata[`ELD_ST_V] == $past(
      gsr_bit
  ));

`endif

endmodule

bind eld_err_record eld_err_clear_checker u_clear_checker (
    .clk            (clk),
    .rst            (rst),
    .merged_any     (merged_any),
    .merged_multiple(merged_multiple),
    .ctlr_next      (ctlr_next),
    .write_en       (write_en),
    .reg_index      (reg_index),
    .wdata          (wdata),
    .wstrb          (wstrb),
    .status_image   (status_image),
    .addr_reg       (addr_reg),
    .valid          (valid)
);

bind eld_err_records eld_err_gsr_checker u_gsr_checker (
    .clk           (clk),
    .rst           (rst),
    .rec_req_valid (rec_req_valid),
    .rec_req_write (rec_req_write),
    .rec_req_record(rec_req_record),
    .rec_req_offset(rec_req_offset),
    .rec_rsp_rdata (rec_rsp_rdata),
    .errgsr        (errgsr)
);
