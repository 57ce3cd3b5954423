// One mesh tile: request and response routers, the network interface, the
// coherence agent, the home slice, at bridge tiles the memory bridge, at
// the I/O tile the DMA port and at node K-1 the multi-socket bridge. The
// tile keeps its own copy of the
// configuration, fed by the broadcast bus, and logs its units' errors for
// the readback bus. The node number is a strap tied off in the fabric, so
// one netlist serves every tile of a kind.
module cz_tile #(
    parameter int unsigned K = 8,
    parameter bit IS_BRIDGE = 1'b0,
    parameter bit IS_IO = 1'b0,
    parameter bit IS_SOCK = 1'b0,
    parameter int unsigned DIR_SETS = cz_pkg::DIR_SETS,
    parameter int unsigned SOCK_DIR_SETS = DIR_SETS,
    parameter int unsigned LINK_DELAY = cz_sock_pkg::LINK_DELAY_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Node number, tied to constants in the fabric
    input cz_pkg::cz_node_t i_node,

    // Socket number strap
    input logic i_socket,

    // Configuration and readback
    input  cz_pkg::cz_cfg_bus_t        i_cfg,
    input  logic                       i_rb_valid,
    input  logic                [ 5:0] i_rb_node,
    input  logic                [ 3:0] i_rb_reg,
    output logic                [31:0] o_rb_data,
    output logic                       o_err_sum,
    output logic                       o_err_lost,
    output logic                       o_unreach_sum,
    output logic                       o_wave_done,

    // Reach vectors to and from the neighbours, index = direction
    output logic [cz_pkg::MAX_NODES-1:0] o_reach,
    input  logic [cz_pkg::MAX_NODES-1:0] i_nbr_reach[4],

    // Request network links, index = direction (cz_pkg DIR_*)
    input  cz_pkg::cz_link_t   i_req_link  [4],
    output cz_pkg::cz_credit_t o_req_credit[4],
    output cz_pkg::cz_link_t   o_req_link  [4],
    input  cz_pkg::cz_credit_t i_req_credit[4],

    // Response network links
    input  cz_pkg::cz_link_t   i_rsp_link  [4],
    output cz_pkg::cz_credit_t o_rsp_credit[4],
    output cz_pkg::cz_link_t   o_rsp_link  [4],
    input  cz_pkg::cz_credit_t i_rsp_credit[4],

    // L2 port
    input  logic                 i_l2_req_valid,
    output logic                 o_l2_req_ready,
    input  cz_pkg::cz_l2_req_t   i_l2_req,
    output logic                 o_l2_fill_valid,
    input  logic                 i_l2_fill_ready,
    output cz_pkg::cz_l2_fill_t  o_l2_fill,
    output logic                 o_l2_probe_valid,
    input  logic                 i_l2_probe_ready,
    output cz_pkg::cz_l2_probe_t o_l2_probe,
    input  logic                 i_l2_presp_valid,
    output logic                 o_l2_presp_ready,
    input  cz_pkg::cz_l2_presp_t i_l2_presp,

    // Memory AXI master, used at bridge tiles only
    output logic               o_mem_aw_valid,
    input  logic               i_mem_aw_ready,
    output cz_pkg::cz_axi_ax_t o_mem_aw,
    output logic               o_mem_w_valid,
    input  logic               i_mem_w_ready,
    output cz_pkg::cz_axi_w_t  o_mem_w,
    input  logic               i_mem_b_valid,
    output logic               o_mem_b_ready,
    input  cz_pkg::cz_axi_b_t  i_mem_b,
    output logic               o_mem_ar_valid,
    input  logic               i_mem_ar_ready,
    output cz_pkg::cz_axi_ax_t o_mem_ar,
    input  logic               i_mem_r_valid,
    output logic               o_mem_r_ready,
    input  cz_pkg::cz_axi_r_t  i_mem_r,

    // DMA AXI slave, used at the I/O tile only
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

    // Link port to the other socket, used at node K-1 only
    output logic                              o_sock_tx_valid,
    output cz_sock_pkg::cz_sock_class_e       o_sock_tx_class,
    output cz_pkg::cz_flit_t                  o_sock_tx_flit,
    input  logic                        [2:0] i_sock_tx_credit,
    input  logic                              i_sock_rx_valid,
    input  cz_sock_pkg::cz_sock_class_e       i_sock_rx_class,
    input  cz_pkg::cz_flit_t                  i_sock_rx_flit,
    output logic                        [2:0] o_sock_rx_credit
);

  import cz_pkg::*;

  // Error sources, in the order the log prefers them for its record. The
  // agent takes one entry for each of its own sources.
  localparam int unsigned ERR_SRC_HOME = 0;
  localparam int unsigned ERR_SRC_AGENT = 1;
  localparam int unsigned ERR_SRC_NI = ERR_SRC_AGENT + cz_agent_pkg::AGENT_ERR_SOURCES;
  localparam int unsigned ERR_SRC_MEM = ERR_SRC_NI + 1;
  localparam int unsigned ERR_SRC_IOP = ERR_SRC_MEM + 1;
  localparam int unsigned ERR_SRC_SOCK = ERR_SRC_IOP + 1;
  localparam int unsigned ERR_SRC_CONFIG = ERR_SRC_SOCK + cz_sock_pkg::SOCK_ERR_SOURCES;

  // The DMA port is built at the I/O tile unless the build leaves it out
`ifndef CZ_NO_IOP
  localparam bit HAS_IOP = IS_IO;
`else
  // IS_IO is read here only so that this build does not leave it unused
  localparam bit HAS_IOP = IS_IO && 1'b0;
`endif

  // The bridge is built at node K-1 unless the build leaves it out, and it
  // brings its error sources and the configuration check
`ifndef CZ_NO_SOCK
  localparam bit HAS_SOCK = IS_SOCK;
`else
  localparam bit HAS_SOCK = IS_SOCK && 1'b0;
`endif
  localparam int unsigned ERR_SOURCES = HAS_SOCK ? ERR_SRC_CONFIG + 1 : ERR_SRC_SOCK;

  // Node of the bridge, the home of every remote line in this socket
  localparam cz_node_t SOCK_NODE = cz_node_t'(K - 1);

  // Configuration copy
  logic [MAX_NODES-1:0][5:0] remap;
  logic [MAX_NODES-1:0] live;
  cz_tile_links_t links;
  logic inject_en;
  logic wave_start;
  logic wave_busy;
  logic ni_inject_en;
  logic [MAX_NODES-1:0][1:0] usable;
  logic [MAX_NODES-1:0] reach;
  logic [MAX_NODES-1:0] unreach;

  // Committed socket settings and the bridge's controls
  logic two_sockets;
  logic [NODE_W-1:0] sock_bit;
  cz_line_t sock_mask;
  logic link_enable;
  logic link_err_clear;
  logic sock_cfg_err;
  logic [31:0] link_status;
  logic [31:0] link_err;

  // Error sources
  logic ni_err_valid;
  cz_err_rec_t ni_err;
  logic [cz_agent_pkg::AGENT_ERR_SOURCES-1:0] agent_err_valid;
  cz_err_rec_t [cz_agent_pkg::AGENT_ERR_SOURCES-1:0] agent_err;
  logic home_err_valid;
  cz_err_rec_t home_err;
  logic home_sbe;
  logic mem_err_valid;
  cz_err_rec_t mem_err;
  logic iop_err_valid;
  cz_err_rec_t iop_err;
  logic cfg_err_valid;
  cz_err_rec_t cfg_err;
  logic tile_sbe;
  logic [ERR_SOURCES-1:0] err_valid;
  cz_err_rec_t [ERR_SOURCES-1:0] err;

  // Router local ports and links
  cz_link_t req_in_link[NUM_PORTS];
  cz_credit_t req_in_credit[NUM_PORTS];
  cz_link_t req_out_link[NUM_PORTS];
  cz_credit_t req_out_credit[NUM_PORTS];
  cz_link_t rsp_in_link[NUM_PORTS];
  cz_credit_t rsp_in_credit[NUM_PORTS];
  cz_link_t rsp_out_link[NUM_PORTS];
  cz_credit_t rsp_out_credit[NUM_PORTS];

  // Unit streams
  logic agent_txq_valid;
  logic agent_txq_ready;
  cz_flit_t agent_txq_flit;
  logic agent_txr_valid;
  logic agent_txr_ready;
  cz_flit_t agent_txr_flit;
  logic agent_rxf_valid;
  logic agent_rxf_ready;
  cz_flit_t agent_rxf_flit;
  logic agent_rxr_valid;
  logic agent_rxr_ready;
  cz_flit_t agent_rxr_flit;
  logic home_rxq_valid;
  logic home_rxq_ready;
  cz_flit_t home_rxq_flit;
  logic home_rxr_valid;
  logic home_rxr_ready;
  cz_flit_t home_rxr_flit;
  logic home_txf_valid;
  logic home_txf_ready;
  cz_flit_t home_txf_flit;
  logic home_txr_valid;
  logic home_txr_ready;
  cz_flit_t home_txr_flit;
  logic mem_rxf_valid;
  logic mem_rxf_ready;
  cz_flit_t mem_rxf_flit;
  logic mem_txr_valid;
  logic mem_txr_ready;
  cz_flit_t mem_txr_flit;
  logic iop_txq_valid;
  logic iop_txq_ready;
  cz_flit_t iop_txq_flit;
  logic iop_txr_valid;
  logic iop_txr_ready;
  cz_flit_t iop_txr_flit;
  logic iop_rxr_valid;
  logic iop_rxr_ready;
  cz_flit_t iop_rxr_flit;
  logic sagent_txq_valid;
  logic sagent_txq_ready;
  cz_flit_t sagent_txq_flit;
  logic sagent_txr_valid;
  logic sagent_txr_ready;
  cz_flit_t sagent_txr_flit;
  logic sagent_rxf_valid;
  logic sagent_rxf_ready;
  cz_flit_t sagent_rxf_flit;
  logic sagent_rxr_valid;
  logic sagent_rxr_ready;
  cz_flit_t sagent_rxr_flit;
  logic shome_rxq_valid;
  logic shome_rxq_ready;
  cz_flit_t shome_rxq_flit;
  logic shome_txf_valid;
  logic shome_txf_ready;
  cz_flit_t shome_txf_flit;
  logic shome_txr_valid;
  logic shome_txr_ready;
  cz_flit_t shome_txr_flit;
  logic shome_rxr_valid;
  logic shome_rxr_ready;
  cz_flit_t shome_rxr_flit;

  cz_cfg_rx #(
      .K          (K),
      .ERR_SOURCES(ERR_SOURCES),
      .SOCK       (HAS_SOCK)
  ) u_cfg_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_node          (i_node),
      .i_cfg           (i_cfg),
      .o_remap         (remap),
      .o_live          (live),
      .o_links         (links),
      .o_inject_en     (inject_en),
      .o_wave_start    (wave_start),
      .o_two_sockets   (two_sockets),
      .o_sock_bit      (sock_bit),
      .o_sock_mask     (sock_mask),
      .o_link_enable   (link_enable),
      .o_link_err_clear(link_err_clear),
      .o_sock_cfg_err  (sock_cfg_err),
      .o_cfg_err_valid (cfg_err_valid),
      .o_cfg_err       (cfg_err),
      .i_link_status   (link_status),
      .i_link_err      (link_err),
      .i_err_valid     (err_valid),
      .i_err           (err),
      .i_sbe           (tile_sbe),
      .i_unreach       (unreach),
      .i_rb_valid      (i_rb_valid),
      .i_rb_node       (i_rb_node),
      .i_rb_reg        (i_rb_reg),
      .o_rb_data       (o_rb_data),
      .o_err_sum       (o_err_sum),
      .o_err_lost      (o_err_lost)
  );

  // Usable-port table and reach vector
`ifndef CZ_NO_FT
  cz_reach #(
      .K(K)
  ) u_reach (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_links     (links),
      .i_live      (live),
      .i_wave_start(wave_start),
      .i_nbr_reach (i_nbr_reach),
      .o_reach     (reach),
      .o_usable    (usable),
      .o_busy      (wave_busy),
      .o_unreach   (unreach)
  );
`else
  // Plain minimal routing: every productive port is usable and every
  // destination is reachable, and the neighbours' vectors are not read
  logic [MAX_NODES-1:0] unused_nbr_reach[4];
  logic unused_wave;
  assign unused_nbr_reach = i_nbr_reach;
  assign unused_wave = ^{wave_start, links.alive, links.pf};
  assign usable = '1;
  assign reach = '1;
  assign unreach = '0;
  assign wave_busy = 1'b0;
`endif

  assign o_reach = reach;
  assign ni_inject_en = inject_en && !wave_busy;
  assign o_unreach_sum = |unreach;
  assign o_wave_done = !wave_busy;

  // Error sources
  assign err_valid[ERR_SRC_HOME] = home_err_valid;
  assign err[ERR_SRC_HOME] = home_err;
  assign err_valid[ERR_SRC_AGENT+:cz_agent_pkg::AGENT_ERR_SOURCES] = agent_err_valid;
  assign err[ERR_SRC_AGENT+:cz_agent_pkg::AGENT_ERR_SOURCES] = agent_err;
  assign err_valid[ERR_SRC_NI] = ni_err_valid;
  assign err[ERR_SRC_NI] = ni_err;
  assign err_valid[ERR_SRC_MEM] = mem_err_valid;
  assign err[ERR_SRC_MEM] = mem_err;
  assign err_valid[ERR_SRC_IOP] = iop_err_valid;
  assign err[ERR_SRC_IOP] = iop_err;


  // Router ports: local from the NI, directions from the links
  always_comb begin
    for (int unsigned d = 0; d < 4; d++) begin
      req_in_link[d+1] = i_req_link[d];
      req_out_credit[d+1] = i_req_credit[d];
      o_req_link[d] = req_out_link[d+1];
      o_req_credit[d] = req_in_credit[d+1];
      rsp_in_link[d+1] = i_rsp_link[d];
      rsp_out_credit[d+1] = i_rsp_credit[d];
      o_rsp_link[d] = rsp_out_link[d+1];
      o_rsp_credit[d] = rsp_in_credit[d+1];
    end
  end

  cz_rtr #(
      .NUM_VC(REQ_VCS),
      .K     (K)
  ) u_req_rtr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_link_good (links.link_good),
      .i_in_link   (req_in_link),
      .o_in_credit (req_in_credit),
      .o_out_link  (req_out_link),
      .i_out_credit(req_out_credit),
      .i_usable    (usable),
      .i_nbr_pf    (links.nbr_pf)
  );

  cz_rtr #(
      .NUM_VC(RSP_VCS),
      .K     (K)
  ) u_rsp_rtr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_link_good (links.link_good),
      .i_in_link   (rsp_in_link),
      .o_in_credit (rsp_in_credit),
      .o_out_link  (rsp_out_link),
      .i_out_credit(rsp_out_credit),
      .i_usable    (usable),
      .i_nbr_pf    (links.nbr_pf)
  );

  cz_ni #(
      .SOCK(HAS_SOCK)
  ) u_ni (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_node              (i_node),
      .i_inject_en         (ni_inject_en),
      .i_reach             (reach),
      .o_err_valid         (ni_err_valid),
      .o_err               (ni_err),
      .o_req_link          (req_in_link[PORT_LOCAL]),
      .i_req_credit        (req_in_credit[PORT_LOCAL]),
      .i_req_eject_link    (req_out_link[PORT_LOCAL]),
      .o_req_eject_credit  (req_out_credit[PORT_LOCAL]),
      .o_rsp_link          (rsp_in_link[PORT_LOCAL]),
      .i_rsp_credit        (rsp_in_credit[PORT_LOCAL]),
      .i_rsp_eject_link    (rsp_out_link[PORT_LOCAL]),
      .o_rsp_eject_credit  (rsp_out_credit[PORT_LOCAL]),
      .i_agent_q_valid     (agent_txq_valid),
      .o_agent_q_ready     (agent_txq_ready),
      .i_agent_q_flit      (agent_txq_flit),
      .i_agent_r_valid     (agent_txr_valid),
      .o_agent_r_ready     (agent_txr_ready),
      .i_agent_r_flit      (agent_txr_flit),
      .i_home_f_valid      (home_txf_valid),
      .o_home_f_ready      (home_txf_ready),
      .i_home_f_flit       (home_txf_flit),
      .i_home_r_valid      (home_txr_valid),
      .o_home_r_ready      (home_txr_ready),
      .i_home_r_flit       (home_txr_flit),
      .i_mem_r_valid       (mem_txr_valid),
      .o_mem_r_ready       (mem_txr_ready),
      .i_mem_r_flit        (mem_txr_flit),
      .i_iop_q_valid       (iop_txq_valid),
      .o_iop_q_ready       (iop_txq_ready),
      .i_iop_q_flit        (iop_txq_flit),
      .i_iop_r_valid       (iop_txr_valid),
      .o_iop_r_ready       (iop_txr_ready),
      .i_iop_r_flit        (iop_txr_flit),
      .o_home_q_valid      (home_rxq_valid),
      .i_home_q_ready      (home_rxq_ready),
      .o_home_q_flit       (home_rxq_flit),
      .o_home_r_valid      (home_rxr_valid),
      .i_home_r_ready      (home_rxr_ready),
      .o_home_r_flit       (home_rxr_flit),
      .o_agent_f_valid     (agent_rxf_valid),
      .i_agent_f_ready     (agent_rxf_ready),
      .o_agent_f_flit      (agent_rxf_flit),
      .o_agent_r_valid     (agent_rxr_valid),
      .i_agent_r_ready     (agent_rxr_ready),
      .o_agent_r_flit      (agent_rxr_flit),
      .o_mem_f_valid       (mem_rxf_valid),
      .i_mem_f_ready       (mem_rxf_ready),
      .o_mem_f_flit        (mem_rxf_flit),
      .o_iop_r_valid       (iop_rxr_valid),
      .i_iop_r_ready       (iop_rxr_ready),
      .o_iop_r_flit        (iop_rxr_flit),
      .i_sock_agent_q_valid(sagent_txq_valid),
      .o_sock_agent_q_ready(sagent_txq_ready),
      .i_sock_agent_q_flit (sagent_txq_flit),
      .i_sock_home_f_valid (shome_txf_valid),
      .o_sock_home_f_ready (shome_txf_ready),
      .i_sock_home_f_flit  (shome_txf_flit),
      .i_sock_agent_r_valid(sagent_txr_valid),
      .o_sock_agent_r_ready(sagent_txr_ready),
      .i_sock_agent_r_flit (sagent_txr_flit),
      .i_sock_home_r_valid (shome_txr_valid),
      .o_sock_home_r_ready (shome_txr_ready),
      .i_sock_home_r_flit  (shome_txr_flit),
      .o_sock_home_q_valid (shome_rxq_valid),
      .i_sock_home_q_ready (shome_rxq_ready),
      .o_sock_home_q_flit  (shome_rxq_flit),
      .o_sock_agent_f_valid(sagent_rxf_valid),
      .i_sock_agent_f_ready(sagent_rxf_ready),
      .o_sock_agent_f_flit (sagent_rxf_flit),
      .o_sock_agent_r_valid(sagent_rxr_valid),
      .i_sock_agent_r_ready(sagent_rxr_ready),
      .o_sock_agent_r_flit (sagent_rxr_flit),
      .o_sock_home_r_valid (shome_rxr_valid),
      .i_sock_home_r_ready (shome_rxr_ready),
      .o_sock_home_r_flit  (shome_rxr_flit)
  );

  // Multi-socket bridge
  if (HAS_SOCK) begin : g_sock
    logic [cz_sock_pkg::SOCK_ERR_SOURCES-1:0] sock_err_valid;
    cz_err_rec_t [cz_sock_pkg::SOCK_ERR_SOURCES-1:0] sock_err;
    logic sock_sbe;

    cz_sock #(
        .LINK_DELAY(LINK_DELAY),
        .DIR_SETS_P(SOCK_DIR_SETS)
    ) u_sock (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_node           (i_node),
        .i_socket         (i_socket),
        .o_sock_tx_valid  (o_sock_tx_valid),
        .o_sock_tx_class  (o_sock_tx_class),
        .o_sock_tx_flit   (o_sock_tx_flit),
        .i_sock_tx_credit (i_sock_tx_credit),
        .i_sock_rx_valid  (i_sock_rx_valid),
        .i_sock_rx_class  (i_sock_rx_class),
        .i_sock_rx_flit   (i_sock_rx_flit),
        .o_sock_rx_credit (o_sock_rx_credit),
        .i_two_sockets    (two_sockets),
        .i_sock_bit       (sock_bit),
        .i_cfg_err        (sock_cfg_err),
        .i_link_enable    (link_enable),
        .i_link_err_clear (link_err_clear),
        .i_live           (live),
        .i_remap          (remap),
        .o_agent_q_valid  (sagent_txq_valid),
        .i_agent_q_ready  (sagent_txq_ready),
        .o_agent_q_flit   (sagent_txq_flit),
        .o_agent_r_valid  (sagent_txr_valid),
        .i_agent_r_ready  (sagent_txr_ready),
        .o_agent_r_flit   (sagent_txr_flit),
        .i_agent_f_valid  (sagent_rxf_valid),
        .o_agent_f_ready  (sagent_rxf_ready),
        .i_agent_f_flit   (sagent_rxf_flit),
        .i_agent_rin_valid(sagent_rxr_valid),
        .o_agent_rin_ready(sagent_rxr_ready),
        .i_agent_rin_flit (sagent_rxr_flit),
        .i_home_q_valid   (shome_rxq_valid),
        .o_home_q_ready   (shome_rxq_ready),
        .i_home_q_flit    (shome_rxq_flit),
        .o_home_f_valid   (shome_txf_valid),
        .i_home_f_ready   (shome_txf_ready),
        .o_home_f_flit    (shome_txf_flit),
        .o_home_r_valid   (shome_txr_valid),
        .i_home_r_ready   (shome_txr_ready),
        .o_home_r_flit    (shome_txr_flit),
        .i_home_rin_valid (shome_rxr_valid),
        .o_home_rin_ready (shome_rxr_ready),
        .i_home_rin_flit  (shome_rxr_flit),
        .o_link_status    (link_status),
        .o_link_err       (link_err),
        .o_err_valid      (sock_err_valid),
        .o_err            (sock_err),
        .o_sbe            (sock_sbe)
    );

    // Sources 8 to 11, and the proxy home's corrected errors count in this
    // tile's SBE_COUNT
    assign err_valid[ERR_SRC_SOCK+:cz_sock_pkg::SOCK_ERR_SOURCES] = sock_err_valid;
    assign err[ERR_SRC_SOCK+:cz_sock_pkg::SOCK_ERR_SOURCES] = sock_err;
    assign err_valid[ERR_SRC_CONFIG] = cfg_err_valid;
    assign err[ERR_SRC_CONFIG] = cfg_err;
    assign tile_sbe = home_sbe || sock_sbe;

    // With two sockets the slice of node K-1 takes no request, and with one
    // the proxy home takes none, so their corrected errors never meet in the
    // one-a-cycle SBE count
    a_one_sbe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(home_sbe && sock_sbe));
  end else begin : g_no_sock
    // Every other tile leaves the link port open at the fabric, and a build
    // without the bridge holds it quiet at node K-1
    logic unused_sock;
    assign unused_sock = ^{i_sock_tx_credit, i_sock_rx_valid, i_sock_rx_class, i_sock_rx_flit,
                           sagent_txq_ready, sagent_txr_ready, sagent_rxf_valid, sagent_rxf_flit,
                           sagent_rxr_valid, sagent_rxr_flit, shome_rxq_valid, shome_rxq_flit,
                           shome_txf_ready, shome_txr_ready, shome_rxr_valid, shome_rxr_flit,
                           sock_cfg_err, link_enable, link_err_clear,
                           cfg_err_valid, cfg_err};
    assign o_sock_tx_valid = 1'b0;
    assign o_sock_tx_class = cz_sock_pkg::SCLASS_REQ;
    assign o_sock_tx_flit = '0;
    assign o_sock_rx_credit = '0;
    assign sagent_txq_valid = 1'b0;
    assign sagent_txq_flit = '0;
    assign sagent_txr_valid = 1'b0;
    assign sagent_txr_flit = '0;
    assign sagent_rxf_ready = 1'b0;
    assign sagent_rxr_ready = 1'b0;
    assign shome_rxq_ready = 1'b0;
    assign shome_txf_valid = 1'b0;
    assign shome_txf_flit = '0;
    assign shome_txr_valid = 1'b0;
    assign shome_txr_flit = '0;
    assign shome_rxr_ready = 1'b0;
    assign link_status = '0;
    assign link_err = '0;
    assign tile_sbe = home_sbe;

    a_quiet_link :
    assert property (@(posedge i_clk) !o_sock_tx_valid && o_sock_rx_credit == '0);
  end

  // DMA port
  if (HAS_IOP) begin : g_iop
    cz_iop u_iop (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_node     (i_node),
        .i_remap    (remap),
        .i_sock_mask(sock_mask),
        .i_socket   (i_socket),
        .i_sock_node(SOCK_NODE),
        .i_aw_valid (i_dma_aw_valid),
        .o_aw_ready (o_dma_aw_ready),
        .i_aw       (i_dma_aw),
        .i_w_valid  (i_dma_w_valid),
        .o_w_ready  (o_dma_w_ready),
        .i_w        (i_dma_w),
        .o_b_valid  (o_dma_b_valid),
        .i_b_ready  (i_dma_b_ready),
        .o_b        (o_dma_b),
        .i_ar_valid (i_dma_ar_valid),
        .o_ar_ready (o_dma_ar_ready),
        .i_ar       (i_dma_ar),
        .o_r_valid  (o_dma_r_valid),
        .i_r_ready  (i_dma_r_ready),
        .o_r        (o_dma_r),
        .o_txq_valid(iop_txq_valid),
        .i_txq_ready(iop_txq_ready),
        .o_txq_flit (iop_txq_flit),
        .o_txr_valid(iop_txr_valid),
        .i_txr_ready(iop_txr_ready),
        .o_txr_flit (iop_txr_flit),
        .i_rxr_valid(iop_rxr_valid),
        .o_rxr_ready(iop_rxr_ready),
        .i_rxr_flit (iop_rxr_flit),
        .o_err_valid(iop_err_valid),
        .o_err      (iop_err)
    );
  end else begin : g_no_iop
    // The DMA port of any other tile is left open at the fabric, so its
    // inputs and the port's NI streams are read by nothing.
    logic unused_dma;
    assign unused_dma = ^{i_dma_aw_valid, i_dma_aw, i_dma_w_valid, i_dma_w, i_dma_b_ready,
                          i_dma_ar_valid, i_dma_ar, i_dma_r_ready, iop_txq_ready, iop_txr_ready,
                          iop_rxr_valid, iop_rxr_flit};

    // Nothing is addressed to the DMA port's unit here; the stream is sunk
    // so that a stray message cannot block its VC.
    assign iop_rxr_ready = 1'b1;
    assign iop_txq_valid = 1'b0;
    assign iop_txq_flit = '0;
    assign iop_txr_valid = 1'b0;
    assign iop_txr_flit = '0;
    assign iop_err_valid = 1'b0;
    assign iop_err = '0;
    assign o_dma_aw_ready = 1'b0;
    assign o_dma_w_ready = 1'b0;
    assign o_dma_b_valid = 1'b0;
    assign o_dma_b = '0;
    assign o_dma_ar_ready = 1'b0;
    assign o_dma_r_valid = 1'b0;
    assign o_dma_r = '0;
  end

  cz_agent u_agent (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_node          (i_node),
      .i_remap         (remap),
      .i_sock_mask     (sock_mask),
      .i_socket        (i_socket),
      .i_sock_node     (SOCK_NODE),
      .i_l2_req_valid  (i_l2_req_valid),
      .o_l2_req_ready  (o_l2_req_ready),
      .i_l2_req        (i_l2_req),
      .o_l2_fill_valid (o_l2_fill_valid),
      .i_l2_fill_ready (i_l2_fill_ready),
      .o_l2_fill       (o_l2_fill),
      .o_l2_probe_valid(o_l2_probe_valid),
      .i_l2_probe_ready(i_l2_probe_ready),
      .o_l2_probe      (o_l2_probe),
      .i_l2_presp_valid(i_l2_presp_valid),
      .o_l2_presp_ready(o_l2_presp_ready),
      .i_l2_presp      (i_l2_presp),
      .o_txq_valid     (agent_txq_valid),
      .i_txq_ready     (agent_txq_ready),
      .o_txq_flit      (agent_txq_flit),
      .o_txr_valid     (agent_txr_valid),
      .i_txr_ready     (agent_txr_ready),
      .o_txr_flit      (agent_txr_flit),
      .i_rxf_valid     (agent_rxf_valid),
      .o_rxf_ready     (agent_rxf_ready),
      .i_rxf_flit      (agent_rxf_flit),
      .i_rxr_valid     (agent_rxr_valid),
      .o_rxr_ready     (agent_rxr_ready),
      .i_rxr_flit      (agent_rxr_flit),
      .o_err_valid     (agent_err_valid),
      .o_err           (agent_err)
  );

  cz_home #(
      .K       (K),
      .DIR_SETS(DIR_SETS)
  ) u_home (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_node       (i_node),
      .i_live       (live),
      .i_two_sockets(two_sockets),
      .i_sock_bit   (sock_bit),
      .i_socket     (i_socket),
      .i_rxq_valid  (home_rxq_valid),
      .o_rxq_ready  (home_rxq_ready),
      .i_rxq_flit   (home_rxq_flit),
      .i_rxr_valid  (home_rxr_valid),
      .o_rxr_ready  (home_rxr_ready),
      .i_rxr_flit   (home_rxr_flit),
      .o_txf_valid  (home_txf_valid),
      .i_txf_ready  (home_txf_ready),
      .o_txf_flit   (home_txf_flit),
      .o_txr_valid  (home_txr_valid),
      .i_txr_ready  (home_txr_ready),
      .o_txr_flit   (home_txr_flit),
      .o_err_valid  (home_err_valid),
      .o_err        (home_err),
      .o_sbe        (home_sbe),

      // A slice has no link.
      // verilator lint_off PINCONNECTEMPTY
      .i_link('0),
      .o_link()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Memory bridge
  if (IS_BRIDGE) begin : g_bridge
    cz_mem u_mem (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_node     (i_node),
        .i_f_valid  (mem_rxf_valid),
        .o_f_ready  (mem_rxf_ready),
        .i_f_flit   (mem_rxf_flit),
        .o_r_valid  (mem_txr_valid),
        .i_r_ready  (mem_txr_ready),
        .o_r_flit   (mem_txr_flit),
        .o_aw_valid (o_mem_aw_valid),
        .i_aw_ready (i_mem_aw_ready),
        .o_aw       (o_mem_aw),
        .o_w_valid  (o_mem_w_valid),
        .i_w_ready  (i_mem_w_ready),
        .o_w        (o_mem_w),
        .i_b_valid  (i_mem_b_valid),
        .o_b_ready  (o_mem_b_ready),
        .i_b        (i_mem_b),
        .o_ar_valid (o_mem_ar_valid),
        .i_ar_ready (i_mem_ar_ready),
        .o_ar       (o_mem_ar),
        .i_axr_valid(i_mem_r_valid),
        .o_axr_ready(o_mem_r_ready),
        .i_axr      (i_mem_r),
        .o_err_valid(mem_err_valid),
        .o_err      (mem_err)
    );
  end else begin : g_no_bridge
    // The memory port of a tile that is not a bridge is left open at the
    // fabric, so its inputs and the bridge streams are read by nothing.
    logic unused_mem;
    assign unused_mem = ^{i_mem_aw_ready, i_mem_w_ready, i_mem_b_valid, i_mem_b, i_mem_ar_ready,
                          i_mem_r_valid, i_mem_r, mem_rxf_valid, mem_rxf_flit, mem_txr_ready};

    // A MemRead or MemWrite can only reach a bridge tile; sink strays
    assign mem_rxf_ready = 1'b1;
    assign mem_txr_valid = 1'b0;
    assign mem_txr_flit = '0;
    assign mem_err_valid = 1'b0;
    assign mem_err = '0;
    assign o_mem_aw_valid = 1'b0;
    assign o_mem_aw = '0;
    assign o_mem_w_valid = 1'b0;
    assign o_mem_w = '0;
    assign o_mem_b_ready = 1'b0;
    assign o_mem_ar_valid = 1'b0;
    assign o_mem_ar = '0;
    assign o_mem_r_ready = 1'b0;
  end

endmodule
