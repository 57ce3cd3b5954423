// Network interface of a tile. Every source enters through an input
// register. Each injection class has its own source selection, which fills
// in the source node and Y-channel bit and drops packets to unreachable
// nodes. Class Q feeds the request router, and F and R share the response
// router's local input flit by flit. On ejection every VC is buffered like a
// router input and reassembled per VC for its consumer.
module cz_ni
  import cz_pkg::*;
  import cz_ni_pkg::*;
(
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

  localparam int unsigned INJECT_CLASSES = 3;
  localparam int unsigned RSP_CLASSES = 2;

  // Transmit sources, each behind an input register
  localparam int unsigned SOURCES = Q_SOURCES + F_SOURCES + R_SOURCES;
  localparam int unsigned SRC_AGENT_Q = 0;
  localparam int unsigned SRC_IOP_Q = 1;
  localparam int unsigned SRC_HOME_F = 2;
  localparam int unsigned SRC_AGENT_R = 3;
  localparam int unsigned SRC_HOME_R = 4;
  localparam int unsigned SRC_MEM_R = 5;
  localparam int unsigned SRC_IOP_R = 6;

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
  logic     [F_SOURCES-1:0] f_src_valid;
  logic     [F_SOURCES-1:0] f_src_ready;
  cz_flit_t                 f_src_flit  [F_SOURCES];
  logic     [R_SOURCES-1:0] r_src_valid;
  logic     [R_SOURCES-1:0] r_src_ready;
  cz_flit_t                 r_src_flit  [R_SOURCES];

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

  assign f_src_valid = stage_valid[SRC_HOME_F];
  assign f_src_flit[0] = stage_flit[SRC_HOME_F];
  assign stage_ready[SRC_HOME_F] = f_src_ready[0];

  assign r_src_valid = {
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

  // Class paths into the links
  logic                                     q_valid;
  logic                                     q_ready;
  cz_flit_t                                 q_flit      [             1];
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
      .o_valid     (q_valid),
      .i_ready     (q_ready),
      .o_flit      (q_flit[0]),
      .o_drop_req  (drop_req[CLASS_Q]),
      .i_drop_grant(drop_grant[CLASS_Q]),
      .o_drop_hdr  (drop_hdr[CLASS_Q])
  );

  cz_ni_src #(
      .SOURCES(F_SOURCES)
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
      .SOURCES(R_SOURCES)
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
      .CLASSES(1)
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
  logic     [REQ_CONSUMERS-1:0] req_consumer_valid;
  logic     [REQ_CONSUMERS-1:0] req_consumer_ready;
  cz_flit_t                     req_consumer_flit  [REQ_CONSUMERS];
  logic     [RSP_CONSUMERS-1:0] rsp_consumer_valid;
  logic     [RSP_CONSUMERS-1:0] rsp_consumer_ready;
  cz_flit_t                     rsp_consumer_flit  [RSP_CONSUMERS];

  cz_ni_rx #(
      .NUM_VC   (REQ_VCS),
      .CONSUMERS(REQ_CONSUMERS),
      .RESPONSE (1'b0)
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
      .CONSUMERS(RSP_CONSUMERS),
      .RESPONSE (1'b1)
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
  assign rsp_consumer_ready = {
    i_iop_r_ready, i_home_r_ready, i_agent_r_ready, i_mem_f_ready, i_agent_f_ready
  };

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
  a_no_drop_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_inject_en |-> drop_req == '0);

endmodule
