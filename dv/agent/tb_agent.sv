// Agent testbench: an L2 model on the L2 port and a home and network model
// on the NI streams, both checking everything the agent sends.
module tb_agent;
  import cz_pkg::*;
  import cz_agent_pkg::*;
  import tb_agent_pkg::*;

  // Settings
  int unsigned num_ops;
  int unsigned num_lines;
  int unsigned max_outstanding;
  int unsigned req_pct;
  int unsigned getm_pct;
  int unsigned amo_pct;
  int unsigned store_pct;
  int unsigned gap_pct;
  int unsigned fill_ready_pct;
  int unsigned probe_ready_pct;
  int unsigned probe_lat_max;
  int unsigned long_stall_pct;
  int unsigned txq_ready_pct;
  int unsigned txr_ready_pct;
  int unsigned net_lat_max;
  int unsigned other_pct;
  int unsigned sock_pct;
  int unsigned recall_pct;
  int unsigned readonce_pct;
  int unsigned err_pct;
  int unsigned put_delay_max;
  int unsigned num_resets;
  string scenario;
  longint unsigned idle_limit;
  longint unsigned cycle_limit;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  bit generating;

  // DUT ports
  logic [MAX_NODES-1:0][5:0] remap;

  // Socket settings; the mask is what a tile's configuration receiver
  // decodes from SOCK_BIT
  bit two_sockets;
  int unsigned sock_bit;
  logic socket;
  cz_line_t sock_mask;
  logic l2_req_valid;
  logic l2_req_ready;
  cz_l2_req_t l2_req;
  logic l2_fill_valid;
  logic l2_fill_ready;
  cz_l2_fill_t l2_fill;
  logic l2_probe_valid;
  logic l2_probe_ready;
  cz_l2_probe_t l2_probe;
  logic l2_presp_valid;
  logic l2_presp_ready;
  cz_l2_presp_t l2_presp;
  logic txq_valid;
  logic txq_ready;
  cz_flit_t txq_flit;
  logic txr_valid;
  logic txr_ready;
  cz_flit_t txr_flit;
  logic rxf_valid;
  logic rxf_ready;
  cz_flit_t rxf_flit;
  logic rxr_valid;
  logic rxr_ready;
  cz_flit_t rxr_flit;
  logic [AGENT_ERR_SOURCES-1:0] err_valid;
  cz_err_rec_t [AGENT_ERR_SOURCES-1:0] err;

  cz_agent u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_node          (DUT_NODE),
      .i_remap         (remap),
      .i_sock_mask     (sock_mask),
      .i_socket        (socket),
      .i_sock_node     (SOCK_HOME_NODE),
      .i_l2_req_valid  (l2_req_valid),
      .o_l2_req_ready  (l2_req_ready),
      .i_l2_req        (l2_req),
      .o_l2_fill_valid (l2_fill_valid),
      .i_l2_fill_ready (l2_fill_ready),
      .o_l2_fill       (l2_fill),
      .o_l2_probe_valid(l2_probe_valid),
      .i_l2_probe_ready(l2_probe_ready),
      .o_l2_probe      (l2_probe),
      .i_l2_presp_valid(l2_presp_valid),
      .o_l2_presp_ready(l2_presp_ready),
      .i_l2_presp      (l2_presp),
      .o_txq_valid     (txq_valid),
      .i_txq_ready     (txq_ready),
      .o_txq_flit      (txq_flit),
      .o_txr_valid     (txr_valid),
      .i_txr_ready     (txr_ready),
      .o_txr_flit      (txr_flit),
      .i_rxf_valid     (rxf_valid),
      .o_rxf_ready     (rxf_ready),
      .i_rxf_flit      (rxf_flit),
      .i_rxr_valid     (rxr_valid),
      .o_rxr_ready     (rxr_ready),
      .i_rxr_flit      (rxr_flit),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  `include "tb_agent_l2.svh"
  `include "tb_agent_net.svh"
  `include "tb_agent_home.svh"
  `include "tb_agent_tests.svh"

  // Remap table: a fixed permutation, so homes differ between lines
  initial begin
    for (int i = 0; i < MAX_NODES; i++) begin
      remap[i] = 6'((i * 37 + 11) % MAX_NODES);
    end
    two_sockets = $value$plusargs("SOCK_BIT=%d", sock_bit);
    if (!two_sockets) sock_bit = 47;
    if (!$value$plusargs("SOCKET=%d", socket)) socket = 1'b0;
    sock_mask = '0;
    if (two_sockets) sock_mask[sock_bit-6] = 1'b1;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Models, in a fixed order each cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      l2_reset();
      net_reset();
    end else begin
      cycle++;
      l2_step();
      net_step();
    end
  end

  // Overall limit, far above the longest listed test. The progress watchdog
  // misses a hang in which the network keeps moving.
  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $fatal(1, "cycle limit of %0d reached, %0d requests open", cycle_limit, l2_out_count);
    end
  end

  task automatic get_settings();
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 2000;
    if (!$value$plusargs("LINES=%d", num_lines)) num_lines = 12;
    if (!$value$plusargs("MAX_OUT=%d", max_outstanding)) max_outstanding = 24;
    if (!$value$plusargs("REQ_PCT=%d", req_pct)) req_pct = 50;
    if (!$value$plusargs("GETM_PCT=%d", getm_pct)) getm_pct = 40;
    if (!$value$plusargs("AMO_PCT=%d", amo_pct)) amo_pct = 3;
    if (!$value$plusargs("AMO_BAD_PCT=%d", amo_bad_pct)) amo_bad_pct = 10;
    if (!$value$plusargs("STORE_PCT=%d", store_pct)) store_pct = 20;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("FILL_READY_PCT=%d", fill_ready_pct)) fill_ready_pct = 70;
    if (!$value$plusargs("PROBE_READY_PCT=%d", probe_ready_pct)) probe_ready_pct = 70;
    if (!$value$plusargs("PROBE_LAT=%d", probe_lat_max)) probe_lat_max = 20;
    if (!$value$plusargs("LONG_STALL_PCT=%d", long_stall_pct)) long_stall_pct = 1;
    if (!$value$plusargs("TXQ_READY_PCT=%d", txq_ready_pct)) txq_ready_pct = 70;
    if (!$value$plusargs("TXR_READY_PCT=%d", txr_ready_pct)) txr_ready_pct = 70;
    if (!$value$plusargs("NET_LAT=%d", net_lat_max)) net_lat_max = 30;
    if (!$value$plusargs("OTHER_PCT=%d", other_pct)) other_pct = 3;
    if (!$value$plusargs("SOCK_PCT=%d", sock_pct)) sock_pct = 0;
    if (!$value$plusargs("RECALL_PCT=%d", recall_pct)) recall_pct = 20;
    if (!$value$plusargs("READONCE_PCT=%d", readonce_pct)) readonce_pct = 15;
    if (!$value$plusargs("ERR_PCT=%d", err_pct)) err_pct = 0;
    if (!$value$plusargs("PUT_DELAY=%d", put_delay_max)) put_delay_max = 40;
    if (!$value$plusargs("RESETS=%d", num_resets)) num_resets = 0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "random";
    if (!$value$plusargs("IDLE_LIMIT=%d", idle_limit)) idle_limit = 20000;
    if (!$value$plusargs("CYCLE_LIMIT=%d", cycle_limit)) cycle_limit = 400000;
    if (num_lines > MAX_LINES) num_lines = MAX_LINES;
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // Run until the operation count is reached, then drain
  task automatic run_phase(input longint unsigned ops);
    longint unsigned target;
    target = l2_completed + ops;
    generating = 1'b1;
    while (l2_completed < target) begin
      @(posedge clk);
      watchdog();
    end
    generating = 1'b0;
    while (!(l2_out_count == 0 && req_beats.size() == 0 && !req_v && net_idle())) begin
      @(posedge clk);
      watchdog();
    end
  endtask

  task automatic watchdog();
    if (cycle - l2_last_progress > idle_limit && cycle - net_last_progress > idle_limit) begin
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d, %0d requests open", idle_limit,
             cycle, l2_out_count);
    end
  endtask

  initial begin
    get_settings();
    error_count = 0;
    cycle = 0;
    generating = 1'b0;
    l2_completed = 0;
    l2_issued = 0;
    l2_last_progress = 0;
    net_last_progress = 0;
    net_init();
    rst_n = 1'b0;
    // The first request is offered in the first cycle after reset
    generating = 1'b1;
    apply_reset(5);
    if (scenario != "random") begin
      generating = 1'b0;
      run_scenario(scenario);
    end else begin
      for (int unsigned r = 0; r <= num_resets; r++) begin
        run_phase(num_ops / (num_resets + 1));
        if (r < num_resets) begin
          // Reset in mid-traffic: restart traffic, then reset a few cycles in
          generating = 1'b1;
          repeat (rand_range(5, 200)) @(posedge clk);
          net_lose_state();
          apply_reset(rand_range(1, 4));
        end
      end
    end
    final_checks();
    $display("agent: %0d requests completed, %0d probes answered, %0d cycles", l2_completed,
             net_probes_answered, cycle);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", error_count);
    end
    $finish;
  end

  // Errors the agent reports must be ones the test provoked. Sources that
  // report in the same cycle as an intake report are noted.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < AGENT_ERR_SOURCES; s++) begin
        if (err_valid[s]) begin
          check_err_report(err[s]);
        end
      end
      if (err_valid[AGENT_ERR_INTAKE]) begin
        err_meet = err_meet | err_valid;
      end
    end
  end

endmodule
