// Writeback buffers of the agent. An eviction from the L2 takes a free buffer
// with its first beat and is accepted with its last. Both PutE and PutM bring
// the line, but only PutM carries it on to home. The buffer keeps the line
// until PutAck, so that a forward which crossed the Put can still be served
// and no new request for the line leaves before the Put is retired.
module cz_agent_wb
  import cz_pkg::*;
  import cz_agent_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Eviction beats from the L2 request channel
    input  logic                       i_put_valid,
    output logic                       o_put_ready,
    // The AMO fields mean nothing to an eviction
    // verilator lint_off UNUSEDSIGNAL
    input  cz_l2_req_t                 i_put,
    // verilator lint_on UNUSEDSIGNAL
    input  cz_node_t                   i_put_home,
    input  cz_unit_e                   i_put_unit,
    // Line lookup for the request channel
    input  cz_line_t                   i_req_line,
    output logic                       o_req_hit,
    // Line lookup for the probe engine
    input  cz_line_t                   i_probe_line,
    output logic                       o_probe_hit,
    output logic                       o_probe_filling,
    output logic                       o_probe_dirty,
    output line_data_t                 o_probe_data,
    // PutAck from the response decoder
    input  logic                       i_ack_valid,
    input  wb_id_t                     i_ack_id,
    input  cz_line_t                   i_ack_line,
    output logic                       o_ack_ok,
    // Put packets to the request class
    output logic                       o_tx_valid,
    input  logic                       i_tx_ready,
    output cz_flit_t                   o_tx_flit,
    // Occupancy
    output logic       [AGENT_WBS-1:0] o_busy
);

  localparam int unsigned OUT_BEAT_W = $clog2(BEATS_PER_LINE + 1);

  // Buffer state
  logic       [ AGENT_WBS-1:0] valid_r;
  logic       [ AGENT_WBS-1:0] full_r;
  logic       [ AGENT_WBS-1:0] sent_r;
  logic       [ AGENT_WBS-1:0] dirty_r;
  cz_line_t                    line_r          [AGENT_WBS];
  cz_node_t                    home_r          [AGENT_WBS];
  cz_unit_e                    home_unit_r     [AGENT_WBS];
  line_data_t                  data_r          [AGENT_WBS];

  // Eviction intake
  logic                        in_active_r;
  wb_id_t                      in_id_r;
  beat_t                       in_beat_r;
  logic                        free_any;
  wb_id_t                      free_id;
  wb_id_t                      in_id;
  logic                        in_take;
  logic                        in_first;
  logic                        in_last;

  // Lookups
  logic       [ AGENT_WBS-1:0] req_match;
  logic       [ AGENT_WBS-1:0] probe_match;
  logic       [ AGENT_WBS-1:0] probe_filling;
  wb_id_t                      probe_id;

  // Put output
  logic                        out_active_r;
  wb_id_t                      out_id_r;
  logic       [OUT_BEAT_W-1:0] out_beat_r;
  logic       [ AGENT_WBS-1:0] out_want;
  // Only the grant index is used
  // verilator lint_off UNUSEDSIGNAL
  logic       [ AGENT_WBS-1:0] out_grant;
  // verilator lint_on UNUSEDSIGNAL
  wb_id_t                      out_grant_id;
  logic                        out_grant_valid;
  logic                        out_pick;
  logic                        out_take;
  logic                        out_tail;
  cz_hdr_t                     out_hdr;

  // Free buffer, lowest index first
  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int unsigned i = AGENT_WBS; i > 0; i--) begin
      if (!valid_r[i-1]) begin
        free_any = 1'b1;
        free_id  = wb_id_t'(i - 1);
      end
    end
  end

  // Eviction intake
  assign in_first = !in_active_r;
  assign in_id = in_active_r ? in_id_r : free_id;
  assign o_put_ready = in_active_r || free_any;
  assign in_take = i_put_valid && o_put_ready;
  assign in_last = i_put.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_active_r <= 1'b0;
      in_id_r     <= '0;
      in_beat_r   <= '0;
    end else if (in_take) begin
      in_active_r <= !in_last;
      in_id_r     <= in_id;
      in_beat_r   <= in_last ? '0 : in_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take) begin
      data_r[in_id][in_beat_r] <= i_put.data;
      if (in_first) begin
        line_r[in_id] <= i_put.line;
        home_r[in_id] <= i_put_home;
        home_unit_r[in_id] <= i_put_unit;
        dirty_r[in_id] <= i_put.op == L2_PUTM;
      end
    end
  end

  // Buffer life: taken, complete, sent, acknowledged
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      full_r  <= '0;
      sent_r  <= '0;
    end else begin
      if (in_take && in_first) begin
        valid_r[in_id] <= 1'b1;
      end
      if (in_take && in_last) begin
        full_r[in_id] <= 1'b1;
      end
      if (out_take && out_tail) begin
        sent_r[out_id_r] <= 1'b1;
      end
      if (i_ack_valid && o_ack_ok) begin
        valid_r[i_ack_id] <= 1'b0;
        full_r[i_ack_id]  <= 1'b0;
        sent_r[i_ack_id]  <= 1'b0;
      end
    end
  end

  assign o_busy   = valid_r;

  // A PutAck is good for a buffer whose Put has left
  assign o_ack_ok = valid_r[i_ack_id] && sent_r[i_ack_id] && line_r[i_ack_id] == i_ack_line;

  // Lookups
  always_comb begin
    for (int unsigned i = 0; i < AGENT_WBS; i++) begin
      req_match[i] = valid_r[i] && line_r[i] == i_req_line;
      probe_match[i] = full_r[i] && line_r[i] == i_probe_line;
      probe_filling[i] = valid_r[i] && !full_r[i] && line_r[i] == i_probe_line;
    end
  end

  always_comb begin
    probe_id = '0;
    for (int unsigned i = 0; i < AGENT_WBS; i++) begin
      if (probe_match[i]) begin
        probe_id = wb_id_t'(i);
      end
    end
  end

  assign o_req_hit = |req_match;
  assign o_probe_hit = |probe_match;
  assign o_probe_filling = |probe_filling;
  assign o_probe_dirty = dirty_r[probe_id];
  assign o_probe_data = data_r[probe_id];

  // Put output
  // A buffer is picked in a cycle of its own and then held, so the flit
  // offered to the multiplexer never changes before it is taken.
  assign out_want = full_r & ~sent_r;
  assign out_pick = !out_active_r && out_grant_valid;

  cz_rr_arb #(
      .N(AGENT_WBS)
  ) u_out_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (out_want),
      .i_advance  (out_pick),
      .o_grant    (out_grant),
      .o_grant_idx(out_grant_id),
      .o_valid    (out_grant_valid)
  );

  assign out_take = out_active_r && i_tx_ready;
  assign out_tail = !dirty_r[out_id_r] || out_beat_r == OUT_BEAT_W'(BEATS_PER_LINE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_active_r <= 1'b0;
      out_id_r     <= '0;
      out_beat_r   <= '0;
    end else if (out_pick) begin
      out_active_r <= 1'b1;
      out_id_r     <= out_grant_id;
      out_beat_r   <= '0;
    end else if (out_take) begin
      out_active_r <= !out_tail;
      out_beat_r   <= out_beat_r + 1'b1;
    end
  end

  always_comb begin
    out_hdr       = '0;
    out_hdr.dst   = home_r[out_id_r];
    out_hdr.msg   = dirty_r[out_id_r] ? MSG_PUTM : MSG_PUTE;
    out_hdr.dunit = home_unit_r[out_id_r];
    out_hdr.runit = UNIT_AGENT;
    out_hdr.txn   = TXN_WB_BASE + TXN_W'(out_id_r);
    out_hdr.line  = line_r[out_id_r];
    out_hdr.dirty = dirty_r[out_id_r];
  end

  assign o_tx_valid = out_active_r;
  always_comb begin
    o_tx_flit.head = out_beat_r == '0;
    o_tx_flit.tail = out_tail;
    o_tx_flit.payload = out_hdr;
    if (out_beat_r != '0) begin
      o_tx_flit.payload = data_r[out_id_r][beat_t'(out_beat_r-1'b1)];
    end
  end

  // Checks
  a_put_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_tx_valid && !i_tx_ready |=> o_tx_valid && $stable(
      o_tx_flit
  ));
  a_in_same_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_put_valid && in_active_r |-> i_put.op == (dirty_r[in_id_r] ? L2_PUTM : L2_PUTE)
          && i_put.line == line_r[in_id_r]);
  a_in_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_put_valid |-> i_put.last == (in_beat_r == BEAT_LAST));
  a_one_buffer_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_put_valid && in_first |-> !o_req_hit);
  a_probe_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(probe_match));
  a_state_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sent_r & ~full_r) == '0 && (full_r & ~valid_r) == '0);

endmodule
