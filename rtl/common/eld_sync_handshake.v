// Request and acknowledge data crossing

module eld_sync_handshake #(
    parameter WIDTH  = 32,
    parameter STAGES = 2
) (
    input  wire             src_clk,
    input  wire             src_rst,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data
);

  // Source side
  reg              src_request_reg;
  wire             src_request_next;
  reg  [WIDTH-1:0] src_data_reg;
  wire             src_acknowledge;
  wire             src_idle;
  wire             src_accept;

  // Destination side
  wire             dst_request;
  reg              dst_acknowledge_reg;
  wire             dst_acknowledge_next;
  reg              dst_valid_reg;
  wire             dst_valid_next;
  reg  [WIDTH-1:0] dst_data_reg;
  wire             dst_new;

  // Accept a word when the last toggle has come back
  assign src_idle = (src_request_reg == src_acknowledge);
  assign src_ready = !src_rst && src_idle;
  assign src_accept = src_valid && src_ready;
  assign src_request_next = src_request_reg ^ src_accept;

  always @(posedge src_clk) begin
    if (src_rst) begin
      src_request_reg <= 1'b0;
    end else begin
      src_request_reg <= src_request_next;
    end
  end

  // Hold the word until it is acknowledged. It is data and is not reset, so
  // a source reset never changes it under a sampling destination.
  always @(posedge src_clk) begin
    if (src_accept) begin
      src_data_reg <= src_data;
    end
  end

  // The two chains are not reset so that each side sees the other's true
  // toggle right after a reset of its own.
  eld_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_request (
      .clk(dst_clk),
      .rst(1'b0),
      .d  (src_request_reg),
      .q  (dst_request)
  );

  eld_sync_bit #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b0)
  ) u_sync_acknowledge (
      .clk(src_clk),
      .rst(1'b0),
      .d  (dst_acknowledge_reg),
      .q  (src_acknowledge)
  );

  // Take the word on a new request toggle
  assign dst_new = (dst_request != dst_acknowledge_reg);
  assign dst_acknowledge_next = dst_request;
  assign dst_valid_next = dst_new;

  always @(posedge dst_clk) begin
    if (dst_rst) begin
      dst_acknowledge_reg <= 1'b0;
      dst_valid_reg <= 1'b0;
      dst_data_reg <= {WIDTH{1'b0}};
    end else begin
      dst_acknowledge_reg <= dst_acknowledge_next;
      dst_valid_reg <= dst_valid_next;
      if (dst_new) begin
        dst_data_reg <= src_data_reg;
      end
    end
  end

  assign dst_valid = dst_valid_reg;
  assign dst_data  = dst_data_reg;

endmodule
