// Report ingest arbitration over many rounds

`include "eld_defs.vh"

module tb_ingest_rotation #(
    parameter int NUM_PORTS = 3,
    parameter int ROUNDS = 200
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   errors
);

  localparam int N = NUM_PORTS;

  // Boundary after every this many reports of a port
  localparam int FRAME_REPORTS = 8;

  typedef struct {
    bit          boundary;
    int          port;
    int          grant_index;
    logic [31:0] word0;
    logic [31:0] word1;
    logic [31:0] frame;
    logic [12:0] galloc;
    logic [23:0] occupancy;
  } item_t;

  logic                                 rst;
  logic [                        N-1:0] s_rpt_valid;
  logic [                        N-1:0] s_rpt_ready;
  logic [                     32*N-1:0] s_rpt_word0;
  logic [                     32*N-1:0] s_rpt_word1;
  logic [           `ELD_FRAME_W*N-1:0] s_rpt_frame;
  logic [          `ELD_GALLOC_W*N-1:0] s_rpt_galloc;
  logic [                        N-1:0] s_rpt_missing;
  logic [                        N-1:0] s_rpt_fec;
  logic [                        N-1:0] s_rpt_rate;
  logic [                        N-1:0] s_bnd_valid;
  logic [                        N-1:0] s_bnd_ready;
  logic [           `ELD_FRAME_W*N-1:0] s_bnd_frame;
  logic [             `ELD_OCC_W*N-1:0] occ_max;
  logic [             `ELD_OCC_W*N-1:0] occ_max25;
  logic                                 m_wr_valid;
  logic                                 m_wr_ready;
  logic [            `ELD_PORT_W-1:0] m_wr_port;
  logic [           `ELD_ALLOC_W-1:0] m_wr_index;
  logic                                 m_wr_slot;
  logic [       `ELD_SLOT_DATA_W-1:0] m_wr_data;
  logic                                 m_ev_valid;
  logic                                 m_ev_ready;
  logic [                          3:0] m_ev_record;
  logic [                          1:0] m_ev_sev;
  logic [                          7:0] m_ev_ierr;
  logic [                         63:0] m_ev_addr;
  logic                                 m_ev_covered;
  logic [                     32*N-1:0] reports_written;
  logic [                     32*N-1:0] reports_discarded;
  logic [           `ELD_FRAME_W*N-1:0] barrier_frame;
  logic [             `ELD_FRAME_W-1:0] frame_number;

  eld_ingest #(
      .NUM_PORTS(N)
  ) u_dut (
      .clk              (clk),
      .rst              (rst),
      .s_rpt_valid      (s_rpt_valid),
      .s_rpt_ready      (s_rpt_ready),
      .s_rpt_word0      (s_rpt_word0),
      .s_rpt_word1      (s_rpt_word1),
      .s_rpt_frame      (s_rpt_frame),
      .s_rpt_galloc     (s_rpt_galloc),
      .s_rpt_missing    (s_rpt_missing),
      .s_rpt_fec        (s_rpt_fec),
      .s_rpt_rate       (s_rpt_rate),
      .s_bnd_valid      (s_bnd_valid),
      .s_bnd_ready      (s_bnd_ready),
      .s_bnd_frame      (s_bnd_frame),
      .occ_max          (occ_max),
      .occ_max25        (occ_max25),
      .line_up          (1'b1),
      .frame_tick       (1'b0),
      .frame_number     (frame_number),
      .m_wr_valid       (m_wr_valid),
      .m_wr_ready       (m_wr_ready),
      .m_wr_port        (m_wr_port),
      .m_wr_index       (m_wr_index),
      .m_wr_slot        (m_wr_slot),
      .m_wr_data        (m_wr_data),
      .m_ev_valid       (m_ev_valid),
      .m_ev_ready       (m_ev_ready),
      .m_ev_record      (m_ev_record),
      .m_ev_sev         (m_ev_sev),
      .m_ev_ierr        (m_ev_ierr),
      .m_ev_addr        (m_ev_addr),
      .m_ev_covered     (m_ev_covered),
      .reports_written  (reports_written),
      .reports_discarded(reports_discarded),
      .barrier_frame    (barrier_frame)
  );

  // Grant order and fairness
  int order_errors;
  int order_grants;
  int order_full_grants;
  int order_wraps;

  tb_ingest_order #(
      .NUM_PORTS(N)
  ) u_order (
      .clk        (clk),
      .rst        (rst),
      .request    (s_rpt_valid | s_bnd_valid),
      .grant      (s_rpt_ready | s_bnd_ready),
      .errors     (order_errors),
      .grants     (order_grants),
      .full_grants(order_full_grants),
      .wraps      (order_wraps)
  );

  item_t       source     [N] [$];
  item_t       reference  [N] [$];
  item_t       in_flight  [$];
  item_t       boundaries [N] [$];
  int          reports    [N];
  int          frames     [N];
  int          written    [N];
  logic [31:0] barrier_seen[N];
  int          valid_percent;
  int          write_percent;
  int          next_grant_index;
  int          granted_total;
  int          drain_cycles;
  string       label;

  // CRC-16/CCITT written from the polynomial, bit by bit
  function automatic logic [15:0] crc16(input logic [47:0] bits);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int k = 47; k >= 0; k--) begin
      logic feedback;
      feedback = value[15] ^ bits[k];
      value = {value[14:0], 1'b0};
      if (feedback) value = value ^ 16'h1021;
    end
    return value;
  endfunction

  // Queue a good report, or a boundary after every few reports
  function automatic void add_item(int port);
    item_t it;
    it.port = port;
    if (reports[port] % FRAME_REPORTS == 0 && reports[port] / FRAME_REPORTS == frames[port]) begin
      it.boundary = 1'b1;
      it.frame = 32'(frames[port]);
      it.galloc = '0;
      it.word0 = '0;
      it.word1 = '0;
      it.occupancy = '0;
      frames[port]++;
    end else begin
      it.occupancy = 24'($urandom_range(0, 32'h003F_FFFF));
      it.boundary = 1'b0;
      it.frame = 32'(frames[port] - 1);
      it.galloc = 13'(port * 1024 + reports[port] % 1024);
      it.word0 = {3'b000, it.galloc, it.occupancy[23:8]};
      it.word1 = {it.occupancy[7:0], 8'h00, 16'h0000};
      it.word1[15:0] = crc16({it.word0, it.word1[31:16]});
      reports[port]++;
    end
    source[port].push_back(it);
    reference[port].push_back(it);
  endfunction

  // Follow the latest boundary taken as the core's frame number
  always @(posedge clk) begin
    if (rst) begin
      frame_number <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        if (s_bnd_valid[p] && s_bnd_ready[p] && s_bnd_frame[32*p+:32] > frame_number) begin
          frame_number <= s_bnd_frame[32*p+:32];
        end
      end
    end
  end

  // Offer every port's next item as soon as the last one is taken
  always @(posedge clk) begin
    if (rst) begin
      s_rpt_valid <= '0;
      s_bnd_valid <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        if ((s_rpt_valid[p] && s_rpt_ready[p]) || (s_bnd_valid[p] && s_bnd_ready[p])) begin
          void'(source[p].pop_front());
          s_rpt_valid[p] <= 1'b0;
          s_bnd_valid[p] <= 1'b0;
        end
        if (!(s_rpt_valid[p] || s_bnd_valid[p]) || s_rpt_ready[p] || s_bnd_ready[p]) begin
          if (source[p].size() > 0 && $urandom_range(0, 99) < valid_percent) begin
            item_t it;
            it = source[p][0];
            s_rpt_valid[p] <= !it.boundary;
            s_bnd_valid[p] <= it.boundary;
            s_rpt_word0[32*p+:32] <= it.word0;
            s_rpt_word1[32*p+:32] <= it.word1;
            s_rpt_frame[32*p+:32] <= it.frame;
            s_rpt_galloc[13*p+:13] <= it.galloc;
            s_rpt_missing[p] <= 1'b0;
            s_rpt_fec[p] <= 1'b0;
            s_rpt_rate[p] <= 1'b0;
            s_bnd_frame[32*p+:32] <= it.frame;
          end else begin
            s_rpt_valid[p] <= 1'b0;
            s_bnd_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    m_wr_ready <= ($urandom_range(0, 99) < write_percent);
    m_ev_ready <= 1'b1;
  end

  // Match each grant to the port's next item, then follow it to its write or barrier
  always @(posedge clk) begin
    if (!rst) begin
      for (int p = 0; p < N; p++) begin
        if ((s_rpt_valid[p] && s_rpt_ready[p]) || (s_bnd_valid[p] && s_bnd_ready[p])) begin
          item_t it;
          granted_total++;
          if (reference[p].size() == 0) begin
            $error("%m: port %0d granted with nothing offered", p);
            errors++;
          end else begin
            it = reference[p].pop_front();
            if (s_bnd_valid[p] !== it.boundary
                || (it.boundary && s_bnd_frame[32*p+:32] !== it.frame)
                || (!it.boundary && s_rpt_galloc[13*p+:13] !== it.galloc)) begin
              $error("%m: port %0d granted an item it did not offer next", p);
              errors++;
            end
            it.grant_index = next_grant_index++;
            if (it.boundary) boundaries[p].push_back(it);
            else in_flight.push_back(it);
          end
        end
      end

      if (m_wr_valid && m_wr_ready) begin
        item_t it;
        if (in_flight.size() == 0) begin
          $error("%m: write port %0d index %0d with no report granted", m_wr_port, m_wr_index);
          errors++;
        end else begin
          it = in_flight.pop_front();
          if (int'(m_wr_port) !== it.port || m_wr_index !== it.galloc[9:0]
              || m_wr_slot !== it.frame[0]
              || m_wr_data !== {1'b1, it.frame[7:0], 1'b0, it.occupancy[21:0]}) begin
            $error("%m: write port %0d index %0d slot %0d data %h, expected %0d %0d %0d %h",
                   m_wr_port, m_wr_index, m_wr_slot, m_wr_data, it.port, it.galloc[9:0],
                   it.frame[0], {1'b1, it.frame[7:0], 1'b0, it.occupancy[21:0]});
            errors++;
          end
          written[it.port]++;
        end
      end

      if (m_ev_valid && m_ev_ready) begin
        $error("%m: event %h addr %h from a good report", m_ev_ierr, m_ev_addr);
        errors++;
      end

      for (int p = 0; p < N; p++) begin
        if (barrier_frame[32*p+:32] !== barrier_seen[p]) begin
          if (boundaries[p].size() == 0 || boundaries[p][0].frame !== barrier_frame[32*p+:32]) begin
            $error("%m: port %0d barrier moved to %0d unexpectedly", p, barrier_frame[32*p+:32]);
            errors++;
          end else begin
            foreach (in_flight[i]) begin
              if (in_flight[i].port == p && in_flight[i].grant_index < boundaries[p][0].grant_index) begin
                $error("%m: port %0d barrier moved to %0d before index %0d was written", p,
                       barrier_frame[32*p+:32], in_flight[i].galloc[9:0]);
                errors++;
              end
            end
            void'(boundaries[p].pop_front());
          end
          barrier_seen[p] = barrier_frame[32*p+:32];
        end
      end
    end
  end

  // Wait until every item is granted and settled
  task automatic wait_drain(string name, int limit);
    int cycles;
    cycles = 0;
    forever begin
      bit empty;
      empty = (in_flight.size() == 0);
      for (int p = 0; p < N; p++) begin
        if (source[p].size() != 0 || reference[p].size() != 0 || boundaries[p].size() != 0)
          empty = 1'b0;
      end
      if (empty) break;
      @(negedge clk);
      cycles++;
      if (cycles > limit) begin
        $error("%m: %s not drained after %0d cycles, %0d reports in flight", name, limit,
               in_flight.size());
        errors++;
        break;
      end
    end
    drain_cycles = cycles;
    $display("[%0t] %s: %s drained in %0d cycles, %0d grants, %0d with every port asking, %0d wraps, errors %0d",
             $time, label, name, cycles, order_grants, order_full_grants, order_wraps,
             errors + order_errors);
  endtask

  initial begin
    int items;
    int full_before;
    int wraps_before;
    errors = 0;
    done = 1'b0;
    label = $sformatf("%0d ports", N);
    rst = 1'b1;
    valid_percent = 100;
    write_percent = 100;
    next_grant_index = 0;
    granted_total = 0;
    for (int p = 0; p < N; p++) begin
      occ_max[22*p+:22] = 22'h3FFFFF;
      occ_max25[22*p+:22] = 22'h3FFFFF;
      reports[p] = 0;
      frames[p] = 0;
      written[p] = 0;
      barrier_seen[p] = 32'hFFFF_FFFF;
    end
    wait (start);
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (3) @(negedge clk);

    // Every port offers without a gap and every write is taken
    $display("[%0t] %s: every port offering continuously for %0d rounds", $time, label, ROUNDS);
    items = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int p = 0; p < N; p++) begin
        add_item(p);
        items++;
      end
    end
    full_before = order_full_grants;
    wraps_before = order_wraps;
    wait_drain("continuous", 4 * items);
    if (drain_cycles > items + N + 20) begin
      $error("%m: continuous: %0d items took %0d cycles", items, drain_cycles);
      errors++;
    end
    if (order_full_grants - full_before < items - N * N || order_wraps - wraps_before < ROUNDS - 2) begin
      $error("%m: continuous: only %0d grants with every port asking and %0d wraps",
             order_full_grants - full_before, order_wraps - wraps_before);
      errors++;
    end

    // Gaps on the inputs and stalls on the writes
    $display("[%0t] %s: gaps and stalls for %0d rounds", $time, label, ROUNDS);
    valid_percent = 60;
    write_percent = 70;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int p = 0; p < N; p++) add_item(p);
    end
    wait_drain("gaps and stalls", 40 * N * ROUNDS);

    // Counters against the testbench's own counts, once the last count has landed
    repeat (4) @(posedge clk);
    for (int p = 0; p < N; p++) begin
      if (int'(reports_written[32*p+:32]) != reports[p] || written[p] != reports[p]
          || reports_discarded[32*p+:32] != 0) begin
        $error("%m: port %0d wrote %0d and counted %0d written %0d discarded, expected %0d", p,
               written[p], reports_written[32*p+:32], reports_discarded[32*p+:32], reports[p]);
        errors++;
      end
      if (barrier_frame[32*p+:32] !== 32'(frames[p] - 1)) begin
        $error("%m: port %0d barrier %0d, expected %0d", p, barrier_frame[32*p+:32], frames[p] - 1);
        errors++;
      end
    end
    if (granted_total != order_grants) begin
      $error("%m: %0d grants seen by the scoreboard and %0d by the order model", granted_total,
             order_grants);
      errors++;
    end
    errors += order_errors;
    done = 1'b1;
  end

endmodule
