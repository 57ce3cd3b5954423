// cz_fabric's ports on the synthesized 2 by 2 netlist, for the netlist test
module cz_fabric #(
    parameter int unsigned K = 2,
    parameter int unsigned DIR_SETS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                 i_l2_req_valid  [K*K],
    output logic                 o_l2_req_ready  [K*K],
    input  cz_pkg::cz_l2_req_t   i_l2_req        [K*K],
    output logic                 o_l2_fill_valid [K*K],
    input  logic                 i_l2_fill_ready [K*K],
    output cz_pkg::cz_l2_fill_t  o_l2_fill       [K*K],
    output logic                 o_l2_probe_valid[K*K],
    input  logic                 i_l2_probe_ready[K*K],
    output cz_pkg::cz_l2_probe_t o_l2_probe      [K*K],
    input  logic                 i_l2_presp_valid[K*K],
    output logic                 o_l2_presp_ready[K*K],
    input  cz_pkg::cz_l2_presp_t i_l2_presp      [K*K],

    output logic               o_mem_aw_valid[4],
    input  logic               i_mem_aw_ready[4],
    output cz_pkg::cz_axi_ax_t o_mem_aw      [4],
    output logic               o_mem_w_valid [4],
    input  logic               i_mem_w_ready [4],
    output cz_pkg::cz_axi_w_t  o_mem_w       [4],
    input  logic               i_mem_b_valid [4],
    output logic               o_mem_b_ready [4],
    input  cz_pkg::cz_axi_b_t  i_mem_b       [4],
    output logic               o_mem_ar_valid[4],
    input  logic               i_mem_ar_ready[4],
    output cz_pkg::cz_axi_ax_t o_mem_ar      [4],
    input  logic               i_mem_r_valid [4],
    output logic               o_mem_r_ready [4],
    input  cz_pkg::cz_axi_r_t  i_mem_r       [4],

    input  logic               i_dma_aw_valid,
    output logic               o_dma_aw_ready,
    input  cz_pkg::cz_axi_ax_t i_dma_aw,
    input  logic               i_dma_w_valid,
    output logic               o_dma_w_ready,
    input  cz_pkg::cz_axi_w_t  i_dma_w,
    output logic               o_dma_b_valid,
    input  logic               i_dma_b_ready,
    output cz_pkg::cz_axi_b_t  o_dma_b,
    input  logic               i_dma_ar_valid,
    output logic               o_dma_ar_ready,
    input  cz_pkg::cz_axi_ax_t i_dma_ar,
    output logic               o_dma_r_valid,
    input  logic               i_dma_r_ready,
    output cz_pkg::cz_axi_r_t  o_dma_r,

    input  logic                              i_socket,
    output logic                              o_sock_tx_valid,
    output cz_sock_pkg::cz_sock_class_e       o_sock_tx_class,
    output cz_pkg::cz_flit_t                  o_sock_tx_flit,
    input  logic                        [2:0] i_sock_tx_credit,
    input  logic                              i_sock_rx_valid,
    input  cz_sock_pkg::cz_sock_class_e       i_sock_rx_class,
    input  cz_pkg::cz_flit_t                  i_sock_rx_flit,
    output logic                        [2:0] o_sock_rx_credit,

    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,
    output logic        o_irq
);

  import cz_pkg::*;

  localparam int unsigned TILES = K * K;
  localparam int unsigned BRIDGES = 4;
  localparam int unsigned REQ_W = $bits(cz_l2_req_t);
  localparam int unsigned FILL_W = $bits(cz_l2_fill_t);
  localparam int unsigned PROBE_W = $bits(cz_l2_probe_t);
  localparam int unsigned PRESP_W = $bits(cz_l2_presp_t);
  localparam int unsigned AX_W = $bits(cz_axi_ax_t);
  localparam int unsigned W_W = $bits(cz_axi_w_t);
  localparam int unsigned B_W = $bits(cz_axi_b_t);
  localparam int unsigned R_W = $bits(cz_axi_r_t);

  // The netlist was synthesized for one size only
  if (K != 2 || DIR_SETS != 64) begin : g_size_check
    $error(
        "cz_fabric netlist: built for K = 2 and DIR_SETS = 64, instantiated with K = %0d and DIR_SETS = %0d",
        K,
        DIR_SETS
    );
  end

  // Flattened buses; synthesis puts element 0 of an unpacked array in the
  // high bits
  logic [TILES-1:0] l2_req_valid;
  logic [TILES-1:0] l2_req_ready;
  logic [TILES*REQ_W-1:0] l2_req;
  logic [TILES-1:0] l2_fill_valid;
  logic [TILES-1:0] l2_fill_ready;
  logic [TILES*FILL_W-1:0] l2_fill;
  logic [TILES-1:0] l2_probe_valid;
  logic [TILES-1:0] l2_probe_ready;
  logic [TILES*PROBE_W-1:0] l2_probe;
  logic [TILES-1:0] l2_presp_valid;
  logic [TILES-1:0] l2_presp_ready;
  logic [TILES*PRESP_W-1:0] l2_presp;

  logic [BRIDGES-1:0] mem_aw_valid;
  logic [BRIDGES-1:0] mem_aw_ready;
  logic [BRIDGES*AX_W-1:0] mem_aw;
  logic [BRIDGES-1:0] mem_w_valid;
  logic [BRIDGES-1:0] mem_w_ready;
  logic [BRIDGES*W_W-1:0] mem_w;
  logic [BRIDGES-1:0] mem_b_valid;
  logic [BRIDGES-1:0] mem_b_ready;
  logic [BRIDGES*B_W-1:0] mem_b;
  logic [BRIDGES-1:0] mem_ar_valid;
  logic [BRIDGES-1:0] mem_ar_ready;
  logic [BRIDGES*AX_W-1:0] mem_ar;
  logic [BRIDGES-1:0] mem_r_valid;
  logic [BRIDGES-1:0] mem_r_ready;
  logic [BRIDGES*R_W-1:0] mem_r;

  for (genvar t = 0; t < TILES; t++) begin : g_tile
    localparam int unsigned SLOT = TILES - 1 - t;
    assign l2_req_valid[SLOT] = i_l2_req_valid[t];
    assign o_l2_req_ready[t] = l2_req_ready[SLOT];
    assign l2_req[SLOT*REQ_W+:REQ_W] = i_l2_req[t];
    assign o_l2_fill_valid[t] = l2_fill_valid[SLOT];
    assign l2_fill_ready[SLOT] = i_l2_fill_ready[t];
    assign o_l2_fill[t] = l2_fill[SLOT*FILL_W+:FILL_W];
    assign o_l2_probe_valid[t] = l2_probe_valid[SLOT];
    assign l2_probe_ready[SLOT] = i_l2_probe_ready[t];
    assign o_l2_probe[t] = l2_probe[SLOT*PROBE_W+:PROBE_W];
    assign l2_presp_valid[SLOT] = i_l2_presp_valid[t];
    assign o_l2_presp_ready[t] = l2_presp_ready[SLOT];
    assign l2_presp[SLOT*PRESP_W+:PRESP_W] = i_l2_presp[t];
  end

  for (genvar b = 0; b < BRIDGES; b++) begin : g_bridge
    localparam int unsigned SLOT = BRIDGES - 1 - b;
    assign o_mem_aw_valid[b] = mem_aw_valid[SLOT];
    assign mem_aw_ready[SLOT] = i_mem_aw_ready[b];
    assign o_mem_aw[b] = mem_aw[SLOT*AX_W+:AX_W];
    assign o_mem_w_valid[b] = mem_w_valid[SLOT];
    assign mem_w_ready[SLOT] = i_mem_w_ready[b];
    assign o_mem_w[b] = mem_w[SLOT*W_W+:W_W];
    assign mem_b_valid[SLOT] = i_mem_b_valid[b];
    assign o_mem_b_ready[b] = mem_b_ready[SLOT];
    assign mem_b[SLOT*B_W+:B_W] = i_mem_b[b];
    assign o_mem_ar_valid[b] = mem_ar_valid[SLOT];
    assign mem_ar_ready[SLOT] = i_mem_ar_ready[b];
    assign o_mem_ar[b] = mem_ar[SLOT*AX_W+:AX_W];
    assign mem_r_valid[SLOT] = i_mem_r_valid[b];
    assign o_mem_r_ready[b] = mem_r_ready[SLOT];
    assign mem_r[SLOT*R_W+:R_W] = i_mem_r[b];
  end

  cz_fabric_netlist u_netlist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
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
      .i_dma_aw_valid  (i_dma_aw_valid),
      .o_dma_aw_ready  (o_dma_aw_ready),
      .i_dma_aw        (i_dma_aw),
      .i_dma_w_valid   (i_dma_w_valid),
      .o_dma_w_ready   (o_dma_w_ready),
      .i_dma_w         (i_dma_w),
      .o_dma_b_valid   (o_dma_b_valid),
      .i_dma_b_ready   (i_dma_b_ready),
      .o_dma_b         (o_dma_b),
      .i_dma_ar_valid  (i_dma_ar_valid),
      .o_dma_ar_ready  (o_dma_ar_ready),
      .i_dma_ar        (i_dma_ar),
      .o_dma_r_valid   (o_dma_r_valid),
      .i_dma_r_ready   (i_dma_r_ready),
      .o_dma_r         (o_dma_r),
      .i_socket        (i_socket),
      .o_sock_tx_valid (o_sock_tx_valid),
      .o_sock_tx_class (o_sock_tx_class),
      .o_sock_tx_flit  (o_sock_tx_flit),
      .i_sock_tx_credit(i_sock_tx_credit),
      .i_sock_rx_valid (i_sock_rx_valid),
      .i_sock_rx_class (i_sock_rx_class),
      .i_sock_rx_flit  (i_sock_rx_flit),
      .o_sock_rx_credit(o_sock_rx_credit),
      .i_apb_psel      (i_apb_psel),
      .i_apb_penable   (i_apb_penable),
      .i_apb_pwrite    (i_apb_pwrite),
      .i_apb_paddr     (i_apb_paddr),
      .i_apb_pwdata    (i_apb_pwdata),
      .o_apb_prdata    (o_apb_prdata),
      .o_apb_pready    (o_apb_pready),
      .o_apb_pslverr   (o_apb_pslverr),
      .o_irq           (o_irq)
  );

endmodule
