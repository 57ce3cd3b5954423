// Top-level testbench of cz_fabric
module tb_top #(
    parameter int unsigned K = 2,
    parameter int unsigned DIR_SETS = cz_pkg::DIR_SETS,
    parameter bit DIE_MONITOR = 1'b0
);
  import cz_pkg::*;
  import cz_tb_pkg::*;

  localparam int unsigned TILES = K * K;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cz_tb_ctl_if u_ctl (.clk(clk));
  assign rst_n = u_ctl.rst_n;

  // L2 ports
  logic                        l2_req_valid  [      TILES];
  logic                        l2_req_ready  [      TILES];
  cz_l2_req_t                  l2_req        [      TILES];
  logic                        l2_fill_valid [      TILES];
  logic                        l2_fill_ready [      TILES];
  cz_l2_fill_t                 l2_fill       [      TILES];
  logic                        l2_probe_valid[      TILES];
  logic                        l2_probe_ready[      TILES];
  cz_l2_probe_t                l2_probe      [      TILES];
  logic                        l2_presp_valid[      TILES];
  logic                        l2_presp_ready[      TILES];
  cz_l2_presp_t                l2_presp      [      TILES];
  virtual cz_tb_l2_if          l2_vif        [      TILES];

  // Memory ports
  logic                        mem_aw_valid  [NUM_BRIDGES];
  logic                        mem_aw_ready  [NUM_BRIDGES];
  cz_axi_ax_t                  mem_aw        [NUM_BRIDGES];
  logic                        mem_w_valid   [NUM_BRIDGES];
  logic                        mem_w_ready   [NUM_BRIDGES];
  cz_axi_w_t                   mem_w         [NUM_BRIDGES];
  logic                        mem_b_valid   [NUM_BRIDGES];
  logic                        mem_b_ready   [NUM_BRIDGES];
  cz_axi_b_t                   mem_b         [NUM_BRIDGES];
  logic                        mem_ar_valid  [NUM_BRIDGES];
  logic                        mem_ar_ready  [NUM_BRIDGES];
  cz_axi_ax_t                  mem_ar        [NUM_BRIDGES];
  logic                        mem_r_valid   [NUM_BRIDGES];
  logic                        mem_r_ready   [NUM_BRIDGES];
  cz_axi_r_t                   mem_r         [NUM_BRIDGES];
  virtual cz_tb_axi_if #(1'b1) mem_vif       [NUM_BRIDGES];

  for (genvar t = 0; t < TILES; t++) begin : g_tile
    cz_tb_l2_if u_l2 (
        .clk  (clk),
        .rst_n(rst_n)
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
    initial l2_vif[t] = u_l2;
  end

  for (genvar b = 0; b < NUM_BRIDGES; b++) begin : g_bridge
    cz_tb_axi_if #(
        .DUT_MASTER(1'b1)
    ) u_mem (
        .clk  (clk),
        .rst_n(rst_n)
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
    initial mem_vif[b] = u_mem;
  end

  cz_tb_axi_if #(
      .DUT_MASTER(1'b0)
  ) u_dma (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cz_tb_apb_if u_apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Link port, tied off apart from its two outputs with a reset value
  logic       sock_tx_valid;
  logic [2:0] sock_rx_credit;
  assign u_ctl.sock_tx_valid = sock_tx_valid;

  cz_fabric #(
      .K       (K),
      .DIR_SETS(DIR_SETS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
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
      .i_socket        (1'b0),
      .o_sock_tx_valid (sock_tx_valid),
      .o_sock_tx_class (),
      .o_sock_tx_flit  (),
      .i_sock_tx_credit('0),
      .i_sock_rx_valid (1'b0),
      .i_sock_rx_class (cz_sock_pkg::SCLASS_REQ),
      .i_sock_rx_flit  ('0),
      .o_sock_rx_credit(sock_rx_credit),
      .i_apb_psel      (u_apb.psel),
      .i_apb_penable   (u_apb.penable),
      .i_apb_pwrite    (u_apb.pwrite),
      .i_apb_paddr     (u_apb.paddr),
      .i_apb_pwdata    (u_apb.pwdata),
      .o_apb_prdata    (u_apb.prdata),
      .o_apb_pready    (u_apb.pready),
      .o_apb_pslverr   (u_apb.pslverr),
      .o_irq           (u_apb.irq)
  );

  cz_tb_reset_pins #(
      .TILES(TILES)
  ) u_reset_pins (
      .clk           (clk),
      .rst_n         (rst_n),
      .l2_req_valid  (l2_req_valid),
      .l2_req_ready  (l2_req_ready),
      .l2_fill_valid (l2_fill_valid),
      .l2_fill_ready (l2_fill_ready),
      .l2_probe_valid(l2_probe_valid),
      .l2_probe_ready(l2_probe_ready),
      .l2_presp_valid(l2_presp_valid),
      .l2_presp_ready(l2_presp_ready),
      .mem_aw_valid  (mem_aw_valid),
      .mem_aw_ready  (mem_aw_ready),
      .mem_w_valid   (mem_w_valid),
      .mem_w_ready   (mem_w_ready),
      .mem_b_valid   (mem_b_valid),
      .mem_b_ready   (mem_b_ready),
      .mem_ar_valid  (mem_ar_valid),
      .mem_ar_ready  (mem_ar_ready),
      .mem_r_valid   (mem_r_valid),
      .mem_r_ready   (mem_r_ready),
      .dma_aw_valid  (u_dma.aw_valid),
      .dma_aw_ready  (u_dma.aw_ready),
      .dma_w_valid   (u_dma.w_valid),
      .dma_w_ready   (u_dma.w_ready),
      .dma_b_valid   (u_dma.b_valid),
      .dma_b_ready   (u_dma.b_ready),
      .dma_ar_valid  (u_dma.ar_valid),
      .dma_ar_ready  (u_dma.ar_ready),
      .dma_r_valid   (u_dma.r_valid),
      .dma_r_ready   (u_dma.r_ready),
      .apb_psel      (u_apb.psel),
      .apb_penable   (u_apb.penable),
      .apb_pready    (u_apb.pready),
      .irq           (u_apb.irq),
      .sock_tx_valid (sock_tx_valid),
      .sock_rx_credit(sock_rx_credit)
  );

  // Dead-router junk and the hop monitor, left out where unused because
  // they slow the simulation. The netlist build has none of the RTL names
  // they reach into, and Verilator resolves those names even in a branch
  // that is not built, so the netlist build leaves them out as text.
`ifndef CZ_NETLIST
  if (DIE_MONITOR) begin : g_die
    `include "cz_tb_top_die.svh"
  end
`endif

  // ReadOnce heads handed to each home by its NI. Sampled on the falling
  // edge, where the handshake of the next rising edge is settled. The
  // netlist build has no NI by name, so it leaves the count out, and its
  // tests do not ask for +dma_line_once.
`ifndef CZ_NETLIST
  for (genvar y = 0; y < K; y++) begin : g_ro_row
    for (genvar x = 0; x < K; x++) begin : g_ro_col
      always @(negedge clk) begin
        cz_flit_t flit;
        cz_hdr_t  header;
        flit = u_dut.g_row[y].g_col[x].u_tile.u_ni.o_home_q_flit;
        if (rst_n === 1'b1 && u_dut.g_row[y].g_col[x].u_tile.u_ni.o_home_q_valid === 1'b1 &&
            u_dut.g_row[y].g_col[x].u_tile.u_ni.i_home_q_ready === 1'b1 && flit.head === 1'b1) begin
          header = cz_hdr_t'(flit.payload);
          if (header.msg == MSG_READONCE) cz_tb_pkg::readonce_seen(header.line);
        end
      end
    end
  end
`endif

  // Directory rows and planted directory errors. The netlist build has no
  // RAM backdoor.
`ifndef CZ_NETLIST
  `include "cz_tb_top_dir.svh"
`endif

  initial cz_tb_pkg::dir_sets = DIR_SETS;

  // Test program
  initial begin
    cz_tb_cfg   cfg;
    cz_tb_env   env;
    cz_tb_tests_meet tests;
    cfg = new();
    cfg.load();
    #1;
    env = new(K, cfg, u_ctl, mem_vif, u_dma, u_apb);
    foreach (l2_vif[t]) env.l2[t].vif = l2_vif[t];
    tests = new(env);
    fork
      env.run();
    join_none
    tests.run(cfg.test_name);
    if (env.rm.errors == 0) $display("TEST PASSED %s K=%0d", cfg.test_name, K);
    else $display("TEST FAILED %s K=%0d with %0d errors", cfg.test_name, K, env.rm.errors);
    $finish;
  end
endmodule
