// Line capture and input crossing testbench

`include "eld_defs.vh"

module tb_up_input;

  localparam int NUM_PORTS = 8;
  localparam int ENTRY_W = `ELD_LINE_ENTRY_W;
  localparam int FRAME_WORDS = `ELD_FRAME_WORDS;

  // Half periods in ps: 480 MHz core, 311.04 MHz line
  localparam int CORE_HALF_PS = 1042;
  localparam int LINE_HALF_PS = 1607;
  localparam int SLOW_CORE_HALF_PS = 4000;

  // A core clock just below the line rate fills the FIFOs slowly, so each
  // port drops an occasional sample rather than a run of them
  localparam int CREEP_CORE_HALF_PS = 1650;

  // Core cycles after a core reset in which the input FIFOs may still restart
  localparam int RESTART_CYCLES = 64;

  // Line words before a line reset that a lane may miss
  localparam int LOST_WORDS = 4;

  // Width of a FIFO pointer, for the lagged synchronizer
  localparam int PTR_W = $clog2(16) + 1;

  // Line resets swept around a frame start, one core cycle apart
  localparam int CORE_PERIOD_PS = 2 * CORE_HALF_PS;
  localparam int SWEEP_STEPS = 13;
  localparam int SWEEP_ROUNDS = 3;
  localparam int SWEEP_RESET_CYCLES = 20;

  // Samples that may be missing: after a core reset the first ones are lost
  // up to a point and then every one arrives; while the FIFO overflows any
  // of them may be dropped
  localparam int SURE = 0;
  localparam int RESTART = 1;
  localparam int DROPPABLE = 2;

  typedef struct {
    logic [ENTRY_W-1:0] entry;
    int                 kind;
    longint unsigned    cycle;
    longint unsigned    index;
  } sample_t;

  typedef logic [12*NUM_PORTS-1:0] bundle_t;

  logic                         clk;
  logic                         line_clk;
  logic                         core_rst_in;
  logic                         line_rst_in;
  logic                         rst;
  logic                         line_rst;
  logic [     12*NUM_PORTS-1:0] port_offset;
  logic                         line_up;
  logic                         frame_start;
  logic [        NUM_PORTS-1:0] line_boundary;
  logic                         line_running;
  logic [`ELD_PHY_DATA_W*NUM_PORTS-1:0] phy_data;
  logic [        NUM_PORTS-1:0] phy_rate;
  logic [        NUM_PORTS-1:0] phy_valid;
  logic [        NUM_PORTS-1:0] phy_burst_start;
  logic [        NUM_PORTS-1:0] phy_delim_found;
  logic [        NUM_PORTS-1:0] phy_signal_detect;
  logic [        NUM_PORTS-1:0] phy_fec_valid;
  logic [      4*NUM_PORTS-1:0] phy_fec_corrected;
  logic [        NUM_PORTS-1:0] phy_fec_uncorrectable;
  logic [        NUM_PORTS-1:0] line_valid;
  logic [ENTRY_W*NUM_PORTS-1:0] line_entry;
  logic                         ev_valid;
  logic                         ev_ready;
  logic [                  3:0] ev_record;
  logic [                  1:0] ev_sev;
  logic [                  7:0] ev_ierr;
  logic [                 63:0] ev_addr;
  logic                         ev_covered;
  logic                         tick;
  logic [                 31:0] core_frame_number;

  // Reset synchronizers as the top has them
  eld_sync_reset u_core_reset (
      .clk    (clk),
      .rst_in (core_rst_in),
      .rst_out(rst)
  );

  eld_sync_reset u_line_reset (
      .clk    (line_clk),
      .rst_in (line_rst_in),
      .rst_out(line_rst)
  );

  eld_frame_line #(
      .NUM_PORTS(NUM_PORTS)
  ) u_frame (
      .clk          (clk),
      .rst          (rst),
      .port_offset  (port_offset),
      .line_up      (line_up),
      .line_clk     (line_clk),
      .line_rst     (line_rst),
      .frame_start  (frame_start),
      .line_boundary(line_boundary),
      .line_running (line_running)
  );

  eld_up_input #(
      .NUM_PORTS(NUM_PORTS)
  ) u_dut (
      .line_clk             (line_clk),
      .line_rst             (line_rst),
      .line_running         (line_running),
      .frame_start          (frame_start),
      .line_boundary        (line_boundary),
      .phy_data             (phy_data),
      .phy_rate             (phy_rate),
      .phy_valid            (phy_valid),
      .phy_burst_start      (phy_burst_start),
      .phy_delim_found      (phy_delim_found),
      .phy_signal_detect    (phy_signal_detect),
      .phy_fec_valid        (phy_fec_valid),
      .phy_fec_corrected    (phy_fec_corrected),
      .phy_fec_uncorrectable(phy_fec_uncorrectable),
      .clk                  (clk),
      .rst                  (rst),
      .line_up              (line_up),
      .line_valid           (line_valid),
      .line_entry           (line_entry),
      .ev_valid             (ev_valid),
      .ev_ready             (ev_ready),
      .ev_record            (ev_record),
      .ev_sev               (ev_sev),
      .ev_ierr              (ev_ierr),
      .ev_addr              (ev_addr),
      .ev_covered           (ev_covered)
  );

  // Core frame tick from port 0's entries, with no pass to start
  /* verilator lint_off PINCONNECTEMPTY */
  eld_frame_core u_frame_core (
      .clk                (clk),
      .rst                (rst),
      .line_valid         (line_valid[0]),
      .line_entry         (line_entry[ENTRY_W-1:0]),
      .init_done          (1'b1),
      .dba_enable         (1'b0),
      .commit_pending     ('0),
      .copy_busy          ('0),
      .commit_taken       (),
      .port_enable        ('0),
      .pass_busy          (1'b0),
      .port_hold          ('0),
      .port_stale         ('0),
      .window_kind        ('0),
      .window_onu         ('0),
      .window_length      ('0),
      .window_taken       (),
      .tick               (tick),
      .pass_start         (),
      .frame_number       (core_frame_number),
      .commit_apply       (),
      .commit_frame       (),
      .port_active        (),
      .frame_window_kind  (),
      .frame_window_onu   (),
      .frame_window_length()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Checkers
  bind eld_async_fifo eld_async_fifo_checker #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_fifo_checker (
      .wr_clk         (wr_clk),
      .wr_rst         (wr_rst),
      .wr_flush       (wr_flush),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_overflow    (wr_overflow),
      .wr_full_reg    (wr_full_reg),
      .wr_ptr_bin_reg (wr_ptr_bin_reg),
      .wr_ptr_gray_reg(wr_ptr_gray_reg),
      .rd_clk         (rd_clk),
      .rd_rst         (rd_rst),
      .rd_flush       (rd_flush),
      .rd_valid       (rd_valid),
      .rd_ready       (rd_ready),
      .rd_data        (rd_data),
      .rd_ptr_bin_reg (rd_ptr_bin_reg),
      .rd_ptr_gray_reg(rd_ptr_gray_reg)
  );

  bind eld_up_input eld_up_input_checker #(
      .NUM_PORTS(NUM_PORTS)
  ) u_input_checker (
      .clk       (clk),
      .rst       (rst),
      .line_up   (line_up),
      .hold_reg  (hold_reg),
      .line_valid(line_valid),
      .line_entry(line_entry)
  );

  bind eld_up_input eld_up_event_checker u_event_checker (
      .clk       (clk),
      .rst       (rst),
      .ev_valid  (ev_valid),
      .ev_ready  (ev_ready),
      .ev_record (ev_record),
      .ev_sev    (ev_sev),
      .ev_ierr   (ev_ierr),
      .ev_addr   (ev_addr),
      .ev_covered(ev_covered)
  );

  // Clocks, the core one slowed on request
  int core_half_ps;

  initial begin
    clk = 1'b0;
    forever begin
      #(core_half_ps * 1ps);
      clk = !clk;
    end
  end

  initial begin
    line_clk = 1'b0;
    #(700ps);
    forever begin
      #(LINE_HALF_PS * 1ps);
      line_clk = !line_clk;
    end
  end

  // Frame timer model
  bit              model_running;
  int              model_word;
  int              model_offset       [NUM_PORTS];
  int              next_offset        [NUM_PORTS];
  bit              offset_change_due;
  bit              boundary_check_off;
  bit              core_window;
  bit              overflow_window;
  int              frames_seen;
  longint unsigned line_cycle;
  int              sequence_number    [NUM_PORTS];

  // A write that a line reset may hold back by one frame: the first frame
  // after the release may use either set, and the next one uses the new set
  bit              change_late_ok;
  bit              either_frame;
  int              either_offset      [NUM_PORTS];
  bit              old_fits;
  bit              new_fits;
  bit              either_reported;

  // Offset bundles seen by the line side
  int              bundles_seen;
  bundle_t         last_bundle;

  // Port records kept by the error-record rules from the events taken
  bit              ev_hold_low;
  bit              record_valid       [NUM_PORTS];
  bit              record_overflow    [NUM_PORTS];

  // Scoreboard
  sample_t         expected           [NUM_PORTS] [$];
  bit              resynced           [NUM_PORTS];
  int              delivered          [NUM_PORTS];
  int              skipped            [NUM_PORTS];
  int              overflow_events    [NUM_PORTS];
  int              other_events;
  int              errors;
  bit              checking;

  // Lockstep of the ports, as a lane and the frame tick take the entries
  longint unsigned last_push_cycle;
  longint unsigned push_count;
  longint unsigned start_push_cycle;
  int              starts_seen        [NUM_PORTS];
  int              ticks_seen;
  bit              sure_shown         [NUM_PORTS];
  bit              shown;
  longint unsigned shown_index;
  longint unsigned kept_count;
  int              lag_port;

  // Make one FIFO show its writes a core cycle late by giving its write
  // pointer synchronizer a third stage
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_lag
    logic [PTR_W-1:0] synced;
    logic [PTR_W-1:0] lagged_reg;

    for (genvar bit_index = 0; bit_index < PTR_W; bit_index++) begin : g_bit
      assign synced[bit_index] = u_dut.g_port[port].u_fifo.u_sync_wr_ptr.g_bit[bit_index].u_sync.sync_reg[1];
    end

    always @(posedge clk) lagged_reg <= synced;

    // Start after time 0, so that no release meets a net never forced
    initial begin
      #(1ns);
      forever begin
        wait (lag_port == port);
        force u_dut.g_port[port].u_fifo.rd_wr_ptr_gray = lagged_reg;
        wait (lag_port != port);
        release u_dut.g_port[port].u_fifo.rd_wr_ptr_gray;
      end
    end
  end

  // Drive new PHY inputs after every line edge
  always @(posedge line_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      phy_data[`ELD_PHY_DATA_W*port+:`ELD_PHY_DATA_W] <= {
        16'($urandom()), $urandom(), 4'(port), sequence_number[port][15:0], 12'($urandom())
      };
      sequence_number[port] = sequence_number[port] + 1;
    end
    phy_valid             <= NUM_PORTS'($urandom());
    phy_rate              <= NUM_PORTS'($urandom());
    phy_burst_start       <= NUM_PORTS'($urandom());
    phy_delim_found       <= NUM_PORTS'($urandom());
    phy_signal_detect     <= NUM_PORTS'($urandom());
    phy_fec_valid         <= NUM_PORTS'($urandom());
    phy_fec_corrected     <= (4 * NUM_PORTS)'({$urandom(), $urandom()});
    phy_fec_uncorrectable <= NUM_PORTS'($urandom());
  end

  // Check the timer and record every sample it should capture
  always @(posedge line_clk) begin
    bit expect_start;
    line_cycle++;
    if (!checking) begin
      model_running = 1'b0;
      model_word    = 0;
    end else begin

      expect_start = model_running && (model_word == 0);
      if (frame_start !== expect_start) begin
        $error("line cycle %0d: frame_start %b, model %b at word %0d", line_cycle, frame_start,
               expect_start, model_word);
        errors++;
      end
      if (expect_start) frames_seen++;
      if (!boundary_check_off && either_frame) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          if (line_boundary[port] !== (model_running && model_word == model_offset[port]))
            old_fits = 1'b0;
          if (line_boundary[port] !== (model_running && model_word == either_offset[port]))
            new_fits = 1'b0;
        end
        if (!old_fits && !new_fits && !either_reported) begin
          $error("line cycle %0d: boundaries %b at word %0d fit neither offset set", line_cycle,
                 line_boundary, model_word);
          errors++;
          either_reported = 1'b1;
        end
      end else if (!boundary_check_off) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          bit expect_boundary;
          expect_boundary = model_running && (model_word == model_offset[port]);
          if (line_boundary[port] !== expect_boundary) begin
            $error("line cycle %0d: port %0d boundary %b, model %b at word %0d offset %0d",
                   line_cycle, port, line_boundary[port], expect_boundary, model_word,
                   model_offset[port]);
            errors++;
          end
        end
      end

      if (model_running && !line_rst) begin
        for (int port = 0; port < NUM_PORTS; port++) begin
          sample_t sample;
          sample.entry[`ELD_LINE_DATA_LSB+:`ELD_PHY_DATA_W] =
              phy_data[`ELD_PHY_DATA_W*port+:`ELD_PHY_DATA_W];
          sample.entry[`ELD_LINE_RATE] = phy_rate[port];
          sample.entry[`ELD_LINE_VALID] = phy_valid[port];
          sample.entry[`ELD_LINE_BURST_START] = phy_burst_start[port];
          sample.entry[`ELD_LINE_DELIM] = phy_delim_found[port];
          sample.entry[`ELD_LINE_SIGNAL] = phy_signal_detect[port];
          sample.entry[`ELD_LINE_FEC_VALID] = phy_fec_valid[port];
          sample.entry[`ELD_LINE_FEC_CORR_LSB+:4] = phy_fec_corrected[4*port+:4];
          sample.entry[`ELD_LINE_FEC_UNCORR] = phy_fec_uncorrectable[port];
          sample.entry[`ELD_LINE_BOUNDARY] = model_word == ((either_frame && !old_fits) ?
              either_offset[port] : model_offset[port]);
          sample.entry[`ELD_LINE_FRAME_START] = model_word == 0;
          sample.kind = overflow_window ? DROPPABLE : core_window ? RESTART : SURE;
          sample.cycle = line_cycle;
          sample.index = push_count;
          expected[port].push_back(sample);
        end
        last_push_cycle = line_cycle;
        push_count++;
        if (model_word == 0) start_push_cycle = line_cycle;
      end

      // Step the model; new offsets apply at word 0
      if (line_rst) begin
        model_running = 1'b0;
        model_word    = 0;
      end else begin
        model_word    = model_running ? (model_word + 1) % FRAME_WORDS : 0;
        model_running = 1'b1;
      end
      if (model_running && model_word == 0) begin
        if (either_frame) begin
          string used;
          used = !old_fits ? "new" : new_fits ? "old and new" : "old";
          $display("line cycle %0d: the frame after the line reset fits the %s offsets",
                   line_cycle, used);
          either_frame = 1'b0;
        end
        if (offset_change_due && change_late_ok) begin
          either_frame    = 1'b1;
          either_offset   = next_offset;
          old_fits        = 1'b1;
          new_fits        = 1'b1;
          either_reported = 1'b0;
          change_late_ok  = 1'b0;
        end else if (offset_change_due) begin
          model_offset      = next_offset;
          offset_change_due = 1'b0;
        end
        boundary_check_off = 1'b0;
      end
    end
  end

  // Take every entry the core presents and match it in order
  always @(posedge clk) begin
    ev_ready <= !ev_hold_low && ($urandom_range(99, 0) < 85);
    if (rst) begin
      for (int port = 0; port < NUM_PORTS; port++) sure_shown[port] = 1'b0;
    end
    if (checking && !rst) begin

      // A lane keeps an entry only while line_up is high in the next cycle
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (sure_shown[port] && !line_up) begin
          $error(
              "port %0d: a sample older than the last %0d words before the line reset came as line_up fell",
              port, LOST_WORDS);
          errors++;
        end
        sure_shown[port] = 1'b0;
      end
      if (shown && line_up) kept_count = shown_index + 1;
      shown = 1'b0;

      // Every port shows an entry of the same line cycle in the same core cycle
      for (int port = 1; port < NUM_PORTS; port++) begin
        logic [15:0] cycle_0;
        logic [15:0] cycle_p;
        cycle_0 = line_entry[`ELD_LINE_DATA_LSB+12+:16];
        cycle_p = line_entry[ENTRY_W*port+`ELD_LINE_DATA_LSB+12+:16] - 16'(port * 4096);
        if (line_valid[port] !== line_valid[0]) begin
          $error("port %0d: line_valid %b, port 0 %b", port, line_valid[port], line_valid[0]);
          errors++;
        end else if (line_valid[0] && cycle_p !== cycle_0) begin
          $error("port %0d: entry of line cycle %0d, port 0 of %0d", port, cycle_p, cycle_0);
          errors++;
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (line_valid[port]) begin
          logic [ENTRY_W-1:0] got;
          bit matched;
          got     = line_entry[ENTRY_W*port+:ENTRY_W];
          matched = 1'b0;
          if (got[`ELD_LINE_FRAME_START]) starts_seen[port]++;
          while (expected[port].size() > 0 && !matched) begin
            sample_t head;
            head = expected[port].pop_front();
            if (head.entry === got) begin
              matched = 1'b1;
              sure_shown[port] = (head.kind == SURE);
              if (port == 0) begin
                shown       = 1'b1;
                shown_index = head.index;
              end
              if (head.kind == RESTART) resynced[port] = 1'b1;
            end else if (head.kind == DROPPABLE || (head.kind == RESTART && !resynced[port])) begin
              skipped[port]++;
            end else begin
              $error("port %0d: entry %h, expected %h (%0d left)", port, got, head.entry,
                     expected[port].size());
              errors++;
              matched = 1'b1;
            end
          end
          if (!matched) begin
            $error("port %0d: entry %h with nothing expected", port, got);
            errors++;
          end
          delivered[port]++;
        end
      end
      if (tick) ticks_seen++;
      if (ev_valid && ev_ready) begin
        if (ev_sev == `ELD_SEV_UE && ev_ierr == `ELD_IERR_IN_OVERFLOW && ev_addr == 64'd0 && !ev_covered && ev_record < 4'(NUM_PORTS) && overflow_window) begin
          overflow_events[int'(ev_record)]++;
          if (record_valid[int'(ev_record)]) record_overflow[int'(ev_record)] = 1'b1;
          record_valid[int'(ev_record)] = 1'b1;
        end else begin
          $error("unexpected event record %0d sev %0d code %h addr %h covered %0d", ev_record,
                 ev_sev, ev_ierr, ev_addr, ev_covered);
          other_events++;
          errors++;
        end
      end
    end
  end

  // Watch the offset bundles arriving on the line side
  always @(posedge line_clk) begin
    if (u_frame.bundle_valid) begin
      bundles_seen++;
      last_bundle = u_frame.bundle_data;
    end
  end

  // Wait for the model to reach a word of the frame
  task automatic wait_word(input int word);
    do @(posedge line_clk); while (!(model_running && model_word == word));
  endtask

  // Write new offsets in mid-frame; they apply at the next word 0
  task automatic write_offsets(input string label);
    @(negedge clk);
    set_offsets(label);
  endtask

  // Drive new offsets at once; they apply at the next word 0
  function automatic void set_offsets(input string label);
    for (int port = 0; port < NUM_PORTS; port++) begin
      case ($urandom_range(
          5, 0
      ))
        0: next_offset[port] = 0;
        1: next_offset[port] = 4095;
        default: next_offset[port] = $urandom_range(4095, 0);
      endcase
      port_offset[12*port+:12] = 12'(next_offset[port]);
    end
    offset_change_due = 1'b1;
    $display("%s: offsets %p from the next frame", label, next_offset);
  endfunction

  // Offsets as programmed, in the layout of the bundle
  function automatic bundle_t programmed_bundle();
    bundle_t bundle;
    for (int port = 0; port < NUM_PORTS; port++) bundle[12*port+:12] = 12'(next_offset[port]);
    return bundle;
  endfunction

  // Check that every expected sample has arrived
  task automatic check_drained(input string label);
    repeat (40) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      int sure_left;
      sure_left = 0;
      for (int i = 0; i < expected[port].size(); i++)
      if (expected[port][i].kind == SURE) sure_left++;
      if (expected[port].size() > 8) begin
        $error("%s: port %0d has %0d samples still expected (%0d sure)", label, port,
               expected[port].size(), sure_left);
        errors++;
      end
    end
    $display("%s: %0d entries delivered on port 0, %0d skipped, errors %0d", label, delivered[0],
             skipped[0], errors);
  endtask

  // Let a line reset empty the samples of the last words before it
  function automatic void mark_fall();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int i = 0; i < expected[port].size(); i++) begin
        if (expected[port][i].kind == SURE && expected[port][i].cycle + LOST_WORDS > last_push_cycle)
          expected[port][i].kind = DROPPABLE;
      end
    end
  endfunction

  function automatic void mark_restart();
    for (int port = 0; port < NUM_PORTS; port++) begin
      expected[port].delete();
      resynced[port] = 1'b0;
    end
  endfunction

  // Close the restart window 64 core cycles after the core reset ends
  task automatic end_restart_window();
    wait (!rst);
    repeat (RESTART_CYCLES) @(posedge clk);
    core_window = 1'b0;
  endtask

  // Wait until the new offsets are in force and a whole frame's boundaries
  // have been checked against them
  task automatic wait_offsets_in_force();
    while (offset_change_due || either_frame) wait_word(0);
    wait_word(4100);
  endtask

  // Check that the line side was sent the programmed offsets again
  task automatic check_resent(input string label, input int bundles_before);
    if (bundles_seen == bundles_before) begin
      $error("%s: no offset bundle reached the line side after the reset", label);
      errors++;
    end else if (last_bundle !== programmed_bundle()) begin
      $error("%s: last bundle %h, programmed offsets %h", label, last_bundle, programmed_bundle());
      errors++;
    end
    $display("%s: %0d bundles after the reset, offsets in force %p", label,
             bundles_seen - bundles_before, model_offset);
  endtask

  // Reset the line alone around an offset write. A negative write_ps writes
  // that long before the reset, so the write may still be crossing.
  task automatic line_reset_case(input int write_ps, input int reset_ps);
    string label;
    int    bundles_before;
    int    errors_before;
    label = $sformatf("line reset %0d ps long, write at %0d ps", reset_ps, write_ps);
    errors_before = errors;
    wait_word(5000);
    $display("%s: start at word %0d", label, model_word);
    if (write_ps < 0) begin
      @(negedge clk);
      set_offsets(label);
      change_late_ok = 1'b1;
      #((-write_ps) * 1ps);
    end
    @(negedge line_clk);
    line_rst_in = 1'b1;
    mark_fall();
    fork
      if (write_ps >= 0) begin
        #(write_ps * 1ps);
        @(negedge clk);
        set_offsets(label);
        change_late_ok = 1'b1;
      end
      begin
        #(reset_ps * 1ps);
        wait (line_rst);
        bundles_before = bundles_seen;
        line_rst_in = 1'b0;
      end
    join
    wait_offsets_in_force();
    check_resent(label, bundles_before);
    check_drained(label);
    if (errors != errors_before) $display("%s: %0d errors", label, errors - errors_before);
  endtask

  // Reset the core alone and write new offsets write_cycle cycles after the
  // release, or leave them at zero when write_cycle is negative
  task automatic core_reset_case(input int write_cycle, input int reset_ps);
    string label;
    int    bundles_before;
    int    errors_before;
    label = $sformatf("core reset %0d ps long, write in cycle %0d", reset_ps, write_cycle);
    errors_before = errors;
    wait_word(5000);
    $display("%s: start at word %0d", label, model_word);
    @(negedge clk);
    core_rst_in        = 1'b1;
    core_window        = 1'b1;
    boundary_check_off = 1'b1;
    mark_restart();
    port_offset = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      next_offset[port]  = 0;
      model_offset[port] = 0;
    end
    offset_change_due = 1'b0;
    change_late_ok    = 1'b0;
    #(reset_ps * 1ps);
    core_rst_in = 1'b0;
    fork
      end_restart_window();
      begin
        wait (!rst);
        bundles_before = bundles_seen;
        if (write_cycle >= 0) begin
          repeat (write_cycle) @(posedge clk);
          @(negedge clk);
          set_offsets(label);
        end
      end
    join
    wait_offsets_in_force();
    check_resent(label, bundles_before);
    check_drained(label);
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!resynced[port]) begin
        $error("%s: port %0d: no entry arrived after the core reset", label, port);
        errors++;
      end
    end
    if (errors != errors_before) $display("%s: %0d errors", label, errors - errors_before);
  endtask

  // Make the FIFOs overflow and compare each port record, as the events
  // taken leave it, with the record that one UE per dropped sample gives
  task automatic overflow_episode(input string label, input int half_ps, input int line_cycles,
                                  input bit hold_events, input bit every_event);
    int dropped_before[NUM_PORTS];
    int events_before [NUM_PORTS];
    int errors_before;
    errors_before  = errors;
    dropped_before = skipped;
    events_before  = overflow_events;
    for (int port = 0; port < NUM_PORTS; port++) begin
      record_valid[port]    = 1'b0;
      record_overflow[port] = 1'b0;
    end
    $display("%s: core half period %0d ps for %0d line cycles at word %0d%s", label, half_ps,
             line_cycles, model_word, hold_events ? ", events held back" : "");
    overflow_window = 1'b1;
    ev_hold_low     = hold_events;
    core_half_ps    = half_ps;
    repeat (line_cycles) @(posedge line_clk);
    core_half_ps = CORE_HALF_PS;
    repeat (200) @(posedge line_clk);
    ev_hold_low = 1'b0;
    repeat (200) @(posedge line_clk);
    overflow_window = 1'b0;
    repeat (60) @(posedge line_clk);
    check_drained(label);
    for (int port = 0; port < NUM_PORTS; port++) begin
      int dropped;
      int taken;
      dropped = skipped[port] - dropped_before[port];
      taken   = overflow_events[port] - events_before[port];
      $display("%s: port %0d: %0d samples dropped, %0d events, record V %0d OF %0d", label, port,
               dropped, taken, record_valid[port], record_overflow[port]);
      if (dropped < 2) begin
        $error("%s: port %0d dropped %0d samples, too few to test the record", label, port,
               dropped);
        errors++;
      end
      if (record_valid[port] != (dropped >= 1) || record_overflow[port] != (dropped >= 2)) begin
        $error("%s: port %0d record V %0d OF %0d after %0d drops, expected V %0d OF %0d", label,
               port, record_valid[port], record_overflow[port], dropped, dropped >= 1,
               dropped >= 2);
        errors++;
      end
      if (every_event && taken != dropped) begin
        $error("%s: port %0d: %0d events for %0d dropped samples", label, port, taken, dropped);
        errors++;
      end
    end
    if (errors != errors_before) $display("%s: %0d errors", label, errors - errors_before);
  endtask

  // Check that every port and the frame tick have counted the same frame starts
  task automatic check_starts(input string label);
    repeat (8) @(posedge clk);
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (starts_seen[port] != starts_seen[0]) begin
        $error("%s: port %0d counted %0d frame starts, port 0 %0d", label, port, starts_seen[port],
               starts_seen[0]);
        errors++;
      end
    end
    if (ticks_seen != starts_seen[0]) begin
      $error("%s: %0d frame ticks, %0d frame starts on port 0", label, ticks_seen, starts_seen[0]);
      errors++;
    end
  endtask

  // Reset the line at each core cycle around the frame start that follows
  // the previous release, with one FIFO crossing a core cycle late. The frame
  // start must reach every port and the tick, or none of them, and it must
  // arrive unless it was among the last words before the reset.
  task automatic lockstep_sweep(input int port);
    int              errors_before;
    int              lost_starts;
    int              sure_starts;
    int              lost_words    [LOST_WORDS+2];
    longint unsigned release_count;
    errors_before = errors;
    lost_starts   = 0;
    sure_starts   = 0;
    lost_words    = '{default: 0};
    release_count = push_count;
    lag_port      = port;
    $display("lockstep: port %0d crosses a core cycle late", port);
    for (int round = 0; round < SWEEP_ROUNDS; round++) begin
      for (int step = 0; step < SWEEP_STEPS; step++) begin
        int              starts_before;
        bit              sampled;
        bit              sure;
        longint unsigned start_cycle;
        longint unsigned missed;

        // Reset the line step core cycles after the frame start's word
        wait_word(0);
        starts_before = starts_seen[0];
        start_cycle   = line_cycle + 1;
        #(step * CORE_PERIOD_PS * 1ps);
        line_rst_in = 1'b1;
        mark_fall();
        sampled = (start_push_cycle == start_cycle);
        sure    = sampled && (start_cycle + LOST_WORDS <= last_push_cycle);

        // Compare the counts while the line is down and nothing moves
        #(SWEEP_RESET_CYCLES * 2 * LINE_HALF_PS * 1ps);
        check_starts($sformatf("lockstep port %0d step %0d", port, step));
        if (sure) sure_starts++;
        if (sure && starts_seen[0] == starts_before) begin
          $error("lockstep port %0d step %0d: frame start %0d words before the reset was lost",
                 port, step, last_push_cycle - start_cycle + 1);
          errors++;
        end
        if (sampled && !sure && starts_seen[0] == starts_before) lost_starts++;
        if (!sampled && starts_seen[0] != starts_before) begin
          $error("lockstep port %0d step %0d: frame start seen that the line never sampled", port,
                 step);
          errors++;
        end

        // Count the words since the release that port 0's lane did not keep
        if (push_count > release_count) begin
          missed = push_count - ((kept_count > release_count) ? kept_count : release_count);
          lost_words[(missed>LOST_WORDS)?LOST_WORDS+1 : int'(missed)]++;
        end

        line_rst_in   = 1'b0;
        release_count = push_count;
      end
    end
    wait_word(1000);
    lag_port = -1;
    check_drained($sformatf("lockstep port %0d", port));
    check_starts($sformatf("lockstep port %0d", port));
    $display(
        "lockstep: port %0d late: %0d sure frame starts, %0d late ones lost, %0d frame starts, %0d ticks, errors %0d",
        port, sure_starts, lost_starts, starts_seen[0], ticks_seen, errors - errors_before);
    $display(
        "lockstep: port %0d late: resets by the words before them that port 0's lane missed, 0 to %0d and more: %p",
        port, LOST_WORDS + 1, lost_words);
  endtask

  // Writes relative to the start of a 40 ns line reset, from crossing
  // before it to just after its release
  localparam int LINE_WRITE_PS[12] = '{
      -30000,
      -12000,
      -8000,
      -6000,
      -4000,
      -2000,
      0,
      20000,
      38000,
      41000,
      43000,
      46000
  };
  localparam int CORE_WRITE_CYCLES[6] = '{0, 1, 2, 3, 5, 8};

  initial begin
    int dropped_before[NUM_PORTS];

    core_half_ps       = CORE_HALF_PS;
    errors             = 0;
    other_events       = 0;
    model_running      = 1'b0;
    model_word         = 0;
    offset_change_due  = 1'b0;
    boundary_check_off = 1'b0;
    core_window        = 1'b1;
    overflow_window    = 1'b0;
    frames_seen        = 0;
    line_cycle         = 0;
    port_offset        = '0;
    ev_ready           = 1'b1;
    ev_hold_low        = 1'b0;
    change_late_ok     = 1'b0;
    either_frame       = 1'b0;
    old_fits           = 1'b1;
    new_fits           = 1'b1;
    either_reported    = 1'b0;
    bundles_seen       = 0;
    last_bundle        = '0;
    lag_port           = -1;
    last_push_cycle    = 0;
    start_push_cycle   = 0;
    ticks_seen         = 0;
    shown              = 1'b0;
    shown_index        = 0;
    kept_count         = 0;
    push_count         = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      model_offset[port]    = 0;
      next_offset[port]     = 0;
      sequence_number[port] = port * 4096;
      resynced[port]        = 1'b0;
      delivered[port]       = 0;
      skipped[port]         = 0;
      overflow_events[port] = 0;
      record_valid[port]    = 1'b0;
      record_overflow[port] = 1'b0;
      starts_seen[port]     = 0;
      sure_shown[port]      = 1'b0;
    end

    // Power up with both resets, line released first. State is undefined
    // until the resets have reached every flop through the synchronizers,
    // so the checks start 50 ns in.
    $display("power-up: both resets, line released before the core");
    checking    = 1'b0;
    core_rst_in = 1'b1;
    line_rst_in = 1'b1;
    $assertoff(0, tb_up_input.u_dut);
    #(50ns);
    $asserton(0, tb_up_input.u_dut);
    checking = 1'b1;
    #(50ns);
    line_rst_in = 1'b0;
    #(300ns);
    core_rst_in = 1'b0;
    end_restart_window();
    wait (line_up);
    $display("power-up: line up after %0d line cycles", line_cycle);

    // Offsets take effect at the next word 0
    wait_word(1000);
    write_offsets("first write");
    wait_word(100);
    wait_word(FRAME_WORDS / 2);
    write_offsets("second write");
    wait_word(100);
    check_drained("offsets");

    // Line reset alone in mid-traffic: the timer restarts at word 0 and the
    // offsets are kept. The samples of the last words before it may be lost.
    wait_word(30000);
    $display("line reset alone at word %0d", model_word);
    @(negedge line_clk);
    line_rst_in = 1'b1;
    mark_fall();
    #(20ns);
    if (line_up) begin
      $error("line_up still high 20 ns into a line reset");
      errors++;
    end
    #(40ns);
    line_rst_in = 1'b0;
    #(30ns);
    if (!line_up) begin
      $error("line_up low 30 ns after the line reset was released");
      errors++;
    end
    wait_word(FRAME_WORDS - 1000);
    check_drained("line reset");

    // Core reset alone in mid-traffic: the core forgets its offsets and the
    // line side discards samples until the core is back
    wait_word(10000);
    $display("core reset alone at word %0d", model_word);
    @(negedge clk);
    core_rst_in        = 1'b1;
    core_window        = 1'b1;
    boundary_check_off = 1'b1;
    mark_restart();
    port_offset = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      next_offset[port]  = 0;
      model_offset[port] = 0;
    end
    offset_change_due = 1'b0;
    #(60ns);
    core_rst_in = 1'b0;
    end_restart_window();
    wait_word(20000);
    write_offsets("after core reset");
    wait_word(5000);
    check_drained("core reset");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!resynced[port]) begin
        $error("port %0d: no entry arrived after the core reset", port);
        errors++;
      end
    end

    // A core reset pulse shorter than a line cycle must still restart both
    // sides of every FIFO together
    wait_word(12000);
    $display("short core reset at word %0d", model_word);
    @(negedge clk);
    core_rst_in = 1'b1;
    core_window = 1'b1;
    mark_restart();
    boundary_check_off = 1'b1;
    port_offset = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      next_offset[port]  = 0;
      model_offset[port] = 0;
    end
    offset_change_due = 1'b0;
    #(1ns);
    core_rst_in = 1'b0;
    end_restart_window();
    wait_word(14000);
    check_drained("short core reset");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!resynced[port]) begin
        $error("port %0d: no entry arrived after the short core reset", port);
        errors++;
      end
    end

    // Overflow: a slow core clock lets every FIFO fill
    wait_word(20000);
    dropped_before = skipped;
    $display("overflow: core clock slowed at word %0d", model_word);
    overflow_window = 1'b1;
    core_half_ps    = SLOW_CORE_HALF_PS;
    repeat (400) @(posedge line_clk);
    core_half_ps = CORE_HALF_PS;
    repeat (200) @(posedge line_clk);
    overflow_window = 1'b0;
    repeat (60) @(posedge line_clk);
    check_drained("overflow");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (skipped[port] == dropped_before[port]) begin
        $error("port %0d: no sample was dropped under the slow clock", port);
        errors++;
      end
      if (overflow_events[port] == 0) begin
        $error("port %0d: no IN_OVERFLOW event", port);
        errors++;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      $display("overflow: port %0d: %0d events, %0d samples dropped", port, overflow_events[port],
               skipped[port] - dropped_before[port]);
    end

    // Line reset alone with a write before, during and just after it
    write_offsets("before the line resets");
    wait_offsets_in_force();
    foreach (LINE_WRITE_PS[i]) line_reset_case(LINE_WRITE_PS[i], 40000);
    line_reset_case(-4000, 1000);
    line_reset_case(0, 1000);

    // Core reset alone with the line up, offsets written from the first
    // cycle after it or left at zero
    foreach (CORE_WRITE_CYCLES[i]) core_reset_case(CORE_WRITE_CYCLES[i], 60000);
    core_reset_case(0, 1000);
    core_reset_case(-1, 60000);

    // One more frame start with the offsets in force
    wait_word(200);
    write_offsets("last write");
    wait_word(100);
    wait_word(4100);
    check_drained("final");

    // Line resets around a frame start with port 3 and then port 0 late
    lockstep_sweep(3);
    lockstep_sweep(0);

    // Drops with every event taken, then with the events held back. This
    // goes last because Verilator stops at the first error.
    wait_word(20000);
    overflow_episode("sparse drops", CREEP_CORE_HALF_PS, 900, 1'b0, 1'b1);
    wait_word(30000);
    overflow_episode("events held back", CREEP_CORE_HALF_PS, 900, 1'b1, 1'b0);

    $display("%0d frames, %0d line cycles, %0d entries on port 0", frames_seen, line_cycle,
             delivered[0]);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(20ms);
    $fatal(1, "TEST FAILED: time-out");
  end

endmodule
