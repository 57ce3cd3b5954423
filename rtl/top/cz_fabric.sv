// Carrizozo-DIR coherence fabric: a K by K mesh of tiles, the register
// block beside it, four memory bridges on the west and east edges, the
// DMA port at node 0 and the link to another socket at node K-1. Links
// between neighbours are plain wires here; each receiver masks what it
// takes with its own link-good bit.
module cz_fabric #(
    parameter int unsigned K = 8,
    parameter int unsigned DIR_SETS = cz_pkg::DIR_SETS,
    parameter int unsigned SOCK_DIR_SETS = DIR_SETS,
    parameter int unsigned LINK_DELAY = cz_sock_pkg::LINK_DELAY_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // L2 ports, index = row-major tile index y*K + x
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

    // Memory AXI masters, index = bridge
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

    // DMA AXI slave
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

    // Link to the other socket, and this socket's number
    input  logic                              i_socket,
    output logic                              o_sock_tx_valid,
    output cz_sock_pkg::cz_sock_class_e       o_sock_tx_class,
    output cz_pkg::cz_flit_t                  o_sock_tx_flit,
    input  logic                        [2:0] i_sock_tx_credit,
    input  logic                              i_sock_rx_valid,
    input  cz_sock_pkg::cz_sock_class_e       i_sock_rx_class,
    input  cz_pkg::cz_flit_t                  i_sock_rx_flit,
    output logic                        [2:0] o_sock_rx_credit,

    // APB3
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

  // Configuration and status
  cz_cfg_bus_t cfg;
  logic rb_valid;
  logic [5:0] rb_node;
  logic [3:0] rb_reg;
  logic [MAX_NODES-1:0][31:0] rb_data;
  logic [MAX_NODES-1:0] err_sum;
  logic [MAX_NODES-1:0] err_lost;
  logic [MAX_NODES-1:0] unreach_sum;
  logic [MAX_NODES-1:0] wave_done;

  // Reach vectors by tile index
  logic [MAX_NODES-1:0] reach[TILES];

  // Links by tile index and direction: what leaves a tile toward d
  cz_link_t req_link[TILES][4];
  cz_credit_t req_credit[TILES][4];
  cz_link_t rsp_link[TILES][4];
  cz_credit_t rsp_credit[TILES][4];

  // Memory ports by tile; only bridge tiles drive theirs
  logic tile_aw_valid[TILES];
  cz_axi_ax_t tile_aw[TILES];
  logic tile_w_valid[TILES];
  cz_axi_w_t tile_w[TILES];
  logic tile_b_ready[TILES];
  logic tile_ar_valid[TILES];
  cz_axi_ax_t tile_ar[TILES];
  logic tile_r_ready[TILES];

  // DMA port outputs by tile; only the I/O tile drives them, and builds
  // without the I/O port read none of them
  /* verilator lint_off UNUSEDSIGNAL */
  logic tile_dma_aw_ready[TILES];
  logic tile_dma_w_ready[TILES];
  logic tile_dma_b_valid[TILES];
  cz_axi_b_t tile_dma_b[TILES];
  logic tile_dma_ar_ready[TILES];
  logic tile_dma_r_valid[TILES];
  cz_axi_r_t tile_dma_r[TILES];
  /* verilator lint_on UNUSEDSIGNAL */

  cz_csr #(
      .K(K)
  ) u_csr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_socket     (i_socket),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pready (o_apb_pready),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq        (o_irq),
      .o_cfg        (cfg),
      .o_rb_valid   (rb_valid),
      .o_rb_node    (rb_node),
      .o_rb_reg     (rb_reg),
      .i_rb_data    (rb_data),
      .i_err_sum    (err_sum),
      .i_err_lost   (err_lost),
      .i_unreach_sum(unreach_sum),
      .i_wave_done  (wave_done)
  );

  // Positions that hold no tile read as dead
  for (genvar n = 0; n < MAX_NODES; n++) begin : g_node_pad
    if ((n % 8) >= K || (n / 8) >= K) begin : g_pad
      assign rb_data[n] = '0;
      assign err_sum[n] = 1'b0;
      assign err_lost[n] = 1'b0;
      assign unreach_sum[n] = 1'b0;
      assign wave_done[n] = 1'b1;
    end
  end

  for (genvar y = 0; y < K; y++) begin : g_row
    for (genvar x = 0; x < K; x++) begin : g_col
      localparam int unsigned T = y * K + x;
      localparam int unsigned N = 8 * y + x;
      localparam int unsigned BRIDGE = bridge_at(x, y);
      localparam bit IS_BRIDGE = BRIDGE < NUM_BRIDGES;
      // Tiles that are not bridges, and all but tile 0 for the DMA port
      // and node K-1 for the link, get zeros on those ports, so that no
      // port fans out to tiles that ignore it
      localparam int unsigned PORT = IS_BRIDGE ? BRIDGE : 0;
      localparam bit IS_SOCK = N == K - 1;

      // Every ready and valid toward the L2s, the memory slaves and the DMA
      // master is gated with reset here at the pins and not in the units, so
      // that i_rst_n does not have to cross a tile on its way to an output
      logic l2_req_ready;
      logic l2_fill_valid;
      logic l2_probe_valid;
      logic l2_presp_ready;

      // Link outputs of a tile; only node K-1 drives them
      /* verilator lint_off UNUSEDSIGNAL */
      logic sock_tx_valid;
      cz_sock_pkg::cz_sock_class_e sock_tx_class;
      cz_flit_t sock_tx_flit;
      logic [2:0] sock_rx_credit;
      /* verilator lint_on UNUSEDSIGNAL */

      cz_link_t in_req_link[4];
      cz_credit_t in_req_credit[4];
      cz_link_t in_rsp_link[4];
      cz_credit_t in_rsp_credit[4];
      logic [MAX_NODES-1:0] in_reach[4];

      // Neighbours: north is row-1, east col+1, south row+1, west col-1
      if (y > 0) begin : g_north
        assign in_req_link[DIR_NORTH] = req_link[T-K][DIR_SOUTH];
        assign in_req_credit[DIR_NORTH] = req_credit[T-K][DIR_SOUTH];
        assign in_rsp_link[DIR_NORTH] = rsp_link[T-K][DIR_SOUTH];
        assign in_rsp_credit[DIR_NORTH] = rsp_credit[T-K][DIR_SOUTH];
        assign in_reach[DIR_NORTH] = reach[T-K];
      end else begin : g_north_edge
        assign in_req_link[DIR_NORTH] = '0;
        assign in_req_credit[DIR_NORTH] = '0;
        assign in_rsp_link[DIR_NORTH] = '0;
        assign in_rsp_credit[DIR_NORTH] = '0;
        assign in_reach[DIR_NORTH] = '0;
      end

      if (x < K - 1) begin : g_east
        assign in_req_link[DIR_EAST] = req_link[T+1][DIR_WEST];
        assign in_req_credit[DIR_EAST] = req_credit[T+1][DIR_WEST];
        assign in_rsp_link[DIR_EAST] = rsp_link[T+1][DIR_WEST];
        assign in_rsp_credit[DIR_EAST] = rsp_credit[T+1][DIR_WEST];
        assign in_reach[DIR_EAST] = reach[T+1];
      end else begin : g_east_edge
        assign in_req_link[DIR_EAST] = '0;
        assign in_req_credit[DIR_EAST] = '0;
        assign in_rsp_link[DIR_EAST] = '0;
        assign in_rsp_credit[DIR_EAST] = '0;
        assign in_reach[DIR_EAST] = '0;
      end

      if (y < K - 1) begin : g_south
        assign in_req_link[DIR_SOUTH] = req_link[T+K][DIR_NORTH];
        assign in_req_credit[DIR_SOUTH] = req_credit[T+K][DIR_NORTH];
        assign in_rsp_link[DIR_SOUTH] = rsp_link[T+K][DIR_NORTH];
        assign in_rsp_credit[DIR_SOUTH] = rsp_credit[T+K][DIR_NORTH];
        assign in_reach[DIR_SOUTH] = reach[T+K];
      end else begin : g_south_edge
        assign in_req_link[DIR_SOUTH] = '0;
        assign in_req_credit[DIR_SOUTH] = '0;
        assign in_rsp_link[DIR_SOUTH] = '0;
        assign in_rsp_credit[DIR_SOUTH] = '0;
        assign in_reach[DIR_SOUTH] = '0;
      end

      if (x > 0) begin : g_west
        assign in_req_link[DIR_WEST] = req_link[T-1][DIR_EAST];
        assign in_req_credit[DIR_WEST] = req_credit[T-1][DIR_EAST];
        assign in_rsp_link[DIR_WEST] = rsp_link[T-1][DIR_EAST];
        assign in_rsp_credit[DIR_WEST] = rsp_credit[T-1][DIR_EAST];
        assign in_reach[DIR_WEST] = reach[T-1];
      end else begin : g_west_edge
        assign in_req_link[DIR_WEST] = '0;
        assign in_req_credit[DIR_WEST] = '0;
        assign in_rsp_link[DIR_WEST] = '0;
        assign in_rsp_credit[DIR_WEST] = '0;
        assign in_reach[DIR_WEST] = '0;
      end

      cz_tile #(
          .K            (K),
          .IS_BRIDGE    (IS_BRIDGE),
          .IS_IO        (T == 0),
          .IS_SOCK      (IS_SOCK),
          .DIR_SETS     (DIR_SETS),
          .SOCK_DIR_SETS(SOCK_DIR_SETS),
          .LINK_DELAY   (LINK_DELAY)
      ) u_tile (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_node          (cz_node_t'(N)),
          .i_socket        (i_socket),
          .i_cfg           (cfg),
          .i_rb_valid      (rb_valid),
          .i_rb_node       (rb_node),
          .i_rb_reg        (rb_reg),
          .o_rb_data       (rb_data[N]),
          .o_err_sum       (err_sum[N]),
          .o_err_lost      (err_lost[N]),
          .o_unreach_sum   (unreach_sum[N]),
          .o_wave_done     (wave_done[N]),
          .o_reach         (reach[T]),
          .i_nbr_reach     (in_reach),
          .i_req_link      (in_req_link),
          .o_req_credit    (req_credit[T]),
          .o_req_link      (req_link[T]),
          .i_req_credit    (in_req_credit),
          .i_rsp_link      (in_rsp_link),
          .o_rsp_credit    (rsp_credit[T]),
          .o_rsp_link      (rsp_link[T]),
          .i_rsp_credit    (in_rsp_credit),
          .i_l2_req_valid  (i_l2_req_valid[T]),
          .o_l2_req_ready  (l2_req_ready),
          .i_l2_req        (i_l2_req[T]),
          .o_l2_fill_valid (l2_fill_valid),
          .i_l2_fill_ready (i_l2_fill_ready[T]),
          .o_l2_fill       (o_l2_fill[T]),
          .o_l2_probe_valid(l2_probe_valid),
          .i_l2_probe_ready(i_l2_probe_ready[T]),
          .o_l2_probe      (o_l2_probe[T]),
          .i_l2_presp_valid(i_l2_presp_valid[T]),
          .o_l2_presp_ready(l2_presp_ready),
          .i_l2_presp      (i_l2_presp[T]),
          .o_mem_aw_valid  (tile_aw_valid[T]),
          .i_mem_aw_ready  (IS_BRIDGE ? i_mem_aw_ready[PORT] : '0),
          .o_mem_aw        (tile_aw[T]),
          .o_mem_w_valid   (tile_w_valid[T]),
          .i_mem_w_ready   (IS_BRIDGE ? i_mem_w_ready[PORT] : '0),
          .o_mem_w         (tile_w[T]),
          .i_mem_b_valid   (IS_BRIDGE && i_mem_b_valid[PORT]),
          .o_mem_b_ready   (tile_b_ready[T]),
          .i_mem_b         (IS_BRIDGE ? i_mem_b[PORT] : '0),
          .o_mem_ar_valid  (tile_ar_valid[T]),
          .i_mem_ar_ready  (IS_BRIDGE ? i_mem_ar_ready[PORT] : '0),
          .o_mem_ar        (tile_ar[T]),
          .i_mem_r_valid   (IS_BRIDGE && i_mem_r_valid[PORT]),
          .o_mem_r_ready   (tile_r_ready[T]),
          .i_mem_r         (IS_BRIDGE ? i_mem_r[PORT] : '0),
          .i_dma_aw_valid  (T == 0 ? i_dma_aw_valid : '0),
          .o_dma_aw_ready  (tile_dma_aw_ready[T]),
          .i_dma_aw        (T == 0 ? i_dma_aw : '0),
          .i_dma_w_valid   (T == 0 ? i_dma_w_valid : '0),
          .o_dma_w_ready   (tile_dma_w_ready[T]),
          .i_dma_w         (T == 0 ? i_dma_w : '0),
          .o_dma_b_valid   (tile_dma_b_valid[T]),
          .i_dma_b_ready   (T == 0 ? i_dma_b_ready : '0),
          .o_dma_b         (tile_dma_b[T]),
          .i_dma_ar_valid  (T == 0 ? i_dma_ar_valid : '0),
          .o_dma_ar_ready  (tile_dma_ar_ready[T]),
          .i_dma_ar        (T == 0 ? i_dma_ar : '0),
          .o_dma_r_valid   (tile_dma_r_valid[T]),
          .i_dma_r_ready   (T == 0 ? i_dma_r_ready : '0),
          .o_dma_r         (tile_dma_r[T]),
          .o_sock_tx_valid (sock_tx_valid),
          .o_sock_tx_class (sock_tx_class),
          .o_sock_tx_flit  (sock_tx_flit),
          .i_sock_tx_credit(IS_SOCK ? i_sock_tx_credit : '0),
          .i_sock_rx_valid (IS_SOCK && i_sock_rx_valid),
          .i_sock_rx_class (IS_SOCK ? i_sock_rx_class : cz_sock_pkg::SCLASS_REQ),
          .i_sock_rx_flit  (IS_SOCK ? i_sock_rx_flit : '0),
          .o_sock_rx_credit(sock_rx_credit)
      );

      assign o_l2_req_ready[T]   = l2_req_ready && i_rst_n;
      assign o_l2_fill_valid[T]  = l2_fill_valid && i_rst_n;
      assign o_l2_probe_valid[T] = l2_probe_valid && i_rst_n;
      assign o_l2_presp_ready[T] = l2_presp_ready && i_rst_n;

      // The link port leaves from registers that reset at the first edge,
      // so its valid is not gated here
      if (IS_SOCK) begin : g_sock_port
        assign o_sock_tx_valid  = sock_tx_valid;
        assign o_sock_tx_class  = sock_tx_class;
        assign o_sock_tx_flit   = sock_tx_flit;
        assign o_sock_rx_credit = sock_rx_credit;
      end
    end
  end

  // Bridge b sits at cz_bridge_node(K, b)
  for (genvar b = 0; b < NUM_BRIDGES; b++) begin : g_bridge_port
    localparam cz_node_t BN = cz_bridge_node(K, 2'(b));
    localparam int unsigned BT = int'(BN.y) * K + int'(BN.x);
    assign o_mem_aw_valid[b] = tile_aw_valid[BT] && i_rst_n;
    assign o_mem_aw[b] = tile_aw[BT];
    assign o_mem_w_valid[b] = tile_w_valid[BT] && i_rst_n;
    assign o_mem_w[b] = tile_w[BT];
    assign o_mem_b_ready[b] = tile_b_ready[BT] && i_rst_n;
    assign o_mem_ar_valid[b] = tile_ar_valid[BT] && i_rst_n;
    assign o_mem_ar[b] = tile_ar[BT];
    assign o_mem_r_ready[b] = tile_r_ready[BT] && i_rst_n;
  end

  // DMA port: the I/O port in tile 0, or a DECERR responder in builds
  // without it, which sits beside the pins and gates its own outputs
`ifndef CZ_NO_IOP
  assign o_dma_aw_ready = tile_dma_aw_ready[0] && i_rst_n;
  assign o_dma_w_ready = tile_dma_w_ready[0] && i_rst_n;
  assign o_dma_b_valid = tile_dma_b_valid[0] && i_rst_n;
  assign o_dma_b = tile_dma_b[0];
  assign o_dma_ar_ready = tile_dma_ar_ready[0] && i_rst_n;
  assign o_dma_r_valid = tile_dma_r_valid[0] && i_rst_n;
  assign o_dma_r = tile_dma_r[0];
`else
  cz_axi_decerr u_dma_decerr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_aw_valid(i_dma_aw_valid),
      .o_aw_ready(o_dma_aw_ready),
      .i_aw      (i_dma_aw),
      .i_w_valid (i_dma_w_valid),
      .o_w_ready (o_dma_w_ready),
      .i_w       (i_dma_w),
      .o_b_valid (o_dma_b_valid),
      .i_b_ready (i_dma_b_ready),
      .o_b       (o_dma_b),
      .i_ar_valid(i_dma_ar_valid),
      .o_ar_ready(o_dma_ar_ready),
      .i_ar      (i_dma_ar),
      .o_r_valid (o_dma_r_valid),
      .i_r_ready (i_dma_r_ready),
      .o_r       (o_dma_r)
  );
`endif

  // Bridge index at a tile position, or NUM_BRIDGES where there is none.
  // Placement comes from cz_bridge_node, which home also uses to address
  // MemRead and MemWrite, so the two cannot disagree.
  // It runs only at elaboration, so coverage leaves it out.
  /* verilator coverage_off */
  function automatic int unsigned bridge_at(input int unsigned x, input int unsigned y);
    for (int unsigned b = 0; b < NUM_BRIDGES; b++) begin
      cz_node_t node;
      node = cz_bridge_node(K, 2'(b));
      if (int'(node.x) == int'(x) && int'(node.y) == int'(y)) begin
        return b;
      end
    end
    return NUM_BRIDGES;
  endfunction
  /* verilator coverage_on */

  // Reset quiet at the pins
  for (genvar t = 0; t < TILES; t++) begin : g_l2_quiet
    a_l2_reset_quiet :
    assert property (@(posedge i_clk)
        !i_rst_n |-> !o_l2_req_ready[t] && !o_l2_fill_valid[t] && !o_l2_probe_valid[t]
            && !o_l2_presp_ready[t]);
  end

  for (genvar b = 0; b < NUM_BRIDGES; b++) begin : g_mem_quiet
    a_mem_reset_quiet :
    assert property (@(posedge i_clk)
        !i_rst_n |-> !o_mem_aw_valid[b] && !o_mem_w_valid[b] && !o_mem_b_ready[b]
            && !o_mem_ar_valid[b] && !o_mem_r_ready[b]);
  end

  a_dma_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_dma_aw_ready && !o_dma_w_ready && !o_dma_b_valid && !o_dma_ar_ready
          && !o_dma_r_valid);
  a_apb_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_apb_pready);

endmodule
