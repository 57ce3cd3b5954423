// One network interface against modelled router ports.
module tb_ni;

  import cz_pkg::*;
  import mesh_tb_pkg::*;

  localparam int TILE = 43;
  localparam int MAX_CYCLES = 100000;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        inject_en = 1'b0;
  logic        [MAX_NODES-1:0] reach = '1;
  cz_node_t                    node;

  logic                        tx_valid         [TX_STREAMS];
  logic                        tx_ready         [TX_STREAMS];
  cz_flit_t                    tx_flit          [TX_STREAMS];
  logic                        rx_valid         [RX_STREAMS];
  logic                        rx_ready         [RX_STREAMS];
  cz_flit_t                    rx_flit          [RX_STREAMS];
  logic                        err_valid;
  cz_err_rec_t                 err;

  cz_link_t                    req_link;
  cz_credit_t                  req_credit;
  cz_link_t                    req_eject_link;
  cz_credit_t                  req_eject_credit;
  cz_link_t                    rsp_link;
  cz_credit_t                  rsp_credit;
  cz_link_t                    rsp_eject_link;
  cz_credit_t                  rsp_eject_credit;

  always #5 clk = ~clk;

  assign node = cz_node_t'(TILE);

  always @(negedge clk) begin
    cycle++;
    for (int d = 0; d < MAX_NODES; d++) begin
      reach[d] <= reach_ok[TILE][d];
    end
  end

  cz_ni u_ni (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_node            (node),
      .i_inject_en       (inject_en),
      .i_reach           (reach),
      .i_agent_q_valid   (tx_valid[TX_AGENT_Q]),
      .o_agent_q_ready   (tx_ready[TX_AGENT_Q]),
      .i_agent_q_flit    (tx_flit[TX_AGENT_Q]),
      .i_iop_q_valid     (tx_valid[TX_IOP_Q]),
      .o_iop_q_ready     (tx_ready[TX_IOP_Q]),
      .i_iop_q_flit      (tx_flit[TX_IOP_Q]),
      .i_home_f_valid    (tx_valid[TX_HOME_F]),
      .o_home_f_ready    (tx_ready[TX_HOME_F]),
      .i_home_f_flit     (tx_flit[TX_HOME_F]),
      .i_agent_r_valid   (tx_valid[TX_AGENT_R]),
      .o_agent_r_ready   (tx_ready[TX_AGENT_R]),
      .i_agent_r_flit    (tx_flit[TX_AGENT_R]),
      .i_home_r_valid    (tx_valid[TX_HOME_R]),
      .o_home_r_ready    (tx_ready[TX_HOME_R]),
      .i_home_r_flit     (tx_flit[TX_HOME_R]),
      .i_mem_r_valid     (tx_valid[TX_MEM_R]),
      .o_mem_r_ready     (tx_ready[TX_MEM_R]),
      .i_mem_r_flit      (tx_flit[TX_MEM_R]),
      .i_iop_r_valid     (tx_valid[TX_IOP_R]),
      .o_iop_r_ready     (tx_ready[TX_IOP_R]),
      .i_iop_r_flit      (tx_flit[TX_IOP_R]),
      .o_home_q_valid    (rx_valid[RX_HOME_Q]),
      .i_home_q_ready    (rx_ready[RX_HOME_Q]),
      .o_home_q_flit     (rx_flit[RX_HOME_Q]),
      .o_agent_f_valid   (rx_valid[RX_AGENT_F]),
      .i_agent_f_ready   (rx_ready[RX_AGENT_F]),
      .o_agent_f_flit    (rx_flit[RX_AGENT_F]),
      .o_mem_f_valid     (rx_valid[RX_MEM_F]),
      .i_mem_f_ready     (rx_ready[RX_MEM_F]),
      .o_mem_f_flit      (rx_flit[RX_MEM_F]),
      .o_agent_r_valid   (rx_valid[RX_AGENT_R]),
      .i_agent_r_ready   (rx_ready[RX_AGENT_R]),
      .o_agent_r_flit    (rx_flit[RX_AGENT_R]),
      .o_home_r_valid    (rx_valid[RX_HOME_R]),
      .i_home_r_ready    (rx_ready[RX_HOME_R]),
      .o_home_r_flit     (rx_flit[RX_HOME_R]),
      .o_iop_r_valid     (rx_valid[RX_IOP_R]),
      .i_iop_r_ready     (rx_ready[RX_IOP_R]),
      .o_iop_r_flit      (rx_flit[RX_IOP_R]),
      .o_req_link        (req_link),
      .i_req_credit      (req_credit),
      .i_req_eject_link  (req_eject_link),
      .o_req_eject_credit(req_eject_credit),
      .o_rsp_link        (rsp_link),
      .i_rsp_credit      (rsp_credit),
      .i_rsp_eject_link  (rsp_eject_link),
      .o_rsp_eject_credit(rsp_eject_credit),
      .o_err_valid       (err_valid),
      .o_err             (err)
  );

  ni_loopback #(
      .NUM_VC(REQ_VCS)
  ) u_req_port (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_node        (node),
      .i_link        (req_link),
      .o_credit      (req_credit),
      .o_eject_link  (req_eject_link),
      .i_eject_credit(req_eject_credit)
  );

  ni_loopback #(
      .NUM_VC(RSP_VCS)
  ) u_rsp_port (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_node        (node),
      .i_link        (rsp_link),
      .o_credit      (rsp_credit),
      .o_eject_link  (rsp_eject_link),
      .i_eject_credit(rsp_eject_credit)
  );

  mesh_traffic #(
      .TILE(TILE)
  ) u_traffic (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_inject_en(inject_en),
      .o_tx_valid (tx_valid),
      .i_tx_ready (tx_ready),
      .o_tx_flit  (tx_flit),
      .i_rx_valid (rx_valid),
      .o_rx_ready (rx_ready),
      .i_rx_flit  (rx_flit),
      .i_err_valid(err_valid),
      .i_err      (err)
  );

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles, %0d packets pending", cycle, pending.num());
    end
    if (pending.num() != 0 && cycle - last_progress > 5000) begin
      $fatal(1, "watchdog: no delivery for 5000 cycles, %0d packets pending", pending.num());
    end
  end

  // VC rotation of heads
  // We count the credits the NI holds from its links, so that a head seen on
  // the link in cycle t is judged by the credits of cycle t - 1, when it was
  // chosen. A head is checked only when both VCs of its class had a credit
  // for it and for the previous head of the class, because a head that finds
  // one VC without credit must take the other.
  localparam int REQ_PORT = 0;
  localparam int RSP_PORT = 1;

  int link_credits[2][RSP_VCS];
  int last_free_vc[2][2];
  int rotations_checked = 0;

  function automatic void check_rotation(int port, cz_link_t link);
    int vc;
    int first_vc;
    int cls;
    bit both_free;
    if (!link.valid || !link.flit.head) begin
      return;
    end
    vc = int'(link.vc);
    cls = port == REQ_PORT ? 0 : vc / 2;
    first_vc = 2 * cls;
    both_free = link_credits[port][first_vc] > 0 && link_credits[port][first_vc+1] > 0;
    if (both_free && last_free_vc[port][cls] >= 0) begin
      rotations_checked++;
      if (vc == last_free_vc[port][cls]) begin
        fail($sformatf(
             "%s class %0d: two heads in a row on VC %0d while both VCs had credits",
             port == REQ_PORT ? "request" : "response",
             cls,
             vc
             ));
      end
    end
    last_free_vc[port][cls] = both_free ? vc : -1;
  endfunction

  function automatic void count_credits(int port, cz_link_t link, cz_credit_t credit);
    if (link.valid) begin
      link_credits[port][link.vc]--;
    end
    if (credit.valid) begin
      link_credits[port][credit.vc]++;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < 2; port++) begin
        for (int v = 0; v < RSP_VCS; v++) begin
          link_credits[port][v] = VC_DEPTH;
        end
        last_free_vc[port] = '{-1, -1};
      end
    end else begin
      check_rotation(REQ_PORT, req_link);
      check_rotation(RSP_PORT, rsp_link);
      count_credits(REQ_PORT, req_link, req_credit);
      count_credits(RSP_PORT, rsp_link, rsp_credit);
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
  endtask

  task automatic drain();
    gen_enable = 1'b0;
    while (pending.num() != 0) begin
      wait_cycles(1);
    end
    wait_cycles(20);
    gen_enable = 1'b1;
  endtask

  initial begin
    int traffic_cycles;
    traffic_cycles = 3000;
    void'($value$plusargs("cycles=%d", traffic_cycles));
    k = 8;
    node_of_check : assert (node_of(TILE) == TILE);
    check_dst  = 1'b0;
    inject_pct = 15;
    for (int d = 0; d < MAX_NODES; d++) begin
      reach_ok[TILE][d] = d == TILE || $urandom_range(99, 0) >= 20;
    end

    // Heads are offered through reset and while injection is held
    reset(5);
    wait_cycles(40);
    if (u_traffic.tx_valid_r[TX_AGENT_Q] !== 1'b1 || created == 0) begin
      fail("no packet offered while injection was held");
    end
    if (u_ni.o_req_link.valid || u_ni.o_rsp_link.valid) begin
      fail("link active while injection was held");
    end
    inject_en = 1'b1;

    // Mixed traffic with backpressure and unreachable nodes
    wait_cycles(traffic_cycles);

    // Injection held mid-traffic
    inject_en = 1'b0;
    wait_cycles(300);
    inject_en = 1'b1;
    wait_cycles(traffic_cycles / 2);

    // A stalled consumer blocks no other class. The bridge shares the F VCs
    // with the agent, so it may wait behind agent packets in a VC.
    rx_hold[RX_AGENT_F] = 1'b1;
    wait_cycles(200);
    begin
      longint count_before[RX_STREAMS];
      count_before = rx_count;
      wait_cycles(1000);
      for (int r = 0; r < RX_STREAMS; r++) begin
        if (r != RX_AGENT_F && r != RX_MEM_F && rx_count[r] - count_before[r] < 20) begin
          fail($sformatf(
               "rx %0d delivered %0d packets while agent F was stalled",
               r,
               rx_count[r] - count_before[r]
               ));
        end
      end
    end
    rx_hold[RX_AGENT_F] = 1'b0;

    // Reset mid-traffic, then traffic from the first cycle after it
    first_cycle_accepts = 0;
    reset(3);
    wait_cycles(1);
    if (first_cycle_accepts == 0) begin
      fail("nothing accepted in the first cycle after reset");
    end
    wait_cycles(traffic_cycles / 2);

    // No backpressure, long packets back to back
    stall_pct = 0;
    gap_pct = 0;
    long_stall_pm = 0;
    inject_pct = 100;
    wait_cycles(traffic_cycles / 2);
    drain();

    if (delivered == 0 || dropped == 0) begin
      fail($sformatf("delivered %0d dropped %0d", delivered, dropped));
    end
    if (rotations_checked < 100) begin
      fail($sformatf("only %0d head pairs checked for VC rotation", rotations_checked));
    end
    $display("packets: %0d offered, %0d delivered, %0d dropped as unreachable", created, delivered,
             dropped);
    $display("VC rotation: %0d head pairs checked", rotations_checked);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule
