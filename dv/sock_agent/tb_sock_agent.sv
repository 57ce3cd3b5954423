// Proxy agent testbench: a link model that plays the far proxy home and
// the far socket's snoop answers, and a network model that plays this
// socket's homes and the tiles that send InvAcks.
module tb_sock_agent;
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import tb_sock_agent_pkg::*;

  // Settings
  int unsigned num_ops;
  int unsigned num_snoops;
  int unsigned req_pct;
  int unsigned snoop_pct;
  int unsigned data_pct;
  int unsigned q_ready_pct;
  int unsigned r_ready_pct;
  int unsigned rspa_ready_pct;
  int unsigned snp_ready_pct;
  int unsigned gap_pct;
  int unsigned net_lat_max;
  int unsigned link_lat_max;
  int unsigned ack_max;
  int unsigned err_pct;
  int unsigned nocopy_pct;
  int unsigned same_line_pct;
  int unsigned num_link_downs;
  int unsigned num_resets;
  string scenario;
  longint unsigned idle_limit;
  longint unsigned cycle_limit;

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  longint unsigned last_progress;

  // DUT ports
  logic [MAX_NODES-1:0][5:0] remap;
  logic link_up;
  logic closing;
  logic closed;
  logic req_rx_valid;
  cz_flit_t req_rx_flit;
  logic req_credit_ret;
  logic rspa_valid;
  logic rspa_ready;
  cz_flit_t rspa_flit;
  logic snp_valid;
  logic snp_ready;
  cz_flit_t snp_flit;
  logic rspa_rx_valid;
  logic rspa_rx_ready;
  cz_flit_t rspa_rx_flit;
  logic q_valid;
  logic q_ready;
  cz_flit_t q_flit;
  logic r_valid;
  logic r_ready;
  cz_flit_t r_flit;
  logic f_valid;
  logic f_ready;
  cz_flit_t f_flit;
  logic r_valid_in;
  logic r_ready_in;
  cz_flit_t r_flit_in;
  logic err_valid;
  cz_err_rec_t err;

  cz_sock_agent u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_node          (DUT_NODE),
      .i_remap         (remap),
      .i_link_up       (link_up),
      .i_closing       (closing),
      .o_closed        (closed),
      .i_req_rx_valid  (req_rx_valid),
      .i_req_rx_flit   (req_rx_flit),
      .o_req_credit_ret(req_credit_ret),
      .o_rspa_valid    (rspa_valid),
      .i_rspa_ready    (rspa_ready),
      .o_rspa_flit     (rspa_flit),
      .o_snp_valid     (snp_valid),
      .i_snp_ready     (snp_ready),
      .o_snp_flit      (snp_flit),
      .i_rspa_rx_valid (rspa_rx_valid),
      .o_rspa_rx_ready (rspa_rx_ready),
      .i_rspa_rx_flit  (rspa_rx_flit),
      .o_q_valid       (q_valid),
      .i_q_ready       (q_ready),
      .o_q_flit        (q_flit),
      .o_r_valid       (r_valid),
      .i_r_ready       (r_ready),
      .o_r_flit        (r_flit),
      .i_f_valid       (f_valid),
      .o_f_ready       (f_ready),
      .i_f_flit        (f_flit),
      .i_r_valid_in    (r_valid_in),
      .o_r_ready_in    (r_ready_in),
      .i_r_flit_in     (r_flit_in),
      .o_err_valid     (err_valid),
      .o_err           (err)
  );

  `include "tb_sock_agent_model.svh"
  `include "tb_sock_agent_tests.svh"

  // Remap table: a fixed permutation that never names node K-1
  initial begin
    for (int i = 0; i < MAX_NODES; i++) begin
      remap[i] = 6'((i * 37 + 11) % MAX_NODES);
      if (remap[i] == DUT_NODE) begin
        remap[i] = 6'(DUT_NODE + 1);
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Models, in a fixed order each cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      cycle++;
      model_step();
    end
  end

  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $fatal(1, "TEST FAILED: cycle limit of %0d reached, %0d requests and %0d snoops open",
             cycle_limit, far_open(), snoops_open());
    end
    if (rst_n && cycle - last_progress > idle_limit) begin
      $fatal(
          1,
          "TEST FAILED: watchdog, no progress for %0d cycles at cycle %0d, %0d requests and %0d snoops open",
          idle_limit, cycle, far_open(), snoops_open());
    end
  end

  task automatic get_settings();
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 2000;
    if (!$value$plusargs("SNOOPS=%d", num_snoops)) num_snoops = 600;
    if (!$value$plusargs("REQ_PCT=%d", req_pct)) req_pct = 40;
    if (!$value$plusargs("SNOOP_PCT=%d", snoop_pct)) snoop_pct = 15;
    if (!$value$plusargs("DATA_PCT=%d", data_pct)) data_pct = 35;
    if (!$value$plusargs("Q_READY_PCT=%d", q_ready_pct)) q_ready_pct = 70;
    if (!$value$plusargs("R_READY_PCT=%d", r_ready_pct)) r_ready_pct = 70;
    if (!$value$plusargs("RSPA_READY_PCT=%d", rspa_ready_pct)) rspa_ready_pct = 70;
    if (!$value$plusargs("SNP_READY_PCT=%d", snp_ready_pct)) snp_ready_pct = 70;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 15;
    if (!$value$plusargs("NET_LAT=%d", net_lat_max)) net_lat_max = 40;
    if (!$value$plusargs("LINK_LAT=%d", link_lat_max)) link_lat_max = 30;
    if (!$value$plusargs("ACK_MAX=%d", ack_max)) ack_max = 4;
    if (!$value$plusargs("ERR_PCT=%d", err_pct)) err_pct = 5;
    if (!$value$plusargs("NOCOPY_PCT=%d", nocopy_pct)) nocopy_pct = 15;
    if (!$value$plusargs("SAME_LINE_PCT=%d", same_line_pct)) same_line_pct = 10;
    if (!$value$plusargs("LINK_DOWNS=%d", num_link_downs)) num_link_downs = 0;
    if (!$value$plusargs("RESETS=%d", num_resets)) num_resets = 0;
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "random";
    if (!$value$plusargs("IDLE_LIMIT=%d", idle_limit)) idle_limit = 5000;
    if (!$value$plusargs("CYCLE_LIMIT=%d", cycle_limit)) cycle_limit = 400000;
  endtask

  initial begin
    get_settings();
    error_count = 0;
    cycle = 0;
    last_progress = 0;
    model_init();
    generating = 1;
    snooping = 1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    release_reset();
    run_scenario(scenario);
    final_checks();
    print_cover();
    $display("sock_agent: %0d requests and %0d snoops completed, %0d cycles", reqs_done,
             snoops_done, cycle);
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", error_count);
    end
    $finish;
  end

endmodule
