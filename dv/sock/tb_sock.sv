// Two-socket testbench: two fabrics joined through the PHY model
module tb_sock #(
    parameter int unsigned K = 2,
    parameter int unsigned LINK_DELAY = 8
);
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import cz_tb_pkg::*;
  import cz_sock_tb_pkg::*;

  localparam int unsigned TILES = K * K;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  cz_sock_phy_if u_phy_ctl ();

  // Link ports by socket
  logic                              tx_valid [2];
  cz_sock_class_e                    tx_class [2];
  cz_flit_t                          tx_flit  [2];
  logic                        [2:0] tx_credit[2];
  logic                              rx_valid [2];
  cz_sock_class_e                    rx_class [2];
  cz_flit_t                          rx_flit  [2];
  logic                        [2:0] rx_credit[2];
  logic                              rst_n    [2];

  virtual cz_tb_ctl_if               ctl_vif  [2];
  virtual cz_tb_l2_if                l2_vif   [2] [      TILES];
  virtual cz_tb_axi_if #(1'b1)       mem_vif  [2] [NUM_BRIDGES];
  virtual cz_tb_axi_if #(1'b0)       dma_vif  [2];
  virtual cz_tb_apb_if               apb_vif  [2];

  for (genvar s = 0; s < 2; s++) begin : g_sock
    cz_tb_ctl_if u_ctl (.clk(clk));
    assign rst_n[s] = u_ctl.rst_n;
    initial ctl_vif[s] = u_ctl;

    logic         l2_req_valid  [TILES];
    logic         l2_req_ready  [TILES];
    cz_l2_req_t   l2_req        [TILES];
    logic         l2_fill_valid [TILES];
    logic         l2_fill_ready [TILES];
    cz_l2_fill_t  l2_fill       [TILES];
    logic         l2_probe_valid[TILES];
    logic         l2_probe_ready[TILES];
    cz_l2_probe_t l2_probe      [TILES];
    logic         l2_presp_valid[TILES];
    logic         l2_presp_ready[TILES];
    cz_l2_presp_t l2_presp      [TILES];

    for (genvar t = 0; t < TILES; t++) begin : g_tile
      cz_tb_l2_if u_l2 (
          .clk  (clk),
          .rst_n(rst_n[s])
      );
      assign l2_req_valid[t]   = u_l2.req_valid;
      assign u_l2.req_ready    = l2_req_ready[t];
      assign l2_req[t]         = u_l2.req;
      assign u_l2.fill_valid   = l2_fill_valid[t];
      assign l2_fill_ready[t]  = u_l2.fill_ready;
      assign u_l2.fill         = l2_fill[t];
      assign u_l2.probe_valid  = l2_probe_valid[t];
      assign l2_probe_ready[t] = u_l2.probe_ready;
      assign u_l2.probe        = l2_probe[t];
      assign l2_presp_valid[t] = u_l2.presp_valid;
      assign u_l2.presp_ready  = l2_presp_ready[t];
      assign l2_presp[t]       = u_l2.presp;
      initial l2_vif[s][t] = u_l2;
    end

    logic       mem_aw_valid[NUM_BRIDGES];
    logic       mem_aw_ready[NUM_BRIDGES];
    cz_axi_ax_t mem_aw      [NUM_BRIDGES];
    logic       mem_w_valid [NUM_BRIDGES];
    logic       mem_w_ready [NUM_BRIDGES];
    cz_axi_w_t  mem_w       [NUM_BRIDGES];
    logic       mem_b_valid [NUM_BRIDGES];
    logic       mem_b_ready [NUM_BRIDGES];
    cz_axi_b_t  mem_b       [NUM_BRIDGES];
    logic       mem_ar_valid[NUM_BRIDGES];
    logic       mem_ar_ready[NUM_BRIDGES];
    cz_axi_ax_t mem_ar      [NUM_BRIDGES];
    logic       mem_r_valid [NUM_BRIDGES];
    logic       mem_r_ready [NUM_BRIDGES];
    cz_axi_r_t  mem_r       [NUM_BRIDGES];

    for (genvar b = 0; b < NUM_BRIDGES; b++) begin : g_bridge
      cz_tb_axi_if #(
          .DUT_MASTER(1'b1)
      ) u_mem (
          .clk  (clk),
          .rst_n(rst_n[s])
      );
      assign u_mem.aw_valid  = mem_aw_valid[b];
      assign mem_aw_ready[b] = u_mem.aw_ready;
      assign u_mem.aw        = mem_aw[b];
      assign u_mem.w_valid   = mem_w_valid[b];
      assign mem_w_ready[b]  = u_mem.w_ready;
      assign u_mem.w         = mem_w[b];
      assign mem_b_valid[b]  = u_mem.b_valid;
      assign u_mem.b_ready   = mem_b_ready[b];
      assign mem_b[b]        = u_mem.b;
      assign u_mem.ar_valid  = mem_ar_valid[b];
      assign mem_ar_ready[b] = u_mem.ar_ready;
      assign u_mem.ar        = mem_ar[b];
      assign mem_r_valid[b]  = u_mem.r_valid;
      assign u_mem.r_ready   = mem_r_ready[b];
      assign mem_r[b]        = u_mem.r;
      initial mem_vif[s][b] = u_mem;
    end

    cz_tb_axi_if #(
        .DUT_MASTER(1'b0)
    ) u_dma (
        .clk  (clk),
        .rst_n(rst_n[s])
    );
    cz_tb_apb_if u_apb (
        .clk  (clk),
        .rst_n(rst_n[s])
    );
    initial dma_vif[s] = u_dma;
    initial apb_vif[s] = u_apb;

    // A build with a small proxy directory names its size by a define,
    // because the default build's fabric has no such parameter to pass
    cz_fabric #(
`ifdef CZ_TB_SOCK_DIR_SETS
        .SOCK_DIR_SETS(`CZ_TB_SOCK_DIR_SETS),
`endif
        .K            (K),
        .LINK_DELAY   (LINK_DELAY)
    ) u_dut (
        .i_clk           (clk),
        .i_rst_n         (rst_n[s]),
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
        .o_mem_aw_valid  (mem_aw_valid),
        .i_mem_aw_ready  (mem_aw_ready),
        .o_mem_aw        (mem_aw),
        .o_mem_w_valid   (mem_w_valid),
        .i_mem_w_ready   (mem_w_ready),
        .o_mem_w         (mem_w),
        .i_mem_b_valid   (mem_b_valid),
        .o_mem_b_ready   (mem_b_ready),
        .i_mem_b         (mem_b),
        .o_mem_ar_valid  (mem_ar_valid),
        .i_mem_ar_ready  (mem_ar_ready),
        .o_mem_ar        (mem_ar),
        .i_mem_r_valid   (mem_r_valid),
        .o_mem_r_ready   (mem_r_ready),
        .i_mem_r         (mem_r),
        .i_dma_aw_valid  (u_dma.aw_valid),
        .o_dma_aw_ready  (u_dma.aw_ready),
        .i_dma_aw        (u_dma.aw),
        .i_dma_w_valid   (u_dma.w_valid),
        .o_dma_w_ready   (u_dma.w_ready),
        .i_dma_w         (u_dma.w),
        .o_dma_b_valid   (u_dma.b_valid),
        .i_dma_b_ready   (u_dma.b_ready),
        .o_dma_b         (u_dma.b),
        .i_dma_ar_valid  (u_dma.ar_valid),
        .o_dma_ar_ready  (u_dma.ar_ready),
        .i_dma_ar        (u_dma.ar),
        .o_dma_r_valid   (u_dma.r_valid),
        .i_dma_r_ready   (u_dma.r_ready),
        .o_dma_r         (u_dma.r),
        .i_apb_psel      (u_apb.psel),
        .i_apb_penable   (u_apb.penable),
        .i_apb_pwrite    (u_apb.pwrite),
        .i_apb_paddr     (u_apb.paddr),
        .i_apb_pwdata    (u_apb.pwdata),
        .o_apb_prdata    (u_apb.prdata),
        .o_apb_pready    (u_apb.pready),
        .o_apb_pslverr   (u_apb.pslverr),
        .o_irq           (u_apb.irq),
        .i_socket        (u_phy_ctl.strap[s]),
        .o_sock_tx_valid (tx_valid[s]),
        .o_sock_tx_class (tx_class[s]),
        .o_sock_tx_flit  (tx_flit[s]),
        .i_sock_tx_credit(tx_credit[s]),
        .i_sock_rx_valid (rx_valid[s]),
        .i_sock_rx_class (rx_class[s]),
        .i_sock_rx_flit  (rx_flit[s]),
        .o_sock_rx_credit(rx_credit[s])
    );
  end

  cz_sock_phy #(
      .LINK_DELAY(LINK_DELAY)
  ) u_phy (
      .clk         (clk),
      .rst0_n      (rst_n[0]),
      .rst1_n      (rst_n[1]),
      .s0_tx_valid (tx_valid[0]),
      .s0_tx_class (tx_class[0]),
      .s0_tx_flit  (tx_flit[0]),
      .s0_tx_credit(tx_credit[0]),
      .s0_rx_valid (rx_valid[0]),
      .s0_rx_class (rx_class[0]),
      .s0_rx_flit  (rx_flit[0]),
      .s0_rx_credit(rx_credit[0]),
      .s1_tx_valid (tx_valid[1]),
      .s1_tx_class (tx_class[1]),
      .s1_tx_flit  (tx_flit[1]),
      .s1_tx_credit(tx_credit[1]),
      .s1_rx_valid (rx_valid[1]),
      .s1_rx_class (rx_class[1]),
      .s1_rx_flit  (rx_flit[1]),
      .s1_rx_credit(rx_credit[1]),
      .ctl         (u_phy_ctl)
  );

  // Test program
  initial begin
    cz_sock_cfg   cfg;
    cz_sock_env   env;
    cz_sock_tests tests;
    cfg = new();
    cfg.load();
    #1;
    env = new(K, LINK_DELAY, cfg, u_phy_ctl);
    for (int s = 0; s < 2; s++) begin
      env.attach(s, ctl_vif[s], mem_vif[s], dma_vif[s], apb_vif[s]);
      for (int t = 0; t < int'(TILES); t++) env.side[s].l2[t].vif = l2_vif[s][t];
    end
    tests = new(env);
    fork
      env.run();
    join_none
    tests.run(cfg.test_name);
    if (env.errors() == 0) $display("TEST PASSED %s K=%0d", cfg.test_name, K);
    else $display("TEST FAILED %s K=%0d with %0d errors", cfg.test_name, K, env.errors());
    $finish;
  end
endmodule
