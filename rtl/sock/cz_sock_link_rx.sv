// Receive side of the link. The PHY's flit and class enter one register, and
// in the next cycle the flit is checked against the credits given out and the
// packet rules of its class. While UP a good REQ or SNP flit is pushed to its
// part at once and a good RSP flit goes into the RSP buffer. Anything else is
// dropped, and a bad flit while UP is reported to the state machine.
module cz_sock_link_rx
  import cz_pkg::*;
  import cz_sock_pkg::*;
#(
    parameter int unsigned LINK_DELAY = 8
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_up,
    input  logic                 i_sock_rx_valid,
    input  cz_sock_class_e       i_sock_rx_class,
    input  cz_flit_t             i_sock_rx_flit,
    output logic           [2:0] o_sock_rx_credit,
    output logic                 o_rx_valid,
    output logic                 o_rx_ctrl,
    output cz_sock_ctrl_t        o_rx_ctrl_hdr,
    output logic                 o_rule_err,
    output logic                 o_req_rx_valid,
    output cz_flit_t             o_req_rx_flit,
    output logic                 o_snp_rx_valid,
    output cz_flit_t             o_snp_rx_flit,
    output logic                 o_rsph_rx_valid,
    input  logic                 i_rsph_rx_ready,
    output cz_flit_t             o_rsph_rx_flit,
    output logic                 o_rspa_rx_valid,
    input  logic                 i_rspa_rx_ready,
    output cz_flit_t             o_rspa_rx_flit,
    input  logic                 i_req_credit_ret,
    input  logic                 i_snp_credit_ret
);

  localparam int unsigned RSP_SLOTS = cz_rsp_credits(LINK_DELAY);
  localparam int unsigned LEFT_W = 3;
  localparam int unsigned REQ = 32'(SCLASS_REQ);
  localparam int unsigned SNP = 32'(SCLASS_SNP);
  localparam int unsigned RSP = 32'(SCLASS_RSP);

  // Receive register
  logic                                                 rx_valid_r;
  cz_sock_class_e                                       rx_class_r;
  cz_flit_t                                             rx_flit_r;
  // The checks read the kind and dirty fields alone
  /* verilator lint_off UNUSEDSIGNAL */
  cz_sock_hdr_t                                         hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  cz_sock_ctrl_t                                        ctrl_hdr;

  // Packet state per credited class
  logic           [SOCK_CREDIT_CLASSES-1:0]             open_r;
  logic           [SOCK_CREDIT_CLASSES-1:0][LEFT_W-1:0] left_r;
  logic           [SOCK_CREDIT_CLASSES-1:0]             given;
  logic           [SOCK_CREDIT_CLASSES-1:0]             spent;
  logic           [SOCK_CREDIT_CLASSES-1:0]             freed;
  logic           [SOCK_CREDIT_CLASSES-1:0]             take;
  logic                                                 rsp_home_r;
  logic                                                 rsp_free;

  // Checks of the flit in the register
  logic                                                 is_ctrl;
  logic                                                 is_credited;
  logic           [SOCK_CREDIT_CLASSES-1:0]             is_class;
  logic           [             LEFT_W-1:0]             data_flits;
  logic                                                 class_open;
  logic           [             LEFT_W-1:0]             class_left;
  logic                                                 class_given;
  logic                                                 head_ok;
  logic                                                 data_ok;
  logic                                                 flit_ok;
  logic                                                 ctrl_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_valid_r <= 1'b0;
      rx_class_r <= SCLASS_REQ;
    end else begin
      rx_valid_r <= i_sock_rx_valid;
      if (i_sock_rx_valid) rx_class_r <= i_sock_rx_class;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sock_rx_valid) rx_flit_r <= i_sock_rx_flit;
  end

  assign hdr = cz_sock_hdr_t'(rx_flit_r.payload);
  assign ctrl_hdr = cz_sock_ctrl_t'(rx_flit_r.payload);
  assign is_ctrl = rx_valid_r && rx_class_r == SCLASS_CTRL;
  assign is_credited = rx_valid_r && rx_class_r != SCLASS_CTRL;

  for (genvar c = 0; c < SOCK_CREDIT_CLASSES; c++) begin : g_is_class
    assign is_class[c] = rx_valid_r && 32'(rx_class_r) == c;
  end

  // Rules of a credited flit
  // Every RSP flit spends a credit, and of REQ and SNP only the head.
  always_comb begin
    class_open  = 1'b0;
    class_left  = '0;
    class_given = 1'b0;
    for (int unsigned c = 0; c < SOCK_CREDIT_CLASSES; c++) begin
      if (is_class[c]) begin
        class_open  = open_r[c];
        class_left  = left_r[c];
        class_given = given[c];
      end
    end
  end

  assign data_flits = cz_sock_data_flits(rx_class_r, hdr.kind, hdr.dirty);
  assign head_ok = !class_open && class_given && cz_sock_kind_known(
      rx_class_r, hdr.kind
  ) && rx_flit_r.tail == (data_flits == '0);
  assign data_ok = class_open && (rx_class_r != SCLASS_RSP || class_given)
      && rx_flit_r.tail == (class_left == LEFT_W'(1));
  assign flit_ok = rx_flit_r.head ? head_ok : data_ok;
  assign ctrl_ok = rx_flit_r.head && rx_flit_r.tail && cz_sock_kind_known(
      SCLASS_CTRL, ctrl_hdr.kind
  );

  for (genvar c = 0; c < SOCK_CREDIT_CLASSES; c++) begin : g_take
    assign take[c]  = i_up && is_class[c] && flit_ok;
    assign spent[c] = take[c] && (c == RSP || rx_flit_r.head);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_up) begin
      open_r <= '0;
      left_r <= '0;
    end else begin
      for (int unsigned c = 0; c < SOCK_CREDIT_CLASSES; c++) begin
        if (take[c]) begin
          open_r[c] <= !rx_flit_r.tail;
          left_r[c] <= rx_flit_r.head ? data_flits : left_r[c] - 1'b1;
        end
      end
    end
  end

  assign o_rx_valid = rx_valid_r;
  assign o_rx_ctrl = is_ctrl && ctrl_ok;
  assign o_rx_ctrl_hdr = ctrl_hdr;
  assign o_rule_err = i_up && (is_credited && !flit_ok || is_ctrl && !ctrl_ok);

  // REQ and SNP are pushed straight from the register
  assign o_req_rx_valid = take[REQ];
  assign o_req_rx_flit = rx_flit_r;
  assign o_snp_rx_valid = take[SNP];
  assign o_snp_rx_flit = rx_flit_r;

  // RSP buffer, with each packet's part fixed by its head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_home_r <= 1'b0;
    end else if (take[RSP] && rx_flit_r.head) begin
      rsp_home_r <= hdr.kind <= RSP_LAST_HOME_KIND;
    end
  end

  cz_sock_link_rsp_buf #(
      .SLOTS(RSP_SLOTS)
  ) u_rsp_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_up         (i_up),
      .i_write      (take[RSP]),
      .i_home       (rx_flit_r.head ? hdr.kind <= RSP_LAST_HOME_KIND : rsp_home_r),
      .i_flit       (rx_flit_r),
      .o_home_valid (o_rsph_rx_valid),
      .i_home_ready (i_rsph_rx_ready),
      .o_agent_valid(o_rspa_rx_valid),
      .i_agent_ready(i_rspa_rx_ready),
      .o_flit       (o_rsph_rx_flit),
      .o_free       (rsp_free)
  );

  assign o_rspa_rx_flit = o_rsph_rx_flit;

  // Credit return per class
  assign freed[REQ] = i_req_credit_ret;
  assign freed[SNP] = i_snp_credit_ret;
  assign freed[RSP] = rsp_free;

  cz_sock_link_ret #(
      .FULL(REQ_CREDITS)
  ) u_req_ret (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_up    (i_up),
      .i_free  (freed[REQ]),
      .i_spent (spent[REQ]),
      .o_credit(o_sock_rx_credit[REQ]),
      .o_given (given[REQ])
  );

  cz_sock_link_ret #(
      .FULL(SNP_CREDITS)
  ) u_snp_ret (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_up    (i_up),
      .i_free  (freed[SNP]),
      .i_spent (spent[SNP]),
      .o_credit(o_sock_rx_credit[SNP]),
      .o_given (given[SNP])
  );

  cz_sock_link_ret #(
      .FULL(RSP_SLOTS)
  ) u_rsp_ret (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_up    (i_up),
      .i_free  (freed[RSP]),
      .i_spent (spent[RSP]),
      .o_credit(o_sock_rx_credit[RSP]),
      .o_given (given[RSP])
  );

  // Assertions
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take));
  a_take_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take != '0 |-> i_up);
  a_left_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r[REQ] |-> left_r[REQ] != '0 && left_r[REQ] <= LEFT_W'(5));
  a_rsp_left_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_r[RSP] |-> left_r[RSP] != '0 && left_r[RSP] <= LEFT_W'(4));
  a_snp_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_r[SNP]);
  a_bad_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rule_err |-> take == '0);

endmodule
