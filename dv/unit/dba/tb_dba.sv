// DBA engine testbench

`include "eld_defs.vh"

module tb_dba #(
    parameter int NUM_PORTS       = 2,
    parameter int ONUS_PER_PORT   = 32,
    parameter int ALLOCS_PER_PORT = 64,
    parameter bit FULL_SIZE       = 1'b0
);

  localparam int N = ALLOCS_PER_PORT;
  localparam int NO = ONUS_PER_PORT;
  localparam int TOTAL = NUM_PORTS * N;
  localparam int INDEX_W = $clog2(ALLOCS_PER_PORT);
  localparam int FRAME_WORDS = 38880;
  localparam int GSINCE_MAX = 4194303;
  localparam int GRANT_UNKNOWN = 65535;
  // Frames of its rate that a credit holds, and frames of the assured rate in a lost report's floor
  localparam int CREDIT_FRAMES = 4;
  localparam int FLOOR_FRAMES = 4;
  localparam int PASS_CYCLE_LIMIT = 48000;
  localparam int STATE_W = 219;
  // Faults of the suppressed cases
  localparam int SUPP_NONE = 0;
  localparam int SUPP_REPORT = 1;
  localparam int SUPP_SLA = 2;
  localparam int SUPP_DISABLED = 3;
  localparam int SUPP_NOT_OWED = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst;
  always #1 clk = !clk;

  // Pass control
  logic                    frame_tick;
  logic                    pass_start;
  logic [            31:0] frame_number;
  logic [             1:0] map_lead;
  logic [   NUM_PORTS-1:0] port_active;
  logic [16*NUM_PORTS-1:0] port_capacity;
  logic [ 8*NUM_PORTS-1:0] port_guard;
  logic [16*NUM_PORTS-1:0] port_min_grant;
  logic [ 4*NUM_PORTS-1:0] port_age_limit;
  logic [            15:0] quiet_words;
  logic [ 2*NUM_PORTS-1:0] window_kind;
  logic [ 8*NUM_PORTS-1:0] window_onu;
  logic [16*NUM_PORTS-1:0] window_length;
  logic [   NUM_PORTS-1:0] window_rate;
  logic [32*NUM_PORTS-1:0] barrier_frame;

  // Tables
  logic                    sla_rd_valid;
  logic                    sla_rd_ready;
  logic [             2:0] sla_rd_port;
  logic [             9:0] sla_rd_index;
  logic                    sla_rsp_valid;
  logic [            95:0] sla_rsp_data;
  logic                    sla_rsp_ue;
  logic                    rpt_rd_valid;
  logic                    rpt_rd_ready;
  logic [             2:0] rpt_rd_port;
  logic [             9:0] rpt_rd_index;
  logic                    rpt_rd_slot;
  logic                    rpt_rsp_valid;
  logic [            31:0] rpt_rsp_data;
  logic                    rpt_rsp_ue;
  logic                    state_rd_valid;
  logic                    state_rd_ready;
  logic [             2:0] state_rd_port;
  logic [             9:0] state_rd_index;
  logic                    state_rsp_valid;
  logic [   STATE_W-1:0] state_rsp_data;
  logic                    state_rsp_ue;
  logic                    state_wr_valid;
  logic                    state_wr_ready;
  logic [             2:0] state_wr_port;
  logic [             9:0] state_wr_index;
  logic [   STATE_W-1:0] state_wr_data;
  logic                    onu_rd_valid;
  logic                    onu_rd_ready;
  logic [             2:0] onu_rd_port;
  logic [             7:0] onu_rd_index;
  logic                    onu_rsp_valid;
  logic [            31:0] onu_rsp_data;
  logic                    onu_rsp_ue;
  logic                    hint_rd_valid;
  logic                    hint_rd_ready;
  logic [             2:0] hint_rd_port;
  logic [             9:0] hint_rd_index;
  logic                    hint_rd_slot;
  logic                    hint_rsp_valid;
  logic [            31:0] hint_rsp_data;
  logic                    hint_rsp_ue;
  logic [             1:0] hint_write_pending;
  logic                    hint_pass_enable;
  logic                    pass_hint_slot;
  logic                    pass_hint_active;

  // Map builder
  logic                    map_frame_valid;
  logic                    map_frame_ready;
  logic [             2:0] map_frame_port;
  logic [            31:0] map_frame_number;
  logic [             1:0] map_frame_lead;
  logic [             1:0] map_frame_window_kind;
  logic [             7:0] map_frame_window_onu;
  logic [            15:0] map_frame_window_length;
  logic                    map_frame_window_continued;
  logic                    map_frame_window_rate;
  logic [   NUM_PORTS-1:0] port_hold;
  logic [   NUM_PORTS-1:0] port_stale;
  logic [            15:0] map_frame_usable_end;
  logic [            15:0] map_frame_quiet_start;
  logic [            15:0] map_frame_quiet_length;
  logic [             7:0] map_frame_guard;
  logic                    map_frame_withhold;
  logic                    map_grant_valid;
  logic                    map_grant_ready;
  logic [             9:0] map_grant_alloc;
  logic [             7:0] map_grant_onu;
  logic [            15:0] map_grant_len;
  logic [             5:0] map_grant_preamble;
  logic [             1:0] map_grant_delim;
  logic                    map_grant_rate;
  logic [            17:0] map_grant_eqd;
  logic                    map_grant_last;

  // Status and events
  logic                    pass_running;
  logic [            31:0] pass_cycles_last;
  logic [            31:0] pass_cycles_max;
  logic [            31:0] pass_count;
  logic [            15:0] overrun_count;
  logic [10*NUM_PORTS-1:0] rotation;
  logic [            31:0] hint_used_last;
  logic [            31:0] hint_used_total;
  logic [            31:0] hint_ignored;
  logic                    ev_valid;
  logic                    ev_ready;
  logic [             3:0] ev_record;
  logic [             1:0] ev_sev;
  logic [             7:0] ev_ierr;
  logic [            63:0] ev_addr;
  logic                    ev_covered;

  eld_dba #(
      .NUM_PORTS      (NUM_PORTS),
      .ONUS_PER_PORT  (ONUS_PER_PORT),
      .ALLOCS_PER_PORT(ALLOCS_PER_PORT)
  ) u_dut (
      .clk                    (clk),
      .rst                    (rst),
      .frame_tick             (frame_tick),
      .pass_start             (pass_start),
      .frame_number           (frame_number),
      .map_lead               (map_lead),
      .port_active            (port_active),
      .port_capacity          (port_capacity),
      .port_guard             (port_guard),
      .port_min_grant         (port_min_grant),
      .port_age_limit         (port_age_limit),
      .quiet_words            (quiet_words),
      .window_kind            (window_kind),
      .window_onu             (window_onu),
      .window_length          (window_length),
      .window_rate            (window_rate),
      .barrier_frame          (barrier_frame),
      .sla_rd_valid           (sla_rd_valid),
      .sla_rd_ready           (sla_rd_ready),
      .sla_rd_port            (sla_rd_port),
      .sla_rd_index           (sla_rd_index),
      .sla_rsp_valid          (sla_rsp_valid),
      .sla_rsp_data           (sla_rsp_data),
      .sla_rsp_ue             (sla_rsp_ue),
      .rpt_rd_valid           (rpt_rd_valid),
      .rpt_rd_ready           (rpt_rd_ready),
      .rpt_rd_port            (rpt_rd_port),
      .rpt_rd_index           (rpt_rd_index),
      .rpt_rd_slot            (rpt_rd_slot),
      .rpt_rsp_valid          (rpt_rsp_valid),
      .rpt_rsp_data           (rpt_rsp_data),
      .rpt_rsp_ue             (rpt_rsp_ue),
      .state_rd_valid         (state_rd_valid),
      .state_rd_ready         (state_rd_ready),
      .state_rd_port          (state_rd_port),
      .state_rd_index         (state_rd_index),
      .state_rsp_valid        (state_rsp_valid),
      .state_rsp_data         (state_rsp_data),
      .state_rsp_ue           (state_rsp_ue),
      .state_wr_valid         (state_wr_valid),
      .state_wr_ready         (state_wr_ready),
      .state_wr_port          (state_wr_port),
      .state_wr_index         (state_wr_index),
      .state_wr_data          (state_wr_data),
      .onu_rd_valid           (onu_rd_valid),
      .onu_rd_ready           (onu_rd_ready),
      .onu_rd_port            (onu_rd_port),
      .onu_rd_index           (onu_rd_index),
      .onu_rsp_valid          (onu_rsp_valid),
      .onu_rsp_data           (onu_rsp_data),
      .onu_rsp_ue             (onu_rsp_ue),
      .hint_rd_valid          (hint_rd_valid),
      .hint_rd_ready          (hint_rd_ready),
      .hint_rd_port           (hint_rd_port),
      .hint_rd_index          (hint_rd_index),
      .hint_rd_slot           (hint_rd_slot),
      .hint_rsp_valid         (hint_rsp_valid),
      .hint_rsp_data          (hint_rsp_data),
      .hint_rsp_ue            (hint_rsp_ue),
      .hint_write_pending     (hint_write_pending),
      .hint_pass_enable       (hint_pass_enable),
      .pass_hint_slot         (pass_hint_slot),
      .pass_hint_active       (pass_hint_active),
      .map_frame_valid        (map_frame_valid),
      .map_frame_ready        (map_frame_ready),
      .map_frame_port         (map_frame_port),
      .map_frame_number       (map_frame_number),
      .map_frame_lead         (map_frame_lead),
      .map_frame_window_kind  (map_frame_window_kind),
      .map_frame_window_onu   (map_frame_window_onu),
      .map_frame_window_length(map_frame_window_length),
      .map_frame_window_continued(map_frame_window_continued),
      .map_frame_window_rate  (map_frame_window_rate),
      .map_frame_usable_end   (map_frame_usable_end),
      .map_frame_quiet_start  (map_frame_quiet_start),
      .map_frame_quiet_length (map_frame_quiet_length),
      .map_frame_guard        (map_frame_guard),
      .map_frame_withhold     (map_frame_withhold),
      .map_grant_valid        (map_grant_valid),
      .map_grant_ready        (map_grant_ready),
      .map_grant_alloc        (map_grant_alloc),
      .map_grant_onu          (map_grant_onu),
      .map_grant_len          (map_grant_len),
      .map_grant_preamble     (map_grant_preamble),
      .map_grant_delim        (map_grant_delim),
      .map_grant_rate         (map_grant_rate),
      .map_grant_eqd          (map_grant_eqd),
      .map_grant_last         (map_grant_last),
      .pass_running           (pass_running),
      .port_hold              (port_hold),
      .port_stale             (port_stale),
      .pass_cycles_last       (pass_cycles_last),
      .pass_cycles_max        (pass_cycles_max),
      .pass_count             (pass_count),
      .overrun_count          (overrun_count),
      .rotation               (rotation),
      .hint_used_last         (hint_used_last),
      .hint_used_total        (hint_used_total),
      .hint_ignored           (hint_ignored),
      .ev_valid               (ev_valid),
      .ev_ready               (ev_ready),
      .ev_record              (ev_record),
      .ev_sev                 (ev_sev),
      .ev_ierr                (ev_ierr),
      .ev_addr                (ev_addr),
      .ev_covered             (ev_covered)
  );

  // Checkers
  `include "eld_dba_binds.svh"

  // ------------------------------------------------------------------
  // Table models
  // ------------------------------------------------------------------

  logic [ 95:0] sla_mem           [       TOTAL];
  bit           sla_bad           [       TOTAL];
  logic [ 31:0] rpt_mem           [           2] [TOTAL];
  bit           rpt_bad           [           2] [TOTAL];
  logic [STATE_W-1:0] st_mem      [       TOTAL];
  bit           st_bad            [       TOTAL];
  logic [ 31:0] hint_mem          [           2] [TOTAL];
  bit           hint_bad          [           2] [TOTAL];
  logic [ 31:0] onu_mem           [NUM_PORTS*NO];
  bit           onu_bad           [NUM_PORTS*NO];
  // Hints admitted before the tick that reach the table only when the pass
  // already runs, with their write pending until then
  typedef struct {
    int slot;
    int index;
    logic [31:0] value;
  } late_hint_t;
  late_hint_t   late_hints        [$];
  int           late_hold;
  bit           other_pending;
  bit           late_released;
  // Entries as the model reads them, and whether each read flips the rate
  logic [ 31:0] onu_view          [NUM_PORTS*NO];
  bit           flip_rate;

  int           sla_reads         [       TOTAL];
  int           rpt_reads         [       TOTAL];
  int           st_reads          [       TOTAL];
  int           st_writes         [       TOTAL];
  int           onu_reads         [   NUM_PORTS] [    $];
  int           wrong_slot_reads;
  int           hint_reads        [       TOTAL];
  int           wrong_hint_slot_reads;

  int           stall_sla;
  int           stall_rpt_rd;
  int           stall_hint_rd;
  int           stall_state_rd;
  int           stall_onu;
  int           stall_state_wr;
  int           stall_frame;
  int           stall_grant;
  int           stall_ev;
  bit           expected_slot;
  bit           expected_hint_slot;

  logic [  2:0] sla_pipe_valid;
  logic [ 95:0] sla_pipe_data     [           3];
  logic [  2:0] sla_pipe_ue;
  logic [  2:0] rpt_pipe_valid;
  logic [ 31:0] rpt_pipe_data     [           3];
  logic [  2:0] rpt_pipe_ue;
  logic [  2:0] st_pipe_valid;
  logic [STATE_W-1:0] st_pipe_data [           3];
  logic [  2:0] st_pipe_ue;
  logic [  2:0] hint_pipe_valid;
  logic [ 31:0] hint_pipe_data    [           3];
  logic [  2:0] hint_pipe_ue;
  logic [  2:0] onu_pipe_valid;
  logic [ 31:0] onu_pipe_data     [           3];
  logic [  2:0] onu_pipe_ue;

  function automatic logic [255:0] garbage();
    return {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  function automatic bit ready_draw(int stall_percent);
    return ($urandom_range(99) >= stall_percent);
  endfunction

  // Answer each read exactly three cycles after it is accepted
  always @(posedge clk) begin
    int index;
    sla_rd_ready   <= ready_draw(stall_sla);
    rpt_rd_ready   <= ready_draw(stall_rpt_rd);
    state_rd_ready <= ready_draw(stall_state_rd);
    onu_rd_ready   <= ready_draw(stall_onu);
    hint_rd_ready  <= ready_draw(stall_hint_rd);
    for (int stage = 2; stage > 0; stage--) begin
      sla_pipe_data[stage] <= sla_pipe_data[stage-1];
      hint_pipe_data[stage] <= hint_pipe_data[stage-1];
      rpt_pipe_data[stage] <= rpt_pipe_data[stage-1];
      st_pipe_data[stage]  <= st_pipe_data[stage-1];
      onu_pipe_data[stage] <= onu_pipe_data[stage-1];
    end
    sla_pipe_ue <= {sla_pipe_ue[1:0], 1'b0};
    rpt_pipe_ue <= {rpt_pipe_ue[1:0], 1'b0};
    st_pipe_ue  <= {st_pipe_ue[1:0], 1'b0};
    onu_pipe_ue <= {onu_pipe_ue[1:0], 1'b0};
    hint_pipe_ue <= {hint_pipe_ue[1:0], 1'b0};
    if (rst) begin
      hint_pipe_valid <= '0;
      sla_pipe_valid <= '0;
      rpt_pipe_valid <= '0;
      st_pipe_valid  <= '0;
      onu_pipe_valid <= '0;
    end else begin
      sla_pipe_valid <= {sla_pipe_valid[1:0], sla_rd_valid && sla_rd_ready};
      rpt_pipe_valid <= {rpt_pipe_valid[1:0], rpt_rd_valid && rpt_rd_ready};
      st_pipe_valid  <= {st_pipe_valid[1:0], state_rd_valid && state_rd_ready};
      onu_pipe_valid <= {onu_pipe_valid[1:0], onu_rd_valid && onu_rd_ready};
      hint_pipe_valid <= {hint_pipe_valid[1:0], hint_rd_valid && hint_rd_ready};
      if (hint_rd_valid && hint_rd_ready) begin
        index = int'(hint_rd_port) * N + int'(hint_rd_index);
        if (hint_rd_slot != expected_hint_slot) wrong_hint_slot_reads++;
        hint_pipe_data[0] <= hint_bad[hint_rd_slot][index] ? garbage() : hint_mem[hint_rd_slot][index];
        hint_pipe_ue[0]   <= hint_bad[hint_rd_slot][index];
        hint_reads[index]++;

        // The hint table empties the slot after the read, as the report table does
        hint_mem[hint_rd_slot][index] <= '0;
        hint_bad[hint_rd_slot][index] <= 1'b0;
      end
      if (sla_rd_valid && sla_rd_ready) begin
        index = int'(sla_rd_port) * N + int'(sla_rd_index);
        sla_pipe_data[0] <= sla_bad[index] ? garbage() : sla_mem[index];
        sla_pipe_ue[0]   <= sla_bad[index];
        sla_reads[index]++;
      end
      if (rpt_rd_valid && rpt_rd_ready) begin
        index = int'(rpt_rd_port) * N + int'(rpt_rd_index);
        if (rpt_rd_slot != expected_slot) wrong_slot_reads++;
        rpt_pipe_data[0] <= rpt_bad[rpt_rd_slot][index] ? garbage() : rpt_mem[rpt_rd_slot][index];
        rpt_pipe_ue[0]   <= rpt_bad[rpt_rd_slot][index];
        rpt_reads[index]++;

        // The table empties the slot after the read
        rpt_mem[rpt_rd_slot][index] <= '0;
        rpt_bad[rpt_rd_slot][index] <= 1'b0;
      end
      if (state_rd_valid && state_rd_ready) begin
        index = int'(state_rd_port) * N + int'(state_rd_index);
        st_pipe_data[0] <= st_bad[index] ? garbage() : st_mem[index];
        st_pipe_ue[0]   <= st_bad[index];
        st_reads[index]++;
      end
      if (onu_rd_valid && onu_rd_ready) begin
        index = int'(onu_rd_port) * NO + int'(onu_rd_index);
        onu_pipe_data[0] <= onu_bad[index] ? garbage() : onu_mem[index];
        onu_pipe_ue[0]   <= onu_bad[index];
        onu_reads[onu_rd_port].push_back(int'(onu_rd_index));

        // Change the entry's rate after each read, as a host write between runs would
        if (flip_rate) onu_mem[index][27] <= !onu_mem[index][27];
      end
    end
  end

  assign sla_rsp_valid = sla_pipe_valid[2];
  assign sla_rsp_data = sla_pipe_data[2];
  assign sla_rsp_ue = sla_pipe_ue[2];
  assign rpt_rsp_valid = rpt_pipe_valid[2];
  assign rpt_rsp_data = rpt_pipe_data[2];
  assign rpt_rsp_ue = rpt_pipe_ue[2];
  assign state_rsp_valid = st_pipe_valid[2];
  assign state_rsp_data = st_pipe_data[2];
  assign state_rsp_ue = st_pipe_ue[2];
  assign hint_rsp_valid = hint_pipe_valid[2];
  assign hint_rsp_data = hint_pipe_data[2];
  assign hint_rsp_ue = hint_pipe_ue[2];
  assign onu_rsp_valid = onu_pipe_valid[2];
  assign onu_rsp_data = onu_pipe_data[2];
  assign onu_rsp_ue = onu_pipe_ue[2];

  // Take writes; a write gives the entry good check bits again
  always @(posedge clk) begin
    int index;
    state_wr_ready <= ready_draw(stall_state_wr);
    if (!rst && state_wr_valid && state_wr_ready) begin
      index = int'(state_wr_port) * N + int'(state_wr_index);
      st_mem[index] <= state_wr_data;
      st_bad[index] <= 1'b0;
      st_writes[index]++;
    end
  end

  // ------------------------------------------------------------------
  // Configuration as the frame core and register block give it
  // ------------------------------------------------------------------

  bit                 cfg_active    [NUM_PORTS];
  int                 cfg_cap       [NUM_PORTS];
  int                 cfg_guard     [NUM_PORTS];
  int                 cfg_min       [NUM_PORTS];
  int                 cfg_age       [NUM_PORTS];
  int                 cfg_wkind     [NUM_PORTS];
  int                 cfg_wonu      [NUM_PORTS];
  int                 cfg_wlen      [NUM_PORTS];
  bit                 cfg_wrate     [NUM_PORTS];
  int                 cfg_quiet;
  int                 cfg_lead;
  logic        [31:0] barrier       [NUM_PORTS];
  // Frames by which a raised barrier passes the pass's own, as after a line reset
  int unsigned        barrier_skip = 0;
  int unsigned        barrier_target[NUM_PORTS];
  bit                 withhold_plan [NUM_PORTS];

  task automatic drive_config();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_active[p] = cfg_active[p];
      port_capacity[16*p+:16] = 16'(cfg_cap[p]);
      port_guard[8*p+:8] = 8'(cfg_guard[p]);
      port_min_grant[16*p+:16] = 16'(cfg_min[p]);
      port_age_limit[4*p+:4] = 4'(cfg_age[p]);
      window_kind[2*p+:2] = 2'(cfg_wkind[p]);
      window_onu[8*p+:8] = 8'(cfg_wonu[p]);
      window_length[16*p+:16] = 16'(cfg_wlen[p]);
      window_rate[p] = cfg_wrate[p];
    end
    quiet_words = 16'(cfg_quiet);
    map_lead = 2'(cfg_lead);
  endtask

  // Scramble the inputs after the tick; the pass must keep its own copy
  task automatic scramble_config();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_active[p] = 1'($urandom());
      port_capacity[16*p+:16] = 16'($urandom());
      port_guard[8*p+:8] = 8'($urandom());
      port_min_grant[16*p+:16] = 16'($urandom());
      port_age_limit[4*p+:4] = 4'($urandom());
      window_kind[2*p+:2] = 2'($urandom());
      window_length[16*p+:16] = 16'($urandom());
      window_rate[p] = 1'($urandom());
    end
    quiet_words = 16'($urandom());
    map_lead = 2'($urandom());
    frame_number = $urandom();
  endtask

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) barrier_frame[32*p+:32] = barrier[p];
  end

  // ------------------------------------------------------------------
  // Reference model, written from the DBA section of the specification
  // ------------------------------------------------------------------

  typedef struct {
    int alloc;
    int onu;
    int len;
    int pre;
    int delim;
    int eqd;
    bit rate;
    int run;
  } grant_t;

  typedef struct {
    int usable_end;
    int quiet_start;
    int frame;
  } frame_t;

  grant_t         exp_grants   [NUM_PORTS] [    $];
  int             exp_onu_reads[NUM_PORTS] [    $];
  frame_t         exp_frame    [NUM_PORTS];

  // Frames mapped per port, remainders due, and the window each pass places
  bit             m_seen       [NUM_PORTS];
  int unsigned    m_last       [NUM_PORTS];
  bit             m_rest       [NUM_PORTS];
  int             m_rest_kind  [NUM_PORTS];
  int             m_rest_onu   [NUM_PORTS];
  int             m_rest_len   [NUM_PORTS];
  bit             m_rest_rate  [NUM_PORTS];
  bit             exp_run      [NUM_PORTS];
  int             exp_wkind    [NUM_PORTS];
  int             exp_wonu     [NUM_PORTS];
  int             exp_wlen     [NUM_PORTS];
  bit             exp_wcont    [NUM_PORTS];
  bit             exp_wrate    [NUM_PORTS];
  int             cov_rest, cov_skip, cov_short_window;
  logic   [STATE_W-1:0] exp_st [    TOTAL];
  bit             exp_st_bad   [    TOTAL];
  bit             exp_st_write [    TOTAL];
  logic   [ 31:0] exp_rpt      [        2] [TOTAL];
  bit             exp_rpt_bad  [        2] [TOTAL];
  int             model_rot    [NUM_PORTS];
  // Frame starts since each port's last pass of each slot parity, the gap of the parity read
  // and whether both counts are full
  int             model_unread [NUM_PORTS] [2];
  bit             exp_gap      [NUM_PORTS];
  bit             exp_stale    [NUM_PORTS];
  int             granted_words[    TOTAL];
  // Hint slots as the pass reads them, with the hints still waiting for their write
  logic   [ 31:0] hint_view    [        2] [TOTAL];
  bit             hint_bad_view[        2] [TOTAL];
  logic   [ 31:0] exp_hint     [        2] [TOTAL];
  bit             exp_hint_bad [        2] [TOTAL];
  // Frame starts since each port's last pass of each hint parity, and the hint gap
  int             model_hunread[NUM_PORTS] [2];
  bit             exp_hgap     [NUM_PORTS];
  // Hint frame H as admission keeps it, whether the latest tick advanced it,
  // and so whether the pass uses hints
  int unsigned    model_hint_frame;
  bit             tick_advance_model;
  bit             exp_hint_enable;
  // Hints used by the pass and by each port's pass, since reset, and ignored
  int             model_used_pass;
  int             model_used_port[NUM_PORTS];
  longint         model_used_total;
  longint         model_ignored;

  // Events seen by the model, used to show each case was reached
  int cov_fresh, cov_stale, cov_aged, cov_poll, cov_min_raised, cov_partial1, cov_defer_capacity;
  int cov_defer_allocs, cov_defer_bursts, cov_short_rotation, cov_refused_rotation, cov_excess;
  int cov_gap, cov_gap_refused;
  int cov_excess_partial, cov_refused, cov_slot_refused, cov_na_all, cov_na_share, cov_be_all;
  int cov_be_share, cov_withheld, cov_supp_sla, cov_supp_rpt, cov_supp_state, cov_supp_onu;
  int
      cov_inactive_sla,
      cov_inactive_onu,
      cov_window,
      cov_fixed_only,
      cov_paid_run,
      cov_reserved_run;
  int
      cov_overrun,
      cov_budget_zero,
      cov_age_max,
      cov_gsince_max,
      cov_na_exact,
      cov_be_exact;
  int cov_run_25g, cov_grant_25g, cov_window_25g, cov_rate_split, cov_rate_merge, cov_partial_25g;
  int cov_hint_used, cov_hint_added, cov_hint_alone, cov_hint_aged, cov_hint_above_credit, cov_coop_unhinted;
  int cov_hint_stale, cov_hint_ignored, cov_coop_clear_hinted, cov_supp_hint, cov_hgap;
  int cov_hgap_refused, cov_hint_late, cov_hint_wait, cov_gap_split, cov_hint_off, cov_gap_hint_off;
  // Record of the last three map frames: the distance of its stamp, the entries a fresh report
  // keeps and drops, and the moves of inactive, suppressed and gap passes
  int cov_rec_d1, cov_rec_d2, cov_rec_d3, cov_rec_far, cov_rec_keep0, cov_rec_keep1, cov_rec_keep2;
  int cov_rec_drop, cov_rec_hinted, cov_rec_gap_clear, cov_rec_inactive, cov_rec_suppressed;
  int cov_rec_raised, cov_rec_after_skip, cov_hsince_max, cov_demand_max, cov_hint_off_ue;
  // Gap on one parity that keeps the record, demands floored at the hint, sums at their limit,
  // and fresh reports that subtract the unknown grants of a bad state entry
  int cov_rec_gap_kept, cov_hint_floor, cov_sum_unknown, cov_rec_unknown;
  // Aged reports: assured credit granted on the estimate, the excess held at the hinted words,
  // and the fixed credit or a poll alone once the estimate has run out
  int cov_aged_assured, cov_aged_excess, cov_aged_run_out;
  // Allocations granted assured credit on an aged report since their newest good report
  bit aged_assured_seen[TOTAL];
  // Lost reports: at least the assured rate beyond the fixed credit on an empty estimate,
  // a report owed through gr3, and the floor taken on an aged report, under AGE_LIMIT 0 and
  // on an unknown estimate. Missing reports that no grant owed keep the age, also where the
  // owed entry holds the mark 65,535, which gr3 does not take either. gr3 written for
  // inactive and suppressed allocations.
  int cov_lost_assured, cov_lost_gr3, cov_lost_aged, cov_not_owed, cov_mark_owed;
  int cov_mark_gr3, cov_gr3_inactive, cov_gr3_suppressed, cov_lost;
  int cov_lost_limit0, cov_lost_unknown;
  // Grants set by a lost report's floor of t.since + 1 = 1, 2, 3, 4 and above 4 frames
  int cov_lost_floor[FLOOR_FRAMES+1];
  // Grants set by a floor carried into a pass whose report was not owed, by t.since as above
  int cov_carried[FLOOR_FRAMES+1];
  // Passes without the floor that it would raise: a grant in flight at each lead, and age 0
  // with no report owed and none in flight
  int cov_in_flight[3];
  int cov_age0_no_floor;
  // Silent allocations under AGE_LIMIT 4, aged, with an empty estimate, granted their
  // fixed plus assured words
  int cov_silent_aged;
  // Credits held at their cap of four frames, and grants that spend more than three frames
  int cov_cap_fixed, cov_cap_assured, cov_credit_fourth;
  // A lost report at age 15 under AGE_LIMIT 15, which is never aged and keeps the floor
  int cov_lost_age_max;
  // Suppressed allocations whose owed report is lost: through an uncorrectable report slot at
  // each lead, and through an uncorrectable SLA entry beside a good fresh report. Suppressed
  // allocations owed no report and inactive ones owed one, which keep the age. Floors taken at
  // each lead on an age that a suppressed pass alone raised.
  int cov_supp_lost_rpt[3];
  int cov_supp_lost_fresh, cov_supp_not_owed, cov_inactive_owed;
  int cov_supp_floor[3];
  // Allocations whose age only a suppressed pass raised, until a pass takes the floor, finds a
  // fresh report or loses one
  bit supp_aged[TOTAL];
  // Lead of each port's last pass, and whether a lowered lead skipped the port since
  int model_last_lead[NUM_PORTS];
  bit model_skipped[NUM_PORTS];

  function automatic longint min2(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint sat0(longint a);
    return (a > 0) ? a : 0;
  endfunction

  // Grant and hinted words of record entry i, which holds map frame stamp - i
  function automatic longint rec_grant(logic [STATE_W-1:0] t, int i);
    case (i)
      0: return longint'(t[99:84]);
      1: return longint'(t[169:154]);
      default: return longint'(t[201:186]);
    endcase
  endfunction

  function automatic longint rec_hint(logic [STATE_W-1:0] t, int i);
    case (i)
      0: return longint'(t[153:138]);
      1: return longint'(t[185:170]);
      default: return longint'(t[217:202]);
    endcase
  endfunction

  // Whether record entry i held a grant, the mark 65,535 of an uncorrectable entry counting as none
  function automatic bit rec_held(logic [STATE_W-1:0] t, int i);
    return rec_grant(t, i) > 0 && rec_grant(t, i) < GRANT_UNKNOWN;
  endfunction

  function automatic bit rec_empty(logic [STATE_W-1:0] t);
    for (int i = 0; i < 3; i++) if (rec_grant(t, i) != 0 || rec_hint(t, i) != 0) return 0;
    return 1;
  endfunction

  // Move the record on to the map frame and write its grant and hinted words
  function automatic logic [STATE_W-1:0] move_record(logic [STATE_W-1:0] t, int unsigned map_frame, bit stale,
                                                     longint grant, longint hinted);
    logic [STATE_W-1:0] moved;
    int d;
    longint g[3];
    longint h[3];
    d = int'(8'(map_frame - int'(t[137:130])));
    g[0] = grant;
    h[0] = hinted;
    for (int j = 1; j < 3; j++) begin
      bit move;
      move = !stale && d >= 1 && j >= d;
      g[j] = move ? rec_grant(t, j - d) : 0;
      h[j] = move ? rec_hint(t, j - d) : 0;
    end
    moved = t;
    moved[99:84] = 16'(g[0]);
    moved[137:130] = 8'(map_frame);
    moved[153:138] = 16'(h[0]);
    moved[169:154] = 16'(g[1]);
    moved[185:170] = 16'(h[1]);
    moved[201:186] = 16'(g[2]);
    moved[217:202] = 16'(h[2]);
    moved[218] = !stale && d >= 1 && d <= 3 && rec_held(t, 3 - d);
    return moved;
  endfunction

  task automatic model_port(int p, int unsigned frame, bit withheld);
    int     rot;
    int     cap;
    int     min_grant;
    int     quiet_start;
    int     usable_end;
    int     window;
    int     budget;
    int     slot;
    int     hslot;
    logic [7:0] hstamp;
    int     prev_onu;
    int     run;
    int     run_first;
    bit     open;
    bit     paid;
    int     n;
    int     m;
    longint remaining;
    int w_na, w_be;
    longint d_na, d_be;
    bit na_all, be_all;
    longint share_na, share_be, excess, excess2;
    int first_short, first_refused;
    bit          reserved    [$];
    logic [31:0] onu_entry;
    bit          onu_ue;

    // Per position in rotation order
    int          alloc_of    [N];
    bit          active      [N];
    bit          zero_state  [N];
    bit          run_start   [N];
    int          run_of      [N];
    int          run_first_of[N];
    bit          short_of    [N];
    bit          supp_lost_v [N];
    longint occ_v[N], gsince_v[N], hsince_v[N], hw_v[N], age_v[N], fc_v[N], ac_v[N], pg_v[N], na_v[N], be_v[N];
    // State entry as read
    logic [STATE_W-1:0] t_v[N];
    int unsigned map_frame;
    int since_v[N], weight_v[N], onu_v[N], pre_v[N], delim_v[N], eqd_v[N], ovh_v[N];
    // Rate and report words of each allocation's run
    bit          rate_v      [N];
    int          report_v    [N];

    rot = model_rot[p];
    cap = (cfg_cap[p] > FRAME_WORDS) ? FRAME_WORDS : cfg_cap[p];
    min_grant = (cfg_min[p] < 16) ? 16 : cfg_min[p];
    quiet_start = FRAME_WORDS - cfg_quiet;
    usable_end = (cap < quiet_start) ? cap : quiet_start;
    window = exp_wlen[p];
    budget = (usable_end > window) ? usable_end - window : 0;
    slot = (frame - 1) % 2;
    map_frame = frame + 1 + cfg_lead;
    hslot = map_frame % 2;
    hstamp = 8'(map_frame);
    if (window > 0) cov_window++;
    if (budget == 0) cov_budget_zero++;
    exp_frame[p].usable_end = usable_end;
    exp_frame[p].quiet_start = quiet_start;
    exp_frame[p].frame = frame + 1 + cfg_lead;
    exp_grants[p].delete();
    exp_onu_reads[p].delete();

    // Pass 1
    remaining = budget;
    n = 0;
    m = 0;
    open = 0;
    prev_onu = -1;
    run = -1;
    run_first = 0;
    onu_entry = '0;
    onu_ue = 0;
    w_na = 0;
    w_be = 0;
    d_na = 0;
    d_be = 0;
    for (int k = 0; k < N; k++) begin
      int a;
      int g;
      bit in_run;
      bit suppressed;
      logic [95:0] s;
      logic [31:0] r;
      logic [STATE_W-1:0] t;
      logic [31:0] h;
      longint fixed, assured, nonassured, maxrate, weight, poll;
      longint demand, xdem, want, want_hw, fc, ac, occ, gsince, hsince, hw, rec_g, rec_h, age, rem, extra;
      longint estimate, rem_demand, demand_est, want_est;
      longint need, need_plain, floor, frames, part_plain, part_floor;
      int d;
      int o;
      bit fresh, due, hinted, h_bad, aged, known, owed, lost, gr3, flight, lgrant;

      a = (rot + k) % N;
      alloc_of[k] = a;
      s = sla_mem[p*N+a];
      r = rpt_mem[slot][p*N+a];
      t = st_mem[p*N+a];
      t_v[k] = t;
      h = exp_hint_enable ? hint_view[hslot][p*N+a] : '0;
      h_bad = exp_hint_enable && hint_bad_view[hslot][p*N+a];
      run_start[k] = 0;
      in_run = 0;
      if (!sla_bad[p*N+a]) begin
        int onu;
        onu = int'(s[79:72]) % NO;
        if (k == 0 || prev_onu < 0 || onu != prev_onu) begin
          run++;
          reserved.push_back(0);
          run_start[k] = 1;
          run_first = a;
          open = 0;
          onu_entry = onu_view[p*NO+onu];
          onu_ue = onu_bad[p*NO+onu];
          if (flip_rate) onu_view[p*NO+onu][27] = !onu_view[p*NO+onu][27];
          if (!onu_ue && onu_entry[27]) cov_run_25g++;
          exp_onu_reads[p].push_back(onu);
        end
        prev_onu = onu;
        in_run   = 1;
        onu_v[k] = onu;
      end else begin
        prev_onu = -1;
      end
      run_of[k] = run;
      run_first_of[k] = run_first;
      suppressed = sla_bad[p*N+a] || rpt_bad[slot][p*N+a] || st_bad[p*N+a]
          || h_bad || (in_run && onu_ue);
      if (sla_bad[p*N+a]) cov_supp_sla++;
      else if (rpt_bad[slot][p*N+a]) cov_supp_rpt++;
      else if (st_bad[p*N+a]) cov_supp_state++;
      else if (h_bad) cov_supp_hint++;
      else if (onu_ue) cov_supp_onu++;
      active[k] = !suppressed && s[89] && onu_entry[26];

      // A hint counts when its stamp is the map frame's and no gap hides it
      hinted = h[31] && (h[23:16] == hstamp) && !exp_hgap[p];
      if (!suppressed && h[31] && (h[23:16] != hstamp)) cov_hint_stale++;
      if (!suppressed && h[31] && (h[23:16] == hstamp) && exp_hgap[p]) cov_hgap_refused++;
      if (!suppressed && hinted) begin
        if (active[k] && s[90]) begin
          model_used_pass++;
          model_used_port[p]++;
          cov_hint_used++;
        end else begin
          model_ignored++;
          cov_hint_ignored++;
          if (active[k] && !s[90]) cov_coop_clear_hinted++;
        end
      end
      if (!suppressed && !s[89]) cov_inactive_sla++;
      if (!suppressed && s[89] && !onu_entry[26]) cov_inactive_onu++;
      zero_state[k] = st_bad[p*N+a];
      if (st_bad[p*N+a]) aged_assured_seen[p*N+a] = 0;

      // Distance of the record's stamp, for the record that pass 2 writes
      d = int'(8'(map_frame - int'(t[137:130])));
      if (!st_bad[p*N+a] && !rec_empty(t)) begin
        if (d == 1) cov_rec_d1++;
        else if (d == 2) cov_rec_d2++;
        else if (d == 3) cov_rec_d3++;
        else cov_rec_far++;
        if (exp_stale[p] && d >= 1 && d <= 2) cov_rec_gap_clear++;
        if (exp_gap[p] && !exp_stale[p] && d >= 1 && d <= 2) cov_rec_gap_kept++;
        if (!suppressed && !active[k]) cov_rec_inactive++;
        if (suppressed) cov_rec_suppressed++;
        if (cfg_lead > model_last_lead[p] && d > 1) cov_rec_raised++;
        if (model_skipped[p]) cov_rec_after_skip++;
      end
      gr3 = !exp_stale[p] && d >= 1 && d <= 3 && rec_held(t, 3 - d);
      if (!st_bad[p*N+a] && !exp_stale[p] && d >= 1 && d <= 3 && rec_grant(t, 3 - d) == GRANT_UNKNOWN)
        cov_mark_gr3++;
      if (!st_bad[p*N+a] && gr3 && suppressed) cov_gr3_suppressed++;
      if (!st_bad[p*N+a] && gr3 && !suppressed && !active[k]) cov_gr3_inactive++;

      // Map frame F - 1 is record entry o, or the one before the record (gr3) for o = 3. Its
      // grant owed the report of this pass, which a suppressed allocation does not take, so
      // the report is lost.
      o = cfg_lead + 2 - d;
      owed = !exp_stale[p] && d >= 1 && o >= 0 && ((o <= 2) ? rec_held(t, o) : t[218]);
      supp_lost_v[k] = suppressed && !st_bad[p*N+a] && owed;
      if (st_bad[p*N+a]) supp_aged[p*N+a] = 0;
      if (supp_lost_v[k] && t[61:58] == 0) supp_aged[p*N+a] = 1;
      if (!st_bad[p*N+a] && t[61:58] < 15) begin
        if (supp_lost_v[k] && !sla_bad[p*N+a] && rpt_bad[slot][p*N+a]) cov_supp_lost_rpt[cfg_lead]++;
        if (supp_lost_v[k] && sla_bad[p*N+a] && !rpt_bad[slot][p*N+a] && r[31] && (r[30:23] == 8'(frame - 1))
            && !exp_gap[p])
          cov_supp_lost_fresh++;
        if (suppressed && !owed && t[61:58] > 0) cov_supp_not_owed++;
        if (!suppressed && !active[k] && owed) cov_inactive_owed++;
      end
      short_of[k] = 0;
      pg_v[k] = 0;
      na_v[k] = 0;
      be_v[k] = 0;
      if (!active[k]) continue;

      fixed = s[15:0];
      assured = s[31:16];
      nonassured = s[47:32];
      maxrate = s[63:48];
      weight = s[71:64];
      poll = s[87:80];
      fresh = r[31] && (r[30:23] == 8'(frame - 1)) && !exp_gap[p];
      if (exp_gap[p] && r[31] && (r[30:23] == 8'(frame - 1))) cov_gap_refused++;
      hw = (s[90] && hinted) ? longint'(h[15:0]) : 0;

      // Grants and hinted words of the recorded maps from F to M - 1
      rec_g = 0;
      rec_h = 0;
      for (int i = 0; i < 3; i++) begin
        if (!exp_stale[p] && d >= 1 && d + i <= cfg_lead + 1) begin
          rec_g += rec_grant(t, i);
          rec_h += rec_hint(t, i);
          if (fresh && rec_grant(t, i) == GRANT_UNKNOWN) cov_rec_unknown++;
          if (fresh && rec_grant(t, i) != 0) begin
            if (i == 0) cov_rec_keep0++;
            else if (i == 1) cov_rec_keep1++;
            else cov_rec_keep2++;
          end
        end else if (fresh && rec_grant(t, i) != 0) begin
          cov_rec_drop++;
        end
      end
      if (fresh && rec_h != 0) cov_rec_hinted++;
      occ = fresh ? longint'(r[21:0]) : longint'(t[57:36]);
      gsince = fresh ? rec_g : longint'(t[83:62]);
      hsince = fresh ? rec_h : longint'(t[129:108]);
      // A report is lost when map F - 1 held a grant and no fresh report came
      lost = owed && !fresh;
      age = fresh ? 0 : lost ? min2(longint'(t[61:58]) + 1, 15) : longint'(t[61:58]);
      if (lost) cov_lost++;
      // A grant of the maps from F to M - 1 has its report still to come
      flight = 0;
      for (int i = 0; i < 3; i++) begin
        if (!exp_stale[p] && d >= 1 && d + i <= cfg_lead + 1 && rec_held(t, i)) flight = 1;
      end
      if (!fresh && !owed && !exp_stale[p] && d >= 1 && o >= 0 && t[61:58] > 0 && t[61:58] < 15)
        cov_not_owed++;
      if (!fresh && !exp_stale[p] && d >= 1 && o >= 0 && o <= 2 && rec_grant(t, o) == GRANT_UNKNOWN
          && t[61:58] < 15)
        cov_mark_owed++;
      if (!fresh && t[61:58] == 15) cov_age_max++;
      // A sum at its limit leaves both demands at the hinted words, and an aged
      // report only the excess demand
      aged = age > cfg_age[p];
      known = gsince < GSINCE_MAX && hsince < GSINCE_MAX;
      estimate = sat0(occ + hsince + hw - gsince);
      if (estimate > GSINCE_MAX) cov_demand_max++;
      if (known && hw > 0 && estimate < hw) cov_hint_floor++;
      demand = known ? min2(max2(hw, estimate), GSINCE_MAX) : hw;
      xdem = (aged || !known) ? hw : demand;
      if (fresh) aged_assured_seen[p*N+a] = 0;
      fc = min2(longint'(t[17:0]) + fixed, CREDIT_FRAMES * fixed);
      ac = min2(longint'(t[35:18]) + assured, CREDIT_FRAMES * assured);
      if (s[90] && hinted) begin
        if (age > cfg_age[p]) cov_hint_aged++;
        else if (occ + hsince - gsince > 0) cov_hint_added++;
        else cov_hint_alone++;
        if (hw > fc + ac) cov_hint_above_credit++;
      end else if (s[90]) begin
        cov_coop_unhinted++;
      end
      if (longint'(t[17:0]) + fixed > CREDIT_FRAMES * fixed && fixed > 0) cov_cap_fixed++;
      if (longint'(t[35:18]) + assured > CREDIT_FRAMES * assured && assured > 0) cov_cap_assured++;
      due  = (poll != 0) && (longint'(t[107:100]) + 1 >= poll);
      // From a lost report to the next fresh one, a pass takes at least the assured rate of
      // the frames since the last grant, this one included, up to four, beyond the fixed
      // credit. A pass whose report was not owed takes it only while no grant is in flight.
      lgrant = !fresh && age > 0 && (owed || !flight);
      frames = min2(longint'(t[107:100]) + 1, FLOOR_FRAMES);
      floor = assured * frames;
      need_plain = sat0(demand - fc);
      need = need_plain;
      if (lgrant) need = max2(need, floor);
      want = fc + min2(ac, need);
      part_plain = min2(ac, need_plain);
      part_floor = min2(ac, max2(need_plain, floor));
      if (want > 0) begin
        if (want < min_grant) cov_min_raised++;
        want = max2(want, min_grant);
      end else begin
        want = due ? min_grant : 0;
        if (due) cov_poll++;
      end
      // The wants that the hinted words alone and the estimate alone would give,
      // for the aged cases and the sums at their limit
      want_hw = fc + min2(ac, sat0(hw - fc));
      want_hw = (want_hw > 0) ? max2(want_hw, min_grant) : (due ? min_grant : 0);
      demand_est = min2(max2(hw, estimate), GSINCE_MAX);
      want_est = fc + min2(ac, sat0(demand_est - fc));
      want_est = (want_est > 0) ? max2(want_est, min_grant) : (due ? min_grant : 0);
      if (fresh) cov_fresh++;
      else if (r[31]) cov_stale++;
      if (age > cfg_age[p]) cov_aged++;
      if (fixed > 0 && assured == 0 && weight == 0) cov_fixed_only++;

      occ_v[k] = occ;
      gsince_v[k] = gsince;
      hsince_v[k] = hsince;
      hw_v[k] = hw;
      age_v[k] = age;
      fc_v[k] = fc;
      ac_v[k] = ac;
      since_v[k] = int'(t[107:100]);
      weight_v[k] = int'(weight);
      pre_v[k] = int'(onu_entry[23:18]);
      delim_v[k] = int'(onu_entry[25:24]);
      eqd_v[k] = int'(onu_entry[17:0]);
      ovh_v[k] = cfg_guard[p] + pre_v[k] + delim_v[k] + 1;
      rate_v[k] = onu_entry[27];
      report_v[k] = onu_entry[27] ? 1 : 2;

      // Guaranteed grant
      g = 0;
      if (want > 0) begin
        extra = report_v[k] + (open ? 0 : ovh_v[k]);
        if (n == 512 || (!open && m == 256)) begin
          g = 0;
          if (n == 512) cov_defer_allocs++;
          else cov_defer_bursts++;
        end else if (want + extra <= remaining) begin
          g = int'(want);
        end else if (remaining >= extra + min_grant) begin
          g = int'(remaining - extra);
          cov_partial1++;
          if (rate_v[k]) cov_partial_25g++;
        end else begin
          g = 0;
          cov_defer_capacity++;
        end
        if (g > 0) begin
          remaining = remaining - (g + extra);
          n++;
          if (!open) m++;
          open = 1;
        end
      end
      reserved[run] = open;
      pg_v[k] = g;
      short_of[k] = (g < want);

      // Lost reports and the floor they take. A grant of exactly the fixed credit plus the
      // floor, within the assured credit and above the minimum grant, shows the floor's frames.
      if (lost && !short_of[k] && g > 0) begin
        if (estimate == 0 && assured > 0 && g - fc >= assured && g > max2(fc, min_grant)) cov_lost_assured++;
        if (cfg_lead == 2 && d == 1 && o == 3 && part_floor > part_plain && g > min_grant) cov_lost_gr3++;
        if (assured > 0 && floor > need_plain && floor <= ac && g == fc + floor && g > min_grant)
          cov_lost_floor[min2(longint'(t[107:100]), FLOOR_FRAMES)]++;
        if (part_floor > part_plain && g > min_grant) begin
          if (aged) cov_lost_aged++;
          if (cfg_age[p] == 0) cov_lost_limit0++;
          if (!known) cov_lost_unknown++;
          if (cfg_age[p] == 15 && t[61:58] == 15) cov_lost_age_max++;
        end
        if (cfg_age[p] == 4 && aged && need_plain == 0 && assured > 0 && g == fixed + assured && g > min_grant)
          cov_silent_aged++;
      end

      // The floor carried into a pass that no report was owed to, and the floor held back
      if (!lost && lgrant && !short_of[k] && g > 0 && assured > 0 && floor > need_plain && floor <= ac
          && g == fc + floor && g > min_grant)
        cov_carried[min2(longint'(t[107:100]), FLOOR_FRAMES)]++;
      if (!fresh && !owed && age > 0 && flight && part_floor > part_plain) cov_in_flight[cfg_lead]++;

      // The floor of an age that only a suppressed pass raised
      if (supp_aged[p*N+a] && !lost && lgrant && !short_of[k] && g > 0 && assured > 0 && floor > need_plain
          && floor <= ac && g == fc + floor && g > min_grant)
        cov_supp_floor[cfg_lead]++;
      if (fresh || lost || lgrant) supp_aged[p*N+a] = 0;
      if (!fresh && !owed && age == 0 && !flight && part_floor > part_plain) cov_age0_no_floor++;

      // Grants that spend credit beyond three frames of its rate
      if (!short_of[k] && g == want && g > min_grant
          && (fc > (CREDIT_FRAMES - 1) * fixed || min2(ac, need) > (CREDIT_FRAMES - 1) * assured))
        cov_credit_fourth++;

      // Aged reports whose guaranteed grant follows the estimate
      if (aged && known && g > 0 && !short_of[k]) begin
        if (estimate > fc && ac > 0 && want > want_hw) begin
          cov_aged_assured++;
          aged_assured_seen[p*N+a] = 1;
        end else if (aged_assured_seen[p*N+a] && sat0(demand - fc) == 0) begin
          cov_aged_run_out++;
        end
      end

      // Excess demands of an allocation that is not short
      if (!short_of[k]) begin
        rem = sat0(xdem - g);
        na_v[k] = (weight > 0) ? min2(rem, nonassured) : 0;
        be_v[k] = (weight > 0 && s[88]) ? min2(sat0(rem - na_v[k]), maxrate) : 0;
        // The excess of an aged report held at the hinted words, below what the estimate gives
        rem_demand = sat0(demand - g);
        if (aged && known && want > want_hw && weight > 0
            && (min2(rem_demand, nonassured) != na_v[k]
                || (s[88] && min2(sat0(rem_demand - min2(rem_demand, nonassured)), maxrate) != be_v[k])))
          cov_aged_excess++;
        // A sum at its limit on a report that is not aged, where the estimate would give a
        // larger guaranteed grant and a larger excess
        rem_demand = sat0(demand_est - want_est);
        if (!known && !aged && want_est > want && weight > 0 && min2(rem_demand, nonassured) > na_v[k])
          cov_sum_unknown++;
        if (na_v[k] > 0) w_na += int'(weight);
        if (be_v[k] > 0) w_be += int'(weight);
        d_na += na_v[k];
        d_be += be_v[k];
      end
    end

    // Shares
    excess   = remaining;
    share_na = 0;
    share_be = 0;
    na_all   = 0;
    be_all   = 0;
    if (w_na == 0) begin
      excess2 = excess;
    end else if (d_na <= excess) begin
      na_all = 1;
      if (d_na == excess) cov_na_exact++;
      excess2 = excess - d_na;
      cov_na_all++;
    end else begin
      share_na = excess / w_na;
      excess2  = 0;
      cov_na_share++;
    end
    if (w_be != 0) begin
      if (d_be <= excess2) begin
        be_all = 1;
        if (d_be == excess2) cov_be_exact++;
        cov_be_all++;
      end else begin
        share_be = excess2 / w_be;
        cov_be_share++;
      end
    end

    // Pass 2
    if (withheld) cov_withheld++;
    paid = 0;
    first_short = -1;
    first_refused = -1;
    for (int k = 0; k < N; k++) begin
      int a;
      int idx;
      longint x, xg, xna, xbe, extra, least, pgu, used_f, used_a, total;
      bit is_new, charged;
      logic [STATE_W-1:0] t_new;

      a   = alloc_of[k];
      idx = p * N + a;
      if (run_start[k]) paid = 0;
      // Empty every slot the pass reads
      exp_rpt[slot][idx] = '0;
      exp_rpt_bad[slot][idx] = 0;
      if (exp_hint_enable) begin
        exp_hint[hslot][idx] = '0;
        exp_hint_bad[hslot][idx] = 0;
      end
      // An uncorrectable entry is written as zero but for the stamp and unknown grants in the
      // record. Any other gets its record moved on, with no grant and no hinted words unless
      // the allocation is active, and a suppressed allocation counts its owed report as lost.
      exp_st_bad[idx] = 0;
      exp_st_write[idx] = 1;
      if (!active[k]) begin
        if (zero_state[k]) begin
          exp_st[idx] = '0;
          exp_st[idx][137:130] = 8'(map_frame);
          exp_st[idx][99:84] = 16'(GRANT_UNKNOWN);
          exp_st[idx][169:154] = 16'(GRANT_UNKNOWN);
          exp_st[idx][201:186] = 16'(GRANT_UNKNOWN);
        end else begin
          exp_st[idx] = move_record(t_v[k], map_frame, exp_stale[p], 0, 0);
          if (supp_lost_v[k]) exp_st[idx][61:58] = 4'(min2(longint'(t_v[k][61:58]) + 1, 15));
        end
        continue;
      end
      if (short_of[k] && first_short < 0) first_short = run_first_of[k];
      pgu = withheld ? 0 : pg_v[k];
      xg  = 0;
      if (!withheld && !short_of[k]) begin
        xna = na_all ? na_v[k] : min2(na_v[k], weight_v[k] * share_na);
        xbe = be_all ? be_v[k] : min2(be_v[k], weight_v[k] * share_be);
        x   = xna + xbe;
        if (x > 0) begin
          is_new  = (pg_v[k] == 0);
          charged = reserved[run_of[k]] || paid;
          if (is_new && reserved[run_of[k]]) cov_reserved_run++;
          if (is_new && !reserved[run_of[k]] && paid) cov_paid_run++;
          extra = is_new ? report_v[k] + (charged ? 0 : ovh_v[k]) : 0;
          least = is_new ? min_grant : 1;
          if (is_new) x = max2(x, min_grant);
          if (is_new && (n == 512 || (!charged && m == 256))) begin
            xg = 0;
            cov_slot_refused++;
          end else if (x + extra <= remaining) begin
            xg = x;
          end else if (remaining >= extra + least) begin
            xg = remaining - extra;
            cov_excess_partial++;
          end else begin
            xg = 0;
          end
          if (xg > 0) begin
            remaining = remaining - (xg + extra);
            if (is_new) n++;
            if (extra > report_v[k]) begin
              m++;
              paid = 1;
            end
            cov_excess++;
          end
          if (xg < x) begin
            cov_refused++;
            if (first_refused < 0) first_refused = run_first_of[k];
          end
        end
      end
      total = pgu + xg;

      // State update
      used_f = min2(fc_v[k], pgu);
      used_a = min2(ac_v[k], pgu - used_f);
      t_new = move_record(t_v[k], map_frame, exp_stale[p], total, hw_v[k]);
      t_new[17:0] = 18'(fc_v[k] - used_f);
      t_new[35:18] = 18'(ac_v[k] - used_a);
      t_new[57:36] = 22'(occ_v[k]);
      t_new[61:58] = 4'(age_v[k]);
      t_new[83:62] = 22'(min2(gsince_v[k] + total, GSINCE_MAX));
      if (gsince_v[k] + total > GSINCE_MAX) cov_gsince_max++;
      t_new[107:100] = 8'((total > 0) ? 0 : min2(since_v[k] + 1, 255));
      t_new[129:108] = 22'(min2(hsince_v[k] + hw_v[k], GSINCE_MAX));
      if (hsince_v[k] + hw_v[k] > GSINCE_MAX) cov_hsince_max++;
      exp_st[idx] = t_new;
      granted_words[idx] = int'(total);
      if (total > 0) begin
        grant_t grant;
        grant.alloc = a;
        grant.onu   = onu_v[k];
        grant.len   = int'(total);
        grant.pre   = pre_v[k];
        grant.delim = delim_v[k];
        grant.eqd   = eqd_v[k];
        grant.rate  = rate_v[k];
        grant.run   = run_of[k];
        if (grant.rate) cov_grant_25g++;
        // Runs of one ONU that meet in the map, at different or equal rates
        if (exp_grants[p].size() > 0 && exp_grants[p][$].onu == grant.onu
            && exp_grants[p][$].run != grant.run) begin
          if (exp_grants[p][$].rate != grant.rate) cov_rate_split++;
          else cov_rate_merge++;
        end
        exp_grants[p].push_back(grant);
      end
    end

    // Rotation
    if (first_short >= 0) begin
      model_rot[p] = first_short;
      cov_short_rotation++;
    end else if (first_refused >= 0) begin
      model_rot[p] = first_refused;
      cov_refused_rotation++;
    end
  endtask

  // Count a frame start for every port and parity, and move the hint frame to
  // F + 2 + LEAD when that is after it
  task automatic model_tick(int unsigned f);
    int unsigned next;
    int unsigned ahead;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < 2; q++) begin
        model_unread[p][q]  = (model_unread[p][q] < 254) ? model_unread[p][q] + 1 : 254;
        model_hunread[p][q] = (model_hunread[p][q] < 254) ? model_hunread[p][q] + 1 : 254;
      end
    end
    next = (f + 2 + cfg_lead) % 65536;
    ahead = (next - model_hint_frame) % 65536;
    tick_advance_model = (ahead >= 1) && (ahead <= 32767);
    if (tick_advance_model) model_hint_frame = next;
  endtask

  task automatic model_reset_unread();
    for (int p = 0; p < NUM_PORTS; p++) begin
      model_unread[p][0] = 0;
      model_unread[p][1] = 0;
      exp_gap[p] = 0;
      exp_stale[p] = 0;
      model_hunread[p][0] = 0;
      model_hunread[p][1] = 0;
      exp_hgap[p] = 0;
    end
  endtask

  task automatic model_pass(int unsigned frame);
    model_tick(frame);
    exp_hint_enable = tick_advance_model;
    if (!exp_hint_enable) cov_hint_off++;
    exp_st = st_mem;
    exp_st_bad = st_bad;
    exp_rpt = rpt_mem;
    exp_rpt_bad = rpt_bad;
    onu_view = onu_mem;

    // The pass reads the hints that wait for their write as written
    hint_view = hint_mem;
    hint_bad_view = hint_bad;
    foreach (late_hints[j]) begin
      hint_view[late_hints[j].slot][late_hints[j].index] = late_hints[j].value;
      hint_bad_view[late_hints[j].slot][late_hints[j].index] = 0;
    end
    exp_hint = hint_view;
    exp_hint_bad = hint_bad_view;
    model_used_pass = 0;
    for (int p = 0; p < NUM_PORTS; p++) model_used_port[p] = 0;
    for (int i = 0; i < TOTAL; i++) begin
      exp_st_write[i]  = 0;
      granted_words[i] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int unsigned target;
      bit stale;
      bit own;
      exp_grants[p].delete();
      exp_onu_reads[p].delete();

      // Skip a port whose frame is at or before the one it mapped last
      target = frame + 1 + cfg_lead;
      stale = m_seen[p] && (int'(target - m_last[p]) <= 0);
      exp_run[p] = cfg_active[p] && !stale;
      if (cfg_active[p] && stale) begin
        cov_skip++;
        model_skipped[p] = 1;
      end
      if (!exp_run[p]) continue;

      // Take the gap of the parity this pass reads and whether the other count is full too,
      // then restart the count read
      exp_gap[p] = (model_unread[p][(frame-1)%2] == 254);
      exp_stale[p] = exp_gap[p] && (model_unread[p][frame%2] == 254);
      model_unread[p][(frame-1)%2] = 0;
      if (exp_gap[p]) cov_gap++;

      // Likewise for the hint parity of the map frame, in a pass with hints
      if (exp_hint_enable) begin
        exp_hgap[p] = (model_hunread[p][target%2] == 254);
        model_hunread[p][target%2] = 0;
        if (exp_hgap[p]) cov_hgap++;
      end

      // Place the remainder due for this frame, the own window, or none
      own = (cfg_wkind[p] == 1 || cfg_wkind[p] == 2) && (cfg_wlen[p] >= 21);
      if ((cfg_wkind[p] == 1 || cfg_wkind[p] == 2) && (cfg_wlen[p] < 21)) cov_short_window++;
      if (m_seen[p] && m_rest[p] && (target == m_last[p] + 1)) begin
        exp_wkind[p] = m_rest_kind[p];
        exp_wonu[p]  = m_rest_onu[p];
        exp_wlen[p]  = m_rest_len[p];
        exp_wcont[p] = 1;
        exp_wrate[p] = m_rest_rate[p];
        cov_rest++;
      end else if (own) begin
        exp_wkind[p] = cfg_wkind[p];
        exp_wonu[p]  = cfg_wonu[p];
        exp_wlen[p]  = cfg_wlen[p];
        exp_wcont[p] = 0;
        exp_wrate[p] = cfg_wrate[p];
        if (cfg_wrate[p]) cov_window_25g++;
      end else begin
        exp_wkind[p] = 0;
        exp_wonu[p]  = 0;
        exp_wlen[p]  = 0;
        exp_wcont[p] = 0;
        exp_wrate[p] = 0;
      end
      model_port(p, frame, withhold_plan[p]);
      model_last_lead[p] = cfg_lead;
      model_skipped[p] = 0;

      m_rest[p] = !exp_wcont[p] && (exp_wkind[p] != 0) && (exp_wlen[p] > FRAME_WORDS) && !withhold_plan[p];
      m_rest_kind[p] = exp_wkind[p];
      m_rest_onu[p] = exp_wonu[p];
      m_rest_len[p] = exp_wlen[p] - FRAME_WORDS;
      m_rest_rate[p] = exp_wrate[p];
      m_seen[p] = 1;
      m_last[p] = target;
    end
    model_used_total += model_used_pass;
  endtask

  // ------------------------------------------------------------------
  // Map builder sink
  // ------------------------------------------------------------------

  int errors;
  int sink_port;
  bit sink_open;
  int frames_seen;
  int lasts_seen;
  int grants_seen;
  int events_seen;
  int unsigned expected_event_frame;
  bit check_frames;

  assign map_frame_withhold = withhold_plan[map_frame_port];

  always @(posedge clk) begin
    map_frame_ready <= ready_draw(stall_frame);
    map_grant_ready <= ready_draw(stall_grant);
    ev_ready <= ready_draw(stall_ev);
    if (rst) begin
      sink_open <= 1'b0;
    end else begin
      if (map_frame_valid && map_frame_ready) begin
        int p;
        p = int'(map_frame_port);
        if (sink_open) begin
          $error("map frame for port %0d before the previous pass ended", p);
          errors++;
        end
        if (check_frames) begin
          if (p >= NUM_PORTS || !exp_run[p]) begin
            $error("map frame for disabled port %0d", p);
            errors++;
          end else if (map_frame_number != 32'(exp_frame[p].frame) || map_frame_lead != 2'(cfg_lead)
              || map_frame_window_kind != 2'(exp_wkind[p]) || map_frame_window_onu != 8'(exp_wonu[p])
              || map_frame_window_length != 16'(exp_wlen[p]) || map_frame_window_continued != exp_wcont[p]
              || map_frame_window_rate != exp_wrate[p]
              || map_frame_usable_end != 16'(exp_frame[p].usable_end)
              || map_frame_quiet_start != 16'(exp_frame[p].quiet_start)
              || map_frame_quiet_length != 16'(cfg_quiet) || map_frame_guard != 8'(cfg_guard[p])) begin
            $error("port %0d: map frame fields differ (frame %0d/%0d, U %0d/%0d, quiet %0d/%0d)",
                   p, map_frame_number, exp_frame[p].frame, map_frame_usable_end,
                   exp_frame[p].usable_end, map_frame_quiet_start, exp_frame[p].quiet_start);
            errors++;
          end
        end
        sink_port <= p;
        sink_open <= 1'b1;
        frames_seen++;
      end
      if (map_grant_valid && map_grant_ready) begin
        if (!sink_open) begin
          $error("map grant outside a port pass");
          errors++;
        end
        if (map_grant_len != 0 && check_frames) begin
          grant_t grant;
          if (exp_grants[sink_port].size() == 0) begin
            $error("port %0d: unexpected grant for allocation %0d, length %0d", sink_port,
                   map_grant_alloc, map_grant_len);
            errors++;
          end else begin
            grant = exp_grants[sink_port].pop_front();
            if (int'(map_grant_alloc) != grant.alloc || int'(map_grant_len) != grant.len
                || int'(map_grant_onu) != grant.onu || int'(map_grant_preamble) != grant.pre
                || int'(map_grant_delim) != grant.delim || int'(map_grant_eqd) != grant.eqd
                || map_grant_rate != grant.rate) begin
              $error(
                  "port %0d: grant alloc %0d len %0d onu %0d pre %0d dc %0d eqd %0d rate %0d, expected %0d %0d %0d %0d %0d %0d %0d",
                  sink_port, map_grant_alloc, map_grant_len, map_grant_onu, map_grant_preamble,
                  map_grant_delim, map_grant_eqd, map_grant_rate, grant.alloc, grant.len, grant.onu,
                  grant.pre, grant.delim, grant.eqd, grant.rate);
              errors++;
            end
          end
          grants_seen++;
        end
        if (map_grant_last) begin
          if (check_frames && exp_grants[sink_port].size() != 0) begin
            $error("port %0d: pass ended with %0d expected grants missing", sink_port,
                   exp_grants[sink_port].size());
            errors++;
          end
          sink_open <= 1'b0;
          lasts_seen++;
        end
      end
      if (ev_valid && ev_ready) begin
        if (ev_record != 4'd0 || ev_sev != `ELD_SEV_UE || ev_ierr != 8'h36 || ev_covered
            || ev_addr != 64'(expected_event_frame)) begin
          $error("overrun event: record %0d sev %0d code %h covered %0d addr %0d", ev_record,
                 ev_sev, ev_ierr, ev_covered, ev_addr);
          errors++;
        end
        events_seen++;
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus
  // ------------------------------------------------------------------

  int unsigned frame;
  longint      queue_words      [TOTAL];
  int          arrival_low      [TOTAL];
  int          arrival_high     [TOTAL];
  int          report_percent;
  // Cooperative allocations, hinted slots, stale stamps among them, and frames
  // whose hints are still being written at the tick
  int          coop_percent;
  int          hint_percent;
  int          hint_stale_percent;
  int          hint_late_percent;
  // Ports that receive no reports, as while they have no maps
  bit          quiet_port[NUM_PORTS];
  // Allocations whose ONU sends no report, and report slots that a directed case makes
  // uncorrectable for the next pass
  bit          silent_alloc[TOTAL];
  bit          rpt_bad_plan[TOTAL];
  int          stale_percent;
  int          next_percent;
  int          ue_percent;
  int          withhold_percent;
  int          barrier_max;
  // Every hint slot of the map frame's parity uncorrectable at the tick
  bit          hint_bad_all;
  bit          scramble;
  int          pass_cycles_seen;
  int          directed_mode;

  // Measure each pass from the tick to the end of pass_running
  int          pass_length;
  int          pass_length_last;
  int          pass_length_max;
  bit          pass_measuring;

  always @(posedge clk) begin
    if (rst) begin
      pass_measuring   <= 1'b0;
      pass_length      <= 0;
      pass_length_last <= 0;
      pass_length_max  <= 0;
    end else if (pass_start && !pass_running) begin
      pass_measuring <= 1'b1;
      pass_length    <= 0;
    end else if (pass_measuring && pass_running) begin
      pass_length <= pass_length + 1;
    end else if (pass_measuring) begin
      pass_measuring   <= 1'b0;
      pass_length_last <= pass_length;
      if (pass_length > pass_length_max) pass_length_max <= pass_length;
    end
  end

  // Compare PASS_CYCLES with the measured pass
  task automatic check_pass_cycles(int unsigned f);
    if (int'(pass_cycles_last) != pass_length_last) begin
      $error("frame %0d: PASS_CYCLES last %0d, measured %0d", f, pass_cycles_last,
             pass_length_last);
      errors++;
    end
    if (int'(pass_cycles_max) != pass_length_max) begin
      $error("frame %0d: PASS_CYCLES largest %0d, measured %0d", f, pass_cycles_max,
             pass_length_max);
      errors++;
    end
  endtask

  function automatic logic [95:0] sla_entry(int fixed, int assured, int nonassured, int maxrate,
                                            int weight, int onu, int poll, bit be, bit enable);
    logic [95:0] s;
    s = '0;
    s[15:0] = 16'(fixed);
    s[31:16] = 16'(assured);
    s[47:32] = 16'(nonassured);
    s[63:48] = 16'(maxrate);
    s[71:64] = 8'(weight);
    s[79:72] = 8'(onu);
    s[87:80] = 8'(poll);
    s[88] = be;
    s[89] = enable;
    return s;
  endfunction

  function automatic logic [31:0] onu_entry(int eqd, int pre, int delim, bit active, bit rate);
    logic [31:0] o;
    o = '0;
    o[17:0] = 18'(eqd);
    o[23:18] = 6'(pre);
    o[25:24] = 2'(delim);
    o[26] = active;
    o[27] = rate;
    return o;
  endfunction

  // ONU field of an allocation for a layout
  function automatic int layout_onu(int a, int layout);
    case (layout)
      0: return (a / 2) % NO;
      1: return (a / 4) % NO;
      2: return a % NO;
      3: return ((a / 3) % NO) + NO * $urandom_range(1);
      // Pairs of one ONU between pairs of the last ONU, so that two runs of one ONU meet
      // in the map when the last ONU's allocations are disabled
      5: return ((a / 2) % 2 == 0) ? (a / 8) % (NO - 1) : NO - 1;
      default: return $urandom_range(NO - 1);
    endcase
  endfunction

  task automatic default_config();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_active[p] = 1;
      cfg_cap[p] = FRAME_WORDS;
      cfg_guard[p] = 16;
      cfg_min[p] = 16;
      cfg_age[p] = 4;
      cfg_wkind[p] = 0;
      cfg_wonu[p] = 0;
      cfg_wlen[p] = 0;
      cfg_wrate[p] = 0;
      withhold_plan[p] = 0;
    end
    flip_rate = 0;
    cfg_quiet = 96;
    cfg_lead = 0;
    report_percent = 90;
    coop_percent = 0;
    hint_percent = 0;
    hint_stale_percent = 10;
    hint_late_percent = 0;
    stale_percent = 0;
    next_percent = 0;
    ue_percent = 0;
    withhold_percent = 0;
    barrier_max = 200;
    scramble = 0;
    stall_sla = 10;
    stall_rpt_rd = 10;
    stall_hint_rd = 10;
    stall_state_rd = 10;
    stall_onu = 10;
    stall_state_wr = 10;
    stall_frame = 30;
    stall_grant = 20;
    stall_ev = 30;
  endtask

  task automatic fill_onus(int pre_low, int pre_high, int inactive_percent, int rate_percent);
    for (int i = 0; i < NUM_PORTS * NO; i++) begin
      onu_mem[i] = onu_entry(
          $urandom_range(
              262143
          ),
          $urandom_range(
              pre_high, pre_low
          ),
          $urandom_range(
              3
          ),
          $urandom_range(
              99) >= inactive_percent,
          $urandom_range(
              99) < rate_percent
      );
      onu_bad[i] = 0;
    end
  endtask

  task automatic set_arrivals(int a, int low, int high);
    arrival_low[a]  = low;
    arrival_high[a] = high;
  endtask

  // Give an SLA entry its coop bit. Write the whole entry, because a single bit
  // written in a loop over the table makes slang's loop analysis run out of
  // memory at the full size.
  task automatic write_coop(int i, bit coop);
    logic [95:0] entry;
    entry = sla_mem[i];
    entry[90] = coop;
    sla_mem[i] = entry;
  endtask

  // Set the coop bit of a share of the allocations
  task automatic set_coop();
    for (int i = 0; i < TOTAL; i++) write_coop(i, (coop_percent > 0) && ($urandom_range(99) < coop_percent));
  endtask

  // Words of a hint: small, about the guaranteed rate, or anywhere up to the field's limit
  function automatic int hint_words(int i);
    int guaranteed;
    guaranteed = int'(sla_mem[i][15:0]) + int'(sla_mem[i][31:16]);
    case ($urandom_range(3))
      0: return $urandom_range(64);
      1: return $urandom_range(3000);
      2: return $urandom_range(65535);
      default: return int'(sat0(guaranteed + int'($urandom_range(200)) - 100));
    endcase
  endfunction

  // Load the SLA table and traffic for one case
  task automatic setup_case(string name);
    default_config();
    // The first cases keep every ONU at 10G, the others mix both rates
    case (name)
      "fixed", "assured": fill_onus(4, 12, 0, 0);
      "rate25": fill_onus(4, 12, 0, 100);
      default: fill_onus(4, 12, 0, 40);
    endcase
    for (int i = 0; i < TOTAL; i++) begin
      int a;
      int onu;
      a = i % N;
      onu = layout_onu(a, 0);
      sla_bad[i] = 0;
      case (name)
        "fixed": begin
          sla_mem[i] = sla_entry($urandom_range(400, 1), 0, 0, 0, 0, onu, 0, 0, 1);
          set_arrivals(i, 0, 0);
        end
        "assured": begin
          sla_mem[i] = sla_entry(0, $urandom_range(1500, 10), 0, 0, 0, onu, 0, 0, 1);
          set_arrivals(i, 0, 1200);
        end
        "nonassured": begin
          sla_mem[i] = sla_entry(
              0,
              $urandom_range(
                  200
              ),
              $urandom_range(
                  4000, 100
              ),
              0,
              $urandom_range(
                  255, 1
              ),
              layout_onu(
                  a, 1
              ),
              0,
              0,
              1
          );
          set_arrivals(i, 500, 3000);
        end
        "besteffort": begin
          sla_mem[i] =
              sla_entry(0, 0, 0, $urandom_range(6000, 2000), 10, layout_onu(a, 1), 0, 1, 1);
          set_arrivals(i, 500, 4000);
        end
        "weighted": begin
          sla_mem[i] = sla_entry(
              0,
              $urandom_range(
                  100
              ),
              $urandom_range(
                  2000
              ),
              $urandom_range(
                  3000
              ),
              $urandom_range(
                  255
              ),
              layout_onu(
                  a, 4
              ),
              0,
              $urandom_range(
                  1
              ),
              1
          );
          set_arrivals(i, 1000, 5000);
        end
        "mixed": begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  1
              ) ? $urandom_range(
                  200
              ) : 0,
              $urandom_range(
                  1
              ) ? $urandom_range(
                  800
              ) : 0,
              $urandom_range(
                  1500
              ),
              $urandom_range(
                  1500
              ),
              $urandom_range(
                  255
              ),
              layout_onu(
                  a, 0
              ),
              $urandom_range(
                  1
              ) ? $urandom_range(
                  6
              ) : 0,
              $urandom_range(
                  1
              ),
              1
          );
          set_arrivals(i, 0, 1500);
        end
        "rate25": begin
          sla_mem[i] = sla_entry(
              $urandom_range(1) ? $urandom_range(200) : 0,
              $urandom_range(1) ? $urandom_range(800) : 0,
              $urandom_range(1500),
              $urandom_range(1500),
              $urandom_range(255),
              layout_onu(a, 1),
              $urandom_range(3),
              $urandom_range(1),
              1
          );
          set_arrivals(i, 0, 2500);
        end
        "rate_runs": begin
          onu = layout_onu(a, 5);
          sla_mem[i] = sla_entry(
              $urandom_range(60, 16),
              $urandom_range(300),
              $urandom_range(300),
              $urandom_range(300),
              $urandom_range(20, 1),
              onu,
              0,
              1,
              onu != NO - 1
          );
          set_arrivals(i, 0, 600);
        end
        "long": begin
          if (a % 16 == 3) begin
            sla_mem[i] = sla_entry(0, 20000, 0, 0, 0, onu, 0, 0, 1);
            set_arrivals(i, 15000, 30000);
          end else begin
            sla_mem[i] =
                sla_entry($urandom_range(50), $urandom_range(100), 500, 500, 5, onu, 2, 1, 1);
            set_arrivals(i, 0, 300);
          end
        end
        "polling": begin
          sla_mem[i] =
              sla_entry(0, $urandom_range(3) == 0 ? 200 : 0, 0, 0, 0, onu, $urandom_range(5), 0, 1);
          set_arrivals(i, 0, ($urandom_range(3) == 0) ? 100 : 0);
        end
        "min_grant": begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  3
              ) == 0 ? $urandom_range(
                  20
              ) : 0,
              $urandom_range(
                  40
              ),
              $urandom_range(
                  60
              ),
              $urandom_range(
                  60
              ),
              $urandom_range(
                  3
              ),
              onu,
              $urandom_range(
                  3
              ),
              $urandom_range(
                  1
              ),
              1
          );
          set_arrivals(i, 0, 60);
        end
        "stale": begin
          sla_mem[i] = sla_entry(0, $urandom_range(800), $urandom_range(800), 0, 7, onu, 0, 0, 1);
          set_arrivals(i, 0, 800);
        end
        "aged": begin
          sla_mem[i] = sla_entry(
              $urandom_range(1) ? $urandom_range(100) : 0,
              $urandom_range(400, 100),
              $urandom_range(800),
              $urandom_range(800),
              $urandom_range(20, 1),
              layout_onu(a, 1),
              $urandom_range(4),
              $urandom_range(1),
              1
          );
          // Short queues run out within the stretch without reports, long ones do not
          set_arrivals(i, 0, $urandom_range(1) ? 300 : 1500);
        end
        "lost": begin
          int fixed;
          int assured;
          bit idle;
          // One allocation in eight has no fixed rate, nothing offered and a poll every fourth
          // frame, so that a lost report of its poll comes up to three passes after its last grant
          idle = (a % 8 == 7);
          fixed = (!idle && $urandom_range(1)) ? $urandom_range(60) : 0;
          assured = $urandom_range(400, 100);
          sla_mem[i] = sla_entry(
              fixed,
              assured,
              $urandom_range(1) ? $urandom_range(300) : 0,
              0,
              $urandom_range(1) ? $urandom_range(20, 1) : 0,
              layout_onu(a, 1),
              idle ? 4 : $urandom_range(4, 1),
              0,
              1
          );
          // Offered exactly fixed plus assured in every frame, or nothing
          set_arrivals(i, idle ? 0 : fixed + assured, idle ? 0 : fixed + assured);
        end
        "errors": begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  100
              ),
              $urandom_range(
                  800
              ),
              $urandom_range(
                  800
              ),
              $urandom_range(
                  800
              ),
              $urandom_range(
                  20
              ),
              layout_onu(
                  a, 0
              ),
              $urandom_range(
                  4
              ),
              $urandom_range(
                  1
              ),
              1
          );
          set_arrivals(i, 0, 1000);
        end
        "inactive": begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  100
              ),
              $urandom_range(
                  800
              ),
              $urandom_range(
                  800
              ),
              0,
              9,
              layout_onu(
                  a, 1
              ),
              3,
              0,
              $urandom_range(
                  3) != 0
          );
          set_arrivals(i, 0, 1000);
        end
        "withheld": begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  100
              ),
              $urandom_range(
                  600
              ),
              $urandom_range(
                  600
              ),
              $urandom_range(
                  600
              ),
              $urandom_range(
                  30
              ),
              onu,
              $urandom_range(
                  3
              ),
              1,
              1
          );
          set_arrivals(i, 0, 1000);
        end
        "boundary": begin
          // Demands that exactly fill the excess, so each class takes all of it
          if ((i / N) % 2 == 0) begin
            sla_mem[i] = sla_entry(0, 0, 600, 0, $urandom_range(255, 1), onu, 0, 0, 1);
          end else if (a % 2 == 0) begin
            sla_mem[i] = sla_entry(0, 0, 300, 0, $urandom_range(255, 1), onu, 0, 0, 1);
          end else begin
            sla_mem[i] = sla_entry(0, 0, 0, 900, $urandom_range(255, 1), onu, 0, 1, 1);
          end
          set_arrivals(i, 0, 0);
        end
        "extremes": begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  3
              ) == 0 ? 65535 : $urandom_range(
                  300
              ),
              $urandom_range(
                  3
              ) == 0 ? 65535 : $urandom_range(
                  900
              ),
              $urandom_range(
                  900
              ),
              $urandom_range(
                  900
              ),
              $urandom_range(
                  255
              ),
              onu,
              $urandom_range(
                  1
              ) ? 255 : 1,
              $urandom_range(
                  1
              ),
              1
          );
          set_arrivals(i, 0, 0);
        end
        "coop": begin
          sla_mem[i] = sla_entry(
              $urandom_range(1) ? $urandom_range(200) : 0,
              $urandom_range(1) ? $urandom_range(800) : 0,
              $urandom_range(1500),
              $urandom_range(1500),
              $urandom_range(255),
              layout_onu(a, 1),
              $urandom_range(3),
              $urandom_range(1),
              $urandom_range(7) != 0
          );
          set_arrivals(i, 0, 400);
        end
        "window": begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  150
              ),
              $urandom_range(
                  1000
              ),
              $urandom_range(
                  1000
              ),
              $urandom_range(
                  1000
              ),
              $urandom_range(
                  50
              ),
              layout_onu(
                  a, 2
              ),
              2,
              1,
              1
          );
          set_arrivals(i, 200, 2000);
        end
        default: begin
          sla_mem[i] = sla_entry(
              $urandom_range(
                  3
              ) == 0 ? $urandom_range(
                  1500
              ) : 0,
              $urandom_range(
                  3
              ) == 0 ? $urandom_range(
                  3000
              ) : 0,
              $urandom_range(
                  5000
              ),
              $urandom_range(
                  5000
              ),
              $urandom_range(
                  255
              ),
              layout_onu(
                  a, $urandom_range(4)
              ),
              $urandom_range(
                  8
              ),
              $urandom_range(
                  1
              ),
              $urandom_range(
                  9) != 0
          );
          set_arrivals(i, 0, $urandom_range(6000));
        end
      endcase
    end
    case (name)
      "min_grant": begin
        for (int p = 0; p < NUM_PORTS; p++)
        cfg_min[p] = (p == 0) ? $urandom_range(15) : $urandom_range(300, 17);
      end
      "stale": begin
        report_percent = 50;
        stale_percent  = 40;
        next_percent   = 20;
        for (int p = 0; p < NUM_PORTS; p++) cfg_age[p] = $urandom_range(2);
      end
      "aged": begin
        report_percent = 100;
        coop_percent = 30;
        hint_percent = 30;
        for (int p = 0; p < NUM_PORTS; p++) cfg_age[p] = p % 2;
        // Start from short queues, whatever the cases before left
        for (int i = 0; i < TOTAL; i++) queue_words[i] = $urandom_range(500);
      end
      "lost": begin
        report_percent = 70;
        ue_percent = 2;
        for (int p = 0; p < NUM_PORTS; p++) cfg_age[p] = (p % 2 == 0) ? 4 : 1;
        for (int i = 0; i < TOTAL; i++) queue_words[i] = 0;
      end
      "errors": begin
        ue_percent = 3;
        coop_percent = 30;
        hint_percent = 40;
        hint_late_percent = 30;
      end
      "mixed": begin
        coop_percent = 20;
        hint_percent = 30;
        hint_late_percent = 30;
      end
      "coop": begin
        coop_percent = 60;
        hint_percent = 70;
        hint_stale_percent = 15;
        hint_late_percent = 50;
        report_percent = 60;
        // Start from short queues, so that hints lie above and below the reports
        for (int i = 0; i < TOTAL; i++) queue_words[i] = $urandom_range(500);
      end
      "boundary": begin
        report_percent = 0;
        for (int p = 0; p < NUM_PORTS; p++) cfg_cap[p] = 600 * N;
      end
      "extremes": begin
        report_percent = 0;
        coop_percent = 50;
        hint_percent = 60;
        hint_stale_percent = 0;
        for (int p = 0; p < NUM_PORTS; p++) cfg_age[p] = (p % 2 == 0) ? 14 : 15;
      end
      "inactive": fill_onus(4, 12, 25, 40);
      "withheld": withhold_percent = 50;
      "window": begin
        cfg_quiet = $urandom_range(4000, 96);
        for (int p = 0; p < NUM_PORTS; p++) begin
          cfg_cap[p]   = $urandom_range(38880, 8000);
          cfg_wkind[p] = $urandom_range(3);
          cfg_wonu[p]  = $urandom_range(255);
          cfg_wlen[p]  = $urandom_range(12000);
          cfg_wrate[p] = $urandom_range(1);
        end
        // A request too short to place a window
        cfg_wkind[1] = 2;
        cfg_wlen[1]  = $urandom_range(20);
      end
      "random": begin
        fill_onus(0, 63, 10, 40);
        stale_percent = 20;
        next_percent = 10;
        report_percent = 70;
        ue_percent = 1;
        withhold_percent = 15;
        scramble = 1;
        barrier_max = 3000;
        stall_sla = 30;
        stall_rpt_rd = 40;
        stall_hint_rd = 40;
        coop_percent = 30;
        hint_percent = 40;
        hint_stale_percent = 15;
        hint_late_percent = 40;
        stall_state_rd = 30;
        stall_onu = 50;
        stall_state_wr = 30;
        stall_frame = 60;
        stall_grant = 50;
        stall_ev = 80;
      end
      default: ;
    endcase
    set_coop();
    $display("[%0t] case %s", $time, name);
  endtask

  // Vary the per-frame settings of the random case
  task automatic random_frame_config();
    // The register block never gives a quiet interval above the frame
    cfg_quiet = ($urandom_range(4) == 0) ? $urandom_range(38880) : $urandom_range(2000, 96);
    // Change the lead now and then; a lower lead skips ports for a frame or two
    if ($urandom_range(7) == 0) cfg_lead = $urandom_range(2);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg_active[p] = ($urandom_range(5) != 0);
      cfg_cap[p] = ($urandom_range(3) == 0) ? $urandom_range(65535) : $urandom_range(38880, 2000);
      cfg_guard[p] = $urandom_range(255);
      cfg_min[p] = $urandom_range(600);
      cfg_age[p] = $urandom_range(15);
      cfg_wkind[p] = $urandom_range(3);
      cfg_wonu[p] = $urandom_range(255);
      cfg_wlen[p] = $urandom_range(3) == 0 ? $urandom_range(65535) : $urandom_range(3000);
      cfg_wrate[p] = $urandom_range(1);
    end
  endtask

  // Write the reports and faults that arrive before the tick of a frame
  task automatic prepare_frame(int unsigned f);
    int slot;
    int unsigned map_frame;
    int hslot;
    bit late;
    slot = (f - 1) % 2;
    map_frame = f + 1 + cfg_lead;
    hslot = map_frame % 2;

    // Plan the writes still pending at the tick: late hints of the pass's
    // parity, and other hints that hold the other parity through the pass
    late_hints.delete();
    late_hold = 0;
    other_pending = 0;
    late = 0;
    if (hint_percent > 0) begin
      late = ($urandom_range(99) < hint_late_percent);
      if (late) late_hold = $urandom_range(300, 1);
      other_pending = ($urandom_range(2) == 0);
    end
    for (int i = 0; i < TOTAL; i++) begin
      if (quiet_port[i/N]) continue;
      queue_words[i] += $urandom_range(arrival_high[i], arrival_low[i]);
      if (($urandom_range(99) < report_percent) && !silent_alloc[i]) begin
        logic [7:0] stamp;
        stamp = 8'(f - 1);
        if ($urandom_range(99) < stale_percent) stamp = 8'(f - 1 - $urandom_range(255, 1));
        else if ($urandom_range(99) < next_percent) stamp = 8'(f + 1);
        rpt_mem[slot][i] = {1'b1, stamp, 1'b0, 22'(min2(queue_words[i], 4194303))};
        rpt_bad[slot][i] = 0;
      end else if ($urandom_range(9) == 0) begin
        rpt_mem[slot][i] = garbage();
        rpt_mem[slot][i][31] = 1'b0;
      end
      // The other parity belongs to ingest during this frame and is never read
      if ($urandom_range(3) == 0) rpt_mem[1-slot][i] = garbage();
      if (ue_percent > 0) begin
        if ($urandom_range(99) < ue_percent) sla_bad[i] = !sla_bad[i];
        if ($urandom_range(99) < ue_percent) rpt_bad[slot][i] = 1;
        if ($urandom_range(99) < ue_percent) st_bad[i] = 1;
      end
      if (rpt_bad_plan[i]) rpt_bad[slot][i] = 1;
      if (hint_percent > 0) prepare_hint(i, hslot, map_frame, late);
    end
    if (ue_percent > 0) begin
      for (int i = 0; i < NUM_PORTS * NO; i++) begin
        if ($urandom_range(99) < ue_percent) onu_bad[i] = !onu_bad[i];
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) withhold_plan[p] = ($urandom_range(99) < withhold_percent);
    if (directed_mode != 0) directed_entries(f);
    if (hint_bad_all) for (int i = 0; i < TOTAL; i++) hint_bad[hslot][i] = 1;
  endtask

  // Write the hint slot of the map frame's parity, some of it only after the tick,
  // and junk of a later frame into the other parity
  task automatic prepare_hint(int i, int hslot, int unsigned map_frame, bit late);
    if ($urandom_range(99) < hint_percent) begin
      logic [7:0] stamp;
      logic [31:0] value;
      stamp = 8'(map_frame);
      if ($urandom_range(99) < hint_stale_percent) stamp = 8'(map_frame + 2 * $urandom_range(127, 1));
      value = {1'b1, 7'b0, stamp, 16'(hint_words(i))};
      if (late && $urandom_range(1) == 0) begin
        late_hint_t hint;
        hint.slot = hslot;
        hint.index = i;
        hint.value = value;
        late_hints.push_back(hint);
      end else begin
        hint_mem[hslot][i] = value;
        hint_bad[hslot][i] = 0;
      end
    end else if ($urandom_range(9) == 0) begin
      hint_mem[hslot][i] = garbage();
      hint_bad[hslot][i] = 0;
    end
    if ($urandom_range(3) == 0) begin
      hint_mem[1-hslot][i] = garbage();
      hint_bad[1-hslot][i] = 0;
    end
    if ((ue_percent > 0) && ($urandom_range(99) < ue_percent)) hint_bad[hslot][i] = 1;
  endtask

  // Write the late hints at once
  task automatic flush_late_hints();
    foreach (late_hints[j]) begin
      hint_mem[late_hints[j].slot][late_hints[j].index] = late_hints[j].value;
      hint_bad[late_hints[j].slot][late_hints[j].index] = 0;
    end
    late_hints.delete();
    late_hold = 0;
    other_pending = 0;
    hint_write_pending = '0;
    late_released = 1;
  endtask

  // Hold the pending flags over the tick, then write the late hints and clear
  // their flag some cycles into the pass
  task automatic drive_pending(int unsigned f);
    hint_write_pending = '0;
    if (late_hold > 0) hint_write_pending[expected_hint_slot] = 1'b1;
    if (other_pending) hint_write_pending[!expected_hint_slot] = 1'b1;
    late_released = (late_hold == 0);
    if (late_hold > 0) cov_hint_late++;
  endtask

  task automatic release_pending();
    if (late_hold > 0) begin
      fork
        automatic int hold = late_hold;
        automatic bit slot = expected_hint_slot;
        begin
          int reads;
          repeat (hold) @(negedge clk);
          // The interlock holds while the other tables are read
          reads = 0;
          for (int i = 0; i < TOTAL; i++) reads += sla_reads[i];
          if (reads > 0) cov_hint_wait++;
          foreach (late_hints[j]) begin
            hint_mem[late_hints[j].slot][late_hints[j].index] = late_hints[j].value;
            hint_bad[late_hints[j].slot][late_hints[j].index] = 0;
          end
          hint_write_pending[slot] = 1'b0;
          late_released = 1;
        end
      join_none
    end
    // Admission writes hints of a later frame into the other parity during the pass
    if (hint_percent > 0) begin
      fork
        automatic bit other = !expected_hint_slot;
        begin
          @(negedge clk);
          while (pass_running) begin
            if ($urandom_range(15) == 0) begin
              int i;
              i = $urandom_range(TOTAL - 1);
              if (!quiet_port[i/N]) begin
                hint_mem[other][i] = garbage();
                hint_bad[other][i] = 0;
                exp_hint[other][i] = hint_mem[other][i];
                exp_hint_bad[other][i] = 0;
              end
            end
            @(negedge clk);
          end
        end
      join_none
    end
  endtask

  // Write state and reports for the directed cases
  task automatic directed_entries(int unsigned f);
    int slot;
    slot = (f - 1) % 2;
    for (int i = 0; i < TOTAL; i++) begin
      int a;
      a = i % N;
      st_bad[i] = 0;
      rpt_bad[slot][i] = 0;
      if (directed_mode == 1) begin
        int occ;
        occ = ((i / N) % 2 == 0) ? 600 : (a % 2 == 0) ? 300 : 900;
        st_mem[i] = '0;
        rpt_mem[slot][i] = {1'b1, 8'(f - 1), 1'b0, 22'(occ)};
      end else begin
        logic [STATE_W-1:0] t;
        t[17:0] = ($urandom_range(1) != 0) ? 18'h3FFFF : 18'($urandom());
        t[35:18] = ($urandom_range(1) != 0) ? 18'h3FFFF : 18'($urandom());
        t[57:36] = ($urandom_range(1) != 0) ? 22'h3FFFFF : 22'($urandom());
        t[61:58] = 4'($urandom_range(15, 13));
        t[83:62] = 22'(GSINCE_MAX - $urandom_range(3000));
        t[99:84] = 16'($urandom());
        t[107:100] = 8'($urandom_range(255, 253));
        // Sums near their limit and a record of any stamp, full words included
        t[129:108] = 22'(GSINCE_MAX - $urandom_range(3000));
        t[137:130] = ($urandom_range(1) != 0) ? 8'(f + 1 + cfg_lead - $urandom_range(3, 1)) : 8'($urandom());
        for (int b = 138; b < 218; b += 16) t[b+:16] = ($urandom_range(3) == 0) ? 16'hFFFF : 16'($urandom());
        t[218] = 1'($urandom());
        st_mem[i] = t;
        if ($urandom_range(1) != 0) rpt_mem[slot][i] = {1'b1, 8'(f - 1), 1'b0, 22'h3FFFFF};
        else rpt_mem[slot][i] = {1'b1, 8'(f), 1'b0, 22'($urandom())};
      end
    end
  endtask

  // Raise each port's barrier some time after the tick
  task automatic raise_barriers(int unsigned f);
    for (int p = 0; p < NUM_PORTS; p++) begin
      barrier_target[p] = f;
      if (cfg_active[p]) begin
        fork
          automatic int port = p;
          automatic int delay = $urandom_range(barrier_max);
          automatic int unsigned target = f;
          begin
            repeat (delay) @(negedge clk);
            if (barrier_target[port] == target) barrier[port] = target + barrier_skip;
          end
        join_none
      end
    end
  endtask

  task automatic clear_counts();
    for (int i = 0; i < TOTAL; i++) begin
      sla_reads[i]  = 0;
      rpt_reads[i]  = 0;
      st_reads[i]   = 0;
      st_writes[i]  = 0;
      hint_reads[i] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) onu_reads[p].delete();
    wrong_slot_reads = 0;
    wrong_hint_slot_reads = 0;
    frames_seen = 0;
    lasts_seen = 0;
  endtask

  // Compare tables, reads, writes and rotation after a pass
  task automatic check_pass(int unsigned f);
    int slot;
    int active_ports;
    int bad;
    slot = (f - 1) % 2;
    bad = errors;
    active_ports = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (exp_run[p]) active_ports++;
      if (int'(rotation[10*p+:10]) != model_rot[p]) begin
        $error("frame %0d port %0d: rotation %0d, expected %0d", f, p, rotation[10*p+:10],
               model_rot[p]);
        errors++;
      end
      if (onu_reads[p].size() != exp_onu_reads[p].size()) begin
        $error("frame %0d port %0d: %0d ONU reads, expected %0d", f, p, onu_reads[p].size(),
               exp_onu_reads[p].size());
        errors++;
      end else begin
        for (int i = 0; i < onu_reads[p].size(); i++) begin
          if (onu_reads[p][i] != exp_onu_reads[p][i]) begin
            $error("frame %0d port %0d: ONU read %0d is %0d, expected %0d", f, p, i,
                   onu_reads[p][i], exp_onu_reads[p][i]);
            errors++;
            break;
          end
        end
      end
    end
    if (frames_seen != active_ports || lasts_seen != active_ports) begin
      $error("frame %0d: %0d map frames and %0d ends for %0d enabled ports", f, frames_seen,
             lasts_seen, active_ports);
      errors++;
    end
    if (wrong_slot_reads != 0) begin
      $error("frame %0d: %0d reads of the wrong report slot", f, wrong_slot_reads);
      errors++;
    end
    if (wrong_hint_slot_reads != 0) begin
      $error("frame %0d: %0d reads of the wrong hint slot", f, wrong_hint_slot_reads);
      errors++;
    end
    if (hint_used_last != 32'(model_used_pass) || hint_used_total != 32'(model_used_total)
        || hint_ignored != 32'(model_ignored)) begin
      $error("frame %0d: hints used %0d, since reset %0d, ignored %0d, expected %0d, %0d, %0d", f,
             hint_used_last, hint_used_total, hint_ignored, model_used_pass, 32'(model_used_total),
             32'(model_ignored));
      errors++;
    end
    for (int i = 0; i < TOTAL; i++) begin
      int expected_reads;
      expected_reads = exp_run[i/N] ? 1 : 0;
      if (sla_reads[i] != expected_reads || rpt_reads[i] != expected_reads || st_reads[i] != expected_reads
          || hint_reads[i] != (exp_hint_enable ? expected_reads : 0)) begin
        $error("frame %0d entry %0d: read %0d/%0d/%0d/%0d times, expected %0d", f, i, sla_reads[i],
               rpt_reads[i], st_reads[i], hint_reads[i], expected_reads);
        errors++;
      end
      if (st_writes[i] != int'(exp_st_write[i])) begin
        $error("frame %0d entry %0d: state written %0d times, expected %0d", f, i, st_writes[i],
               exp_st_write[i]);
        errors++;
      end
      if (st_mem[i] !== exp_st[i] || st_bad[i] != exp_st_bad[i]) begin
        $error("frame %0d entry %0d: state %h (bad %0d), expected %h (bad %0d)", f, i, st_mem[i],
               st_bad[i], exp_st[i], exp_st_bad[i]);
        errors++;
      end
      for (int s = 0; s < 2; s++) begin
        if (rpt_mem[s][i] !== exp_rpt[s][i] || rpt_bad[s][i] != exp_rpt_bad[s][i]) begin
          $error("frame %0d entry %0d slot %0d: report %h, expected %h", f, i, s, rpt_mem[s][i],
                 exp_rpt[s][i]);
          errors++;
        end
        if (hint_mem[s][i] !== exp_hint[s][i] || hint_bad[s][i] != exp_hint_bad[s][i]) begin
          $error("frame %0d entry %0d slot %0d: hint %h (bad %0d), expected %h (bad %0d)", f, i, s,
                 hint_mem[s][i], hint_bad[s][i], exp_hint[s][i], exp_hint_bad[s][i]);
          errors++;
        end
      end
      if (errors - bad > 20) begin
        $fatal(1, "frame %0d: too many mismatches", f);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (exp_grants[p].size() != 0) begin
        $error("frame %0d port %0d: %0d grants never came", f, p, exp_grants[p].size());
        errors++;
      end
    end
  endtask

  task automatic wait_pass_end(int unsigned f);
    int cycles;
    cycles = 0;
    while (pass_running) begin
      @(negedge clk);
      cycles++;
      if (cycles > 400000) $fatal(1, "frame %0d: pass did not end", f);
    end
  endtask

  // Run one frame: reports, model, tick, pass and checks
  task automatic run_frame(bit overrun_test);
    int unsigned f;
    int passes_before;
    f = frame;
    // An overrun needs a pass that is still waiting or running
    // The highest lead never maps a frame at or before an earlier one
    if (overrun_test) begin
      cfg_active[0] = 1;
      cfg_lead = 2;
    end
    prepare_frame(f);
    model_pass(f);
    clear_counts();
    expected_slot = 1'((f - 1) % 2);
    expected_hint_slot = 1'((f + 1 + cfg_lead) % 2);
    check_frames  = 1;
    passes_before = int'(pass_count);
    drive_config();
    drive_pending(f);

    // Hold the previous frame number before the tick, as the frame core does
    frame_number = f - 1;
    repeat (4) @(negedge clk);
    frame_number = f;
    frame_tick   = 1'b1;
    pass_start   = 1'b1;
    hint_pass_enable = exp_hint_enable;
    @(negedge clk);
    frame_tick = 1'b0;
    pass_start = 1'b0;
    hint_pass_enable = 1'b0;
    if (!pass_running || pass_hint_slot != expected_hint_slot || pass_hint_active != exp_hint_enable) begin
      $error("frame %0d: pass running %0d with hint slot %0d and hints %0d, expected slot %0d and %0d",
             f, pass_running, pass_hint_slot, pass_hint_active, expected_hint_slot, exp_hint_enable);
      errors++;
    end
    release_pending();
    raise_barriers(f);
    if (scramble) scramble_config();
    if (overrun_test) begin
      int overruns_before;
      overruns_before = int'(overrun_count);
      repeat ($urandom_range(100, 2)) @(negedge clk);
      if (!pass_running) $fatal(1, "overrun test: the pass ended too early");
      expected_event_frame = $urandom();
      frame_number = expected_event_frame;
      frame_tick = 1'b1;
      pass_start = 1'b1;
      // The tick of the next frame, which a line reset brought early
      model_tick(f + 1);
      hint_pass_enable = tick_advance_model;
      @(negedge clk);
      frame_tick = 1'b0;
      pass_start = 1'b0;
      hint_pass_enable = 1'b0;
      if (int'(overrun_count) != overruns_before + 1) begin
        $error("overrun not counted");
        errors++;
      end
      cov_overrun++;
    end
    wait_pass_end(f);
    while (!late_released) @(negedge clk);
    hint_write_pending = '0;
    if (int'(pass_count) != passes_before + 1) begin
      $error("frame %0d: pass count %0d, expected %0d", f, pass_count, passes_before + 1);
      errors++;
    end
    if (pass_cycles_last > pass_cycles_seen) pass_cycles_seen = pass_cycles_last;
    repeat (4) @(negedge clk);
    check_pass_cycles(f);
    check_pass(f);

    // Drain the queues by what was granted
    for (int i = 0; i < TOTAL; i++) queue_words[i] = sat0(queue_words[i] - granted_words[i]);
    frame++;
  endtask

  // Return the model to its state after a core reset
  task automatic model_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      model_rot[p] = 0;
      m_seen[p] = 0;
      m_rest[p] = 0;
      model_last_lead[p] = 0;
      model_skipped[p] = 0;
    end
    model_reset_unread();
    model_used_total = 0;
    model_ignored = 0;
    model_hint_frame = 1;
  endtask

  // Reset in the middle of a pass, then start a pass in the first cycle after it
  task automatic reset_test();
    int unsigned f;
    $display("[%0t] case reset during a pass", $time);
    f = frame;
    prepare_frame(f);
    flush_late_hints();
    model_pass(f);
    check_frames = 0;
    drive_config();
    frame_number = f - 1;
    repeat (4) @(negedge clk);
    frame_number = f;
    frame_tick   = 1'b1;
    pass_start   = 1'b1;
    hint_pass_enable = exp_hint_enable;
    @(negedge clk);
    frame_tick = 1'b0;
    pass_start = 1'b0;
    hint_pass_enable = 1'b0;
    raise_barriers(f);
    repeat ($urandom_range(N + 200, 50)) @(negedge clk);
    rst = 1'b1;
    repeat (3) @(negedge clk);
    if (pass_running || map_frame_valid || map_grant_valid || sla_rd_valid || state_wr_valid || rpt_rd_valid
        || hint_rd_valid || ev_valid || pass_count != 0 || rotation != '0 || pass_cycles_last != 0
        || pass_cycles_max != 0 || hint_used_last != 0 || hint_used_total != 0 || hint_ignored != 0) begin
      $error("outputs not idle in reset");
      errors++;
    end
    model_reset();
    frame++;

    // The tables hold what the pass wrote before the reset; the next pass
    // starts from there and from rotation 0
    f = frame;
    prepare_frame(f);
    flush_late_hints();
    model_pass(f);
    clear_counts();
    expected_slot = 1'((f - 1) % 2);
    expected_hint_slot = 1'((f + 1 + cfg_lead) % 2);
    check_frames = 1;
    rst = 1'b0;
    frame_number = f;
    frame_tick = 1'b1;
    pass_start = 1'b1;
    hint_pass_enable = exp_hint_enable;
    @(negedge clk);
    frame_tick = 1'b0;
    pass_start = 1'b0;
    hint_pass_enable = 1'b0;
    raise_barriers(f);
    @(negedge clk);
    if (!pass_running) begin
      $error("pass started in the first cycle after reset did not run");
      errors++;
    end
    wait_pass_end(f);
    repeat (4) @(negedge clk);
    check_pass_cycles(f);
    check_pass(f);
    for (int i = 0; i < TOTAL; i++) queue_words[i] = sat0(queue_words[i] - granted_words[i]);
    frame++;
  endtask

  // Count a frame start at which no pass runs, as with DBA_ENABLE clear
  task automatic idle_tick();
    frame_number = frame - 1;
    repeat (4) @(negedge clk);
    frame_number = frame;
    frame_tick = 1'b1;
    model_tick(frame);
    hint_pass_enable = tick_advance_model;
    @(negedge clk);
    frame_tick = 1'b0;
    hint_pass_enable = 1'b0;
    frame++;
  endtask

  // Leave reports in both slots of the ports that then run no pass for a
  // number of frames, stamped as the two passes after the gap look for them.
  // They keep the parity of their stamp, as ingest writes them.
  // The lead can change at the end of the gap. A raised lead moves the hint
  // parity against the report parity, and a lowered one holds the hint frame,
  // so that the first passes after the gap use no hints.
  // With reset_gap a core reset starts the gap, which sets every count to 0.
  task automatic gap_test(int gap_frames, bit dba_off, int lead, int lead_after, bit reset_gap = 0);
    int unsigned first;
    bit gone[NUM_PORTS];
    bit expect_gap;
    bit expect_hgap;
    bit expect_enable[3];
    bit first_read;
    int unsigned last_report[2];
    int unsigned last_hint[2];
    int unsigned hint_map[2];
    bit hint_stamped[2];
    int unsigned hint_frame_ahead;
    longint left_occ[2][TOTAL];
    string idle;
    idle = dba_off ? "DBA disabled" : "port 0 disabled";
    if (reset_gap) idle = {idle, " from a core reset"};
    $display("[%0t] case %0d frames without a pass, %s, lead %0d then %0d", $time, gap_frames, idle,
             lead, lead_after);
    setup_case("mixed");
    cfg_lead = lead;
    // A lowered lead skips the port for up to two frames, so end on two passes
    for (int i = 0; i < 5; i++) run_frame(0);

    // The two passes before the gap read one parity of each table last
    first = frame + gap_frames;
    for (int unsigned x = first - gap_frames - 2; x < first - gap_frames; x++) begin
      last_report[(x-1)%2] = x;
      last_hint[(x+1+lead)%2] = x;
    end

    // Follow the hint frame, F + 2 + LEAD after the gap's last tick, through the
    // three passes after the gap, and note the map frame of the first one of
    // each parity that uses hints
    hint_frame_ahead = first + 1 + lead;
    hint_stamped = '{0, 0};
    for (int k = 0; k < 3; k++) begin
      int unsigned next;
      next = first + k + 2 + lead_after;
      expect_enable[k] = (next > hint_frame_ahead);
      if (expect_enable[k]) begin
        hint_frame_ahead = next;
        if (!hint_stamped[(next-1)%2]) begin
          hint_map[(next-1)%2] = next - 1;
          hint_stamped[(next-1)%2] = 1;
        end
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      gone[p] = dba_off || (p == 0);
      quiet_port[p] = gone[p];
      if (!gone[p]) continue;
      for (int a = 0; a < N; a++) begin
        for (int q = 0; q < 2; q++) begin
          int unsigned stamp;
          stamp = (q == (first - 1) % 2) ? first - 1 : first;
          if ($urandom_range(1) != 0) stamp += 2;
          left_occ[q][p*N+a] = $urandom_range(4194303, 100000);
          rpt_mem[q][p*N+a] = {1'b1, 8'(stamp), 1'b0, 22'(left_occ[q][p*N+a])};
          rpt_bad[q][p*N+a] = 0;

          // Hints for the first passes of each parity that use them
          stamp = hint_stamped[q] ? hint_map[q] : first + 7;
          if ($urandom_range(1) != 0) stamp += 2;
          hint_mem[q][p*N+a] = {1'b1, 7'b0, 8'(stamp), 16'($urandom_range(65535, 1000))};
          hint_bad[q][p*N+a] = 0;
        end
        write_coop(p * N + a, 1'b1);
      end
    end

    // Reset the core, whose counts then stand as after a pass in the frame
    // before the gap
    if (reset_gap) begin
      rst = 1'b1;
      repeat (3) @(negedge clk);
      rst = 1'b0;
      model_reset();
      last_report = '{first - gap_frames - 1, first - gap_frames - 1};
      last_hint = '{first - gap_frames - 1, first - gap_frames - 1};
    end

    // Run the gap
    if (dba_off) begin
      repeat (gap_frames) idle_tick();
    end else begin
      cfg_active[0] = 0;
      repeat (gap_frames) run_frame(0);
      cfg_active[0] = 1;
    end
    cfg_lead = lead_after;

    // Check the three passes after it against the frames of the last passes
    // that read each parity
    for (int k = 0; k < 3; k++) begin
      int unsigned f;
      int slot;
      int hslot;
      f = frame;
      slot = (f - 1) % 2;
      hslot = (f + 1 + lead_after) % 2;
      expect_gap = (f - last_report[slot] >= 254);
      last_report[slot] = f;
      expect_hgap = (f - last_hint[hslot] >= 254);
      first_read = (last_hint[hslot] < first - gap_frames);
      run_frame(0);
      if (exp_hint_enable != expect_enable[k]) begin
        $error("frame %0d: model hint enable %0d, expected %0d", f, exp_hint_enable, expect_enable[k]);
        errors++;
      end
      if (expect_enable[k]) begin
        last_hint[hslot] = f;
        if (expect_gap != expect_hgap) cov_gap_split++;
      end else begin
        cov_gap_hint_off++;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (!gone[p]) continue;
        if (exp_gap[p] != expect_gap || (expect_enable[k] && exp_hgap[p] != expect_hgap)) begin
          $error("frame %0d port %0d: model gaps %0d and %0d after %0d frames, expected %0d and %0d",
                 f, p, exp_gap[p], exp_hgap[p], gap_frames, expect_gap, expect_hgap);
          errors++;
        end
        // Hints left before a gap just short of the limit are still taken
        if (expect_enable[k] && first_read && !expect_hgap && model_used_port[p] == 0) begin
          $error("frame %0d port %0d: no hint used after %0d frames", f, p, gap_frames);
          errors++;
        end
        for (int a = 0; a < N; a++) begin
          if (expect_enable[k] && hint_mem[hslot][p*N+a] != '0) begin
            $error("frame %0d port %0d alloc %0d: hint slot %0d holds %h after its pass", f, p, a,
                   hslot, hint_mem[hslot][p*N+a]);
            errors++;
          end
          if (!expect_gap) continue;
          if (rpt_mem[slot][p*N+a] != '0) begin
            $error("frame %0d port %0d alloc %0d: slot %0d holds %h after the gap", f, p, a, slot,
                   rpt_mem[slot][p*N+a]);
            errors++;
          end
          if (st_mem[p*N+a][61:58] == 4'd0 && st_mem[p*N+a][57:36] == 22'(left_occ[slot][p*N+a])) begin
            $error("frame %0d port %0d alloc %0d: a report left before the gap was taken as fresh",
                   f, p, a);
            errors++;
          end
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) quiet_port[p] = 0;
    for (int i = 0; i < 2; i++) run_frame(0);
  endtask

  // A lowered lead leaves hint_frame where it was for two ticks, whose passes use no hint slot.
  // Port 0, disabled in the last frames at lead 2, is not skipped by them. Every hint slot of the
  // map frame's parity is uncorrectable from the first of them on. The two passes without hints
  // read none of those slots, so they suppress nothing and leave the slots as they are; the pass
  // after them uses hints, reads the slots and suppresses every allocation it visits.
  task automatic hint_off_ue_test();
    $display("[%0t] case uncorrectable hint slots in passes without hints", $time);
    setup_case("fixed");
    cfg_lead = 2;
    for (int i = 0; i < 3; i++) run_frame(0);
    cfg_active[0] = 0;
    for (int i = 0; i < 2; i++) run_frame(0);
    cfg_active[0] = 1;
    cfg_lead = 0;
    hint_bad_all = 1;
    for (int k = 0; k < 3; k++) begin
      int unsigned f;
      int reads;
      int granted;
      f = frame;
      run_frame(0);
      reads = 0;
      granted = 0;
      for (int a = 0; a < N; a++) begin
        reads += hint_reads[a];
        granted += granted_words[a];
      end
      if (k < 2) begin
        if (exp_hint_enable || !exp_run[0] || granted == 0) begin
          $error("frame %0d: case setup: hints %0d, port 0 run %0d, model grants %0d", f, exp_hint_enable,
                 exp_run[0], granted);
          errors++;
        end
        if (reads != 0) begin
          $error("frame %0d: a pass without hints read %0d hint slots of port 0", f, reads);
          errors++;
        end
        for (int a = 0; a < N; a++) begin
          if (!hint_bad[expected_hint_slot][a]) begin
            $error("frame %0d: hint slot %0d of allocation %0d no longer uncorrectable", f, expected_hint_slot, a);
            errors++;
          end
          cov_hint_off_ue++;
        end
      end else if (!exp_hint_enable || granted != 0) begin
        $error("frame %0d: case setup: hints %0d, model grants %0d with every hint slot uncorrectable", f,
               exp_hint_enable, granted);
        errors++;
      end
    end
    hint_bad_all = 0;
    for (int i = 0; i < 2; i++) run_frame(0);
  endtask

  // Reports that stop after a few good ones, so that every allocation ages. Its guaranteed
  // grants drain the estimate until it runs out, and then its fixed credit, the lost-report
  // floor and its polls are granted, while its excess stays at the hinted words. One
  // allocation in eight has its hinted sum put at its limit when the reports stop. On the
  // port whose age limit is 1, the first pass after that leaves both of its demands at the
  // hinted words on a report that is not yet aged. Port 0 has AGE_LIMIT 0, so that its first
  // lost report is aged.
  task automatic aged_test();
    setup_case("aged");
    for (int i = 0; i < 3; i++) run_frame(0);
    for (int i = 0; i < TOTAL; i++) begin
      logic [STATE_W-1:0] t;
      if (st_bad[i] || $urandom_range(7) != 0) continue;
      t = st_mem[i];
      t[129:108] = 22'(GSINCE_MAX);
      st_mem[i] = t;
    end
    report_percent = 0;
    for (int i = 0; i < 12; i++) run_frame(0);
    report_percent = 90;
    for (int i = 0; i < 2; i++) run_frame(0);
    $display("[%0t]   aged reports: assured on the estimate %0d, estimate run out %0d, sum at its limit %0d",
             $time, cov_aged_assured, cov_aged_run_out, cov_sum_unknown);
  endtask

  // Allocations offered exactly their fixed plus assured words, and polled ones offered
  // nothing, with three reports in ten missing, at each lead in turn. A lost report is
  // granted at least the assured words of the frames since the last grant, up to four, beyond
  // the fixed credit, and a missing report whose map held no grant keeps the age.
  // One allocation in twenty is disabled in each frame, and SLA, report and state entries turn
  // uncorrectable now and then, so that inactive and suppressed allocations write gr3 and
  // uncorrectable entries leave their marks in the record. Two or three passes since the last
  // grant on an owed report are rare, and more never come from the passes alone, so such
  // counts are then written into state entries with a full assured credit, where the floor's
  // frames and their limit of four show in the grant.
  task automatic lost_test();
    setup_case("lost");
    for (int lead = 0; lead <= 2; lead++) begin
      cfg_lead = lead;
      for (int i = 0; i < 14; i++) begin
        for (int j = 0; j < TOTAL; j++) begin
          logic [95:0] entry;
          entry = sla_mem[j];
          entry[89] = ($urandom_range(19) != 0);
          sla_mem[j] = entry;
        end
        run_frame(0);
      end
      $display("[%0t]   lead %0d: lost reports %0d, floor at assured %0d, through gr3 %0d, floor of 1/2/3/4/4+ frames %0d/%0d/%0d/%0d/%0d",
               $time, lead, cov_lost, cov_lost_assured, cov_lost_gr3, cov_lost_floor[0], cov_lost_floor[1],
               cov_lost_floor[2], cov_lost_floor[3], cov_lost_floor[4]);
    end

    // Write passes since the last grant of 1 to 255 and an assured credit of three to four
    // frames into every other entry, at lead 2
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < TOTAL; j++) begin
        logic [STATE_W-1:0] t;
        int assured;
        if (st_bad[j] || $urandom_range(1) != 0) continue;
        t = st_mem[j];
        assured = int'(sla_mem[j][31:16]);
        t[107:100] = ($urandom_range(1) != 0) ? 8'($urandom_range(FLOOR_FRAMES - 1, 1))
            : 8'($urandom_range(255, FLOOR_FRAMES));
        t[35:18] = 18'($urandom_range(CREDIT_FRAMES * assured, (CREDIT_FRAMES - 1) * assured));
        st_mem[j] = t;
      end
      run_frame(0);
    end
    $display("[%0t]   since written: lost reports %0d, floor of 1/2/3/4/4+ frames %0d/%0d/%0d/%0d/%0d", $time,
             cov_lost, cov_lost_floor[0], cov_lost_floor[1], cov_lost_floor[2], cov_lost_floor[3], cov_lost_floor[4]);
    $display("[%0t]   not owed %0d, mark not owed %0d, mark not in gr3 %0d, aged with the floor %0d, gr3 inactive %0d, suppressed %0d",
             $time, cov_not_owed, cov_mark_owed, cov_mark_gr3, cov_lost_aged, cov_gr3_inactive, cov_gr3_suppressed);

    // Return to lead 0, which skips the ports for up to two frames
    cfg_lead = 0;
    for (int i = 0; i < 3; i++) run_frame(0);
  endtask

  // Allocations that fall silent after a few good reports, with AGE_LIMIT 15 on even ports
  // and 4 on odd ones. At 15 the age saturates and is never above the limit. At 4 the report
  // is aged from the fifth loss on, which limits only the excess, so on both ports every lost
  // report takes the lost-report floor and a silent allocation is granted its fixed plus
  // assured words in every frame, not only its polls.
  task automatic silent_test();
    setup_case("lost");
    ue_percent = 0;
    report_percent = 100;
    for (int p = 0; p < NUM_PORTS; p++) cfg_age[p] = (p % 2 == 0) ? 15 : 4;
    for (int i = 0; i < 3; i++) run_frame(0);
    report_percent = 0;
    for (int i = 0; i < TOTAL; i++) set_arrivals(i, 0, 0);
    for (int i = 0; i < 20; i++) run_frame(0);
    $display("[%0t]   silent allocations: lost at age 15 with the floor %0d, aged under AGE_LIMIT 4 with fixed plus assured %0d",
             $time, cov_lost_age_max, cov_silent_aged);
    report_percent = 90;
    for (int i = 0; i < 2; i++) run_frame(0);
  endtask

  // Silent allocations whose lost-report grant is left out of passes, on port 0 only. Pass 1
  // defers it for K = 1 to 4 passes in a row with a budget of 0. From K = LEAD + 2 on, the
  // first pass with a budget after them finds no report owed and none in flight, and takes
  // the floor of t.since = K (2 to 4 at lead 0, 3 and 4 at lead 1, 4 at lead 2). With a
  // smaller K a later pass finds map F - 1 without a grant while a later map holds one, so it
  // waits for that report and takes no floor. At lead 0 the port is also disabled for two
  // frames after a grant and after one deferral, so that no pass builds map F - 1 or M - 1
  // for the next pass, which takes the floor of t.since = 0 or 1.
  task automatic carried_test();
    int unsigned cap;
    setup_case("lost");
    ue_percent = 0;
    report_percent = 100;
    cfg_lead = 0;
    cap = cfg_cap[0];
    for (int i = 0; i < 3; i++) run_frame(0);
    report_percent = 0;
    for (int i = 0; i < 3; i++) run_frame(0);
    for (int lead = 0; lead <= 2; lead++) begin
      cfg_lead = lead;
      for (int i = 0; i < 3; i++) run_frame(0);
      for (int deferred = 1; deferred <= 4; deferred++) begin
        cfg_cap[0] = 0;
        for (int i = 0; i < deferred; i++) run_frame(0);
        cfg_cap[0] = cap;
        for (int i = 0; i < lead + 3; i++) run_frame(0);
      end
      if (lead == 0) begin
        for (int deferred = 0; deferred <= 1; deferred++) begin
          cfg_cap[0] = 0;
          for (int i = 0; i < deferred; i++) run_frame(0);
          cfg_cap[0] = cap;
          cfg_active[0] = 0;
          for (int i = 0; i < 2; i++) run_frame(0);
          cfg_active[0] = 1;
          for (int i = 0; i < 3; i++) run_frame(0);
        end
      end
      $display("[%0t]   lead %0d: carried floor of 1/2/3/4/4+ frames %0d/%0d/%0d/%0d/%0d, held back in flight %0d",
               $time, lead, cov_carried[0], cov_carried[1], cov_carried[2], cov_carried[3], cov_carried[4],
               cov_in_flight[lead]);
    end
    report_percent = 90;
    cfg_lead = 0;
    for (int i = 0; i < 3; i++) run_frame(0);
  endtask

  // Whether the next pass reads a report that map F - 1 owed, from the stored state entry. The
  // suppressed cases run every port in every frame, so that no gap clears the record.
  function automatic bit owed_next(int i);
    logic [STATE_W-1:0] t;
    int d;
    int o;
    t = st_mem[i];
    d = int'(8'(frame + 1 + cfg_lead - int'(t[137:130])));
    o = cfg_lead + 2 - d;
    return d >= 1 && o >= 0 && ((o <= 2) ? rec_held(t, o) : t[218]);
  endfunction

  // Run one frame of the suppressed cases and check the age that the pass writes for each
  // allocation that it suppresses or finds inactive. Every other idle allocation has the report
  // slot of its first owed pass after a good report made uncorrectable, and the others, once
  // aged, have it made uncorrectable in a pass that no report was owed to. With busy_faults set,
  // busy allocations whose report is owed have their SLA entry made uncorrectable beside a good
  // fresh report, are disabled, or have their report slot made uncorrectable, one in four each.
  task automatic suppressed_frame(bit busy_faults);
    int         kind      [TOTAL];
    logic [3:0] age_before[TOTAL];
    logic [3:0] expected;
    for (int i = 0; i < TOTAL; i++) begin
      bit owed;
      owed = owed_next(i);
      age_before[i] = st_mem[i][61:58];
      kind[i] = SUPP_NONE;
      rpt_bad_plan[i] = 0;
      if (st_bad[i]) continue;
      if (i % 8 == 7) begin
        if ((i / 8) % 2 == 0 && owed && age_before[i] == 0) kind[i] = SUPP_REPORT;
        else if ((i / 8) % 2 == 1 && !owed && age_before[i] > 0 && $urandom_range(1) == 0) kind[i] = SUPP_NOT_OWED;
      end else if (busy_faults && owed) begin
        case ((i / 8) % 4)
          1: kind[i] = SUPP_SLA;
          2: kind[i] = SUPP_DISABLED;
          3: kind[i] = SUPP_REPORT;
          default: kind[i] = SUPP_NONE;
        endcase
      end
      case (kind[i])
        SUPP_REPORT, SUPP_NOT_OWED: rpt_bad_plan[i] = 1;
        SUPP_SLA: sla_bad[i] = 1;
        SUPP_DISABLED: begin
          logic [95:0] entry;
          entry = sla_mem[i];
          entry[89] = 1'b0;
          sla_mem[i] = entry;
        end
        default: ;
      endcase
    end

    run_frame(0);

    // Restore the entries and check the written ages against the stored ones
    for (int i = 0; i < TOTAL; i++) begin
      rpt_bad_plan[i] = 0;
      if (kind[i] == SUPP_NONE) continue;
      if (kind[i] == SUPP_SLA) sla_bad[i] = 0;
      if (kind[i] == SUPP_DISABLED) begin
        logic [95:0] entry;
        entry = sla_mem[i];
        entry[89] = 1'b1;
        sla_mem[i] = entry;
      end
      expected = age_before[i];
      if ((kind[i] == SUPP_REPORT || kind[i] == SUPP_SLA) && age_before[i] != 4'd15) expected = age_before[i] + 1'b1;
      if (st_mem[i][61:58] != expected) begin
        $error("frame %0d entry %0d: case %0d wrote age %0d over %0d, expected %0d", frame - 1, i, kind[i],
               st_mem[i][61:58], age_before[i], expected);
        errors++;
      end
    end
  endtask

  // Allocations suppressed in a pass that reads an owed report, at leads 0 and 2. The idle
  // allocations of the lost case poll every eighth frame and fall silent for ten frames at a
  // time. A report lost to an uncorrectable report slot raises the age, so that the next pass
  // with no grant in flight takes the floor, where an ordinary pass would take a poll later.
  // Every third frame brings the faults of the busy allocations as well.
  task automatic suppressed_test();
    int lost_before;
    int floor_before;
    setup_case("lost");
    $display("[%0t]   allocations suppressed in passes that read an owed report", $time);
    ue_percent = 0;
    report_percent = 100;
    for (int i = 0; i < TOTAL; i++) begin
      if (i % 8 == 7) begin
        logic [95:0] entry;
        entry = sla_mem[i];
        entry[87:80] = 8'd8;
        sla_mem[i] = entry;
      end
    end
    for (int lead = 0; lead <= 2; lead += 2) begin
      cfg_lead = lead;
      lost_before = cov_supp_lost_rpt[lead];
      floor_before = cov_supp_floor[lead];
      for (int round = 0; round < 3; round++) begin
        for (int i = 0; i < TOTAL; i++) silent_alloc[i] = 0;
        for (int i = 0; i < 3; i++) run_frame(0);
        for (int i = 0; i < TOTAL; i++) silent_alloc[i] = (i % 8 == 7);
        for (int i = 0; i < 10; i++) suppressed_frame(i % 3 == 0);
      end
      $display("[%0t]   lead %0d: lost to a report slot %0d, floor after it %0d (in this case), fresh report refused %0d, not owed %0d, inactive owed %0d (so far)",
               $time, lead, cov_supp_lost_rpt[lead] - lost_before, cov_supp_floor[lead] - floor_before,
               cov_supp_lost_fresh, cov_supp_not_owed, cov_inactive_owed);
    end
    for (int i = 0; i < TOTAL; i++) silent_alloc[i] = 0;
    report_percent = 90;
    cfg_lead = 0;
    for (int i = 0; i < 3; i++) run_frame(0);
  endtask

  // Full-size case: 256 fixed and 768 best-effort allocations per port
  task automatic setup_slot_limits();
    default_config();
    fill_onus(4, 10, 0, 30);
    barrier_max = 6400;
    stall_sla = 2;
    stall_rpt_rd = 10;
    stall_hint_rd = 10;
    stall_state_rd = 2;
    stall_onu = 2;
    stall_state_wr = 2;
    stall_frame = 2;
    stall_grant = 5;
    for (int i = 0; i < TOTAL; i++) begin
      int p;
      int a;
      bit fixed;
      int onu;
      p = i / N;
      a = i % N;
      sla_bad[i] = 0;
      case (p % 4)
        0: begin
          onu   = (a / 4) % NO;
          fixed = (a % 4 == 0);
        end
        1: begin
          onu   = a % NO;
          fixed = (a % 4 == 1);
        end
        2: begin
          onu   = (a / 4) % NO;
          fixed = (a % 4 == 2);
        end
        default: begin
          onu   = (a / 2) % NO;
          fixed = (a % 3 == 0);
        end
      endcase
      if (fixed) begin
        sla_mem[i] =
            sla_entry((p % 4 == 2) ? $urandom_range(400, 100) : 40, 0, 0, 0, 0, onu, 0, 0, 1);
        set_arrivals(i, 0, 0);
      end else begin
        sla_mem[i] = sla_entry(0, 0, 0, 2000, 10, onu, 0, 1, 1);
        set_arrivals(i, 200, 2000);
      end
    end
    // One allocation in eight cooperative, with hints on a fifth of the slots
    coop_percent = 12;
    hint_percent = 20;
    hint_late_percent = 100;
    set_coop();
    $display("[%0t] case slot limits: 256 fixed and 768 best-effort allocations per port", $time);
  endtask

  function automatic int require_case(string name, int count);
    if (count == 0) begin
      $error("case never reached: %s", name);
      return 1;
    end
    return 0;
  endfunction

  initial begin
    string cases[$];
    int seed_frames;
    errors = 0;
    frame = 0;
    pass_cycles_seen = 0;
    directed_mode = 0;
    rst = 1'b1;
    frame_tick = 1'b0;
    pass_start = 1'b0;
    frame_number = '0;
    model_reset_unread();
    check_frames = 0;
    expected_event_frame = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      barrier[p]   = 32'hFFFF_FFFF;
      model_rot[p] = 0;
      model_last_lead[p] = 0;
      model_skipped[p] = 0;
    end
    for (int i = 0; i < TOTAL; i++) begin
      st_mem[i] = '0;
      st_bad[i] = 0;
      rpt_mem[0][i] = '0;
      rpt_mem[1][i] = '0;
      rpt_bad[0][i] = 0;
      rpt_bad[1][i] = 0;
      hint_mem[0][i] = '0;
      hint_mem[1][i] = '0;
      hint_bad[0][i] = 0;
      hint_bad[1][i] = 0;
      queue_words[i] = 0;
      aged_assured_seen[i] = 0;
      supp_aged[i] = 0;
      silent_alloc[i] = 0;
      rpt_bad_plan[i] = 0;
    end
    hint_write_pending = '0;
    hint_pass_enable = 1'b0;
    model_hint_frame = 1;
    late_hold = 0;
    other_pending = 0;
    late_released = 1;
    hint_bad_all = 0;
    model_used_total = 0;
    model_ignored = 0;
    default_config();
    drive_config();
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (2) @(negedge clk);

    if (!FULL_SIZE) begin
      cases = '{
          "fixed",
          "assured",
          "nonassured",
          "besteffort",
          "weighted",
          "mixed",
          "long",
          "polling",
          "min_grant",
          "stale",
          "errors",
          "inactive",
          "withheld",
          "window",
          "rate25",
          "rate_runs",
          "coop",
          "random"
      };
      foreach (cases[c]) begin
        setup_case(cases[c]);
        seed_frames = (cases[c] == "random") ? 40 : (cases[c] == "coop") ? 16 : 8;
        for (int i = 0; i < seed_frames; i++) begin
          if (cases[c] == "random") random_frame_config();
          // Alternate equal and different rates between the runs of one ONU
          if (cases[c] == "rate_runs") flip_rate = (i % 2 == 1);
          run_frame((cases[c] == "random") && (i % 10 == 5));
        end
        $display("[%0t]   %0d frames, %0d grants so far, %0d errors", $time, seed_frames,
                 grants_seen, errors);
      end
      // Lower the lead after a long window: the port is skipped until its frames pass the
      // last one mapped, and the remainder still lands in the frame right after the window
      setup_case("mixed");
      cfg_lead = 2;
      cfg_wkind[0] = 2;
      cfg_wonu[0] = 3;
      cfg_wlen[0] = 65535;
      cfg_wrate[0] = 1;
      run_frame(0);
      cfg_wrate[0] = 0;
      cfg_wkind[0] = 0;
      cfg_wlen[0] = 0;
      cfg_lead = 0;
      for (int i = 0; i < 4; i++) run_frame(0);

      hint_off_ue_test();
      aged_test();
      lost_test();
      silent_test();
      carried_test();
      suppressed_test();

      directed_mode = 1;
      setup_case("boundary");
      run_frame(0);
      directed_mode = 2;
      setup_case("extremes");
      for (int i = 0; i < 3; i++) run_frame(0);
      directed_mode = 0;
      reset_test();
      setup_case("mixed");
      for (int i = 0; i < 4; i++) run_frame(0);

      // Barriers that skip the pass's frame, as a line reset before a boundary leaves them
      $display("[%0t] case barrier past the frame", $time);
      barrier_skip = 1;
      run_frame(0);
      barrier_skip = 0;
      for (int i = 0; i < 2; i++) run_frame(0);

      // Ports that run no pass for about 256 frames, and one just short of a gap
      gap_test(251, 0, 0, 0);
      gap_test(253, 0, 0, 0);
      gap_test(254, 0, 1, 1);
      gap_test(255, 0, 2, 2);
      gap_test(256, 0, 0, 0);
      gap_test(254, 1, 2, 2);
      gap_test(255, 1, 1, 1);
      // A raised lead after the gap, so that the hint gap and the report gap part
      gap_test(252, 1, 0, 1);
      gap_test(251, 1, 1, 2);
      // A lowered lead after the gap, whose passes without hints leave the hint gap
      gap_test(252, 0, 2, 0);
      // A gap from a core reset that brings one hint parity to 253 and the
      // other to 254 at their first passes, once for each parity
      gap_test(252, 1, 0, 0, 1);
      gap_test(252, 1, 1, 1, 1);

      // Every case must have been reached
      errors += require_case("fresh report", cov_fresh);
      errors += require_case("stale report", cov_stale);
      errors += require_case("aged report", cov_aged);
      errors += require_case("poll", cov_poll);
      errors += require_case("minimum grant raised", cov_min_raised);
      errors += require_case("partial guaranteed grant", cov_partial1);
      errors += require_case("deferral on capacity", cov_defer_capacity);
      errors += require_case("rotation on a short allocation", cov_short_rotation);
      errors += require_case("rotation on a refused allocation", cov_refused_rotation);
      errors += require_case("excess grant", cov_excess);
      errors += require_case("partial excess grant", cov_excess_partial);
      errors += require_case("non-assured demand fits", cov_na_all);
      errors += require_case("non-assured share", cov_na_share);
      errors += require_case("best-effort demand fits", cov_be_all);
      errors += require_case("best-effort share", cov_be_share);
      errors += require_case("withheld map", cov_withheld);
      errors += require_case("SLA double-bit error", cov_supp_sla);
      errors += require_case("report double-bit error", cov_supp_rpt);
      errors += require_case("state double-bit error", cov_supp_state);
      errors += require_case("ONU double-bit error", cov_supp_onu);
      errors += require_case("disabled allocation", cov_inactive_sla);
      errors += require_case("inactive ONU", cov_inactive_onu);
      errors += require_case("window", cov_window);
      errors += require_case("window remainder", cov_rest);
      errors += require_case("port skipped after a lowered lead", cov_skip);
      errors += require_case("window too short to place", cov_short_window);
      errors += require_case("excess in a reserved run", cov_reserved_run);
      errors += require_case("excess in a paid run", cov_paid_run);
      errors += require_case("fixed credit held at its cap of four frames", cov_cap_fixed);
      errors += require_case("assured credit held at its cap of four frames", cov_cap_assured);
      errors += require_case("grant spending more than three frames of a credit", cov_credit_fourth);
      errors += require_case("overrun", cov_overrun);
      errors += require_case("zero budget", cov_budget_zero);
      errors += require_case("age at its limit", cov_age_max);
      errors += require_case("non-assured demand exactly fills the excess", cov_na_exact);
      errors += require_case("best-effort demand exactly fills the excess", cov_be_exact);
      errors += require_case("gsince at its limit", cov_gsince_max);
      errors += require_case("pass after a gap", cov_gap);
      errors += require_case("report of the compared stamp refused after a gap", cov_gap_refused);
      errors += require_case("run of a 25G ONU", cov_run_25g);
      errors += require_case("grant to a 25G ONU", cov_grant_25g);
      errors += require_case("partial guaranteed grant at 25G", cov_partial_25g);
      errors += require_case("window at 25G", cov_window_25g);
      errors += require_case("runs of one ONU meeting at different rates", cov_rate_split);
      errors += require_case("runs of one ONU meeting at equal rates", cov_rate_merge);
      errors += require_case("hint used", cov_hint_used);
      errors += require_case("hint added to a report-derived estimate", cov_hint_added);
      errors += require_case("hint without report-derived words", cov_hint_alone);
      errors += require_case("hint of an aged report", cov_hint_aged);
      errors += require_case("hint above fixed plus assured credit", cov_hint_above_credit);
      errors += require_case("cooperative allocation without a hinted slot", cov_coop_unhinted);
      errors += require_case("stale hint stamp", cov_hint_stale);
      errors += require_case("hint ignored", cov_hint_ignored);
      errors += require_case("hinted slot of an active allocation without coop", cov_coop_clear_hinted);
      errors += require_case("hint double-bit error", cov_supp_hint);
      errors += require_case("pass after a hint gap", cov_hgap);
      errors += require_case("hint of the compared stamp refused after a gap", cov_hgap_refused);
      errors += require_case("hints written after the tick", cov_hint_late);
      errors += require_case("hint reads held by the interlock", cov_hint_wait);
      errors += require_case("hint gap apart from the report gap", cov_gap_split);
      errors += require_case("pass without hints after a lowered lead", cov_hint_off);
      errors += require_case("pass without hints after a gap", cov_gap_hint_off);
      errors += require_case("uncorrectable hint slot in a pass without hints", cov_hint_off_ue);
      errors += require_case("record one frame behind", cov_rec_d1);
      errors += require_case("record two frames behind", cov_rec_d2);
      errors += require_case("record three frames behind", cov_rec_d3);
      errors += require_case("record four or more frames behind", cov_rec_far);
      errors += require_case("fresh report keeping record entry 0", cov_rec_keep0);
      errors += require_case("fresh report keeping record entry 1", cov_rec_keep1);
      errors += require_case("fresh report keeping record entry 2", cov_rec_keep2);
      errors += require_case("fresh report dropping a record entry", cov_rec_drop);
      errors += require_case("fresh report with hinted words in the record", cov_rec_hinted);
      errors += require_case("record cleared with both gap counts full", cov_rec_gap_clear);
      errors += require_case("record kept with one gap count full", cov_rec_gap_kept);
      errors += require_case("demand floored at the hint", cov_hint_floor);
      errors += require_case("sum at its limit with both demands at the hinted words", cov_sum_unknown);
      errors += require_case("assured credit granted on the estimate of an aged report", cov_aged_assured);
      errors += require_case("excess of an aged report held at the hinted words", cov_aged_excess);
      errors += require_case("aged report whose estimate ran out", cov_aged_run_out);
      errors += require_case("fresh report subtracting unknown grants", cov_rec_unknown);
      errors += require_case("lost report granted the assured rate beyond the fixed credit on an empty estimate",
                             cov_lost_assured);
      errors += require_case("lost report granted a floor of one frame (t.since 0)", cov_lost_floor[0]);
      errors += require_case("lost report granted a floor of two frames (t.since 1)", cov_lost_floor[1]);
      errors += require_case("lost report granted a floor of three frames (t.since 2)", cov_lost_floor[2]);
      errors += require_case("lost report granted a floor of four frames (t.since 3)", cov_lost_floor[3]);
      errors += require_case("lost report granted a floor of four frames (t.since above 3)", cov_lost_floor[4]);
      errors += require_case("lost report owed through gr3 at lead 2", cov_lost_gr3);
      errors += require_case("lost report of an aged entry granted the floor", cov_lost_aged);
      errors += require_case("lost report under AGE_LIMIT 0 granted the floor", cov_lost_limit0);
      errors += require_case("lost report on an unknown estimate granted the floor", cov_lost_unknown);
      errors += require_case("lost report at age 15 under AGE_LIMIT 15 granted the floor", cov_lost_age_max);
      errors += require_case("silent allocation aged under AGE_LIMIT 4 granted fixed plus assured", cov_silent_aged);
      errors += require_case("floor carried into a pass with no report owed (t.since 0)", cov_carried[0]);
      errors += require_case("floor carried into a pass with no report owed (t.since 1)", cov_carried[1]);
      errors += require_case("floor carried into a pass with no report owed (t.since 2)", cov_carried[2]);
      errors += require_case("floor carried into a pass with no report owed (t.since 3)", cov_carried[3]);
      errors += require_case("floor carried into a pass with no report owed (t.since above 3)", cov_carried[4]);
      errors += require_case("no floor while a grant is in flight at lead 1", cov_in_flight[1]);
      errors += require_case("no floor while a grant is in flight at lead 2", cov_in_flight[2]);
      errors += require_case("no floor at age 0 with no report owed", cov_age0_no_floor);
      errors += require_case("owed report lost to an uncorrectable report slot at lead 0", cov_supp_lost_rpt[0]);
      errors += require_case("owed report lost to an uncorrectable report slot at lead 2", cov_supp_lost_rpt[2]);
      errors += require_case("fresh report not taken beside an uncorrectable SLA entry, age raised",
                             cov_supp_lost_fresh);
      errors += require_case("suppressed allocation owed no report, age kept", cov_supp_not_owed);
      errors += require_case("inactive allocation owed a report, age kept", cov_inactive_owed);
      errors += require_case("floor after a report lost to a suppressed pass at lead 0", cov_supp_floor[0]);
      errors += require_case("floor after a report lost to a suppressed pass at lead 2", cov_supp_floor[2]);
      errors += require_case("missing report that no grant owed, age kept", cov_not_owed);
      errors += require_case("missing report whose owed entry holds the mark 65,535, age kept", cov_mark_owed);
      errors += require_case("gr3 written as no grant for the mark 65,535", cov_mark_gr3);
      errors += require_case("gr3 written for an inactive allocation", cov_gr3_inactive);
      errors += require_case("gr3 written for a suppressed allocation", cov_gr3_suppressed);
      errors += require_case("record of an inactive allocation moved on", cov_rec_inactive);
      errors += require_case("record of a suppressed allocation moved on", cov_rec_suppressed);
      errors += require_case("record after a raised lead", cov_rec_raised);
      errors += require_case("record after a lowered lead skipped the port", cov_rec_after_skip);
      errors += require_case("hsince at its limit", cov_hsince_max);
      errors += require_case("queue estimate at its limit", cov_demand_max);
      if (events_seen != cov_overrun) begin
        $error("%0d overrun events for %0d overruns", events_seen, cov_overrun);
        errors++;
      end
    end else begin
      setup_slot_limits();
      for (int i = 0; i < 6; i++) begin
        run_frame(0);
        $display("[%0t]   frame %0d: pass took %0d cycles", $time, frame - 1, pass_cycles_last);
        if (pass_cycles_last > PASS_CYCLE_LIMIT) begin
          $error("pass took %0d cycles, limit %0d", pass_cycles_last, PASS_CYCLE_LIMIT);
          errors++;
        end
      end
      errors += require_case(
          "deferral on the allocation limit", cov_defer_allocs + cov_slot_refused
      );
      errors += require_case("deferral on the burst limit", cov_defer_bursts);
      errors += require_case("refused on a slot limit", cov_slot_refused);
      errors += require_case("rotation on a short allocation", cov_short_rotation);
      errors += require_case("rotation on a refused allocation", cov_refused_rotation);
      errors += require_case("partial guaranteed grant", cov_partial1);
      errors += require_case("grant to a 25G ONU", cov_grant_25g);
      errors += require_case("partial guaranteed grant at 25G", cov_partial_25g);
      errors += require_case("hint used", cov_hint_used);
      errors += require_case("hints written after the tick", cov_hint_late);
      $display("largest pass: %0d cycles (limit %0d), register maximum %0d", pass_cycles_seen,
               PASS_CYCLE_LIMIT, pass_cycles_max);
    end

    $display("frames %0d, grants compared %0d", frame, grants_seen);
    $display("hint events: used %0d (added %0d, alone %0d, aged %0d, above credit %0d), ignored %0d, stale %0d, UE %0d, hint gaps %0d, held reads %0d",
             cov_hint_used, cov_hint_added, cov_hint_alone, cov_hint_aged, cov_hint_above_credit, cov_hint_ignored,
             cov_hint_stale, cov_supp_hint, cov_hgap, cov_hint_wait);
    $display("record events: behind 1/2/3/more %0d/%0d/%0d/%0d, kept 0/1/2 %0d/%0d/%0d, dropped %0d, hinted %0d, stale %0d, gap kept %0d, inactive %0d, suppressed %0d, raised %0d, after skip %0d, unknown %0d",
             cov_rec_d1, cov_rec_d2, cov_rec_d3, cov_rec_far, cov_rec_keep0, cov_rec_keep1, cov_rec_keep2,
             cov_rec_drop, cov_rec_hinted, cov_rec_gap_clear, cov_rec_gap_kept, cov_rec_inactive, cov_rec_suppressed,
             cov_rec_raised, cov_rec_after_skip, cov_rec_unknown);
    $display("estimate events: floored at the hint %0d, sum at its limit %0d", cov_hint_floor, cov_sum_unknown);
    $display("aged events: assured on the estimate %0d, excess held at the hint %0d, estimate run out %0d",
             cov_aged_assured, cov_aged_excess, cov_aged_run_out);
    $display("lost events: lost %0d, floor at assured %0d, through gr3 %0d, aged %0d, not owed %0d, marks %0d/%0d, gr3 inactive %0d, suppressed %0d",
             cov_lost, cov_lost_assured, cov_lost_gr3, cov_lost_aged, cov_not_owed, cov_mark_owed,
             cov_mark_gr3, cov_gr3_inactive, cov_gr3_suppressed);
    $display("floor events: 1/2/3/4/4+ frames %0d/%0d/%0d/%0d/%0d, carried %0d/%0d/%0d/%0d/%0d, in flight %0d/%0d/%0d, age 0 %0d, AGE_LIMIT 0 %0d, unknown %0d",
             cov_lost_floor[0], cov_lost_floor[1], cov_lost_floor[2], cov_lost_floor[3], cov_lost_floor[4],
             cov_carried[0], cov_carried[1], cov_carried[2], cov_carried[3], cov_carried[4], cov_in_flight[0],
             cov_in_flight[1], cov_in_flight[2], cov_age0_no_floor, cov_lost_limit0, cov_lost_unknown);
    $display("suppressed events: lost to a report slot %0d/%0d/%0d, fresh report refused %0d, not owed %0d, inactive owed %0d, floor after it %0d/%0d/%0d",
             cov_supp_lost_rpt[0], cov_supp_lost_rpt[1], cov_supp_lost_rpt[2], cov_supp_lost_fresh,
             cov_supp_not_owed, cov_inactive_owed, cov_supp_floor[0], cov_supp_floor[1], cov_supp_floor[2]);
    $display("credit events: fixed at its cap %0d, assured at its cap %0d, beyond three frames %0d", cov_cap_fixed,
             cov_cap_assured, cov_credit_fourth);
    $display("dual-rate events: 25G runs %0d, 25G grants %0d, 25G windows %0d, rate splits %0d, merges %0d",
             cov_run_25g, cov_grant_25g, cov_window_25g, cov_rate_split, cov_rate_merge);
    $display(
        "model events: partial %0d, deferred %0d/%0d/%0d, refused %0d (slot %0d), short rotations %0d, refused rotations %0d, polls %0d",
        cov_partial1, cov_defer_capacity, cov_defer_allocs, cov_defer_bursts, cov_refused,
        cov_slot_refused, cov_short_rotation, cov_refused_rotation, cov_poll);
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
