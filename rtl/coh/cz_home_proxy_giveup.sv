// Give-ups of the proxy home. A line buffer whose tracker retired as a
// RemotePutE, RemotePutM or Downgrade stays bound here until the global
// home's RemoteAck. Each buffer also keeps the line it was bound for, so
// that the pipeline can hold a request behind a pending give-up of its line.
module cz_home_proxy_giveup
  import cz_pkg::*;
  import cz_home_pkg::*;
  import cz_sock_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Binding of a buffer and its line
    input  logic      i_q_bind,
    input  buf_idx_t  i_q_idx,
    input  cz_line_t  i_q_line,
    input  logic      i_p_bind,
    input  buf_idx_t  i_p_idx,
    input  cz_line_t  i_p_line,
    output cz_line_t  o_buf_line    [HOME_LINE_BUFS],
    // Start from a retiring tracker
    input  buf_mask_t i_start,
    input  giveup_t   i_start_info  [HOME_LINE_BUFS],
    output buf_mask_t o_pending,
    output buf_mask_t o_data,
    // REQ to send
    output logic      o_send_valid,
    output buf_idx_t  o_send_buf,
    output giveup_t   o_send_info,
    input  logic      i_send_taken,
    // RemoteAck, or a close of the link
    input  logic      i_ack_valid,
    input  buf_idx_t  i_ack_buf,
    input  cz_line_t  i_ack_line,
    output logic      o_ack_expected,
    input  logic      i_drop,
    output buf_mask_t o_release,
    output logic      o_release_line,
    output cz_line_t  o_drop_line
);

  buf_mask_t pending_r;
  buf_mask_t sent_r;
  giveup_t   info_r    [HOME_LINE_BUFS];
  cz_line_t  line_r    [HOME_LINE_BUFS];
  buf_mask_t send_req;
  logic      ack_take;

  // Lines of bound buffers
  always_ff @(posedge i_clk) begin
    if (i_q_bind) begin
      line_r[i_q_idx] <= i_q_line;
    end
    if (i_p_bind) begin
      line_r[i_p_idx] <= i_p_line;
    end
  end

  assign o_buf_line = line_r;

  // Choice of the next REQ
  assign send_req   = pending_r & ~sent_r;

  // verilator lint_off PINCONNECTEMPTY
  cz_rr_arb #(
      .N(HOME_LINE_BUFS)
  ) u_send_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (send_req),
      .i_advance  (i_send_taken),
      .o_grant    (),
      .o_grant_idx(o_send_buf),
      .o_valid    (o_send_valid)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_send_info = info_r[o_send_buf];

  // RemoteAck and release
  assign o_ack_expected = pending_r[i_ack_buf] && sent_r[i_ack_buf]
      && info_r[i_ack_buf].line == i_ack_line;
  assign ack_take = i_ack_valid && o_ack_expected;

  // A close of the link frees one give-up a cycle, as if acknowledged, so
  // that each lost line is counted on its own
  buf_idx_t drop_idx;

  always_comb begin
    drop_idx = '0;
    for (int b = HOME_LINE_BUFS - 1; b >= 0; b--) begin
      if (pending_r[b]) begin
        drop_idx = buf_idx_t'(b);
      end
    end
  end

  always_comb begin
    o_release = '0;
    if (ack_take) begin
      o_release[i_ack_buf] = 1'b1;
    end else if (i_drop && pending_r != '0) begin
      o_release[drop_idx] = 1'b1;
    end
  end

  assign o_drop_line = info_r[drop_idx].line;
  assign o_release_line = ack_take ? cz_sock_req_has_line(
      info_r[i_ack_buf].kind, info_r[i_ack_buf].dirty
  ) : i_drop && pending_r != '0 && cz_sock_req_has_line(
      info_r[drop_idx].kind, info_r[drop_idx].dirty
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      sent_r <= '0;
    end else begin
      pending_r <= (pending_r & ~o_release) | i_start;
      sent_r <= (sent_r & ~o_release & ~i_start)
          | (i_send_taken ? buf_mask_t'(1) << o_send_buf : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned b = 0; b < HOME_LINE_BUFS; b++) begin
      if (i_start[b]) begin
        info_r[b] <= i_start_info[b];
      end
    end
  end

  assign o_pending = pending_r;

  always_comb begin
    for (int unsigned b = 0; b < HOME_LINE_BUFS; b++) begin
      o_data[b] = cz_sock_req_has_line(info_r[b].kind, info_r[b].dirty);
    end
  end

  // One give-up per line, started only on a buffer that is not one yet
  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int unsigned i = 0; i < HOME_LINE_BUFS; i++) begin
      for (int unsigned j = i + 1; j < HOME_LINE_BUFS; j++) begin
        if (pending_r[i] && pending_r[j] && info_r[i].line == info_r[j].line) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  a_one_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_twice);
  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start & pending_r) == '0);
  a_send_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_send_taken |-> o_send_valid && pending_r[o_send_buf] && !sent_r[o_send_buf]);
  a_start_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start != '0 |-> !(i_q_bind && i_start[i_q_idx]) && !(i_p_bind && i_start[i_p_idx]));

endmodule
