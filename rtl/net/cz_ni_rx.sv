// Ejection side of one network. Every VC has a buffer of VC_DEPTH flits that
// the router fills against credits, as it would a router input. A consumer
// stream takes one packet at a time: while it is free it picks, round robin,
// a VC whose oldest flit is a head for it, and it stays on that VC until the
// tail has moved. Credits for freed flits go back one per cycle.
module cz_ni_rx
  import cz_pkg::*;
  import cz_ni_pkg::*;
#(
    parameter int unsigned NUM_VC    = 2,
    parameter int unsigned CONSUMERS = 1,
    parameter bit          RESPONSE  = 1'b0,
    parameter bit          SOCK      = 1'b0,
    parameter int unsigned R_SPILL   = 0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  cz_link_t                   i_link,
    output cz_credit_t                 o_credit,
    output logic       [CONSUMERS-1:0] o_valid,
    input  logic       [CONSUMERS-1:0] i_ready,
    output cz_flit_t                   o_flit  [CONSUMERS]
);

  localparam int unsigned VC_IDX_W = $clog2(NUM_VC > 1 ? NUM_VC : 2);
  localparam int unsigned COUNT_W = $clog2(VC_DEPTH + 1);

  // VC buffers
  logic     [    NUM_VC-1:0] push;
  logic     [    NUM_VC-1:0] pop;
  logic     [    NUM_VC-1:0] freed;
  logic     [    NUM_VC-1:0] buf_space;
  logic     [    NUM_VC-1:0] buf_valid;
  cz_flit_t                  buf_flit       [   NUM_VC];
  logic     [   COUNT_W-1:0] buf_count      [   NUM_VC];
  logic     [CONSUMER_W-1:0] buf_consumer   [   NUM_VC];

  // Consumer ownership
  logic     [ CONSUMERS-1:0] owner_valid_r;
  logic     [  VC_IDX_W-1:0] owner_vc_r     [CONSUMERS];
  logic     [  VC_IDX_W-1:0] stream_vc      [CONSUMERS];
  logic     [ CONSUMERS-1:0] stream_move;

  // Credit return
  logic     [   COUNT_W-1:0] owed_r         [   NUM_VC];
  logic     [    NUM_VC-1:0] owed_req;
  logic     [    NUM_VC-1:0] owed_grant;
  logic     [  VC_IDX_W-1:0] owed_idx;
  logic                      owed_any;
  logic                      credit_valid_r;
  logic     [      VC_W-1:0] credit_vc_r;

  // Only the type and unit fields are checked.
  /* verilator lint_off UNUSEDSIGNAL */
  cz_hdr_t                   link_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign link_hdr = cz_hdr_t'(i_link.flit.payload);

  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    assign push[v] = i_link.valid && i_link.vc == VC_W'(v);

    // A class R VC with a spill stage frees its credited slot as the flit
    // moves on, so a packet that waits for its consumer does not hold the
    // router's VC behind it
    if (RESPONSE && v >= 2 && R_SPILL > 0) begin : g_spill
      logic     move_valid;
      logic     move_ready;
      cz_flit_t move_flit;

      cz_fifo #(
          .WIDTH(FLIT_W),
          .DEPTH(VC_DEPTH)
      ) u_buf (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(push[v]),
          .o_ready(buf_space[v]),
          .i_data (i_link.flit),
          .o_valid(move_valid),
          .i_ready(move_ready),
          .o_data (move_flit),
          .o_count(buf_count[v])
      );

      // verilator lint_off PINCONNECTEMPTY
      cz_fifo #(
          .WIDTH(FLIT_W),
          .DEPTH(R_SPILL)
      ) u_spill (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(move_valid),
          .o_ready(move_ready),
          .i_data (move_flit),
          .o_valid(buf_valid[v]),
          .i_ready(pop[v]),
          .o_data (buf_flit[v]),
          .o_count()
      );
      // verilator lint_on PINCONNECTEMPTY

      assign freed[v] = move_valid && move_ready;
    end else begin : g_plain
      // Tile K-1 hands its class Q heads to both homes, and the read mux
      // of the buffer stood at the start of its slowest path, so there the
      // head is held in a register of its own
      cz_fifo #(
          .WIDTH   (FLIT_W),
          .DEPTH   (VC_DEPTH),
          .HEAD_REG(SOCK && !RESPONSE)
      ) u_buf (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(push[v]),
          .o_ready(buf_space[v]),
          .i_data (i_link.flit),
          .o_valid(buf_valid[v]),
          .i_ready(pop[v]),
          .o_data (buf_flit[v]),
          .o_count(buf_count[v])
      );

      assign freed[v] = pop[v];
    end

    // Consumer of the waiting head
    if (RESPONSE) begin : g_rsp_decode
      // Only the type and unit fields steer the head.
      /* verilator lint_off UNUSEDSIGNAL */
      cz_hdr_t head_hdr;
      /* verilator lint_on UNUSEDSIGNAL */

      assign head_hdr = cz_hdr_t'(buf_flit[v].payload);
      assign buf_consumer[v] = cz_ni_rsp_consumer(SOCK, VC_W'(v), head_hdr.msg, head_hdr.dunit);
    end else if (SOCK) begin : g_req_decode
      // Only the unit field steers the head.
      /* verilator lint_off UNUSEDSIGNAL */
      cz_hdr_t head_hdr;
      /* verilator lint_on UNUSEDSIGNAL */

      assign head_hdr = cz_hdr_t'(buf_flit[v].payload);
      assign buf_consumer[v] = cz_ni_req_consumer(SOCK, head_hdr.dunit);
    end else begin : g_req_decode
      assign buf_consumer[v] = CONSUMER_W'(CONSUMER_HOME_Q);
    end

    always_comb begin
      pop[v] = 1'b0;
      for (int c = 0; c < CONSUMERS; c++) begin
        if (cz_ni_can_own(RESPONSE, c, v) && stream_move[c] && stream_vc[c] == VC_IDX_W'(v)) begin
          pop[v] = 1'b1;
        end
      end
    end
  end

  // Consumer streams
  for (genvar c = 0; c < CONSUMERS; c++) begin : g_consumer
    logic [  NUM_VC-1:0] head_req;
    logic [VC_IDX_W-1:0] arb_idx;
    logic                arb_valid;
    logic                take_new;
    // The grant index is used, not the one-hot grant.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  NUM_VC-1:0] arb_grant;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar v = 0; v < NUM_VC; v++) begin : g_req
      assign head_req[v] = cz_ni_can_own(
          RESPONSE, c, v
      ) && buf_valid[v] && buf_flit[v].head && buf_consumer[v] == CONSUMER_W'(c);
    end

    cz_rr_arb #(
        .N(NUM_VC)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (head_req),
        .i_advance  (take_new),
        .o_grant    (arb_grant),
        .o_grant_idx(arb_idx),
        .o_valid    (arb_valid)
    );

    // A stream is bound to the VC as soon as it offers the head, so that the
    // offered flit cannot change while the consumer holds ready low.
    assign take_new = !owner_valid_r[c] && arb_valid;
    assign stream_vc[c] = owner_valid_r[c] ? owner_vc_r[c] : arb_idx;
    assign o_valid[c] = i_rst_n && (owner_valid_r[c] ? buf_valid[owner_vc_r[c]] : arb_valid);
    assign o_flit[c] = buf_flit[stream_vc[c]];
    assign stream_move[c] = o_valid[c] && i_ready[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owner_valid_r[c] <= 1'b0;
        owner_vc_r[c] <= '0;
      end else begin
        if (stream_move[c] && o_flit[c].tail) begin
          owner_valid_r[c] <= 1'b0;
        end else if (take_new) begin
          owner_valid_r[c] <= 1'b1;
        end
        if (take_new) begin
          owner_vc_r[c] <= arb_idx;
        end
      end
    end
  end

  // Credit return, one per cycle in rotation
  for (genvar v = 0; v < NUM_VC; v++) begin : g_owed
    assign owed_req[v] = owed_r[v] != '0 || freed[v];
  end

  cz_rr_arb #(
      .N(NUM_VC)
  ) u_credit_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (owed_req),
      .i_advance  (1'b1),
      .o_grant    (owed_grant),
      .o_grant_idx(owed_idx),
      .o_valid    (owed_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_valid_r <= 1'b0;
      credit_vc_r <= '0;
      for (int v = 0; v < NUM_VC; v++) begin
        owed_r[v] <= '0;
      end
    end else begin
      credit_valid_r <= owed_any;
      credit_vc_r <= VC_W'(owed_idx);
      for (int v = 0; v < NUM_VC; v++) begin
        owed_r[v] <= owed_r[v] + COUNT_W'(freed[v]) - COUNT_W'(owed_grant[v]);
      end
    end
  end

  assign o_credit.valid = credit_valid_r;
  assign o_credit.vc = credit_vc_r;

  // Assertions
  cz_flit_t [CONSUMERS-1:0] offered;

  for (genvar c = 0; c < CONSUMERS; c++) begin : g_stream_checks
    assign offered[c] = o_flit[c];

    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_valid[c] && !i_ready[c] |=> o_valid[c]);
    a_flit_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && o_valid[c] && !i_ready[c] |=> $stable(
        offered[c]
    ));
    a_owner_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !owner_valid_r[c] && o_valid[c] |-> o_flit[c].head);
  end

  for (genvar v = 0; v < NUM_VC; v++) begin : g_buf_checks
    logic [CONSUMERS-1:0] bound;

    for (genvar c = 0; c < CONSUMERS; c++) begin : g_bound
      assign bound[c] = owner_valid_r[c] && owner_vc_r[c] == VC_IDX_W'(v);
    end

    a_one_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bound));
    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[v] |-> buf_space[v]);
    a_credit_balance :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(buf_count[v]) + 32'(owed_r[v]) <= VC_DEPTH);
    if (RESPONSE) begin : g_class_check
      a_vc_class :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          push[v] && i_link.flit.head |->
          cz_msg_class(
          link_hdr.msg
      ) == ((v < 2) ? CLASS_F : CLASS_R));
      a_r_unit :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          push[v] && i_link.flit.head && v >= 2 |->
          link_hdr.dunit != UNIT_MEM);
    end else begin : g_class_check
      a_vc_class :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          push[v] && i_link.flit.head |->
          cz_msg_class(
          link_hdr.msg
      ) == CLASS_Q);
    end
    a_consumer_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        buf_valid[v] && buf_flit[v].head |-> 32'(buf_consumer[v]) < CONSUMERS);
  end

  a_link_vc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link.valid |-> 32'(i_link.vc) < NUM_VC);
  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_valid == '0);

endmodule
