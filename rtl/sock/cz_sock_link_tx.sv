// Transmit side of the link. A CTRL flit from the state machine goes first.
// Otherwise REQ, SNP and RSP take turns flit by flit among the classes that
// can send, so a class whose head lacks a credit never holds up another. The
// two RSP sources share their class at packet boundaries. Outside UP every
// offered flit is taken and dropped, so no part waits on a link that is down.
module cz_sock_link_tx
  import cz_pkg::*;
  import cz_sock_pkg::*;
#(
    parameter int unsigned LINK_DELAY = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_up,
    input  logic                 i_ctrl_valid,
    input  cz_flit_t             i_ctrl_flit,
    output logic                 o_sent,
    input  logic                 i_req_valid,
    output logic                 o_req_ready,
    input  cz_flit_t             i_req_flit,
    input  logic                 i_snp_valid,
    output logic                 o_snp_ready,
    input  cz_flit_t             i_snp_flit,
    input  logic                 i_rsph_valid,
    output logic                 o_rsph_ready,
    input  cz_flit_t             i_rsph_flit,
    input  logic                 i_rspa_valid,
    output logic                 o_rspa_ready,
    input  cz_flit_t             i_rspa_flit,
    input  logic                 i_line_credit,
    input  logic           [2:0] i_sock_tx_credit,
    output logic                 o_sock_tx_valid,
    output cz_sock_class_e       o_sock_tx_class,
    output cz_flit_t             o_sock_tx_flit,
    output logic                 o_credit_in,
    output logic           [7:0] o_req_credits,
    output logic           [7:0] o_snp_credits,
    output logic           [7:0] o_rsp_credits
);

  localparam int unsigned RSP_SLOTS = cz_rsp_credits(LINK_DELAY);
  localparam int unsigned LINE_CNT_W = $clog2(LINE_CREDITS + 1);
  localparam int unsigned REQ = 32'(SCLASS_REQ);
  localparam int unsigned SNP = 32'(SCLASS_SNP);
  localparam int unsigned RSP = 32'(SCLASS_RSP);
  localparam int unsigned RSP_HOME = 0;
  localparam int unsigned RSP_AGENT = 1;

  // Credits
  logic           [SOCK_CREDIT_CLASSES-1:0] has_credit;
  logic           [SOCK_CREDIT_CLASSES-1:0] spend;
  logic           [SOCK_CREDIT_CLASSES-1:0] credit_in;
  logic           [         LINE_CNT_W-1:0] line_r;
  /* verilator lint_off UNUSEDSIGNAL */
  cz_sock_hdr_t                             req_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     req_line;
  logic                                     spend_line;

  // RSP source
  logic                                     rsp_src_r;
  logic           [                    1:0] rsp_src_valid;
  // The grant index steers the source, the one-hot grant is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [                    1:0] rsp_src_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     rsp_src_idx;
  logic                                     rsp_src_any;
  logic                                     rsp_src;
  logic                                     rsp_valid;
  cz_flit_t                                 rsp_flit;

  // Class choice
  logic           [SOCK_CREDIT_CLASSES-1:0] busy_r;
  logic           [SOCK_CREDIT_CLASSES-1:0] class_valid;
  cz_flit_t                                 class_flit    [SOCK_CREDIT_CLASSES];
  logic           [SOCK_CREDIT_CLASSES-1:0] class_req;
  logic           [SOCK_CREDIT_CLASSES-1:0] class_grant;
  logic           [                    1:0] class_idx;
  logic                                     class_any;
  logic                                     class_send;
  logic           [SOCK_CREDIT_CLASSES-1:0] taken;

  // Transmit register
  logic                                     send;
  logic                                     tx_valid_r;
  cz_sock_class_e                           tx_class_r;
  cz_flit_t                                 tx_flit_r;

  // RSP source at packet boundaries
  assign rsp_src_valid[RSP_HOME]  = i_rsph_valid;
  assign rsp_src_valid[RSP_AGENT] = i_rspa_valid;

  cz_rr_arb #(
      .N(2)
  ) u_rsp_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rsp_src_valid),
      .i_advance  (class_grant[RSP] && !busy_r[RSP]),
      .o_grant    (rsp_src_grant),
      .o_grant_idx(rsp_src_idx),
      .o_valid    (rsp_src_any)
  );

  assign rsp_src = busy_r[RSP] ? rsp_src_r : rsp_src_idx;
  assign rsp_valid = busy_r[RSP] ? rsp_src_valid[rsp_src_r] : rsp_src_any;
  assign rsp_flit = rsp_src == 1'(RSP_AGENT) ? i_rspa_flit : i_rsph_flit;

  // A class can send the next flit of its packet, or a head with its credits
  assign req_hdr = cz_sock_hdr_t'(i_req_flit.payload);
  assign req_line = cz_sock_req_has_line(req_hdr.kind, req_hdr.dirty);

  assign class_valid[REQ] = i_req_valid;
  assign class_valid[SNP] = i_snp_valid;
  assign class_valid[RSP] = rsp_valid;
  assign class_flit[REQ] = i_req_flit;
  assign class_flit[SNP] = i_snp_flit;
  assign class_flit[RSP] = rsp_flit;

  assign class_req[REQ] = i_up && !i_ctrl_valid && i_req_valid
      && (busy_r[REQ] || has_credit[REQ] && (!req_line || line_r != '0));
  assign class_req[SNP] = i_up && !i_ctrl_valid && i_snp_valid && (busy_r[SNP] || has_credit[SNP]);
  assign class_req[RSP] = i_up && !i_ctrl_valid && rsp_valid && has_credit[RSP];

  cz_rr_arb #(
      .N(SOCK_CREDIT_CLASSES)
  ) u_class_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (class_req),
      .i_advance  (1'b1),
      .o_grant    (class_grant),
      .o_grant_idx(class_idx),
      .o_valid    (class_any)
  );

  assign class_send = class_any;
  assign spend[REQ] = class_grant[REQ] && !busy_r[REQ];
  assign spend[SNP] = class_grant[SNP] && !busy_r[SNP];
  assign spend[RSP] = class_grant[RSP];
  assign spend_line = spend[REQ] && req_line;

  // Ready, or a drop outside UP
  always_comb begin
    if (!i_rst_n) begin
      taken = '0;
    end else if (!i_up) begin
      taken = '1;
    end else begin
      taken = class_grant;
    end
  end

  assign o_req_ready  = taken[REQ];
  assign o_snp_ready  = taken[SNP];
  assign o_rsph_ready = !i_up ? taken[RSP] : taken[RSP] && rsp_src == 1'(RSP_HOME);
  assign o_rspa_ready = !i_up ? taken[RSP] : taken[RSP] && rsp_src == 1'(RSP_AGENT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_up) begin
      busy_r    <= '0;
      rsp_src_r <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < SOCK_CREDIT_CLASSES; c++) begin
        if (class_grant[c]) busy_r[c] <= !class_flit[c].tail;
      end
      if (class_grant[RSP]) rsp_src_r <= rsp_src;
    end
  end

  // Credit counters
  cz_sock_link_credit #(
      .FULL(REQ_CREDITS)
  ) u_req_credit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_up       (i_up),
      .i_credit   (i_sock_tx_credit[REQ]),
      .i_spend    (spend[REQ]),
      .o_ok       (has_credit[REQ]),
      .o_credit_in(credit_in[REQ]),
      .o_count    (o_req_credits)
  );

  cz_sock_link_credit #(
      .FULL(SNP_CREDITS)
  ) u_snp_credit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_up       (i_up),
      .i_credit   (i_sock_tx_credit[SNP]),
      .i_spend    (spend[SNP]),
      .o_ok       (has_credit[SNP]),
      .o_credit_in(credit_in[SNP]),
      .o_count    (o_snp_credits)
  );

  cz_sock_link_credit #(
      .FULL(RSP_SLOTS)
  ) u_rsp_credit (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_up       (i_up),
      .i_credit   (i_sock_tx_credit[RSP]),
      .i_spend    (spend[RSP]),
      .o_ok       (has_credit[RSP]),
      .o_credit_in(credit_in[RSP]),
      .o_count    (o_rsp_credits)
  );

  assign o_credit_in = credit_in != '0;

  // Line credits are local and full again at every link-up, because the far
  // proxy agent has emptied its line buffers before it trains.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_up) begin
      line_r <= LINE_CNT_W'(LINE_CREDITS);
    end else begin
      line_r <= line_r + LINE_CNT_W'(i_line_credit) - LINE_CNT_W'(spend_line);
    end
  end

  // Transmit register
  assign send   = i_rst_n && (i_ctrl_valid || class_send);
  assign o_sent = send;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_valid_r <= 1'b0;
      tx_class_r <= SCLASS_REQ;
      tx_flit_r  <= '0;
    end else begin
      tx_valid_r <= send;
      if (i_ctrl_valid) begin
        tx_class_r <= SCLASS_CTRL;
        tx_flit_r  <= i_ctrl_flit;
      end else if (class_send) begin
        tx_class_r <= cz_sock_class_e'(class_idx);
        tx_flit_r  <= class_flit[class_idx];
      end
    end
  end

  assign o_sock_tx_valid = tx_valid_r;
  assign o_sock_tx_class = tx_class_r;
  assign o_sock_tx_flit  = tx_flit_r;

  // Assertions
  a_line_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(line_r) <= LINE_CREDITS);
  a_line_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_up && i_line_credit |-> 32'(line_r) < LINE_CREDITS || spend_line);
  a_line_spend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spend_line |-> line_r != '0);
  a_ctrl_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_valid |-> class_grant == '0);
  for (genvar c = 0; c < SOCK_CREDIT_CLASSES; c++) begin : g_class_checks
    a_head_at_boundary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_up && class_valid[c] |-> class_flit[c].head == !busy_r[c]);
  end
  // verilog_format: off
  a_req_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_req_valid && !o_req_ready |=> i_req_valid && $stable(i_req_flit));
  a_snp_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_snp_valid && !o_snp_ready ##1 i_up |-> i_snp_valid && $stable(i_snp_flit));
  a_rsph_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rsph_valid && !o_rsph_ready |=> i_rsph_valid && $stable(i_rsph_flit));
  a_rspa_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rspa_valid && !o_rspa_ready ##1 i_up |-> i_rspa_valid && $stable(i_rspa_flit));
  // verilog_format: on

endmodule
