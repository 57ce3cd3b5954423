// Senders of the proxy agent: the request register toward the network, the
// RSP answers toward the link and the Unblock register. A request leaves
// from a tracker picked round robin, or straight from a REQ head without
// data when nothing waits, which is the three-cycle request path. A
// complete tracker is picked into the answer register in the cycle after it
// completes, and its data beats come from the data RAM one read ahead of
// the link. While the link is down a tracker's PutM takes its line from
// the data RAM in the same way.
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
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_give,
    output logic                                    o_send_take,
    output sa_trk_t                                 o_send_id,
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_answer_want,
    output logic                                    o_answer_done,
    output sa_trk_t                                 o_answer_id,
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_unblock_want,
    output logic                                    o_unblock_done,
    output sa_trk_t                                 o_unblock_id,
    // Tracker fields
    input  logic          [            SKIND_W-1:0] i_kind         [ SOCK_AGENT_TRACKERS],
    input  cz_line_t                                i_line         [ SOCK_AGENT_TRACKERS],
    input  cz_node_t                                i_home         [ SOCK_AGENT_TRACKERS],
    input  logic          [         SOCK_TRK_W-1:0] i_home_trk     [ SOCK_AGENT_TRACKERS],
    input  logic          [              TRK_W-1:0] i_trk          [ SOCK_AGENT_TRACKERS],
    input  cz_grant_e                               i_grant        [ SOCK_AGENT_TRACKERS],
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_err_bit,
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_granted,
    input  sa_buf_t                                 i_buf          [ SOCK_AGENT_TRACKERS],
    input  logic          [SOCK_AGENT_TRACKERS-1:0] i_has_buf,
    // Line buffers
    input  sa_line_data_t                           i_buf_data     [SOCK_AGENT_LINE_BUFS],
    input  logic          [             SIDE_W-1:0] i_buf_side     [SOCK_AGENT_LINE_BUFS],
    input  sa_amo_t                                 i_buf_amo      [SOCK_AGENT_LINE_BUFS],
    output logic                                    o_buf_free,
    output sa_buf_t                                 o_buf_free_id,
    // Data RAM read port
    output logic                                    o_ram_re,
    output sa_ram_addr_t                            o_ram_raddr,
    input  cz_payload_t                             i_ram_rdata,
    output logic                                    o_ram_hold,
    // Streams
    output logic                                    o_q_valid,
    input  logic                                    i_q_ready,
    output cz_flit_t                                o_q_flit,
    output logic                                    o_rspa_valid,
    input  logic                                    i_rspa_ready,
    output cz_flit_t                                o_rspa_flit,
    output logic                                    o_unblock_valid,
    input  logic                                    i_unblock_ready,
    output cz_flit_t                                o_unblock_flit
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
  logic                       q_ram_r;
  sa_trk_t                    q_id_r;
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
  logic         [SKIND_W-1:0] head_kind;
  cz_line_t                   head_line;
  cz_node_t                   head_home;
  sa_trk_t                    head_id;
  sa_amo_t                    head_amo;
  logic                       head_has_data;
  logic                       head_ram;
  sa_buf_t                    head_buf;
  logic                       give_read;
  sa_ram_addr_t               give_addr;
  logic                       answer_read;
  sa_ram_addr_t               answer_addr;
  cz_hdr_t                    q_hdr;
  logic         [        2:0] q_hdr_flits;
  cz_payload_t                q_data;

  // RSP sender
  logic                       answer_valid_r;
  sa_trk_t                    answer_id_r;
  cz_sock_hdr_t               answer_hdr_r;
  logic         [        2:0] answer_flits_r;
  logic         [        2:0] answer_beat_r;
  logic         [      N-1:0] answer_pending;
  logic         [      N-1:0] answer_pick_grant;
  logic         [      N-1:0] answer_held_r;
  sa_trk_t                    answer_pick;
  logic                       answer_pick_valid;
  logic                       answer_free;
  logic                       answer_load;
  logic                       answer_offer;
  logic                       answer_take;
  logic                       answer_last;
  cz_sock_hdr_t               answer_hdr;

  // Unblock register
  logic                       unblock_valid_r;
  sa_trk_t                    unblock_id_r;
  logic         [      N-1:0] unblock_pending;
  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic         [      N-1:0] unblock_grant;
  // verilator lint_on UNUSEDSIGNAL
  sa_trk_t                    unblock_pick;
  logic                       unblock_pick_valid;
  logic                       unblock_load;
  cz_hdr_t                    unblock_hdr;

  // Request register
  cz_sock_rr #(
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
  // The link state gates only the load, which keeps the late i_link_up off
  // the path through the pick. A hand-back leaves only while the link is
  // down, which is when it exists.
  assign q_load_pick = q_free && !q_mid && send_valid && (i_link_up || i_give[send_id]);
  assign o_new_bypass = q_free && !q_mid && !send_valid && i_new_valid && !i_new_has_data
      && i_link_up;

  assign o_send_take = q_load_pick;
  assign o_send_id = send_id;

  // Header of the picked tracker, or of the REQ head on the direct path
  always_comb begin
    if (send_valid) begin
      head_kind     = i_kind[send_id];
      head_line     = i_line[send_id];
      head_home     = i_home[send_id];
      head_id       = send_id;
      head_has_data = i_has_buf[send_id];
      head_ram      = i_give[send_id] && i_kind[send_id] == REQ_PUTM;
      head_buf      = i_buf[send_id];
    end else begin
      head_kind     = i_new_hdr.kind;
      head_line     = i_new_hdr.line;
      head_home     = i_new_home;
      head_id       = i_new_id;
      head_has_data = 1'b0;
      head_ram      = 1'b0;
      head_buf      = '0;
    end
    head_amo = i_buf_amo[head_buf];
  end

  always_comb begin
    q_hdr = '0;
    q_hdr.dst = head_home;
    q_hdr.msg = sa_req_msg(head_kind);
    q_hdr.dunit = UNIT_HOME;
    q_hdr.runit = UNIT_SOCK_AGENT;
    q_hdr.txn = TXN_W'(head_id);
    q_hdr.line = head_line;
    if (head_kind == REQ_AMO) begin
      q_hdr.amo_op = head_amo.op;
      q_hdr.amo_dw = head_amo.dw;
      q_hdr.offset = head_amo.offset;
    end
    if (head_kind == REQ_WRITEPARTIAL) begin
      q_hdr.partial = 1'b1;
    end
    // A Downgrade with the line sets partial, which stands for dirty there
    if (head_kind == REQ_DOWNGRADE && head_has_data) begin
      q_hdr.partial = 1'b1;
      q_hdr.dirty   = 1'b1;
    end
  end

  assign q_hdr_flits = cz_msg_data_flits(q_hdr.msg, q_hdr.partial);
  assign q_data = q_ram_r ? i_ram_rdata : sa_req_flit(
      q_kind_r, q_beat_r, i_buf_data[q_buf_r], i_buf_side[q_buf_r]
  );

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
      q_kind_r    <= head_kind;
      q_buf_r     <= head_buf;
      q_has_buf_r <= head_has_data;
      q_ram_r     <= head_ram;
      q_id_r      <= head_id;
      q_beat_r    <= '0;
      q_flits_r   <= q_hdr_flits;
    end
  end

  assign o_q_valid = q_valid_r;
  assign o_q_flit = q_flit_r;

  // Hand-back data: the pick reads beat 0 and each beat loaded reads the
  // next, so the RAM output holds the beat the register takes next. The
  // snoop queue keeps off the read port until the last beat is loaded.
  assign give_read = (q_load_pick && head_ram) || (q_load_data && q_ram_r
      && q_beat_r + 3'd1 != q_flits_r);
  assign give_addr = q_load_pick ? sa_ram_addr(
      head_id, '0
  ) : sa_ram_addr(
      q_id_r, sa_beat_t'(q_beat_r + 3'd1)
  );
  assign o_ram_hold = give_read || (q_valid_r && q_ram_r && !q_flit_r.tail);

  // The line buffer is free once the request's last flit is in the network
  assign o_buf_free = q_valid_r && i_q_ready && q_flit_r.tail && q_has_buf_r;
  assign o_buf_free_id = q_buf_r;

  // RSP sender. The pick and the answer header are registered, so the
  // link port sees only the answer register or the RAM output. A packet is
  // withdrawn when the link leaves UP, because the link drops everything it
  // has not sent by then.
  // The tracker in the answer register is masked by a one-hot copy of its
  // number, which keeps a decoder off the path into the pick
  assign answer_pending = i_answer_want & ~answer_held_r;

  cz_sock_rr #(
      .N(N)
  ) u_answer_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (answer_pending),
      .i_advance  (answer_load),
      .o_grant    (answer_pick_grant),
      .o_grant_idx(answer_pick),
      .o_valid    (answer_pick_valid)
  );

  always_comb begin
    answer_hdr = '0;
    answer_hdr.line = i_line[answer_pick];
    answer_hdr.home_trk = i_home_trk[answer_pick];
    answer_hdr.err = i_err_bit[answer_pick];
    unique case (i_kind[answer_pick])
      REQ_GETS, REQ_GETM, REQ_UPGRADE, REQ_READONCE: begin
        answer_hdr.agent_trk = SOCK_TRK_W'(answer_pick);
        if (i_granted[answer_pick]) begin
          answer_hdr.kind = RSP_GRANT;
          answer_hdr.err  = 1'b0;
        end else begin
          answer_hdr.kind  = RSP_DATA;
          answer_hdr.grant = i_grant[answer_pick];
        end
      end
      REQ_AMO: answer_hdr.kind = RSP_AMORESULT;
      REQ_WRITELINE, REQ_WRITEPARTIAL: answer_hdr.kind = RSP_WRITEDONE;
      default: answer_hdr.kind = RSP_ACK;
    endcase
  end

  assign answer_offer = i_link_up && answer_valid_r;
  assign answer_take  = answer_offer && i_rspa_ready;
  assign answer_last  = answer_beat_r == answer_flits_r;
  assign answer_free  = !answer_valid_r || (answer_take && answer_last);
  assign answer_load  = i_link_up && answer_free && answer_pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_valid_r <= 1'b0;
      answer_held_r  <= '0;
      answer_beat_r  <= '0;
    end else if (!i_link_up) begin
      answer_valid_r <= 1'b0;
      answer_held_r  <= '0;
      answer_beat_r  <= '0;
    end else begin
      if (answer_free) begin
        answer_valid_r <= answer_pick_valid;
        answer_held_r  <= answer_pick_grant;
      end
      if (answer_take) begin
        answer_beat_r <= answer_last ? '0 : answer_beat_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (answer_load) begin
      answer_id_r    <= answer_pick;
      answer_hdr_r   <= answer_hdr;
      answer_flits_r <= cz_sock_data_flits(SCLASS_RSP, answer_hdr.kind, 1'b0);
    end
  end

  always_comb begin
    if (answer_beat_r == '0) begin
      o_rspa_flit = '{head: 1'b1, tail: answer_last, payload: cz_payload_t'(answer_hdr_r)};
    end else begin
      o_rspa_flit = '{head: 1'b0, tail: answer_last, payload: i_ram_rdata};
    end
  end

  assign o_rspa_valid = answer_offer;

  // The header cycle reads beat 0, and each beat taken reads the next, so
  // the RAM output holds the offered beat until it moves
  assign answer_read = answer_offer && (answer_beat_r == '0 || (answer_take && !answer_last));
  assign answer_addr = sa_ram_addr(answer_id_r, sa_beat_t'(answer_beat_r));
  assign o_ram_re = answer_read || give_read;
  assign o_ram_raddr = give_read ? give_addr : answer_addr;

  assign o_answer_done = answer_take && answer_last;
  assign o_answer_id = answer_id_r;

  // Unblock register
  always_comb begin
    unblock_pending = i_unblock_want;
    if (unblock_valid_r) begin
      unblock_pending[unblock_id_r] = 1'b0;
    end
  end

  cz_sock_rr #(
      .N(N)
  ) u_unblock_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (unblock_pending),
      .i_advance  (unblock_load),
      .o_grant    (unblock_grant),
      .o_grant_idx(unblock_pick),
      .o_valid    (unblock_pick_valid)
  );

  assign unblock_load = (!unblock_valid_r || i_unblock_ready) && unblock_pick_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unblock_valid_r <= 1'b0;
      unblock_id_r    <= '0;
    end else if (!unblock_valid_r || i_unblock_ready) begin
      unblock_valid_r <= unblock_pick_valid;
      unblock_id_r    <= unblock_pick;
    end
  end

  always_comb begin
    unblock_hdr = '0;
    unblock_hdr.dst = i_home[unblock_id_r];
    unblock_hdr.msg = MSG_UNBLOCK;
    unblock_hdr.dunit = UNIT_HOME;
    unblock_hdr.runit = UNIT_SOCK_AGENT;
    unblock_hdr.txn = TXN_W'(unblock_id_r);
    unblock_hdr.trk = i_trk[unblock_id_r];
    unblock_hdr.line = i_line[unblock_id_r];
  end

  assign o_unblock_valid = unblock_valid_r;
  assign o_unblock_flit = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(unblock_hdr)};
  assign o_unblock_done = unblock_valid_r && i_unblock_ready;
  assign o_unblock_id = unblock_id_r;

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
  a_unblock_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_unblock_valid && !i_unblock_ready |=> o_unblock_valid && $stable(
      o_unblock_flit
  ));
  a_q_data_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) q_load_data |-> q_has_buf_r || q_ram_r);
  a_one_ram_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(answer_read && give_read));
  a_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_held_r == (answer_valid_r ? N'(1) << answer_id_r : '0));
  a_answer_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      answer_valid_r && i_link_up |-> i_answer_want[answer_id_r]);
  a_bypass_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_new_bypass |-> !q_mid && !send_valid);

endmodule
