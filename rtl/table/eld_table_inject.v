// Fault injection arm

module eld_table_inject #(
    parameter NUM_PORTS      = 8,
    parameter LOCAL_W        = 10,
    parameter GLOBAL_LOCAL_W = 10,
    parameter NUM_RAMS       = 1,
    parameter ADDR_W         = 13
) (
    input  wire       clk,
    input  wire       rst,
    input  wire       inject_arm,
    input  wire       inject_double,
    input  wire       rd_valid,
    input  wire       rd_ready,
    output wire [1:0] rd_flip,

    // Stored error
    input  wire                store_wait,
    input  wire                store_double,
    input  wire [        16:0] store_target,
    output reg                 store_taken,
    output wire [NUM_RAMS-1:0] ram_store_valid,
    output wire [  ADDR_W-1:0] ram_store_addr,
    output wire [         1:0] ram_store_flip,
    input  wire [NUM_RAMS-1:0] ram_store_taken
);

  localparam PORT_FIELD_W = 16 - GLOBAL_LOCAL_W;
  localparam SPARE_W = GLOBAL_LOCAL_W - LOCAL_W;
  localparam integer PORT_LIMIT_VALUE = NUM_PORTS;
  localparam [PORT_FIELD_W-1:0] PORT_LIMIT = PORT_LIMIT_VALUE[PORT_FIELD_W-1:0];
  localparam WIDE_W = PORT_FIELD_W + LOCAL_W;

  reg                     armed_reg;
  reg                     double_reg;
  reg                     store_armed_reg;
  reg                     store_hold_reg;
  reg  [      ADDR_W-1:0] store_addr_reg;
  reg  [    NUM_RAMS-1:0] store_ram_reg;
  wire [    NUM_RAMS-1:0] target_ram;
  wire [PORT_FIELD_W-1:0] target_port;
  // Unused: port bits above the build's size
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      WIDE_W-1:0] target_wide;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    target_in_range;
  wire                    take;

  // Flip one or two bits of the next accepted read
  assign rd_flip = armed_reg ? {double_reg, 1'b1} : 2'b00;

  always @(posedge clk) begin
    if (rst) begin
      armed_reg  <= 1'b0;
      double_reg <= 1'b0;
    end else if (inject_arm) begin
      armed_reg  <= 1'b1;
      double_reg <= inject_double;
    end else if (rd_valid && rd_ready) begin
      armed_reg <= 1'b0;
    end
  end

  // Turn the global index into a RAM address and check it against the build
  assign target_port = store_target[GLOBAL_LOCAL_W+:PORT_FIELD_W];
  assign target_wide = {target_port, store_target[LOCAL_W-1:0]};

  generate
    if (SPARE_W > 0) begin : g_spare
      assign target_in_range = (target_port < PORT_LIMIT) &&
          (store_target[LOCAL_W+:SPARE_W] == {SPARE_W{1'b0}});
    end else begin : g_no_spare
      assign target_in_range = (target_port < PORT_LIMIT);
    end

    if (NUM_RAMS == 1) begin : g_one
      assign target_ram = 1'b1;
      // Unused with one RAM
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ram = store_target[16];
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_two
      assign target_ram = {store_target[16], !store_target[16]};
    end
  endgenerate

  // Register the target, then let exactly one write take it. The hold
  // stays until the record drops its wait, which comes two cycles after the
  // write. The live wait also gates the write, so that one dropped by a
  // PFGCTL write is never taken.
  assign take = |ram_store_taken;

  always @(posedge clk) begin
    if (rst) begin
      store_armed_reg <= 1'b0;
      store_hold_reg  <= 1'b0;
      store_taken     <= 1'b0;
    end else begin
      store_armed_reg <= store_wait && target_in_range;
      store_hold_reg  <= store_wait && (store_hold_reg || take);
      store_taken     <= take;
    end
  end

  always @(posedge clk) begin
    store_addr_reg <= target_wide[ADDR_W-1:0];
    store_ram_reg  <= target_ram;
  end

  assign ram_store_valid = {NUM_RAMS{store_armed_reg && store_wait && !store_hold_reg}} &
      store_ram_reg;
  assign ram_store_addr = store_addr_reg;
  assign ram_store_flip = {store_double, 1'b1};

endmodule
