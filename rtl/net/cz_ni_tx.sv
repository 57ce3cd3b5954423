// Injection link into the local input of one router. A class offers the next
// flit of its current packet. A head may take any VC of its class that has a
// credit, and the rest of the packet follows on that VC. Classes share the
// link flit by flit under a rotating grant, as a router output would.
module cz_ni_tx
  import cz_pkg::*;
#(
    parameter int unsigned NUM_VC  = 2,
    parameter int unsigned CLASSES = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic       [CLASSES-1:0] i_valid,
    output logic       [CLASSES-1:0] o_ready,
    input  cz_flit_t                 i_flit  [CLASSES],
    output cz_link_t                 o_link,
    input  cz_credit_t               i_credit
);

  localparam int unsigned CLASS_VCS = NUM_VC / CLASSES;
  localparam int unsigned CLASS_VC_W = $clog2(CLASS_VCS > 1 ? CLASS_VCS : 2);
  localparam int unsigned CREDIT_W = $clog2(VC_DEPTH + 1);

  // Credits
  logic     [  CREDIT_W-1:0] credit_r     [ NUM_VC];
  logic     [    NUM_VC-1:0] credit_in;
  logic     [    NUM_VC-1:0] credit_ok;
  logic     [    NUM_VC-1:0] spend;

  // Packet state per class
  logic     [   CLASSES-1:0] busy_r;
  logic     [CLASS_VC_W-1:0] packet_vc_r  [CLASSES];
  logic     [CLASS_VC_W-1:0] class_vc     [CLASSES];
  logic     [   CLASSES-1:0] class_req;

  // Link arbitration
  logic     [   CLASSES-1:0] class_grant;
  logic                      send;
  logic     [      VC_W-1:0] send_vc;
  cz_flit_t                  send_flit;
  logic                      link_valid_r;
  logic     [      VC_W-1:0] link_vc_r;
  cz_flit_t                  link_flit_r;

  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    assign credit_in[v] = i_credit.valid && i_credit.vc == VC_W'(v);
    assign credit_ok[v] = credit_r[v] != '0 || credit_in[v];
    assign spend[v] = send && send_vc == VC_W'(v);
  end

  // VC choice per class
  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    logic [ CLASS_VCS-1:0] vc_free;
    logic [CLASS_VC_W-1:0] vc_pick;

    assign vc_free = credit_ok[c*CLASS_VCS+:CLASS_VCS];

    // A class with one VC, as at the bridge's node, has no choice to make
    if (CLASS_VCS > 1) begin : g_vc_arb
      // The grant index is used, not the one-hot grant.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [CLASS_VCS-1:0] vc_grant;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                 vc_any;
      logic                 head_sent;

      assign head_sent = class_grant[c] && send && !busy_r[c];

      cz_rr_arb #(
          .N(CLASS_VCS)
      ) u_vc_arb (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_req      (vc_free),
          .i_advance  (head_sent),
          .o_grant    (vc_grant),
          .o_grant_idx(vc_pick),
          .o_valid    (vc_any)
      );

      assign class_req[c] = i_valid[c] && (busy_r[c] ? vc_free[packet_vc_r[c]] : vc_any);
    end else begin : g_one_vc
      assign vc_pick = '0;
      assign class_req[c] = i_valid[c] && vc_free[0];
    end

    assign class_vc[c] = busy_r[c] ? packet_vc_r[c] : vc_pick;
  end

  // Flit-level arbitration between classes
  if (CLASSES > 1) begin : g_class_arb
    // The one-hot grant steers the muxes; the index and valid are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(CLASSES)-1:0] win_idx;
    logic                       win_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    cz_rr_arb #(
        .N(CLASSES)
    ) u_class_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (class_req),
        .i_advance  (1'b1),
        .o_grant    (class_grant),
        .o_grant_idx(win_idx),
        .o_valid    (win_valid)
    );
  end else begin : g_one_class
    assign class_grant = class_req;
  end

  // Winning flit and its VC
  always_comb begin
    send_vc   = '0;
    send_flit = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (class_grant[c]) begin
        send_vc   = send_vc | VC_W'(CLASS_VCS * c + 32'(class_vc[c]));
        send_flit = send_flit | i_flit[c];
      end
    end
  end

  assign send = i_rst_n && class_grant != '0;
  assign o_ready = send ? class_grant : '0;

  // Credit counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int v = 0; v < NUM_VC; v++) begin
        credit_r[v] <= CREDIT_W'(VC_DEPTH);
      end
    end else begin
      for (int v = 0; v < NUM_VC; v++) begin
        credit_r[v] <= credit_r[v] + CREDIT_W'(credit_in[v]) - CREDIT_W'(spend[v]);
      end
    end
  end

  // Packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      for (int c = 0; c < CLASSES; c++) begin
        packet_vc_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (send && class_grant[c]) begin
          busy_r[c] <= !i_flit[c].tail;
          packet_vc_r[c] <= class_vc[c];
        end
      end
    end
  end

  // Link register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= 1'b0;
    end else begin
      link_valid_r <= send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      link_vc_r   <= send_vc;
      link_flit_r <= send_flit;
    end
  end

  assign o_link.valid = link_valid_r;
  assign o_link.vc = link_vc_r;
  assign o_link.flit = link_flit_r;

  // Assertions
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc_checks
    a_credit_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_in[v] |-> credit_r[v] != CREDIT_W'(VC_DEPTH) || spend[v]);
    a_spend_with_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spend[v] |-> credit_ok[v]);
  end

  for (genvar c = 0; c < CLASSES; c++) begin : g_class_checks
    a_head_at_boundary :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[c] |-> i_flit[c].head == !busy_r[c]);
  end

  a_credit_vc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_credit.valid |-> 32'(i_credit.vc) < NUM_VC);
  a_no_send_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_ready == '0);

endmodule
