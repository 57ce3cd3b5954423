// Network interface of a tile. Every source enters through an input
// register. Each injection class has its own source selection, which fills
// in the source node and Y-channel bit and drops packets to unreachable
// nodes. Class Q feeds the request router, and F and R share the response
// router's local input flit by flit. On ejection every VC is buffered like a
// router input and reassembled per VC for its consumer. At the bridge's node
// (SOCK) the proxy agent's requests take VC 1 of the request link alone,
// and the bridge's units get their own streams in every class.
module cz_ni
  import cz_pkg::*;
  import cz_ni_pkg::*;
#(
    parameter bit SOCK = 1'b0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input cz_node_t                 i_node,
    input logic                     i_inject_en,
    input logic     [MAX_NODES-1:0] i_reach,

    // Transmit streams
    input  logic     i_agent_q_valid,
    output logic     o_agent_q_ready,
    input  cz_flit_t i_agent_q_flit,
    input  logic     i_iop_q_valid,
    output logic     o_iop_q_ready,
    input  cz_flit_t i_iop_q_flit,
    input  logic     i_home_f_valid,
    output logic     o_home_f_ready,
    input  cz_flit_t i_home_f_flit,
    input  logic     i_agent_r_valid,
    output logic     o_agent_r_ready,
    input  cz_flit_t i_agent_r_flit,
    input  logic     i_home_r_valid,
    output logic     o_home_r_ready,
    input  cz_flit_t i_home_r_flit,
    input  logic     i_mem_r_valid,
    output logic     o_mem_r_ready,
    input  cz_flit_t i_mem_r_flit,
    input  logic     i_iop_r_valid,
    output logic     o_iop_r_ready,
    input  cz_flit_t i_iop_r_flit,

    // Bridge transmit streams, used with SOCK only
    input  logic     i_sock_agent_q_valid,
    output logic     o_sock_agent_q_ready,
    input  cz_flit_t i_sock_agent_q_flit,
    input  logic     i_sock_home_f_valid,
    output logic     o_sock_home_f_ready,
    input  cz_flit_t i_sock_home_f_flit,
    input  logic     i_sock_agent_r_valid,
    output logic     o_sock_agent_r_ready,
    input  cz_flit_t i_sock_agent_r_flit,
    input  logic     i_sock_home_r_valid,
    output logic     o_sock_home_r_ready,
    input  cz_flit_t i_sock_home_r_flit,

    // Receive streams
    output logic     o_home_q_valid,
    input  logic     i_home_q_ready,
    output cz_flit_t o_home_q_flit,
    output logic     o_agent_f_valid,
    input  logic     i_agent_f_ready,
    output cz_flit_t o_agent_f_flit,
    output logic     o_mem_f_valid,
    input  logic     i_mem_f_ready,
    output cz_flit_t o_mem_f_flit,
    output logic     o_agent_r_valid,
    input  logic     i_agent_r_ready,
    output cz_flit_t o_agent_r_flit,
    output logic     o_home_r_valid,
    input  logic     i_home_r_ready,
    output cz_flit_t o_home_r_flit,
    output logic     o_iop_r_valid,
    input  logic     i_iop_r_ready,
    output cz_flit_t o_iop_r_flit,

    // Bridge receive streams, used with SOCK only
    output logic     o_sock_home_q_valid,
    input  logic     i_sock_home_q_ready,
    output cz_flit_t o_sock_home_q_flit,
    output logic     o_sock_agent_f_valid,
    input  logic     i_sock_agent_f_ready,
    output cz_flit_t o_sock_agent_f_flit,
    output logic     o_sock_agent_r_valid,
    input  logic     i_sock_agent_r_ready,
    output cz_flit_t o_sock_agent_r_flit,
    output logic     o_sock_home_r_valid,
    input  logic     i_sock_home_r_ready,
    output cz_flit_t o_sock_home_r_flit,

    // Request router
    output cz_link_t   o_req_link,
    input  cz_credit_t i_req_credit,
    input  cz_link_t   i_req_eject_link,
    output cz_credit_t o_req_eject_credit,

    // Response router
    output cz_link_t   o_rsp_link,
    input  cz_credit_t i_rsp_credit,
    input  cz_link_t   i_rsp_eject_link,
    output cz_credit_t o_rsp_eject_credit,

    // Errors
    output logic        o_err_valid,
    output cz_err_rec_t o_err
);

  // The proxy agent's requests are a fourth injection class, which the
  // request link carries as its second class on VC 1
  localparam int unsigned INJECT_CLASSES = SOCK ? 4 : 3;
  localparam int unsigned CLASS_SOCK_Q = 3;
  localparam int unsigned REQ_CLASSES = SOCK ? 2 : 1;
  localparam int unsigned RSP_CLASSES = 2;
  localparam int unsigned F_SRCS = SOCK ? F_SOURCES_SOCK : F_SOURCES;
  localparam int unsigned R_SRCS = SOCK ? R_SOURCES_SOCK : R_SOURCES;
  localparam int unsigned REQ_CONS = SOCK ? REQ_CONSUMERS_SOCK : REQ_CONSUMERS;
  localparam int unsigned RSP_CONS = SOCK ? RSP_CONSUMERS_SOCK : RSP_CONSUMERS;

  // Transmit sources, each behind an input register
  localparam int unsigned SOURCES = SOCK ? 11 : 7;
  localparam int unsigned SRC_AGENT_Q = 0;
  localparam int unsigned SRC_IOP_Q = 1;
  localparam int unsigned SRC_HOME_F = 2;
  localparam int unsigned SRC_AGENT_R = 3;
  localparam int unsigned SRC_HOME_R = 4;
  localparam int unsigned SRC_MEM_R = 5;
  localparam int unsigned SRC_IOP_R = 6;
  localparam int unsigned SRC_SOCK_AGENT_Q = 7;
  localparam int unsigned SRC_SOCK_HOME_F = 8;
  localparam int unsigned SRC_SOCK_AGENT_R = 9;
  localparam int unsigned SRC_SOCK_HOME_R = 10;

  logic     [  SOURCES-1:0] unit_valid;
  logic     [  SOURCES-1:0] unit_ready;
  cz_flit_t                 unit_flit   [  SOURCES];
  logic     [  SOURCES-1:0] stage_valid;
  logic     [  SOURCES-1:0] stage_ready;
  cz_flit_t                 stage_flit  [  SOURCES];

  // Transmit sources per class
  logic     [Q_SOURCES-1:0] q_src_valid;
  logic     [Q_SOURCES-1:0] q_src_ready;
  cz_flit_t                 q_src_flit  [Q_SOURCES];
  logic     [   F_SRCS-1:0] f_src_valid;
  logic     [   F_SRCS-1:0] f_src_ready;
  cz_flit_t                 f_src_flit  [   F_SRCS];
  logic     [   R_SRCS-1:0] r_src_valid;
  logic     [   R_SRCS-1:0] r_src_ready;
  cz_flit_t                 r_src_flit  [   R_SRCS];

  assign unit_valid[SRC_AGENT_Q] = i_agent_q_valid;
  assign unit_flit[SRC_AGENT_Q] = i_agent_q_flit;
  assign o_agent_q_ready = unit_ready[SRC_AGENT_Q];
  assign unit_valid[SRC_IOP_Q] = i_iop_q_valid;
  assign unit_flit[SRC_IOP_Q] = i_iop_q_flit;
  assign o_iop_q_ready = unit_ready[SRC_IOP_Q];
  assign unit_valid[SRC_HOME_F] = i_home_f_valid;
  assign unit_flit[SRC_HOME_F] = i_home_f_flit;
  assign o_home_f_ready = unit_ready[SRC_HOME_F];
  assign unit_valid[SRC_AGENT_R] = i_agent_r_valid;
  assign unit_flit[SRC_AGENT_R] = i_agent_r_flit;
  assign o_agent_r_ready = unit_ready[SRC_AGENT_R];
  assign unit_valid[SRC_HOME_R] = i_home_r_valid;
  assign unit_flit[SRC_HOME_R] = i_home_r_flit;
  assign o_home_r_ready = unit_ready[SRC_HOME_R];
  assign unit_valid[SRC_MEM_R] = i_mem_r_valid;
  assign unit_flit[SRC_MEM_R] = i_mem_r_flit;
  assign o_mem_r_ready = unit_ready[SRC_MEM_R];
  assign unit_valid[SRC_IOP_R] = i_iop_r_valid;
  assign unit_flit[SRC_IOP_R] = i_iop_r_flit;
  assign o_iop_r_ready = unit_ready[SRC_IOP_R];

  if (SOCK) begin : g_sock_units
    assign unit_valid[SRC_SOCK_AGENT_Q] = i_sock_agent_q_valid;
    assign unit_flit[SRC_SOCK_AGENT_Q] = i_sock_agent_q_flit;
    assign o_sock_agent_q_ready = unit_ready[SRC_SOCK_AGENT_Q];
    assign unit_valid[SRC_SOCK_HOME_F] = i_sock_home_f_valid;
    assign unit_flit[SRC_SOCK_HOME_F] = i_sock_home_f_flit;
    assign o_sock_home_f_ready = unit_ready[SRC_SOCK_HOME_F];
    assign unit_valid[SRC_SOCK_AGENT_R] = i_sock_agent_r_valid;
    assign unit_flit[SRC_SOCK_AGENT_R] = i_sock_agent_r_flit;
    assign o_sock_agent_r_ready = unit_ready[SRC_SOCK_AGENT_R];
    assign unit_valid[SRC_SOCK_HOME_R] = i_sock_home_r_valid;
    assign unit_flit[SRC_SOCK_HOME_R] = i_sock_home_r_flit;
    assign o_sock_home_r_ready = unit_ready[SRC_SOCK_HOME_R];
  end else begin : g_no_sock_units
    // Tiles without the bridge leave its streams open
    logic unused_sock;
    assign unused_sock = ^{i_sock_agent_q_valid, i_sock_agent_q_flit, i_sock_home_f_valid,
                           i_sock_home_f_flit, i_sock_agent_r_valid, i_sock_agent_r_flit,
                           i_sock_home_r_valid, i_sock_home_r_flit, i_sock_home_q_ready,
                           i_sock_agent_f_ready, i_sock_agent_r_ready, i_sock_home_r_ready};
    assign o_sock_agent_q_ready = 1'b0;
    assign o_sock_home_f_ready = 1'b0;
    assign o_sock_agent_r_ready = 1'b0;
    assign o_sock_home_r_ready = 1'b0;
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_stage
    cz_ni_stage u_stage (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_inject_en(i_inject_en),
        .i_valid    (unit_valid[s]),
        .o_ready    (unit_ready[s]),
        .i_flit     (unit_flit[s]),
        .o_valid    (stage_valid[s]),
        .i_ready    (stage_ready[s]),
        .o_flit     (stage_flit[s])
    );
  end

  // Sources by class, in the order of their arbiters
  assign q_src_valid = {stage_valid[SRC_IOP_Q], stage_valid[SRC_AGENT_Q]};
  assign q_src_flit[0] = stage_flit[SRC_AGENT_Q];
  assign q_src_flit[1] = stage_flit[SRC_IOP_Q];
  assign stage_ready[SRC_AGENT_Q] = q_src_ready[0];
  assign stage_ready[SRC_IOP_Q] = q_src_ready[1];

  assign f_src_valid[0] = stage_valid[SRC_HOME_F];
  assign f_src_flit[0] = stage_flit[SRC_HOME_F];
  assign stage_ready[SRC_HOME_F] = f_src_ready[0];

  assign r_src_valid[3:0] = {
    stage_valid[SRC_IOP_R],
    stage_valid[SRC_MEM_R],
    stage_valid[SRC_HOME_R],
    stage_valid[SRC_AGENT_R]
  };
  assign r_src_flit[0] = stage_flit[SRC_AGENT_R];
  assign r_src_flit[1] = stage_flit[SRC_HOME_R];
  assign r_src_flit[2] = stage_flit[SRC_MEM_R];
  assign r_src_flit[3] = stage_flit[SRC_IOP_R];
  assign stage_ready[SRC_AGENT_R] = r_src_ready[0];
  assign stage_ready[SRC_HOME_R] = r_src_ready[1];
  assign stage_ready[SRC_MEM_R] = r_src_ready[2];
  assign stage_ready[SRC_IOP_R] = r_src_ready[3];

  // The bridge's F and R follow the tile's own sources
  if (SOCK) begin : g_sock_srcs
    assign f_src_valid[1] = stage_valid[SRC_SOCK_HOME_F];
    assign f_src_flit[1] = stage_flit[SRC_SOCK_HOME_F];
    assign stage_ready[SRC_SOCK_HOME_F] = f_src_ready[1];
    assign r_src_valid[5:4] = {stage_valid[SRC_SOCK_HOME_R], stage_valid[SRC_SOCK_AGENT_R]};
    assign r_src_flit[4] = stage_flit[SRC_SOCK_AGENT_R];
    assign r_src_flit[5] = stage_flit[SRC_SOCK_HOME_R];
    assign stage_ready[SRC_SOCK_AGENT_R] = r_src_ready[4];
    assign stage_ready[SRC_SOCK_HOME_R] = r_src_ready[5];
  end

  // Class paths into the links
  logic        [           REQ_CLASSES-1:0] q_valid;
  logic        [           REQ_CLASSES-1:0] q_ready;
  cz_flit_t                                 q_flit      [   REQ_CLASSES];
  logic        [           RSP_CLASSES-1:0] rsp_valid;
  logic        [           RSP_CLASSES-1:0] rsp_ready;
  cz_flit_t                                 rsp_flit    [   RSP_CLASSES];

  // Drop reports
  logic        [        INJECT_CLASSES-1:0] drop_req;
  logic        [        INJECT_CLASSES-1:0] drop_grant;
  cz_hdr_t                                  drop_hdr    [INJECT_CLASSES];
  logic        [        INJECT_CLASSES-1:0] err_grant;
  // The one-hot grant steers the report mux; the index is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(INJECT_CLASSES)-1:0] err_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     err_any;
  cz_msg_e                                  err_msg;
  cz_line_t                                 err_line;
  logic                                     err_valid_r;
  cz_err_rec_t                              err_r;

  // Source selection
  cz_ni_src #(
      .SOURCES(Q_SOURCES)
  ) u_src_q (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_inject_en (i_inject_en),
      .i_reach     (i_reach),
      .i_valid     (q_src_valid),
      .o_ready     (q_src_ready),
      .i_flit      (q_src_flit),
      .o_valid     (q_valid[0]),
      .i_ready     (q_ready[0]),
      .o_flit      (q_flit[0]),
      .o_drop_req  (drop_req[CLASS_Q]),
      .i_drop_grant(drop_grant[CLASS_Q]),
      .o_drop_hdr  (drop_hdr[CLASS_Q])
  );

  // The proxy agent's own class Q path
  if (SOCK) begin : g_src_sock_q
    cz_flit_t sock_q_flit[1];

    assign sock_q_flit[0] = stage_flit[SRC_SOCK_AGENT_Q];

    cz_ni_src #(
        .SOURCES(1)
    ) u_src_sock_q (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_node      (i_node),
        .i_inject_en (i_inject_en),
        .i_reach     (i_reach),
        .i_valid     (stage_valid[SRC_SOCK_AGENT_Q]),
        .o_ready     (stage_ready[SRC_SOCK_AGENT_Q]),
        .i_flit      (sock_q_flit),
        .o_valid     (q_valid[1]),
        .i_ready     (q_ready[1]),
        .o_flit      (q_flit[1]),
        .o_drop_req  (drop_req[CLASS_SOCK_Q]),
        .i_drop_grant(drop_grant[CLASS_SOCK_Q]),
        .o_drop_hdr  (drop_hdr[CLASS_SOCK_Q])
    );
  end

  cz_ni_src #(
      .SOURCES(F_SRCS)
  ) u_src_f (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_inject_en (i_inject_en),
      .i_reach     (i_reach),
      .i_valid     (f_src_valid),
      .o_ready     (f_src_ready),
      .i_flit      (f_src_flit),
      .o_valid     (rsp_valid[0]),
      .i_ready     (rsp_ready[0]),
      .o_flit      (rsp_flit[0]),
      .o_drop_req  (drop_req[CLASS_F]),
      .i_drop_grant(drop_grant[CLASS_F]),
      .o_drop_hdr  (drop_hdr[CLASS_F])
  );

  cz_ni_src #(
      .SOURCES    (R_SRCS),
      .SPLIT_CLIMB(1'b1)
  ) u_src_r (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_inject_en (i_inject_en),
      .i_reach     (i_reach),
      .i_valid     (r_src_valid),
      .o_ready     (r_src_ready),
      .i_flit      (r_src_flit),
      .o_valid     (rsp_valid[1]),
      .i_ready     (rsp_ready[1]),
      .o_flit      (rsp_flit[1]),
      .o_drop_req  (drop_req[CLASS_R]),
      .i_drop_grant(drop_grant[CLASS_R]),
      .o_drop_hdr  (drop_hdr[CLASS_R])
  );

  // Injection links
  cz_ni_tx #(
      .NUM_VC (REQ_VCS),
      .CLASSES(REQ_CLASSES)
  ) u_tx_req (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (q_valid),
      .o_ready (q_ready),
      .i_flit  (q_flit),
      .o_link  (o_req_link),
      .i_credit(i_req_credit)
  );

  cz_ni_tx #(
      .NUM_VC (RSP_VCS),
      .CLASSES(RSP_CLASSES)
  ) u_tx_rsp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (rsp_valid),
      .o_ready (rsp_ready),
      .i_flit  (rsp_flit),
      .o_link  (o_rsp_link),
      .i_credit(i_rsp_credit)
  );

  // Ejection
  logic     [REQ_CONS-1:0] req_consumer_valid;
  logic     [REQ_CONS-1:0] req_consumer_ready;
  cz_flit_t                req_consumer_flit  [REQ_CONS];
  logic     [RSP_CONS-1:0] rsp_consumer_valid;
  logic     [RSP_CONS-1:0] rsp_consumer_ready;
  cz_flit_t                rsp_consumer_flit  [RSP_CONS];

  cz_ni_rx #(
      .NUM_VC   (REQ_VCS),
      .CONSUMERS(REQ_CONS),
      .RESPONSE (1'b0),
      .SOCK     (SOCK)
  ) u_rx_req (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_link  (i_req_eject_link),
      .o_credit(o_req_eject_credit),
      .o_valid (req_consumer_valid),
      .i_ready (req_consumer_ready),
      .o_flit  (req_consumer_flit)
  );

  cz_ni_rx #(
      .NUM_VC   (RSP_VCS),
      .CONSUMERS(RSP_CONS),
      .RESPONSE (1'b1),
      .SOCK     (SOCK),
      .R_SPILL  (SOCK ? BEATS_PER_LINE + 1 : 0)
  ) u_rx_rsp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_link  (i_rsp_eject_link),
      .o_credit(o_rsp_eject_credit),
      .o_valid (rsp_consumer_valid),
      .i_ready (rsp_consumer_ready),
      .o_flit  (rsp_consumer_flit)
  );

  assign o_home_q_valid = req_consumer_valid[CONSUMER_HOME_Q];
  assign o_home_q_flit = req_consumer_flit[CONSUMER_HOME_Q];
  assign req_consumer_ready[CONSUMER_HOME_Q] = i_home_q_ready;

  assign o_agent_f_valid = rsp_consumer_valid[CONSUMER_AGENT_F];
  assign o_agent_f_flit = rsp_consumer_flit[CONSUMER_AGENT_F];
  assign o_mem_f_valid = rsp_consumer_valid[CONSUMER_MEM_F];
  assign o_mem_f_flit = rsp_consumer_flit[CONSUMER_MEM_F];
  assign o_agent_r_valid = rsp_consumer_valid[CONSUMER_AGENT_R];
  assign o_agent_r_flit = rsp_consumer_flit[CONSUMER_AGENT_R];
  assign o_home_r_valid = rsp_consumer_valid[CONSUMER_HOME_R];
  assign o_home_r_flit = rsp_consumer_flit[CONSUMER_HOME_R];
  assign o_iop_r_valid = rsp_consumer_valid[CONSUMER_IOP_R];
  assign o_iop_r_flit = rsp_consumer_flit[CONSUMER_IOP_R];
  assign rsp_consumer_ready[4:0] = {
    i_iop_r_ready, i_home_r_ready, i_agent_r_ready, i_mem_f_ready, i_agent_f_ready
  };

  if (SOCK) begin : g_sock_consumers
    assign o_sock_home_q_valid = req_consumer_valid[CONSUMER_SOCK_HOME_Q];
    assign o_sock_home_q_flit = req_consumer_flit[CONSUMER_SOCK_HOME_Q];
    assign req_consumer_ready[CONSUMER_SOCK_HOME_Q] = i_sock_home_q_ready;
    assign o_sock_agent_f_valid = rsp_consumer_valid[CONSUMER_SOCK_AGENT_F];
    assign o_sock_agent_f_flit = rsp_consumer_flit[CONSUMER_SOCK_AGENT_F];
    assign o_sock_agent_r_valid = rsp_consumer_valid[CONSUMER_SOCK_AGENT_R];
    assign o_sock_agent_r_flit = rsp_consumer_flit[CONSUMER_SOCK_AGENT_R];
    assign o_sock_home_r_valid = rsp_consumer_valid[CONSUMER_SOCK_HOME_R];
    assign o_sock_home_r_flit = rsp_consumer_flit[CONSUMER_SOCK_HOME_R];
    assign rsp_consumer_ready[7:5] = {
      i_sock_home_r_ready, i_sock_agent_r_ready, i_sock_agent_f_ready
    };
  end else begin : g_no_sock_consumers
    assign o_sock_home_q_valid  = 1'b0;
    assign o_sock_home_q_flit   = '0;
    assign o_sock_agent_f_valid = 1'b0;
    assign o_sock_agent_f_flit  = '0;
    assign o_sock_agent_r_valid = 1'b0;
    assign o_sock_agent_r_flit  = '0;
    assign o_sock_home_r_valid  = 1'b0;
    assign o_sock_home_r_flit   = '0;
  end

  // Unreachable reports, one per cycle
  cz_rr_arb #(
      .N(INJECT_CLASSES)
  ) u_err_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (drop_req),
      .i_advance  (1'b1),
      .o_grant    (err_grant),
      .o_grant_idx(err_idx),
      .o_valid    (err_any)
  );

  assign drop_grant = err_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_any;
    end
  end

  always_comb begin
    err_msg  = cz_msg_e'('0);
    err_line = '0;
    for (int c = 0; c < INJECT_CLASSES; c++) begin
      if (err_grant[c]) begin
        err_msg  = cz_msg_e'(err_msg | drop_hdr[c].msg);
        err_line = err_line | drop_hdr[c].line;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      err_r.code <= ERR_UNREACHABLE;
      err_r.msg  <= err_msg;
      err_r.line <= err_line;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Assertions
  a_err_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err_valid |-> o_err.code == ERR_UNREACHABLE);
  if (SOCK) begin : g_sock_checks
    // Only the proxy agent's requests, which name it as their unit, take VC 1
    // of the request link
    // Only the unit field is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    cz_hdr_t req_link_hdr;
    /* verilator lint_on UNUSEDSIGNAL */

    assign req_link_hdr = cz_hdr_t'(o_req_link.flit.payload);

    a_sock_q_on_vc1 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_link.valid && o_req_link.flit.head |->
        (o_req_link.vc == VC_W'(1)) == (req_link_hdr.runit == UNIT_SOCK_AGENT));
  end
  a_no_drop_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_inject_en |-> drop_req == '0);

endmodule
