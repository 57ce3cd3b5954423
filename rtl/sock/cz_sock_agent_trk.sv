// Request trackers of the proxy agent. A REQ head takes the lowest free of
// the 48 trackers, which issues the request on this socket's network and
// then collects the home's Data or Grant, the InvAcks in any order, or the
// one answer of an AMO, a DMA write or a give-up. Once everything is in the
// tracker asks the RSP sender for its answer, and a read then waits for
// RemoteUnblock and sends Unblock to the home. While the link is not UP the
// trackers close one a cycle as their responses come in, and one that was
// granted E or M hands the line back to the home with PutE or PutM.
module cz_sock_agent_trk
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import cz_sock_agent_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_link_up,
    // REQ head and the last data flit of a REQ packet
    input  logic                                   i_new_valid,
    // Only the fields a tracker keeps are read
    // verilator lint_off UNUSEDSIGNAL
    input  cz_sock_hdr_t                           i_new_hdr,
    // verilator lint_on UNUSEDSIGNAL
    input  cz_node_t                               i_new_home,
    input  logic                                   i_new_has_data,
    input  sa_buf_t                                i_new_buf,
    input  logic                                   i_new_bypass,
    output logic                                   o_new_any,
    output sa_trk_t                                o_new_id,
    input  logic                                   i_fill_done,
    input  sa_trk_t                                i_fill_id,
    // Request sender
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_send_want,
    input  logic                                   i_send_take,
    input  sa_trk_t                                i_send_id,
    // Class R decode
    input  logic                                   i_rsp_head_valid,
    // Only the fields home fills for the requester are read
    // verilator lint_off UNUSEDSIGNAL
    input  cz_hdr_t                                i_rsp_head,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                   o_rsp_keep_data,
    input  logic                                   i_rsp_tail_valid,
    // RemoteUnblock from the link
    input  logic                                   i_remote_unblock_valid,
    // Only agent_trk and line are read
    // verilator lint_off UNUSEDSIGNAL
    input  cz_sock_hdr_t                           i_remote_unblock_hdr,
    // verilator lint_on UNUSEDSIGNAL
    // RSP sender
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_answer_want,
    input  logic                                   i_answer_done,
    input  sa_trk_t                                i_answer_id,
    // Unblock sender
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_unblock_want,
    input  logic                                   i_unblock_done,
    input  sa_trk_t                                i_unblock_id,
    // Tracker fields
    output logic         [            SKIND_W-1:0] o_kind                [SOCK_AGENT_TRACKERS],
    output cz_line_t                               o_line                [SOCK_AGENT_TRACKERS],
    output cz_node_t                               o_home                [SOCK_AGENT_TRACKERS],
    output logic         [         SOCK_TRK_W-1:0] o_home_trk            [SOCK_AGENT_TRACKERS],
    output logic         [              TRK_W-1:0] o_trk                 [SOCK_AGENT_TRACKERS],
    output cz_grant_e                              o_grant               [SOCK_AGENT_TRACKERS],
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_err_bit,
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_granted,
    output sa_buf_t                                o_buf                 [SOCK_AGENT_TRACKERS],
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_has_buf,
    // Line buffer of a request dropped while the link was down
    output logic                                   o_buf_release,
    output sa_buf_t                                o_buf_release_id,
    // Hand-back of a line granted while the link was down. A kept line's
    // data RAM holds its latest value until a snoop has taken it.
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_give,
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_keep,
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_keep_dirty,
    input  logic                                   i_keep_clear,
    input  sa_trk_t                                i_keep_clear_id,
    // Trackers freed this cycle, and occupancy
    output logic         [                    1:0] o_freed,
    output logic         [SOCK_AGENT_TRACKERS-1:0] o_busy,
    // Unexpected response and unexpected RemoteUnblock
    output logic         [                    1:0] o_err_valid,
    output cz_err_rec_t                            o_err                 [                  2]
);

  localparam int unsigned N = SOCK_AGENT_TRACKERS;

  // Tracker control
  sa_state_e                  state_r           [N];
  logic      [         N-1:0] have_r;
  logic      [         N-1:0] data_wait_r;
  sa_bal_t                    bal_r             [N];
  logic      [         N-1:0] complete;

  // Tracker fields
  logic      [   SKIND_W-1:0] kind_r            [N];
  cz_line_t                   line_r            [N];
  cz_node_t                   home_r            [N];
  logic      [SOCK_TRK_W-1:0] home_trk_r        [N];
  logic      [     TRK_W-1:0] trk_r             [N];
  cz_grant_e                  grant_r           [N];
  logic      [         N-1:0] err_r;
  logic      [         N-1:0] granted_r;
  sa_buf_t                    buf_r             [N];
  logic      [         N-1:0] has_buf_r;

  // Hand-back after a close
  logic      [         N-1:0] give_r;
  logic      [         N-1:0] keep_r;
  logic                       close_give;
  logic                       close_keep;

  // Allocation
  logic      [         N-1:0] busy;
  logic                       alloc;

  // Response decode
  sa_trk_t                    rsp_id;
  logic                       rsp_in_range;
  logic                       rsp_waiting;
  logic      [   SKIND_W-1:0] rsp_kind;
  logic                       data_ok;
  logic                       grant_ok;
  logic                       invack_ok;
  logic                       amo_ok;
  logic                       done_ok;
  logic                       putack_ok;
  logic                       final_ok;
  logic                       rsp_ok;
  logic                       data_open_r;
  sa_trk_t                    data_id_r;
  logic                       data_end;

  // RemoteUnblock
  sa_trk_t                    remote_unblock_id;
  logic                       remote_unblock_ok;

  // Closing while the link is not UP
  logic      [         N-1:0] close_want;
  logic                       close_any;
  sa_trk_t                    close_id;
  logic                       close_free;

  // Error report

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      busy[i] = state_r[i] != TRK_FREE;
      complete[i] = have_r[i] && !data_wait_r[i] && bal_r[i] == '0;
    end
  end

  // Allocation, lowest free tracker first
  always_comb begin
    o_new_any = 1'b0;
    o_new_id  = '0;
    for (int unsigned i = N; i > 0; i--) begin
      if (!busy[i-1]) begin
        o_new_any = 1'b1;
        o_new_id  = sa_trk_t'(i - 1);
      end
    end
  end

  assign alloc = i_new_valid && o_new_any;

  // Response decode
  assign rsp_id = sa_trk_t'(i_rsp_head.txn);
  assign rsp_in_range = i_rsp_head.txn < TXN_W'(N);
  assign rsp_waiting = rsp_in_range && state_r[rsp_id] == TRK_WAIT && !have_r[rsp_id];
  assign rsp_kind = kind_r[rsp_id];

  always_comb begin
    unique case (rsp_kind)
      REQ_GETS: data_ok = i_rsp_head.grant != GRANT_M;
      REQ_GETM, REQ_UPGRADE: data_ok = i_rsp_head.grant == GRANT_M;
      REQ_READONCE: data_ok = 1'b1;
      default: data_ok = 1'b0;
    endcase
    data_ok = data_ok && rsp_waiting && i_rsp_head.msg == MSG_DATA;
  end

  assign grant_ok = rsp_waiting && i_rsp_head.msg == MSG_GRANT && rsp_kind == REQ_UPGRADE;
  assign amo_ok = rsp_waiting && i_rsp_head.msg == MSG_AMORESULT && rsp_kind == REQ_AMO;
  assign done_ok = rsp_waiting && i_rsp_head.msg == MSG_WRITEDONE
      && (rsp_kind == REQ_WRITELINE || rsp_kind == REQ_WRITEPARTIAL);
  assign putack_ok = rsp_waiting && i_rsp_head.msg == MSG_PUTACK
      && (rsp_kind == REQ_PUTE || rsp_kind == REQ_PUTM || rsp_kind == REQ_DOWNGRADE);
  // An InvAck may come before or after the Data or Grant
  assign invack_ok = rsp_in_range && state_r[rsp_id] == TRK_WAIT && !complete[rsp_id]
      && i_rsp_head.msg == MSG_INVACK && (rsp_kind == REQ_GETM || rsp_kind == REQ_UPGRADE);
  assign final_ok = amo_ok || done_ok || putack_ok;
  assign rsp_ok = data_ok || grant_ok || invack_ok || final_ok;

  assign o_rsp_keep_data = i_rsp_head_valid && (data_ok || amo_ok);
  assign data_end = i_rsp_tail_valid && !i_rsp_head_valid && data_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_open_r <= 1'b0;
      data_id_r   <= '0;
    end else if (o_rsp_keep_data) begin
      data_open_r <= 1'b1;
      data_id_r   <= rsp_id;
    end else if (data_end) begin
      data_open_r <= 1'b0;
    end
  end

  // RemoteUnblock
  assign remote_unblock_id = sa_trk_t'(i_remote_unblock_hdr.agent_trk);
  assign remote_unblock_ok = i_remote_unblock_hdr.agent_trk < SOCK_TRK_W'(N)
      && state_r[remote_unblock_id] == TRK_UNBLOCK_WAIT;

  // Closing, one tracker a cycle. A request that has not left is dropped, a
  // tracker with its responses in drops its answer and unblocks where the
  // home waits for that, and one that waits for RemoteUnblock unblocks now.
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      close_want[i] = !i_link_up && (state_r[i] == TRK_FILL || state_r[i] == TRK_SEND
          || state_r[i] == TRK_UNBLOCK_WAIT || (state_r[i] == TRK_WAIT && complete[i]));
    end
  end

  always_comb begin
    close_any = 1'b0;
    close_id  = '0;
    for (int unsigned i = N; i > 0; i--) begin
      if (close_want[i-1]) begin
        close_any = 1'b1;
        close_id  = sa_trk_t'(i - 1);
      end
    end
  end

  assign close_free = close_any && (state_r[close_id] == TRK_FILL || state_r[close_id] == TRK_SEND
      || (state_r[close_id] == TRK_WAIT && !sa_needs_unblock(
      kind_r[close_id]
  )));
  // A request granted E or M whose answer never left is handed back, since
  // the other socket never saw the line. The data of a Grant is in memory
  // already, so only a Data keeps its line for snoops.
  assign close_give = close_any && !close_free && state_r[close_id] == TRK_WAIT
      && kind_r[close_id] != REQ_READONCE && !err_r[close_id]
      && (granted_r[close_id] || grant_r[close_id] != GRANT_S);
  assign close_keep = close_give && !granted_r[close_id];

  assign o_buf_release = close_any && has_buf_r[close_id]
      && (state_r[close_id] == TRK_FILL || state_r[close_id] == TRK_SEND);
  assign o_buf_release_id = buf_r[close_id];

  // Tracker control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_r      <= '0;
      data_wait_r <= '0;
      give_r      <= '0;
      keep_r      <= '0;
      for (int unsigned i = 0; i < N; i++) begin
        state_r[i] <= TRK_FREE;
        bal_r[i]   <= '0;
      end
    end else begin
      if (alloc) begin
        have_r[o_new_id]      <= 1'b0;
        data_wait_r[o_new_id] <= 1'b0;
        bal_r[o_new_id]       <= '0;
        give_r[o_new_id]      <= 1'b0;
        keep_r[o_new_id]      <= 1'b0;
        if (i_new_has_data) begin
          state_r[o_new_id] <= TRK_FILL;
        end else if (i_new_bypass) begin
          state_r[o_new_id] <= TRK_WAIT;
        end else begin
          state_r[o_new_id] <= TRK_SEND;
        end
      end
      if (i_fill_done) begin
        state_r[i_fill_id] <= TRK_SEND;
      end
      if (i_send_take) begin
        state_r[i_send_id] <= TRK_WAIT;
      end
      if (i_rsp_head_valid && rsp_ok) begin
        if (invack_ok) begin
          bal_r[rsp_id] <= bal_r[rsp_id] - sa_bal_t'(1);
        end else begin
          have_r[rsp_id]      <= 1'b1;
          data_wait_r[rsp_id] <= data_ok || amo_ok;
          bal_r[rsp_id]       <= bal_r[rsp_id] + sa_bal_t'({1'b0, i_rsp_head.acks});
        end
      end
      if (data_end) begin
        data_wait_r[data_id_r] <= 1'b0;
      end
      if (i_answer_done) begin
        state_r[i_answer_id] <= sa_needs_unblock(kind_r[i_answer_id]) ? TRK_UNBLOCK_WAIT : TRK_FREE;
      end
      if (i_remote_unblock_valid && remote_unblock_ok) begin
        state_r[remote_unblock_id] <= TRK_UNBLOCK;
      end
      if (i_unblock_done) begin
        state_r[i_unblock_id] <= give_r[i_unblock_id] ? TRK_GIVE : TRK_FREE;
        have_r[i_unblock_id]  <= 1'b0;
        bal_r[i_unblock_id]   <= '0;
      end
      if (close_any) begin
        state_r[close_id] <= close_free ? TRK_FREE : TRK_UNBLOCK;
        give_r[close_id]  <= close_give;
        keep_r[close_id]  <= close_keep;
      end
      if (i_keep_clear) begin
        keep_r[i_keep_clear_id] <= 1'b0;
      end
    end
  end

  // Tracker fields
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      kind_r[o_new_id]     <= i_new_hdr.kind;
      line_r[o_new_id]     <= i_new_hdr.line;
      home_r[o_new_id]     <= i_new_home;
      home_trk_r[o_new_id] <= i_new_hdr.home_trk;
      buf_r[o_new_id]      <= i_new_buf;
      has_buf_r[o_new_id]  <= i_new_has_data;
      granted_r[o_new_id]  <= 1'b0;
      err_r[o_new_id]      <= 1'b0;
      grant_r[o_new_id]    <= GRANT_S;
      trk_r[o_new_id]      <= '0;
    end
    // The hand-back is a PutM with the line for grant M and a PutE otherwise
    if (i_unblock_done && give_r[i_unblock_id]) begin
      kind_r[i_unblock_id] <= grant_r[i_unblock_id] == GRANT_M && !granted_r[i_unblock_id] ? REQ_PUTM
          : REQ_PUTE;
    end
    if (i_rsp_head_valid && (data_ok || grant_ok || final_ok)) begin
      grant_r[rsp_id]   <= i_rsp_head.grant;
      err_r[rsp_id]     <= i_rsp_head.err;
      trk_r[rsp_id]     <= i_rsp_head.trk;
      granted_r[rsp_id] <= grant_ok;
    end
  end

  // Outputs
  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      o_send_want[i] = state_r[i] == TRK_SEND || state_r[i] == TRK_GIVE;
      o_give[i] = state_r[i] == TRK_GIVE;
      o_keep_dirty[i] = grant_r[i] == GRANT_M;
      o_answer_want[i] = state_r[i] == TRK_WAIT && complete[i];
      o_unblock_want[i] = state_r[i] == TRK_UNBLOCK;
    end
  end

  assign o_kind = kind_r;
  assign o_line = line_r;
  assign o_home = home_r;
  assign o_home_trk = home_trk_r;
  assign o_trk = trk_r;
  assign o_grant = grant_r;
  assign o_err_bit = err_r;
  assign o_granted = granted_r;
  assign o_buf = buf_r;
  assign o_has_buf = has_buf_r;
  assign o_busy = busy;
  assign o_keep = keep_r;
  assign o_freed = 2'(i_answer_done && !sa_needs_unblock(
      kind_r[i_answer_id]
  )) + 2'(i_unblock_done && !give_r[i_unblock_id]) + 2'(close_any && close_free);

  // Error report: an unexpected response or RemoteUnblock is dropped
  assign o_err_valid[0] = i_rsp_head_valid && !rsp_ok;
  assign o_err[0] = '{code: ERR_UNEXPECTED, msg: i_rsp_head.msg, line: i_rsp_head.line};
  assign o_err_valid[1] = i_remote_unblock_valid && !remote_unblock_ok;
  assign o_err[1] = '{code: ERR_UNEXPECTED, msg: MSG_UNBLOCK, line: i_remote_unblock_hdr.line};

  // Checks
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> o_new_any);
  a_fill_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_done |-> state_r[i_fill_id] == TRK_FILL);
  a_send_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_send_take |-> (state_r[i_send_id] == TRK_SEND && i_link_up)
      || (state_r[i_send_id] == TRK_GIVE && !i_link_up));
  a_keep_give :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (keep_r & ~give_r) == '0);
  a_keep_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_keep_clear |-> keep_r[i_keep_clear_id] && !i_link_up);
  a_bypass_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_new_valid && i_new_bypass |-> !i_new_has_data);
  a_answer_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_answer_done |-> state_r[i_answer_id] == TRK_WAIT && complete[i_answer_id] && i_link_up);
  a_unblock_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unblock_done |-> state_r[i_unblock_id] == TRK_UNBLOCK);
  a_unblock_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unblock_done |-> sa_needs_unblock(
      kind_r[i_unblock_id]
  ));
  a_data_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_end |-> state_r[data_id_r] == TRK_WAIT && data_wait_r[data_id_r]);
  a_close_link_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_any |-> !i_link_up);
  // Unblock only after the combined response left or the link went down.
  // The last state is kept in a flop of its own, because Verilator samples
  // $past of these array elements a cycle late.
`ifndef SYNTHESIS
  for (genvar i = 0; i < N; i++) begin : g_trk
    sa_state_e state_last_r;
    logic      link_up_last_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_last_r   <= TRK_FREE;
        link_up_last_r <= 1'b0;
      end else begin
        state_last_r   <= state_r[i];
        link_up_last_r <= i_link_up;
      end
    end

    a_unblock_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[i] == TRK_UNBLOCK && state_last_r != TRK_UNBLOCK
        |-> state_last_r == TRK_UNBLOCK_WAIT || !link_up_last_r);
    a_answer_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[i] == TRK_UNBLOCK_WAIT && state_last_r != TRK_UNBLOCK_WAIT
        |-> state_last_r == TRK_WAIT);
  end
`endif

endmodule
