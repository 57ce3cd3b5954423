// Senders of the proxy agent: the request register toward the network, the
// RSP answers toward the link and the Unblock register. A request leaves
// from a tracker picked round robin, or straight from a REQ head without
// data when nothing waits, which is the three-cycle request path. An answer
// header is offered as soon as its tracker is complete, and its data beats
// come from the data RAM one read ahead of the link.
module cz_sock_agent_tx
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import cz_sock_agent_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_link_up,
    // REQ head for the direct path
    input  logic                                    i_new_valid,
    input  logic                                    i_new_has_data,
    // Only kind and line are read
    // verilator lint_off UNUSEDSIGNAL
    input  cz_sock_hdr_t                            i_new_hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  cz_node_t                                i_new_home,
    input  sa_trk_t                                 i_new_id,
    output logic                                    o_new_bypass,
    // Tracker requests
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_send_want,
    output logic                                    o_send_take,
    output sa_trk_t                                 o_send_id,
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_answer_want,
    output logic                                    o_answer_done,
    output sa_trk_t                                 o_answer_id,
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_unblock_want,
    output logic                                    o_unblock_done,
    output sa_trk_t                                 o_unblock_id,
    // Tracker fields
    input  logic          [            SKIND_W-1:0] i_kind        [ SOCK_AGENT_TRACKERS],
    input  cz_line_t                                i_line        [ SOCK_AGENT_TRACKERS],
    input  cz_node_t                                i_home        [ SOCK_AGENT_TRACKERS],
    input  logic          [         SOCK_TRK_W-1:0] i_home_trk    [ SOCK_AGENT_TRACKERS],
    input  logic          [              TRK_W-1:0] i_trk         [ SOCK_AGENT_TRACKERS],
    input  cz_grant_e                               i_grant       [ SOCK_AGENT_TRACKERS],
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_err_bit,
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_granted,
    input  sa_buf_t                                 i_buf         [ SOCK_AGENT_TRACKERS],
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_has_buf,
    // Line buffers
    input  sa_line_data_t                           i_buf_data    [SOCK_AGENT_LINE_BUFS],
    input  logic          [             SIDE_W-1:0] i_buf_side    [SOCK_AGENT_LINE_BUFS],
    input  sa_amo_t                                 i_buf_amo     [SOCK_AGENT_LINE_BUFS],
    output logic                                    o_buf_free,
    output sa_buf_t                                 o_buf_free_id,
    // Data RAM read port
    output logic                                    o_ram_re,
    output sa_ram_addr_t                            o_ram_raddr,
    input  cz_payload_t                             i_ram_rdata,
    // Streams
    output logic                                    o_q_valid,
    input  logic                                    i_q_ready,
    output cz_flit_t                                o_q_flit,
    output logic                                    o_rspa_valid,
    input  logic                                    i_rspa_ready,
    output cz_flit_t                                o_rspa_flit,
    output logic                                    o_ub_valid,
    input  logic                                    i_ub_ready,
    output cz_flit_t                                o_ub_flit
);

  localparam int unsigned N = SOCK_AGENT_TRACKERS;

  // Request register
  logic                       q_valid_r;
  cz_flit_t                   q_flit_r;
  logic         [SKIND_W-1:0] q_kind_r;
  sa_buf_t                    q_buf_r;
  logic                       q_has_buf_r;
  logic         [        2:0] q_beat_r;
  logic         [        2:0] q_flits_r;
  logic                       q_free;
  logic                       q_mid;
  logic                       q_load_data;
  logic                       q_load_pick;
  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic         [      N-1:0] send_grant;
  // verilator lint_on UNUSEDSIGNAL
  sa_trk_t                    send_id;
  logic                       send_valid;

  // Request header source
  logic         [SKIND_W-1:0] h_kind;
  cz_line_t                   h_line;
  cz_node_t                   h_home;
  sa_trk_t                    h_id;
  sa_amo_t                    h_amo;
  logic                       h_has_data;
  sa_buf_t                    h_buf;
  cz_hdr_t                    q_hdr;
  logic         [        2:0] q_hdr_flits;
  cz_payload_t                q_data;

  // RSP sender
  logic                       a_lock_r;
  sa_trk_t                    a_id_r;
  logic         [        2:0] a_beat_r;
  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic         [      N-1:0] answer_grant;
  // verilator lint_on UNUSEDSIGNAL
  sa_trk_t                    answer_id;
  logic                       answer_valid;
  sa_trk_t                    a_sel;
  logic                       a_offer;
  logic                       a_take;
  logic                       a_last;
  cz_sock_hdr_t               a_hdr;
  logic         [        2:0] a_flits;

  // Unblock register
  logic                       ub_valid_r;
  sa_trk_t                    ub_id_r;
  logic         [      N-1:0] ub_want;
  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic         [      N-1:0] ub_grant;
  // verilator lint_on UNUSEDSIGNAL
  sa_trk_t                    ub_pick;
  logic                       ub_pick_valid;
  logic                       ub_load;
  cz_hdr_t                    ub_hdr;

  // Request register
  cz_rr_arb #(
      .N(N)
  ) u_send_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_send_want),
      .i_advance  (q_load_pick),
      .o_grant    (send_grant),
      .o_grant_idx(send_id),
      .o_valid    (send_valid)
  );

  assign q_free = !q_valid_r || i_q_ready;
  assign q_mid = q_valid_r && !q_flit_r.tail;
  assign q_load_data = q_free && q_mid;
  assign q_load_pick = q_free && !q_mid && send_valid;
  assign o_new_bypass = q_free && !q_mid && !send_valid && i_new_valid && !i_new_has_data
      && i_link_up;

  assign o_send_take = q_load_pick;
  assign o_send_id = send_id;

  // Header of the picked tracker, or of the REQ head on the direct path
  always_comb begin
    if (send_valid) begin
      h_kind     = i_kind[send_id];
      h_line     = i_line[send_id];
      h_home     = i_home[send_id];
      h_id       = send_id;
      h_has_data = i_has_buf[send_id];
      h_buf      = i_buf[send_id];
    end else begin
      h_kind     = i_new_hdr.kind;
      h_line     = i_new_hdr.line;
      h_home     = i_new_home;
      h_id       = i_new_id;
      h_has_data = 1'b0;
      h_buf      = '0;
    end
    h_amo = i_buf_amo[h_buf];
  end

  always_comb begin
    q_hdr = '0;
    q_hdr.dst = h_home;
    q_hdr.msg = sa_req_msg(h_kind);
    q_hdr.dunit = UNIT_HOME;
    q_hdr.runit = UNIT_SOCK_AGENT;
    q_hdr.txn = TXN_W'(h_id);
    q_hdr.line = h_line;
    if (h_kind == REQ_AMO) begin
      q_hdr.amo_op = h_amo.op;
      q_hdr.amo_dw = h_amo.dw;
      q_hdr.offset = h_amo.offset;
    end
    if (h_kind == REQ_WRITEPARTIAL) begin
      q_hdr.partial = 1'b1;
    end
    // A Downgrade with the line sets partial, which stands for dirty there
    if (h_kind == REQ_DOWNGRADE && h_has_data) begin
      q_hdr.partial = 1'b1;
      q_hdr.dirty   = 1'b1;
    end
  end

  assign q_hdr_flits = cz_msg_data_flits(q_hdr.msg, q_hdr.partial);
  assign q_data = sa_req_flit(q_kind_r, q_beat_r, i_buf_data[q_buf_r], i_buf_side[q_buf_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
    end else if (q_free) begin
      q_valid_r <= q_load_data || q_load_pick || o_new_bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_load_data) begin
      q_flit_r <= '{head: 1'b0, tail: q_beat_r + 3'd1 == q_flits_r, payload: q_data};
      q_beat_r <= q_beat_r + 3'd1;
    end else if (q_load_pick || o_new_bypass) begin
      q_flit_r    <= '{head: 1'b1, tail: q_hdr_flits == 3'd0, payload: cz_payload_t'(q_hdr)};
      q_kind_r    <= h_kind;
      q_buf_r     <= h_buf;
      q_has_buf_r <= h_has_data;
      q_beat_r    <= '0;
      q_flits_r   <= q_hdr_flits;
    end
  end

  assign o_q_valid = q_valid_r;
  assign o_q_flit = q_flit_r;

  // The line buffer is free once the request's last flit is in the network
  assign o_buf_free = q_valid_r && i_q_ready && q_flit_r.tail && q_has_buf_r;
  assign o_buf_free_id = q_buf_r;

  // RSP sender. A packet is withdrawn when the link leaves UP, because the
  // link drops everything it has not sent by then. The link state gates
  // only the offer, which keeps it off the path through the pick.
  cz_rr_arb #(
      .N(N)
  ) u_answer_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (a_lock_r ? '0 : i_answer_want),
      .i_advance  (a_take && a_beat_r == '0),
      .o_grant    (answer_grant),
      .o_grant_idx(answer_id),
      .o_valid    (answer_valid)
  );

  assign a_sel   = a_lock_r ? a_id_r : answer_id;
  assign a_offer = i_link_up && (a_lock_r || answer_valid);
  assign a_take  = a_offer && i_rspa_ready;

  always_comb begin
    a_hdr = '0;
    a_hdr.line = i_line[a_sel];
    a_hdr.home_trk = i_home_trk[a_sel];
    a_hdr.err = i_err_bit[a_sel];
    unique case (i_kind[a_sel])
      REQ_GETS, REQ_GETM, REQ_UPGRADE, REQ_READONCE: begin
        a_hdr.agent_trk = SOCK_TRK_W'(a_sel);
        if (i_granted[a_sel]) begin
          a_hdr.kind = RSP_GRANT;
          a_hdr.err  = 1'b0;
        end else begin
          a_hdr.kind  = RSP_DATA;
          a_hdr.grant = i_grant[a_sel];
        end
      end
      REQ_AMO: a_hdr.kind = RSP_AMORESULT;
      REQ_WRITELINE, REQ_WRITEPARTIAL: a_hdr.kind = RSP_WRITEDONE;
      default: a_hdr.kind = RSP_ACK;
    endcase
  end

  assign a_flits = cz_sock_data_flits(SCLASS_RSP, a_hdr.kind, 1'b0);
  assign a_last  = a_beat_r == a_flits;

  always_comb begin
    if (a_beat_r == '0) begin
      o_rspa_flit = '{head: 1'b1, tail: a_last, payload: cz_payload_t'(a_hdr)};
    end else begin
      o_rspa_flit = '{head: 1'b0, tail: a_last, payload: i_ram_rdata};
    end
  end

  assign o_rspa_valid = a_offer;

  // The header cycle reads beat 0, and each beat taken reads the next, so
  // the RAM output holds the offered beat until it moves
  assign o_ram_re = a_offer && (a_beat_r == '0 || (a_take && !a_last));
  assign o_ram_raddr = sa_ram_addr(a_sel, sa_beat_t'(a_beat_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_lock_r <= 1'b0;
      a_id_r   <= '0;
      a_beat_r <= '0;
    end else if (!i_link_up) begin
      a_lock_r <= 1'b0;
      a_beat_r <= '0;
    end else if (a_offer) begin
      a_lock_r <= !(a_take && a_last);
      a_id_r   <= a_sel;
      if (a_take) begin
        a_beat_r <= a_last ? '0 : a_beat_r + 3'd1;
      end
    end
  end

  assign o_answer_done = a_take && a_last;
  assign o_answer_id   = a_sel;

  // Unblock register
  always_comb begin
    ub_want = i_unblock_want;
    if (ub_valid_r) begin
      ub_want[ub_id_r] = 1'b0;
    end
  end

  cz_rr_arb #(
      .N(N)
  ) u_unblock_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ub_want),
      .i_advance  (ub_load),
      .o_grant    (ub_grant),
      .o_grant_idx(ub_pick),
      .o_valid    (ub_pick_valid)
  );

  assign ub_load = (!ub_valid_r || i_ub_ready) && ub_pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ub_valid_r <= 1'b0;
      ub_id_r    <= '0;
    end else if (!ub_valid_r || i_ub_ready) begin
      ub_valid_r <= ub_pick_valid;
      ub_id_r    <= ub_pick;
    end
  end

  always_comb begin
    ub_hdr = '0;
    ub_hdr.dst = i_home[ub_id_r];
    ub_hdr.msg = MSG_UNBLOCK;
    ub_hdr.dunit = UNIT_HOME;
    ub_hdr.runit = UNIT_SOCK_AGENT;
    ub_hdr.txn = TXN_W'(ub_id_r);
    ub_hdr.trk = i_trk[ub_id_r];
    ub_hdr.line = i_line[ub_id_r];
  end

  assign o_ub_valid = ub_valid_r;
  assign o_ub_flit = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(ub_hdr)};
  assign o_unblock_done = ub_valid_r && i_ub_ready;
  assign o_unblock_id = ub_id_r;

  // Checks
  a_q_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_q_valid && !i_q_ready |=> o_q_valid && $stable(
      o_q_flit
  ));
  a_rspa_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rspa_valid && !i_rspa_ready && i_link_up ##1 i_link_up |-> o_rspa_valid
      && $stable(
      o_rspa_flit
  ));
  a_ub_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_ub_valid && !i_ub_ready |=> o_ub_valid && $stable(
      o_ub_flit
  ));
  a_q_data_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_load_data |-> q_has_buf_r);
  a_bypass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_bypass |-> !q_mid && !send_valid);

endmodule
