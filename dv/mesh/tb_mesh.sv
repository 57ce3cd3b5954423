// K by K mesh of request and response routers with a network interface and
// traffic on every tile. The test is chosen with +test=NAME.
module tb_mesh #(
    parameter int K = 2
);

  import cz_pkg::*;
  import mesh_tb_pkg::*;

  localparam int TILES = K * K;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             inject_en = 1'b1;
  logic        [MAX_NODES-1:0]      reach               [TILES];
  logic        [MAX_NODES-1:0][1:0] usable;
  int                               max_cycles = 400000;
  string                            test = "random";

  // Router ports
  cz_link_t                         req_in_link         [TILES] [ NUM_PORTS];
  cz_credit_t                       req_in_credit       [TILES] [ NUM_PORTS];
  cz_link_t                         req_out_link        [TILES] [ NUM_PORTS];
  cz_credit_t                       req_out_credit      [TILES] [ NUM_PORTS];
  cz_link_t                         rsp_in_link         [TILES] [ NUM_PORTS];
  cz_credit_t                       rsp_in_credit       [TILES] [ NUM_PORTS];
  cz_link_t                         rsp_out_link        [TILES] [ NUM_PORTS];
  cz_credit_t                       rsp_out_credit      [TILES] [ NUM_PORTS];

  // Unit streams
  logic                             tx_valid            [TILES] [TX_STREAMS];
  logic                             tx_ready            [TILES] [TX_STREAMS];
  cz_flit_t                         tx_flit             [TILES] [TX_STREAMS];
  logic                             rx_valid            [TILES] [RX_STREAMS];
  logic                             rx_ready            [TILES] [RX_STREAMS];
  cz_flit_t                         rx_flit             [TILES] [RX_STREAMS];
  logic                             err_valid           [TILES];
  cz_err_rec_t                      err                 [TILES];

  assign usable = '1;

  always #5 clk = ~clk;

  always @(negedge clk) begin
    cycle++;
  end

  // Reach vectors follow the expected table, which changes only while
  // injection is held
  task automatic drive_reach();
    for (int t = 0; t < TILES; t++) begin
      for (int d = 0; d < MAX_NODES; d++) begin
        reach[t][d] = reach_ok[node_of(t)][d];
      end
    end
  endtask

  for (genvar t = 0; t < TILES; t++) begin : g_tile
    localparam int X = t % K;
    localparam int Y = t / K;
    localparam cz_node_t NODE = cz_node_t'((Y << COORD_W) | X);

    // Neighbour links, tied off at the edges
    if (Y > 0) begin : g_north
      assign req_in_link[t][PORT_NORTH] = req_out_link[t-K][PORT_SOUTH];
      assign req_out_credit[t][PORT_NORTH] = req_in_credit[t-K][PORT_SOUTH];
      assign rsp_in_link[t][PORT_NORTH] = rsp_out_link[t-K][PORT_SOUTH];
      assign rsp_out_credit[t][PORT_NORTH] = rsp_in_credit[t-K][PORT_SOUTH];
    end else begin : g_north_edge
      assign req_in_link[t][PORT_NORTH] = '0;
      assign req_out_credit[t][PORT_NORTH] = '0;
      assign rsp_in_link[t][PORT_NORTH] = '0;
      assign rsp_out_credit[t][PORT_NORTH] = '0;
    end

    if (X < K - 1) begin : g_east
      assign req_in_link[t][PORT_EAST] = req_out_link[t+1][PORT_WEST];
      assign req_out_credit[t][PORT_EAST] = req_in_credit[t+1][PORT_WEST];
      assign rsp_in_link[t][PORT_EAST] = rsp_out_link[t+1][PORT_WEST];
      assign rsp_out_credit[t][PORT_EAST] = rsp_in_credit[t+1][PORT_WEST];
    end else begin : g_east_edge
      assign req_in_link[t][PORT_EAST] = '0;
      assign req_out_credit[t][PORT_EAST] = '0;
      assign rsp_in_link[t][PORT_EAST] = '0;
      assign rsp_out_credit[t][PORT_EAST] = '0;
    end

    if (Y < K - 1) begin : g_south
      assign req_in_link[t][PORT_SOUTH] = req_out_link[t+K][PORT_NORTH];
      assign req_out_credit[t][PORT_SOUTH] = req_in_credit[t+K][PORT_NORTH];
      assign rsp_in_link[t][PORT_SOUTH] = rsp_out_link[t+K][PORT_NORTH];
      assign rsp_out_credit[t][PORT_SOUTH] = rsp_in_credit[t+K][PORT_NORTH];
    end else begin : g_south_edge
      assign req_in_link[t][PORT_SOUTH] = '0;
      assign req_out_credit[t][PORT_SOUTH] = '0;
      assign rsp_in_link[t][PORT_SOUTH] = '0;
      assign rsp_out_credit[t][PORT_SOUTH] = '0;
    end

    if (X > 0) begin : g_west
      assign req_in_link[t][PORT_WEST] = req_out_link[t-1][PORT_EAST];
      assign req_out_credit[t][PORT_WEST] = req_in_credit[t-1][PORT_EAST];
      assign rsp_in_link[t][PORT_WEST] = rsp_out_link[t-1][PORT_EAST];
      assign rsp_out_credit[t][PORT_WEST] = rsp_in_credit[t-1][PORT_EAST];
    end else begin : g_west_edge
      assign req_in_link[t][PORT_WEST] = '0;
      assign req_out_credit[t][PORT_WEST] = '0;
      assign rsp_in_link[t][PORT_WEST] = '0;
      assign rsp_out_credit[t][PORT_WEST] = '0;
    end

    cz_rtr #(
        .NUM_VC(REQ_VCS),
        .K     (K)
    ) u_req_rtr (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_node      (NODE),
        .i_link_good (4'hf),
        .i_in_link   (req_in_link[t]),
        .o_in_credit (req_in_credit[t]),
        .o_out_link  (req_out_link[t]),
        .i_out_credit(req_out_credit[t]),
        .i_usable    (usable),
        .i_nbr_pf    (4'h0)
    );

    cz_rtr #(
        .NUM_VC(RSP_VCS),
        .K     (K)
    ) u_rsp_rtr (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_node      (NODE),
        .i_link_good (4'hf),
        .i_in_link   (rsp_in_link[t]),
        .o_in_credit (rsp_in_credit[t]),
        .o_out_link  (rsp_out_link[t]),
        .i_out_credit(rsp_out_credit[t]),
        .i_usable    (usable),
        .i_nbr_pf    (4'h0)
    );

    cz_ni u_ni (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_node            (NODE),
        .i_inject_en       (inject_en),
        .i_reach           (reach[t]),
        .i_agent_q_valid   (tx_valid[t][TX_AGENT_Q]),
        .o_agent_q_ready   (tx_ready[t][TX_AGENT_Q]),
        .i_agent_q_flit    (tx_flit[t][TX_AGENT_Q]),
        .i_iop_q_valid     (tx_valid[t][TX_IOP_Q]),
        .o_iop_q_ready     (tx_ready[t][TX_IOP_Q]),
        .i_iop_q_flit      (tx_flit[t][TX_IOP_Q]),
        .i_home_f_valid    (tx_valid[t][TX_HOME_F]),
        .o_home_f_ready    (tx_ready[t][TX_HOME_F]),
        .i_home_f_flit     (tx_flit[t][TX_HOME_F]),
        .i_agent_r_valid   (tx_valid[t][TX_AGENT_R]),
        .o_agent_r_ready   (tx_ready[t][TX_AGENT_R]),
        .i_agent_r_flit    (tx_flit[t][TX_AGENT_R]),
        .i_home_r_valid    (tx_valid[t][TX_HOME_R]),
        .o_home_r_ready    (tx_ready[t][TX_HOME_R]),
        .i_home_r_flit     (tx_flit[t][TX_HOME_R]),
        .i_mem_r_valid     (tx_valid[t][TX_MEM_R]),
        .o_mem_r_ready     (tx_ready[t][TX_MEM_R]),
        .i_mem_r_flit      (tx_flit[t][TX_MEM_R]),
        .i_iop_r_valid     (tx_valid[t][TX_IOP_R]),
        .o_iop_r_ready     (tx_ready[t][TX_IOP_R]),
        .i_iop_r_flit      (tx_flit[t][TX_IOP_R]),
        .o_home_q_valid    (rx_valid[t][RX_HOME_Q]),
        .i_home_q_ready    (rx_ready[t][RX_HOME_Q]),
        .o_home_q_flit     (rx_flit[t][RX_HOME_Q]),
        .o_agent_f_valid   (rx_valid[t][RX_AGENT_F]),
        .i_agent_f_ready   (rx_ready[t][RX_AGENT_F]),
        .o_agent_f_flit    (rx_flit[t][RX_AGENT_F]),
        .o_mem_f_valid     (rx_valid[t][RX_MEM_F]),
        .i_mem_f_ready     (rx_ready[t][RX_MEM_F]),
        .o_mem_f_flit      (rx_flit[t][RX_MEM_F]),
        .o_agent_r_valid   (rx_valid[t][RX_AGENT_R]),
        .i_agent_r_ready   (rx_ready[t][RX_AGENT_R]),
        .o_agent_r_flit    (rx_flit[t][RX_AGENT_R]),
        .o_home_r_valid    (rx_valid[t][RX_HOME_R]),
        .i_home_r_ready    (rx_ready[t][RX_HOME_R]),
        .o_home_r_flit     (rx_flit[t][RX_HOME_R]),
        .o_iop_r_valid     (rx_valid[t][RX_IOP_R]),
        .i_iop_r_ready     (rx_ready[t][RX_IOP_R]),
        .o_iop_r_flit      (rx_flit[t][RX_IOP_R]),
        .o_req_link        (req_in_link[t][PORT_LOCAL]),
        .i_req_credit      (req_in_credit[t][PORT_LOCAL]),
        .i_req_eject_link  (req_out_link[t][PORT_LOCAL]),
        .o_req_eject_credit(req_out_credit[t][PORT_LOCAL]),
        .o_rsp_link        (rsp_in_link[t][PORT_LOCAL]),
        .i_rsp_credit      (rsp_in_credit[t][PORT_LOCAL]),
        .i_rsp_eject_link  (rsp_out_link[t][PORT_LOCAL]),
        .o_rsp_eject_credit(rsp_out_credit[t][PORT_LOCAL]),
        .o_err_valid       (err_valid[t]),
        .o_err             (err[t])
    );

    mesh_traffic #(
        .TILE(t)
    ) u_traffic (
        .i_clk      (clk),
        .i_rst_n    (rst_n),
        .i_inject_en(inject_en),
        .o_tx_valid (tx_valid[t]),
        .i_tx_ready (tx_ready[t]),
        .o_tx_flit  (tx_flit[t]),
        .i_rx_valid (rx_valid[t]),
        .o_rx_ready (rx_ready[t]),
        .i_rx_flit  (rx_flit[t]),
        .i_err_valid(err_valid[t]),
        .i_err      (err[t])
    );
  end

  // Watchdogs
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles, %0d packets pending", cycle, pending.num());
    end
    if (inject_en && pending.num() != 0 && cycle - last_progress > 5000) begin
      $fatal(1, "watchdog: no delivery for 5000 cycles, %0d packets pending", pending.num());
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic reset(int n);
    rst_n = 1'b0;
    clear();
    wait_cycles(n);
    rst_n = 1'b1;
    last_progress = cycle;
  endtask

  task automatic drain();
    gen_enable = 1'b0;
    while (pending.num() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(20);
    gen_enable = 1'b1;
  endtask

  task automatic quiet();
    stall_pct = 0;
    gap_pct = 0;
    long_stall_pm = 0;
  endtask

  // Zero-load latency of one packet from tile `from' to tile `to'
  task automatic one_packet(int from, int to, int stream, cz_msg_e msg, output int cycles);
    directed_t order;
    int        id;
    order.msg   = msg;
    order.dst   = cz_node_t'(node_of(to));
    order.dunit = cz_unit_e'(expected_unit(msg));
    latency.delete();
    add_directed(node_of(from), stream, order);
    while (latency.num() == 0 || pending.num() != 0) begin
      wait_cycles(1);
    end
    void'(latency.first(id));
    cycles = latency[id];
  endtask

  function automatic int expected_unit(cz_msg_e msg);
    unique case (cz_msg_class(
        msg
    ))
      CLASS_Q: return UNIT_HOME;
      CLASS_F: return UNIT_AGENT;
      default: return UNIT_HOME;
    endcase
  endfunction

  // Per-hop latency along a minimal path that runs east along row 0 and
  // south down the last column, and back.
  // Delivered flits per cycle of a back-to-back stream of one message type
  // between two tiles, after the stream has filled the path
  task automatic stream_rate(int from, int to, int stream, cz_msg_e msg, real floor);
    directed_t order;
    longint    flits;
    real       rate;
    order.msg   = msg;
    order.dst   = cz_node_t'(node_of(to));
    order.dunit = cz_unit_e'(expected_unit(msg));
    for (int i = 0; i < 900 / (1 + int'(cz_msg_data_flits(msg, 1'b0))); i++) begin
      add_directed(node_of(from), stream, order);
    end
    wait_cycles(200);
    flits = flits_delivered;
    wait_cycles(500);
    rate = real'(flits_delivered - flits) / 500.0;
    $display("stream %s from tile %0d to tile %0d: %0.3f flits per cycle", msg.name(), from, to,
             rate);
    if (rate < floor) begin
      fail($sformatf(
           "%s stream reached %0.3f flits per cycle, expected %0.3f", msg.name(), rate, floor));
    end
    drain();
  endtask

  task automatic hop_latency(int stream, cz_msg_e msg, int per_hop);
    int hops;
    int path  [$];
    int cycles[$];
    int total;
    for (int x = 0; x < K; x++) begin
      path.push_back(x);
    end
    for (int y = 1; y < K; y++) begin
      path.push_back(y * K + K - 1);
    end
    for (int dir = 0; dir < 2; dir++) begin
      cycles.delete();
      for (int h = 0; h < path.size(); h++) begin
        int from;
        int to;
        from = dir == 0 ? path[0] : path[path.size()-1];
        to   = dir == 0 ? path[h] : path[path.size()-1-h];
        one_packet(from, to, stream, msg, total);
        cycles.push_back(total);
      end
      hops = path.size() - 1;
      $display("latency %s %s: %0d cycles at 0 hops, %0d at %0d hops, %0.2f per hop", msg.name(),
               dir == 0 ? "east and south" : "west and north", cycles[0], cycles[hops], hops,
               real'(cycles[hops] - cycles[0]) / hops);
      for (int h = 1; h <= hops; h++) begin
        if (cycles[h] - cycles[h-1] != per_hop) begin
          fail($sformatf(
               "%s: hop %0d took %0d cycles, expected %0d",
               msg.name(),
               h,
               cycles[h] - cycles[h-1],
               per_hop
               ));
        end
      end
    end
  endtask

  initial begin
    int traffic_cycles;
    int warmup;
    int window;
    real throughput;
    longint start_flits;

    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    traffic_cycles = 2000;
    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("inject_pct=%d", inject_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    k = K;
    set_all_reachable();
    drive_reach();

    unique case (test)
      "random": begin
        reset(5);
        wait_cycles(traffic_cycles);
        drain();
      end

      "stream": begin
        // One source keeps one consumer busy every cycle, across the mesh and
        // through one router
        pattern = PAT_DIRECTED;
        quiet();
        reset(5);
        stream_rate(0, TILES - 1, TX_HOME_R, MSG_GRANT, 1.0);
        stream_rate(TILES - 1, 0, TX_AGENT_Q, MSG_GETS, 1.0);
        stream_rate(K - 1, TILES - K, TX_HOME_F, MSG_INV, 1.0);
        stream_rate(1, 1, TX_MEM_R, MSG_MEMWRITEACK, 1.0);
        // Multi-flit streams are reported only
        stream_rate(0, TILES - 1, TX_HOME_R, MSG_DATA, 0.0);
        stream_rate(TILES - 1, 0, TX_AGENT_Q, MSG_PUTM, 0.0);
      end

      "transpose": begin
        pattern = PAT_TRANSPOSE;
        reset(5);
        wait_cycles(traffic_cycles);
        drain();
      end

      "latency": begin
        pattern = PAT_DIRECTED;
        quiet();
        reset(5);
        wait_cycles(10);
        hop_latency(TX_AGENT_Q, MSG_GETS, 2);
        hop_latency(TX_AGENT_Q, MSG_PUTM, 3);
        hop_latency(TX_HOME_R, MSG_GRANT, 2);
        hop_latency(TX_HOME_R, MSG_DATA, 3);
        hop_latency(TX_HOME_F, MSG_INV, 2);
      end

      "throughput": begin
        pattern = PAT_UNIFORM_R1;
        quiet();
        inject_pct = 100;
        void'($value$plusargs("inject_pct=%d", inject_pct));
        warmup = 1000;
        window = traffic_cycles;
        reset(5);
        wait_cycles(warmup);
        start_flits = flits_delivered;
        wait_cycles(window);
        throughput = real'(flits_delivered - start_flits) / (real'(TILES) * window);
        $display("throughput: %0.3f flits/node/cycle accepted (target 0.30, %0d x %0d, %0d cycles)",
                 throughput, K, K, window);
        if (throughput < 0.30) begin
          fail($sformatf("throughput %0.3f is below 0.30", throughput));
        end
        drain();
      end

      "reset": begin
        // Heads are offered during reset and taken in the first cycle after it
        reset(5);
        wait_cycles(1);
        if (first_cycle_accepts == 0) begin
          fail("nothing accepted in the first cycle after the first reset");
        end
        for (int round = 0; round < 3; round++) begin
          wait_cycles(traffic_cycles / 3 + $urandom_range(50, 0));
          first_cycle_accepts = 0;
          reset($urandom_range(4, 1));
          wait_cycles(1);
          if (first_cycle_accepts == 0) begin
            fail("nothing accepted in the first cycle after reset");
          end
        end
        wait_cycles(traffic_cycles / 3);
        drain();
      end

      "hold": begin
        // Held from reset, then mid-traffic, with nothing lost
        inject_en = 1'b0;
        reset(5);
        wait_cycles(200);
        if (created == 0) begin
          fail("no packet offered while injection was held");
        end
        inject_en = 1'b1;
        wait_cycles(traffic_cycles / 2);
        inject_en = 1'b0;
        wait_cycles(400);
        inject_en = 1'b1;
        wait_cycles(traffic_cycles / 2);
        drain();
      end

      "unreach": begin
        // Each tile loses a random fifth of its destinations
        for (int s = 0; s < TILES; s++) begin
          for (int d = 0; d < TILES; d++) begin
            reach_ok[node_of(s)][node_of(d)] = s == d || $urandom_range(99, 0) >= 20;
          end
        end
        drive_reach();
        inject_en = 1'b0;
        reset(5);
        wait_cycles(100);
        inject_en = 1'b1;
        wait_cycles(traffic_cycles);
        drain();
        if (dropped == 0) begin
          fail("no packet was dropped");
        end
      end

      default: begin
        $fatal(1, "unknown test %s", test);
      end
    endcase

    if (delivered == 0) begin
      fail("nothing was delivered");
    end
    $display("packets: %0d offered, %0d delivered, %0d dropped, %0d flits delivered, %0d cycles",
             created, delivered, dropped, flits_delivered, cycle);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule
