// Probe engine of the agent. Class F messages take one of four slots and are
// probed in arrival order with the slot number as the probe id, so up to four
// probes are in flight. The reply to each probe response is built as that
// response arrives: its line data goes straight from the L2 to class R, or
// comes from the writeback buffer that took the line's eviction, so no slot
// stores a line. Only a FwdGetS keeps a copy, for the CopyBack that follows
// its Data.
module cz_agent_probe
  import cz_pkg::*;
  import cz_agent_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    // Class F from the NI
    input  logic         i_rxf_valid,
    output logic         o_rxf_ready,
    input  cz_flit_t     i_rxf_flit,
    // Intake notice for the trackers (Inv and Recall)
    output logic         o_inv_valid,
    output cz_line_t     o_inv_line,
    // L2 probe channels
    output logic         o_probe_valid,
    input  logic         i_probe_ready,
    input  logic         i_probe_hold,
    output cz_l2_probe_t o_probe,
    input  logic         i_presp_valid,
    output logic         o_presp_ready,
    input  cz_l2_presp_t i_presp,
    // Writeback buffer lookup
    output cz_line_t     o_wb_line,
    input  logic         i_wb_hit,
    input  logic         i_wb_filling,
    input  logic         i_wb_dirty,
    input  line_data_t   i_wb_data,
    // Responses to the class R multiplexer
    output logic         o_tx_valid,
    input  logic         i_tx_ready,
    output cz_flit_t     o_tx_flit,
    // Unexpected message at intake, and a reply that found no copy
    output logic         o_intake_err_valid,
    output cz_err_rec_t  o_intake_err,
    output logic         o_reply_err_valid,
    output cz_err_rec_t  o_reply_err,
    // A forward for a remote line comes from the proxy home, which takes
    // the answers meant for home
    input  cz_line_t     i_sock_mask,
    input  logic         i_socket
);

  localparam int unsigned SLOTS = AGENT_PROBES;
  localparam int unsigned OUT_BEAT_W = $clog2(BEATS_PER_LINE + 1);

  typedef struct packed {
    cz_msg_e          msg;
    cz_node_t         home;
    cz_line_t         line;
    cz_node_t         req;
    // Unit at req that takes the Data or InvAck
    cz_unit_e         runit;
    logic [TXN_W-1:0] txn;
    logic [TRK_W-1:0] trk;
    logic             owner;
  } fwd_t;

  // Slots
  logic        [     SLOTS-1:0] valid_r;
  logic        [     SLOTS-1:0] probed_r;
  fwd_t                         fwd_r              [         SLOTS];

  // Intake, which keeps only the fields its replies need
  // verilator lint_off UNUSEDSIGNAL
  cz_hdr_t                      in_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                         in_known;
  logic                         in_take;
  logic                         in_store;
  logic                         free_any;
  probe_id_t                    free_id;

  // Probe issue order
  logic                         issue_valid;
  probe_id_t                    issue_id;
  logic                         issue_take;

  // Reply to the response on the probe response channel
  logic                         reply_r;
  probe_id_t                    slot_r;
  logic                         owned_r;
  logic                         from_l2_r;
  logic                         from_wb_r;
  logic                         dirty_r;
  logic                         drain_r;
  logic                         second_r;
  logic        [OUT_BEAT_W-1:0] beat_r;
  logic                         sent_r;
  logic                         presp_done_r;
  beat_t                        presp_beat_r;
  cz_payload_t                  copy_r             [BEATS_PER_LINE];
  fwd_t                         reply_fwd;
  cz_unit_e                     home_unit;
  // Only the message, owner bit and line pick the data source
  // verilator lint_off UNUSEDSIGNAL
  fwd_t                         start_fwd;
  // verilator lint_on UNUSEDSIGNAL
  logic                         start;
  logic                         start_owned;
  logic                         start_wants;
  logic                         wants_data;
  logic                         has_data;
  logic                         two_messages;
  logic                         stream_beat;
  logic                         presp_take;
  logic                         presp_last;
  logic                         finish;
  logic                         reply_err;

  // Reply flits
  cz_hdr_t                      hdr;
  logic        [           2:0] hdr_flits;
  logic                         gen_valid;
  logic                         gen_take;
  logic                         gen_tail;
  cz_flit_t                     gen_flit;
  cz_payload_t                  gen_data;
  logic                         out_valid_r;
  cz_flit_t                     out_flit_r;
  logic                         out_free;

  // Error reports
  logic                         intake_err;
  logic                         intake_err_valid_r;
  cz_err_rec_t                  intake_err_r;
  logic                         reply_err_valid_r;
  cz_err_rec_t                  reply_err_r;

  // Intake
  assign in_hdr = cz_hdr_t'(i_rxf_flit.payload);
  assign in_known = in_hdr.msg == MSG_FWDGETS || in_hdr.msg == MSG_FWDGETM
      || in_hdr.msg == MSG_FWDREADONCE || in_hdr.msg == MSG_INV || in_hdr.msg == MSG_RECALL;
  assign o_rxf_ready = i_rst_n && free_any;
  assign in_take = i_rxf_valid && o_rxf_ready;
  assign in_store = in_take && in_known;

  assign o_inv_valid = in_store && (in_hdr.msg == MSG_INV || in_hdr.msg == MSG_RECALL);
  assign o_inv_line = in_hdr.line;

  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int unsigned i = SLOTS; i > 0; i--) begin
      if (!valid_r[i-1]) begin
        free_any = 1'b1;
        free_id  = probe_id_t'(i - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_store) begin
      fwd_r[free_id] <= '{
          msg: in_hdr.msg,
          home: in_hdr.src,
          line: in_hdr.line,
          req: in_hdr.req,
          runit: in_hdr.runit,
          txn: in_hdr.txn,
          trk: in_hdr.trk,
          owner: in_hdr.owner
      };
    end
  end

  // Probe issue, in arrival order
  // The queue holds at most one entry per slot, so it never refuses one.
  // verilator lint_off PINCONNECTEMPTY
  cz_fifo #(
      .WIDTH(PROBE_ID_W),
      .DEPTH(SLOTS)
  ) u_issue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_store),
      .o_ready(),
      .i_data (free_id),
      .o_valid(issue_valid),
      .i_ready(issue_take),
      .o_data (issue_id),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_probe_valid = issue_valid && !i_probe_hold;
  assign issue_take = o_probe_valid && i_probe_ready;
  assign o_probe.id = issue_id;
  assign o_probe.line = fwd_r[issue_id].line;

  always_comb begin
    unique case (fwd_r[issue_id].msg)
      MSG_FWDGETS: o_probe.kind = PROBE_SHARE;
      MSG_FWDREADONCE: o_probe.kind = PROBE_READ;
      default: o_probe.kind = PROBE_INV;
    endcase
  end

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      probed_r <= '0;
    end else begin
      if (in_store) begin
        valid_r[free_id]  <= 1'b1;
        probed_r[free_id] <= 1'b0;
      end
      if (issue_take) begin
        probed_r[issue_id] <= 1'b1;
      end
      if (finish) begin
        valid_r[slot_r] <= 1'b0;
      end
    end
  end

  // Reply start
  // A reply starts on the first beat of a response, which it leaves on the
  // channel for a cycle while the data source is chosen. Only a forward or
  // an owner Recall may take a writeback buffer's line, because an Inv or a
  // plain Recall can meet a buffer that home has already retired as stale.
  // The buffer keeps its line until PutAck, and home sends PutAck only after
  // the answer served from it has arrived, so the line stays put while it
  // streams.
  //
  // The L2 hands an eviction over with its last beat, which can still sit in
  // the request FIFO while the probe response arrives. The FIFO holds two
  // beats, so by then the buffer has taken the first beat, and the reply
  // waits the cycle or two until the buffer is full.
  assign start = !reply_r && i_presp_valid && !i_wb_filling;
  assign start_fwd = fwd_r[i_presp.id];
  assign start_owned = i_presp.state == L2_STATE_E || i_presp.state == L2_STATE_M;
  assign start_wants = start_fwd.msg != MSG_INV && (start_fwd.msg != MSG_RECALL || start_fwd.owner);
  assign o_wb_line = reply_r ? reply_fwd.line : start_fwd.line;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reply_r <= 1'b0;
    end else if (start) begin
      reply_r <= 1'b1;
    end else if (finish) begin
      reply_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      slot_r    <= i_presp.id;
      owned_r   <= start_owned;
      from_l2_r <= start_wants && start_owned;
      from_wb_r <= start_wants && !start_owned && i_wb_hit;
      dirty_r   <= start_owned ? i_presp.state == L2_STATE_M : i_wb_dirty;
      drain_r   <= !start_wants && start_owned;
    end
  end

  assign reply_fwd = fwd_r[slot_r];
  assign wants_data = reply_fwd.msg != MSG_INV && (reply_fwd.msg != MSG_RECALL || reply_fwd.owner);
  assign has_data = from_l2_r || from_wb_r;
  assign two_messages = reply_fwd.msg == MSG_FWDGETS;

  // Probe response intake
  // The beats of a response with data move only as its data flits leave, so
  // the L2 holds them while class R is busy. A one-beat response, and the
  // beats of an owned line that the reply does not carry, are taken at once.
  assign stream_beat = reply_r && from_l2_r && !second_r && beat_r != '0;
  assign o_presp_ready = reply_r && !presp_done_r && (!from_l2_r || (stream_beat && out_free));
  assign presp_take = i_presp_valid && o_presp_ready;
  assign presp_last = presp_take && i_presp.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presp_done_r <= 1'b0;
      presp_beat_r <= '0;
    end else if (start) begin
      presp_done_r <= 1'b0;
      presp_beat_r <= '0;
    end else if (presp_take) begin
      presp_done_r <= i_presp.last;
      presp_beat_r <= presp_beat_r + 1'b1;
    end
  end

  // Reply messages
  // FwdGetS is the only message with two replies: Data to the requester,
  // then CopyBack to home. A forward that finds no owned copy anywhere
  // still answers, with err set and zero data, so neither side hangs.
  assign home_unit = cz_sock_pkg::cz_sock_remote(
      reply_fwd.line, i_sock_mask, i_socket
  ) ? UNIT_SOCK_HOME : UNIT_HOME;

  always_comb begin
    hdr      = '0;
    hdr.dst  = reply_fwd.home;
    hdr.line = reply_fwd.line;
    hdr.txn  = reply_fwd.txn;
    hdr.trk  = reply_fwd.trk;
    hdr.req  = reply_fwd.req;
    unique case (reply_fwd.msg)
      MSG_FWDGETS, MSG_FWDGETM, MSG_FWDREADONCE: begin
        hdr.dst   = reply_fwd.req;
        hdr.msg   = MSG_DATA;
        hdr.dunit = reply_fwd.runit;
        hdr.grant = reply_fwd.msg == MSG_FWDGETM ? GRANT_M : GRANT_S;
        hdr.err   = !has_data;
        if (second_r) begin
          hdr.dst   = reply_fwd.home;
          hdr.msg   = MSG_COPYBACK;
          hdr.dunit = home_unit;
          hdr.grant = GRANT_S;
          hdr.err   = 1'b0;
          hdr.dirty = has_data && dirty_r;
        end
      end
      MSG_INV: begin
        hdr.dst   = reply_fwd.req;
        hdr.msg   = MSG_INVACK;
        hdr.dunit = reply_fwd.runit;
      end
      default: begin
        hdr.dunit = home_unit;
        hdr.msg   = reply_fwd.owner && has_data ? MSG_RECALLDATA : MSG_RECALLACK;
        hdr.dirty = reply_fwd.owner && has_data && dirty_r;
      end
    endcase
  end

  assign hdr_flits = cz_msg_data_flits(hdr.msg, 1'b0);

  always_comb begin
    gen_data = '0;
    if (second_r) begin
      gen_data = copy_r[beat_t'(beat_r-1'b1)];
    end else if (from_l2_r) begin
      gen_data = i_presp.data;
    end else if (from_wb_r) begin
      gen_data = i_wb_data[beat_t'(beat_r-1'b1)];
    end
  end

  assign gen_valid = reply_r && !sent_r && (!stream_beat || i_presp_valid);
  assign gen_tail = beat_r == OUT_BEAT_W'(hdr_flits);
  assign gen_flit = '{
          head: beat_r == '0,
          tail: gen_tail,
          payload: beat_r == '0 ? cz_payload_t'(hdr) : gen_data
      };
  assign gen_take = gen_valid && out_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= 1'b0;
      beat_r   <= '0;
      sent_r   <= 1'b0;
    end else if (start) begin
      second_r <= 1'b0;
      beat_r   <= '0;
      sent_r   <= 1'b0;
    end else if (gen_take) begin
      beat_r <= gen_tail ? '0 : beat_r + 1'b1;
      if (gen_tail) begin
        second_r <= two_messages && !second_r;
        sent_r   <= !(two_messages && !second_r);
      end
    end
  end

  // The Data of a FwdGetS is kept for its CopyBack
  always_ff @(posedge i_clk) begin
    if (gen_take && two_messages && !second_r && beat_r != '0) begin
      copy_r[beat_t'(beat_r-1'b1)] <= gen_data;
    end
  end

  // A reply ends when its last flit has been taken and its response consumed
  assign finish = reply_r && (sent_r || (gen_take && gen_tail && (second_r || !two_messages)))
      && (presp_done_r || presp_last);

  // Output register
  assign out_free = !out_valid_r || i_tx_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= gen_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_take) begin
      out_flit_r <= gen_flit;
    end
  end

  assign o_tx_valid = out_valid_r;
  assign o_tx_flit  = out_flit_r;

  // Error reports
  // Class F types the agent does not serve are reported at intake. A
  // forward that finds no owned copy, and an owned line reported to an Inv
  // or a plain Recall, are reported when their reply ends. The two have
  // their own registers because they can happen in the same cycle.
  assign intake_err = in_take && !in_known;
  assign reply_err  = finish && (wants_data && reply_fwd.msg != MSG_RECALL ? !has_data : drain_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_err_valid_r <= 1'b0;
      reply_err_valid_r  <= 1'b0;
    end else begin
      intake_err_valid_r <= intake_err;
      reply_err_valid_r  <= reply_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (intake_err) begin
      intake_err_r <= '{code: ERR_UNEXPECTED, msg: in_hdr.msg, line: in_hdr.line};
    end
    if (reply_err) begin
      reply_err_r <= '{code: ERR_UNEXPECTED, msg: reply_fwd.msg, line: reply_fwd.line};
    end
  end

  assign o_intake_err_valid = intake_err_valid_r;
  assign o_intake_err = intake_err_r;
  assign o_reply_err_valid = reply_err_valid_r;
  assign o_reply_err = reply_err_r;

  // Checks
  a_f_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rxf_valid |-> i_rxf_flit.head && i_rxf_flit.tail);
  a_presp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start |-> valid_r[i_presp.id] && probed_r[i_presp.id]);
  a_presp_same :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      presp_take |-> i_presp.id == slot_r
          && (i_presp.state == L2_STATE_E || i_presp.state == L2_STATE_M) == owned_r);
  a_presp_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      presp_take |-> i_presp.last == (owned_r ? presp_beat_r == BEAT_LAST : presp_beat_r == '0));
  a_stream_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_beat |-> presp_take == gen_take);
  a_wb_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reply_r && from_wb_r && !sent_r |-> i_wb_hit);
  a_drain_only_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reply_r && drain_r |-> !wants_data);
  a_probe_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_probe_valid && !i_probe_ready |=> o_probe_valid && $stable(
      o_probe
  ));
  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_tx_valid && !i_tx_ready |=> o_tx_valid && $stable(
      o_tx_flit
  ));

endmodule
