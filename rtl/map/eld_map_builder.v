// Map builder

`include "eld_defs.vh"

module eld_map_builder #(
    parameter NUM_PORTS = 8
) (
    input wire clk,
    input wire rst,

    // Frame start from the DBA
    input  wire                    map_frame_valid,
    output wire                    map_frame_ready,
    input  wire [ `ELD_PORT_W-1:0] map_frame_port,
    input  wire [`ELD_FRAME_W-1:0] map_frame_number,
    input  wire [             1:0] map_frame_lead,
    input  wire [             1:0] map_frame_win_kind,
    input  wire [  `ELD_ONU_W-1:0] map_frame_win_onu,
    input  wire [  `ELD_POS_W-1:0] map_frame_win_len,
    input  wire                    map_frame_win_continued,
    input  wire                    map_frame_win_rate,
    input  wire [  `ELD_POS_W-1:0] map_frame_usable_end,
    input  wire [  `ELD_POS_W-1:0] map_frame_quiet_start,
    input  wire [  `ELD_POS_W-1:0] map_frame_quiet_len,
    input  wire [             7:0] map_frame_guard,
    output wire                    map_frame_withhold,

    // Grants from DBA pass 2
    input  wire                    map_grant_valid,
    output wire                    map_grant_ready,
    input  wire [`ELD_ALLOC_W-1:0] map_grant_alloc,
    input  wire [  `ELD_ONU_W-1:0] map_grant_onu,
    input  wire [ `ELD_RATE_W-1:0] map_grant_len,
    input  wire [             5:0] map_grant_pre,
    input  wire [             1:0] map_grant_delim,
    input  wire                    map_grant_rate,
    input  wire [  `ELD_EQD_W-1:0] map_grant_eqd,
    input  wire                    map_grant_last,

    // Occupancy of the per-port FIFOs
    input wire [NUM_PORTS*11-1:0] map_fifo_count,
    input wire [NUM_PORTS*13-1:0] tl_fifo_count,

    // Descriptor writes, one port at a time
    output reg                   desc_valid,
    output reg [`ELD_PORT_W-1:0] desc_port,
    output reg [           63:0] desc_data,
    output reg                   desc_to_map,
    output reg                   desc_to_timeline,

    // Descriptor copies for each port's map and timeline FIFOs
    output reg  [NUM_PORTS*64-1:0]    map_desc,
    output reg  [NUM_PORTS*`ELD_TL_W-1:0] tl_desc,

    // Frame results
    output reg                   frame_done,
    output reg [`ELD_PORT_W-1:0] frame_done_port,
    output reg                   frame_done_withheld,

    // Error events
    output wire        ev_valid,
    input  wire        ev_ready,
    output wire [ 3:0] ev_record,
    output wire [ 1:0] ev_sev,
    output wire [ 7:0] ev_ierr,
    output wire [63:0] ev_addr,
    output wire        ev_covered
);

  localparam MAP_FIFO_DEPTH = `ELD_MAP_FIFO_DEPTH;
  localparam TL_FIFO_DEPTH = `ELD_TIMELINE_DEPTH;
  localparam WORST = `ELD_MAP_WORST_ENTRIES;
  localparam [`ELD_POS_W-1:0] FRAME_WORDS = `ELD_FRAME_WORDS;
  localparam [`ELD_POS_W+1:0] REPORT_10G = `ELD_REPORT_WORDS;
  localparam [`ELD_POS_W+1:0] REPORT_25G = `ELD_REPORT_WORDS_25G;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_HEADER = 3'd1;
  localparam [2:0] S_WINDOW = 3'd2;
  localparam [2:0] S_GRANTS = 3'd3;
  localparam [2:0] S_TRIM = 3'd4;
  localparam [2:0] S_QUIET = 3'd5;
  localparam [2:0] S_TRAILER = 3'd6;

  reg  [             2:0] state_reg;
  reg  [             2:0] state_next;

  // Frame parameters
  reg  [ `ELD_PORT_W-1:0] port_reg;
  reg  [`ELD_FRAME_W-1:0] frame_reg;
  reg  [             1:0] lead_reg;
  reg  [             1:0] win_kind_reg;
  reg  [  `ELD_ONU_W-1:0] win_onu_reg;
  reg  [  `ELD_POS_W-1:0] win_len_reg;
  reg                     win_continued_reg;
  reg                     win_rate_reg;
  reg  [  `ELD_POS_W-1:0] usable_end_reg;
  reg  [  `ELD_POS_W-1:0] quiet_start_reg;
  reg  [  `ELD_POS_W-1:0] quiet_len_reg;
  reg  [             7:0] guard_reg;
  reg                     withheld_reg;
  reg                     timeline_ok_reg;

  // Layout state
  reg  [    `ELD_POS_W:0] cursor_reg;
  reg  [  `ELD_ONU_W-1:0] prev_onu_reg;
  reg                     prev_rate_reg;
  reg                     prev_valid_reg;
  reg  [             9:0] alloc_count_reg;
  reg  [             8:0] burst_count_reg;
  reg                     last_seen_reg;

  // Captured grant
  reg                     grant_full_reg;
  reg  [`ELD_ALLOC_W-1:0] grant_alloc_reg;
  reg  [  `ELD_ONU_W-1:0] grant_onu_reg;
  reg  [ `ELD_RATE_W-1:0] grant_len_reg;
  reg  [             5:0] grant_pre_reg;
  reg  [             1:0] grant_delim_reg;
  reg                     grant_rate_reg;
  reg  [  `ELD_EQD_W-1:0] grant_eqd_reg;
  reg  [    `ELD_POS_W:0] grant_overhead_reg;
  reg  [  `ELD_POS_W+1:0] grant_cost_new_reg;
  reg  [  `ELD_POS_W+1:0] grant_cost_old_reg;

  // Pending allocation descriptor after a burst descriptor
  reg                     alloc_pending_reg;
  reg  [            63:0] alloc_desc_reg;

  // Trim path
  reg                     trim_new_reg;
  reg  [  `ELD_POS_W+1:0] trim_alloc_start_reg;
  reg  [  `ELD_POS_W-1:0] trim_burst_start_reg;
  reg  [  `ELD_POS_W+3:0] trim_limit_reg;

  // Error event
  reg                     event_valid_reg;
  reg  [             7:0] event_ierr_reg;
  reg  [            63:0] event_addr_reg;
  reg  [ `ELD_PORT_W-1:0] event_port_reg;

  wire                    event_busy = event_valid_reg && !ev_ready;

  // Select the counts of the requesting port
  wire [            10:0] map_count_sel = map_fifo_count[map_frame_port*11+:11];
  wire [            12:0] tl_count_sel = tl_fifo_count[map_frame_port*13+:13];

  assign map_frame_withhold = (map_count_sel > (MAP_FIFO_DEPTH - WORST)) ||
                              (tl_count_sel > (TL_FIFO_DEPTH - WORST));

  wire frame_accept = map_frame_valid && map_frame_ready;

  // Start the layout after the window's part in this frame; a kind of 3 is no window
  wire                  win_present = (map_frame_win_kind == `ELD_WIN_DISCOVERY) ||
                                      (map_frame_win_kind == `ELD_WIN_RANGING);
  wire [`ELD_POS_W-1:0] win_part = (map_frame_win_len > FRAME_WORDS) ? FRAME_WORDS : map_frame_win_len;
  assign map_frame_ready = (state_reg == S_IDLE) && !event_busy;

  // Accept grants into the capture register
  wire grant_take;
  wire grant_free;
  assign map_grant_ready = (state_reg == S_GRANTS) && !last_seen_reg && (!grant_full_reg || grant_free);
  wire grant_accept = map_grant_valid && map_grant_ready;

  // Plan the captured grant. A change of rate opens a burst, since two runs of
  // one ONU may have read different entries.
  wire plan_new = !prev_valid_reg || (grant_onu_reg != prev_onu_reg) || (grant_rate_reg != prev_rate_reg);
  wire [`ELD_POS_W:0] plan_end_new = cursor_reg + grant_cost_new_reg[`ELD_POS_W:0];
  wire [`ELD_POS_W:0] plan_end_old = cursor_reg + grant_cost_old_reg[`ELD_POS_W:0];
  wire [`ELD_POS_W:0] plan_end = plan_new ? plan_end_new : plan_end_old;
  wire [`ELD_POS_W-1:0] plan_burst_start = cursor_reg[`ELD_POS_W-1:0] + {8'd0, guard_reg};
  wire [`ELD_POS_W+1:0]   plan_alloc_start = {1'b0, cursor_reg} +
                                             (plan_new ? {1'b0, grant_overhead_reg} : {`ELD_POS_W+2{1'b0}});

  // Test base + cost <= limit with one carry chain. The three operands are first reduced to a
  // partial sum and a carry word, so the test does not wait for the cursor addition.
  function fits_within;
    input [`ELD_POS_W+1:0] base;
    input [`ELD_POS_W+1:0] cost;
    input [`ELD_POS_W+1:0] limit;
    reg [`ELD_POS_W+1:0] spare;
    reg [`ELD_POS_W+1:0] partial;
    reg [`ELD_POS_W+1:0] carry;
    reg [`ELD_POS_W+3:0] total;
    begin
      spare       = ~limit;
      partial     = base ^ cost ^ spare;
      carry       = (base & cost) | (base & spare) | (cost & spare);
      total       = {2'b00, partial} + {1'b0, carry, 1'b0};
      fits_within = (total < {2'b01, {(`ELD_POS_W + 2) {1'b0}}});
    end
  endfunction

  // Compare both burst cases at once and pick one late, since plan_new comes from an ONU compare
  wire plan_fits_new = fits_within({1'b0, cursor_reg}, grant_cost_new_reg, {2'b00, usable_end_reg});
  wire plan_fits_old = fits_within({1'b0, cursor_reg}, grant_cost_old_reg, {2'b00, usable_end_reg});
  wire plan_fits = plan_new ? plan_fits_new : plan_fits_old;
  wire                    plan_limit = (alloc_count_reg == `ELD_MAX_ALLOCS_FRAME) ||
                                       (plan_new && (burst_count_reg == `ELD_MAX_BURSTS_FRAME));

  // Discard grants of a withheld frame, since its timeline stays empty
  wire plan_skip = withheld_reg;
  wire plan_go = (state_reg == S_GRANTS) && grant_full_reg && !alloc_pending_reg && !event_busy;
  assign grant_take = plan_go;

  // Hold the captured grant over the trim cycle
  assign grant_free = plan_go && (plan_skip || plan_fits || plan_limit);

  // Trim arithmetic. The end of the usable part less the report is taken
  // with the start, so one subtraction remains ahead of the length compare.
  wire [`ELD_POS_W+3:0] trim_limit_in = {4'b0000, usable_end_reg} -
                                        {2'b00, grant_rate_reg ? REPORT_25G : REPORT_10G};
  // Bit POS_W+2 only widens the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ELD_POS_W+3:0] trim_room = trim_limit_reg - {2'b00, trim_alloc_start_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire trim_room_ok = !trim_room[`ELD_POS_W+3];
  wire [`ELD_POS_W+1:0] trim_len = trim_room[`ELD_POS_W+1:0];
  wire trim_keep = trim_room_ok && (trim_len >= `ELD_MIN_GRANT_FLOOR);

  // Build descriptors
  function [63:0] burst_desc;
    input [`ELD_ONU_W-1:0] onu;
    input [`ELD_POS_W-1:0] start;
    input [5:0] pre;
    input [1:0] delim;
    input rate;
    input [`ELD_EQD_W-1:0] eqd;
    begin
      burst_desc = 64'd0;
      burst_desc[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB] = `ELD_DESC_BURST;
      burst_desc[`ELD_BST_ONU_MSB:`ELD_BST_ONU_LSB] = onu;
      burst_desc[`ELD_BST_START_MSB:`ELD_BST_START_LSB] = start;
      burst_desc[`ELD_BST_PRE_MSB:`ELD_BST_PRE_LSB] = pre;
      burst_desc[`ELD_BST_DELIM_MSB:`ELD_BST_DELIM_LSB] = delim;
      burst_desc[`ELD_BST_RATE] = rate;
      burst_desc[`ELD_BST_EQD_MSB:`ELD_BST_EQD_LSB] = eqd;
    end
  endfunction

  function [63:0] alloc_desc;
    input [`ELD_ALLOC_W-1:0] alloc;
    input [`ELD_POS_W-1:0] start;
    input [`ELD_RATE_W-1:0] len;
    begin
      alloc_desc = 64'd0;
      alloc_desc[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB] = `ELD_DESC_ALLOC;
      alloc_desc[`ELD_ALC_ALLOC_MSB:`ELD_ALC_ALLOC_LSB] = alloc;
      alloc_desc[`ELD_ALC_START_MSB:`ELD_ALC_START_LSB] = start;
      alloc_desc[`ELD_ALC_LEN_MSB:`ELD_ALC_LEN_LSB] = len;
    end
  endfunction

  function [63:0] window_desc;
    input [1:0] kind;
    input [`ELD_ONU_W-1:0] onu;
    input [`ELD_POS_W-1:0] start;
    input [`ELD_POS_W-1:0] len;
    input continued;
    input rate;
    begin
      window_desc = 64'd0;
      window_desc[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB] = `ELD_DESC_WINDOW;
      window_desc[`ELD_WIN_KIND_MSB:`ELD_WIN_KIND_LSB] = kind;
      window_desc[`ELD_WIN_ONU_MSB:`ELD_WIN_ONU_LSB] = onu;
      window_desc[`ELD_WIN_CONTINUED] = continued;
      window_desc[`ELD_WIN_RATE] = rate;
      window_desc[`ELD_WIN_START_MSB:`ELD_WIN_START_LSB] = start;
      window_desc[`ELD_WIN_LEN_MSB:`ELD_WIN_LEN_LSB] = len;
    end
  endfunction

  // Keep only what the supervisor reads of a descriptor
  function [`ELD_TL_W-1:0] timeline_entry;
    input [63:0] desc;
    begin
      case (desc[`ELD_DESC_TYPE_MSB:`ELD_DESC_TYPE_LSB])
        `ELD_DESC_BURST: begin
          timeline_entry = {
            desc[`ELD_BST_RATE],
            1'b1,
            desc[`ELD_BST_ONU_MSB:`ELD_BST_ONU_LSB],
            desc[`ELD_BST_START_MSB:`ELD_BST_START_LSB],
            desc[`ELD_BST_PRE_MSB:`ELD_BST_PRE_LSB],
            desc[`ELD_BST_DELIM_MSB:`ELD_BST_DELIM_LSB],
            desc[`ELD_BST_EQD_MSB:`ELD_BST_EQD_LSB]
          };
        end
        `ELD_DESC_HEADER: begin
          timeline_entry = {
            1'b0,
            1'b0,
            `ELD_TL_HEADER,
            15'd0,
            desc[`ELD_HDR_WITHHELD],
            desc[`ELD_HDR_FRAME_MSB:`ELD_HDR_FRAME_LSB]
          };
        end
        `ELD_DESC_WINDOW: begin
          timeline_entry = {
            desc[`ELD_WIN_RATE],
            1'b0,
            `ELD_TL_WINDOW,
            5'd0,
            desc[`ELD_WIN_KIND_MSB:`ELD_WIN_KIND_LSB],
            desc[`ELD_WIN_CONTINUED],
            desc[`ELD_WIN_ONU_MSB:`ELD_WIN_ONU_LSB],
            desc[`ELD_WIN_START_MSB:`ELD_WIN_START_LSB],
            desc[`ELD_WIN_LEN_MSB:`ELD_WIN_LEN_LSB]
          };
        end
        `ELD_DESC_ALLOC: begin
          timeline_entry = {
            1'b0,
            1'b0,
            `ELD_TL_ALLOC,
            6'd0,
            desc[`ELD_ALC_ALLOC_MSB:`ELD_ALC_ALLOC_LSB],
            desc[`ELD_ALC_START_MSB:`ELD_ALC_START_LSB],
            desc[`ELD_ALC_LEN_MSB:`ELD_ALC_LEN_LSB]
          };
        end
        default: begin
          timeline_entry = {2'b00, `ELD_TL_TRAILER, 48'd0};
        end
      endcase
    end
  endfunction

  wire [63:0] header_desc = {`ELD_DESC_HEADER, port_reg, withheld_reg, lead_reg, 22'd0, frame_reg};
  wire [63:0] trailer_desc = {
    `ELD_DESC_TRAILER,
    2'b00,
    alloc_count_reg,
    7'd0,
    burst_count_reg,
    16'd0,
    cursor_reg[`ELD_POS_W-1:0]
  };

  // Sequence the frame
  always @* begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE:    if (frame_accept) state_next = S_HEADER;
      S_HEADER:  state_next = (win_kind_reg != 2'd0) ? S_WINDOW : S_GRANTS;
      S_WINDOW:  state_next = S_GRANTS;
      S_GRANTS: begin
        if (plan_go && !plan_skip && !plan_fits && !plan_limit) state_next = S_TRIM;
        else if (last_seen_reg && !grant_full_reg && !alloc_pending_reg) state_next = S_QUIET;
      end
      S_TRIM:    if (!event_busy) state_next = S_GRANTS;
      S_QUIET:   state_next = S_TRAILER;
      S_TRAILER: state_next = S_IDLE;
      default:   state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Latch frame parameters
  always @(posedge clk) begin
    if (rst) begin
      port_reg          <= {`ELD_PORT_W{1'b0}};
      frame_reg         <= {`ELD_FRAME_W{1'b0}};
      lead_reg          <= 2'd0;
      win_kind_reg      <= 2'd0;
      win_onu_reg       <= {`ELD_ONU_W{1'b0}};
      win_len_reg       <= {`ELD_POS_W{1'b0}};
      win_continued_reg <= 1'b0;
      win_rate_reg      <= `ELD_RATE_10G;
      usable_end_reg    <= {`ELD_POS_W{1'b0}};
      quiet_start_reg   <= {`ELD_POS_W{1'b0}};
      quiet_len_reg     <= {`ELD_POS_W{1'b0}};
      guard_reg         <= 8'd0;
      withheld_reg      <= 1'b0;
      timeline_ok_reg   <= 1'b0;
    end else if (frame_accept) begin
      port_reg          <= map_frame_port;
      frame_reg         <= map_frame_number;
      lead_reg          <= map_frame_lead;
      win_kind_reg      <= win_present ? map_frame_win_kind : `ELD_WIN_QUIET;
      win_onu_reg       <= map_frame_win_onu;
      win_len_reg       <= win_present ? map_frame_win_len : {`ELD_POS_W{1'b0}};
      win_continued_reg <= win_present && map_frame_win_continued;
      win_rate_reg      <= win_present && map_frame_win_rate;
      usable_end_reg    <= map_frame_usable_end;
      quiet_start_reg   <= map_frame_quiet_start;
      quiet_len_reg     <= map_frame_quiet_len;
      guard_reg         <= map_frame_guard;
      withheld_reg      <= map_frame_withhold;
      timeline_ok_reg   <= (tl_count_sel <= (TL_FIFO_DEPTH - 3));
    end
  end

  // Capture grants and precompute their costs
  wire [`ELD_POS_W:0]   grant_overhead_in = {9'd0, guard_reg} + {11'd0, map_grant_pre} +
                                            {15'd0, map_grant_delim} + 17'd1;
  wire [`ELD_POS_W+1:0] grant_cost_in = {2'b00, map_grant_len} + (map_grant_rate ? REPORT_25G : REPORT_10G);

  always @(posedge clk) begin
    if (rst) begin
      grant_full_reg     <= 1'b0;
      grant_alloc_reg    <= {`ELD_ALLOC_W{1'b0}};
      grant_onu_reg      <= {`ELD_ONU_W{1'b0}};
      grant_len_reg      <= {`ELD_RATE_W{1'b0}};
      grant_pre_reg      <= 6'd0;
      grant_delim_reg    <= 2'd0;
      grant_rate_reg     <= `ELD_RATE_10G;
      grant_eqd_reg      <= {`ELD_EQD_W{1'b0}};
      grant_overhead_reg <= {`ELD_POS_W + 1{1'b0}};
      grant_cost_new_reg <= {`ELD_POS_W + 2{1'b0}};
      grant_cost_old_reg <= {`ELD_POS_W + 2{1'b0}};
    end else begin
      if (grant_accept && (map_grant_len != {`ELD_RATE_W{1'b0}})) begin
        grant_full_reg     <= 1'b1;
        grant_alloc_reg    <= map_grant_alloc;
        grant_onu_reg      <= map_grant_onu;
        grant_len_reg      <= map_grant_len;
        grant_pre_reg      <= map_grant_pre;
        grant_delim_reg    <= map_grant_delim;
        grant_rate_reg     <= map_grant_rate;
        grant_eqd_reg      <= map_grant_eqd;
        grant_overhead_reg <= grant_overhead_in;
        grant_cost_new_reg <= {1'b0, grant_overhead_in} + grant_cost_in;
        grant_cost_old_reg <= grant_cost_in;
      end else if (grant_take) begin
        grant_full_reg <= 1'b0;
      end
    end
  end

  // Track the last grant flag
  always @(posedge clk) begin
    if (rst || frame_accept) begin
      last_seen_reg <= 1'b0;
    end else if (grant_accept && map_grant_last) begin
      last_seen_reg <= 1'b1;
    end
  end

  // Advance the layout
  always @(posedge clk) begin
    if (rst) begin
      cursor_reg           <= {`ELD_POS_W + 1{1'b0}};
      prev_onu_reg         <= {`ELD_ONU_W{1'b0}};
      prev_rate_reg        <= `ELD_RATE_10G;
      prev_valid_reg       <= 1'b0;
      alloc_count_reg      <= 10'd0;
      burst_count_reg      <= 9'd0;
      alloc_pending_reg    <= 1'b0;
      alloc_desc_reg       <= 64'd0;
      trim_new_reg         <= 1'b0;
      trim_alloc_start_reg <= {`ELD_POS_W + 2{1'b0}};
      trim_burst_start_reg <= {`ELD_POS_W{1'b0}};
      trim_limit_reg       <= {`ELD_POS_W + 4{1'b0}};
    end else if (frame_accept) begin
      cursor_reg        <= {1'b0, win_present ? win_part : {`ELD_POS_W{1'b0}}};
      prev_valid_reg    <= 1'b0;
      alloc_count_reg   <= 10'd0;
      burst_count_reg   <= 9'd0;
      alloc_pending_reg <= 1'b0;
    end else begin
      if (alloc_pending_reg) begin
        alloc_pending_reg <= 1'b0;
      end

      if (plan_go && !plan_skip && !plan_limit && plan_fits) begin
        cursor_reg      <= plan_end;
        prev_onu_reg    <= grant_onu_reg;
        prev_rate_reg   <= grant_rate_reg;
        prev_valid_reg  <= 1'b1;
        alloc_count_reg <= alloc_count_reg + 10'd1;
        if (plan_new) begin
          burst_count_reg <= burst_count_reg + 9'd1;
          alloc_pending_reg <= 1'b1;
          alloc_desc_reg <= alloc_desc(
              grant_alloc_reg, plan_alloc_start[`ELD_POS_W-1:0], grant_len_reg
          );
        end
      end

      if (plan_go && !plan_skip && !plan_limit && !plan_fits) begin
        trim_new_reg         <= plan_new;
        trim_alloc_start_reg <= plan_alloc_start;
        trim_burst_start_reg <= plan_burst_start;
        trim_limit_reg       <= trim_limit_in;
      end

      // Place a trimmed grant, or drop it when too little room is left
      if ((state_reg == S_TRIM) && !event_busy && trim_keep) begin
        cursor_reg      <= {1'b0, usable_end_reg};
        prev_onu_reg    <= grant_onu_reg;
        prev_rate_reg   <= grant_rate_reg;
        prev_valid_reg  <= 1'b1;
        alloc_count_reg <= alloc_count_reg + 10'd1;
        if (trim_new_reg) begin
          burst_count_reg <= burst_count_reg + 9'd1;
          alloc_pending_reg <= 1'b1;
          alloc_desc_reg <= alloc_desc(
              grant_alloc_reg, trim_alloc_start_reg[`ELD_POS_W-1:0], trim_len[`ELD_RATE_W-1:0]
          );
        end
      end
    end
  end

  // Choose the descriptor of this cycle
  reg        desc_emit;
  reg [63:0] desc_next;

  always @* begin
    desc_emit = 1'b0;
    desc_next = 64'd0;
    case (state_reg)
      S_HEADER: begin
        desc_emit = 1'b1;
        desc_next = header_desc;
      end
      S_WINDOW: begin
        desc_emit = 1'b1;
        desc_next = window_desc(
          win_kind_reg,
          win_onu_reg,
          {`ELD_POS_W{1'b0}},
          win_len_reg,
          win_continued_reg,
          win_rate_reg
        );
      end
      S_GRANTS: begin
        desc_emit = alloc_pending_reg || (plan_go && !plan_skip && !plan_limit && plan_fits);
        if (alloc_pending_reg) begin
          desc_next = alloc_desc_reg;
        end else if (plan_new) begin
          desc_next = burst_desc(
            grant_onu_reg,
            plan_burst_start,
            grant_pre_reg,
            grant_delim_reg,
            grant_rate_reg,
            grant_eqd_reg
          );
        end else begin
          desc_next = alloc_desc(grant_alloc_reg, plan_alloc_start[`ELD_POS_W-1:0], grant_len_reg);
        end
      end
      S_TRIM: begin
        desc_emit = !event_busy && trim_keep;
        if (trim_new_reg) begin
          desc_next = burst_desc(
            grant_onu_reg,
            trim_burst_start_reg,
            grant_pre_reg,
            grant_delim_reg,
            grant_rate_reg,
            grant_eqd_reg
          );
        end else begin
          desc_next = alloc_desc(grant_alloc_reg, trim_alloc_start_reg[`ELD_POS_W-1:0],
                                 trim_len[`ELD_RATE_W-1:0]);
        end
      end
      S_QUIET: begin
        desc_emit = 1'b1;
        desc_next = window_desc(`ELD_WIN_QUIET, {`ELD_ONU_W{1'b0}}, quiet_start_reg, quiet_len_reg,
                                1'b0, `ELD_RATE_10G);
      end
      S_TRAILER: begin
        desc_emit = 1'b1;
        desc_next = trailer_desc;
      end
      default: begin
        desc_emit = 1'b0;
      end
    endcase
  end

  // Emit one descriptor per cycle
  always @(posedge clk) begin
    if (rst) begin
      desc_valid       <= 1'b0;
      desc_port        <= {`ELD_PORT_W{1'b0}};
      desc_data        <= 64'd0;
      desc_to_map      <= 1'b0;
      desc_to_timeline <= 1'b0;
    end else begin
      desc_valid       <= desc_emit;
      desc_port        <= port_reg;
      desc_to_map      <= !withheld_reg;
      desc_to_timeline <= !withheld_reg || timeline_ok_reg;
      if (desc_emit) begin
        desc_data <= desc_next;
      end
    end
  end

  // Load the copies of the frame's port on every cycle of the frame, emitted or not, so
  // that their enables come straight from registers. A copy is only read on the cycle after
  // an emit, and one shared register could not drive the write data of every port's RAMs.
  genvar copy_port;
  generate
    for (copy_port = 0; copy_port < NUM_PORTS; copy_port = copy_port + 1) begin : g_copy
      localparam [`ELD_PORT_W-1:0] PORT_ID = copy_port;

      always @(posedge clk) begin
        if ((port_reg == PORT_ID) && !withheld_reg) begin
          map_desc[copy_port*64+:64] <= desc_next;
        end
        if ((port_reg == PORT_ID) && (!withheld_reg || timeline_ok_reg)) begin
          tl_desc[copy_port*`ELD_TL_W+:`ELD_TL_W] <= timeline_entry(desc_next);
        end
      end
    end
  endgenerate

  // Report frame completion
  always @(posedge clk) begin
    if (rst) begin
      frame_done          <= 1'b0;
      frame_done_port     <= {`ELD_PORT_W{1'b0}};
      frame_done_withheld <= 1'b0;
    end else begin
      frame_done          <= (state_reg == S_TRAILER);
      frame_done_port     <= port_reg;
      frame_done_withheld <= withheld_reg;
    end
  end

  // Raise withheld and trimmed events
  always @(posedge clk) begin
    if (rst) begin
      event_valid_reg <= 1'b0;
      event_ierr_reg  <= 8'd0;
      event_addr_reg  <= 64'd0;
      event_port_reg  <= {`ELD_PORT_W{1'b0}};
    end else begin
      if (event_valid_reg && ev_ready) begin
        event_valid_reg <= 1'b0;
      end
      if (frame_accept && map_frame_withhold) begin
        event_valid_reg <= 1'b1;
        event_ierr_reg  <= `ELD_IERR_MAP_WITHHELD;
        event_addr_reg  <= {32'd0, map_frame_number};
        event_port_reg  <= map_frame_port;
      end else if ((plan_go && !plan_skip && plan_limit) || ((state_reg == S_TRIM) && !event_busy)) begin
        event_valid_reg <= 1'b1;
        event_ierr_reg  <= `ELD_IERR_MAP_TRIMMED;
        event_addr_reg  <= {48'd0, 3'd0, port_reg, grant_alloc_reg};
        event_port_reg  <= port_reg;
      end
    end
  end

  assign ev_valid   = event_valid_reg;
  assign ev_record  = {1'b0, event_port_reg};
  assign ev_sev     = `ELD_SEV_UE;
  assign ev_ierr    = event_ierr_reg;
  assign ev_addr    = event_addr_reg;
  assign ev_covered = 1'b0;

endmodule
