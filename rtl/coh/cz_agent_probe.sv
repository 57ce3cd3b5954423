// Probe engine of the agent. Class F messages take one of four slots in
// arrival order, and each slot sends one L2 probe whose id is the slot number,
// so up to four probes are in flight. Probe responses may return in any order
// and are stored in their slot. Slots then answer in arrival order on class
// R, with data from the L2 or, when the L2 no longer holds the line, from the
// writeback buffer that took its eviction.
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
    input  logic         i_wb_dirty,
    input  line_data_t   i_wb_data,
    // Responses to the class R multiplexer
    output logic         o_tx_valid,
    input  logic         i_tx_ready,
    output cz_flit_t     o_tx_flit,
    // Unexpected message
    output logic         o_err_valid,
    output cz_err_rec_t  o_err
);

  localparam int unsigned SLOTS = AGENT_PROBES;
  localparam int unsigned OUT_BEAT_W = $clog2(BEATS_PER_LINE + 1);

  typedef struct packed {
    cz_msg_e          msg;
    cz_node_t         home;
    cz_line_t         line;
    cz_node_t         req;
    logic [TXN_W-1:0] txn;
    logic [TRK_W-1:0] trk;
    logic             owner;
  } fwd_t;

  // Slots
  logic        [     SLOTS-1:0] valid_r;
  logic        [     SLOTS-1:0] probed_r;
  logic        [     SLOTS-1:0] answered_r;
  logic        [     SLOTS-1:0] has_data_r;
  logic        [     SLOTS-1:0] dirty_r;
  fwd_t                         fwd_r         [SLOTS];
  line_data_t                   data_r        [SLOTS];
  probe_id_t                    alloc_ptr_r;
  probe_id_t                    issue_ptr_r;
  probe_id_t                    emit_ptr_r;

  // Intake, which keeps only the fields its replies need
  // verilator lint_off UNUSEDSIGNAL
  cz_hdr_t                      in_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                         in_known;
  logic                         in_take;
  logic                         in_store;

  // Probe responses
  beat_t                        presp_beat_r;
  logic                         presp_take;
  logic                         presp_owned;

  // Emission
  logic                         emit_active_r;
  logic                         emit_begin;
  logic                         emit_msg_r;
  logic        [OUT_BEAT_W-1:0] emit_beat_r;
  fwd_t                         emit_fwd;
  logic                         emit_ready;
  logic                         emit_take;
  logic                         emit_tail;
  logic                         emit_done;
  logic                         emit_second;
  cz_hdr_t                      emit_hdr;
  logic                         emit_has_data;
  logic                         wants_data;
  logic                         wb_take;
  logic        [           2:0] emit_flits;

  // Error report
  logic                         err_valid_r;
  cz_err_rec_t                  err_r;

  // Intake
  assign in_hdr = cz_hdr_t'(i_rxf_flit.payload);
  assign in_known = in_hdr.msg == MSG_FWDGETS || in_hdr.msg == MSG_FWDGETM
      || in_hdr.msg == MSG_FWDREADONCE || in_hdr.msg == MSG_INV || in_hdr.msg == MSG_RECALL;
  assign o_rxf_ready = i_rst_n && !valid_r[alloc_ptr_r];
  assign in_take = i_rxf_valid && o_rxf_ready;
  assign in_store = in_take && in_known;

  assign o_inv_valid = in_store && (in_hdr.msg == MSG_INV || in_hdr.msg == MSG_RECALL);
  assign o_inv_line = in_hdr.line;

  always_ff @(posedge i_clk) begin
    if (in_store) begin
      fwd_r[alloc_ptr_r] <= '{
          msg: in_hdr.msg,
          home: in_hdr.src,
          line: in_hdr.line,
          req: in_hdr.req,
          txn: in_hdr.txn,
          trk: in_hdr.trk,
          owner: in_hdr.owner
      };
    end
  end

  // Probe issue, in slot order
  assign o_probe_valid = valid_r[issue_ptr_r] && !probed_r[issue_ptr_r] && !i_probe_hold;
  assign o_probe.id = issue_ptr_r;
  assign o_probe.line = fwd_r[issue_ptr_r].line;
  always_comb begin
    unique case (fwd_r[issue_ptr_r].msg)
      MSG_FWDGETS: o_probe.kind = PROBE_SHARE;
      MSG_FWDREADONCE: o_probe.kind = PROBE_READ;
      default: o_probe.kind = PROBE_INV;
    endcase
  end

  // Probe responses
  assign o_presp_ready = i_rst_n;
  assign presp_take = i_presp_valid && o_presp_ready;
  assign presp_owned = i_presp.state == L2_STATE_E || i_presp.state == L2_STATE_M;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presp_beat_r <= '0;
    end else if (presp_take) begin
      presp_beat_r <= i_presp.last ? '0 : presp_beat_r + 1'b1;
    end
  end

  // Slot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      probed_r    <= '0;
      answered_r  <= '0;
      has_data_r  <= '0;
      dirty_r     <= '0;
      alloc_ptr_r <= '0;
      issue_ptr_r <= '0;
      emit_ptr_r  <= '0;
    end else begin
      if (in_store) begin
        valid_r[alloc_ptr_r]    <= 1'b1;
        probed_r[alloc_ptr_r]   <= 1'b0;
        answered_r[alloc_ptr_r] <= 1'b0;
        has_data_r[alloc_ptr_r] <= 1'b0;
        dirty_r[alloc_ptr_r]    <= 1'b0;
        alloc_ptr_r             <= alloc_ptr_r + 1'b1;
      end
      if (o_probe_valid && i_probe_ready) begin
        probed_r[issue_ptr_r] <= 1'b1;
        issue_ptr_r           <= issue_ptr_r + 1'b1;
      end
      if (presp_take && i_presp.last) begin
        answered_r[i_presp.id] <= 1'b1;
        has_data_r[i_presp.id] <= presp_owned;
        dirty_r[i_presp.id]    <= i_presp.state == L2_STATE_M;
      end
      if (emit_begin && wb_take) begin
        has_data_r[emit_ptr_r] <= 1'b1;
        dirty_r[emit_ptr_r]    <= i_wb_dirty;
      end
      if (emit_done) begin
        valid_r[emit_ptr_r] <= 1'b0;
        emit_ptr_r          <= emit_ptr_r + 1'b1;
      end
    end
  end

  // Slot data
  always_ff @(posedge i_clk) begin
    if (presp_take) begin
      data_r[i_presp.id][presp_beat_r] <= i_presp.data;
    end
    if (emit_begin && wb_take) begin
      data_r[emit_ptr_r] <= i_wb_data;
    end
  end

  // Emission
  assign emit_fwd = fwd_r[emit_ptr_r];
  assign o_wb_line = emit_fwd.line;
  assign emit_ready = valid_r[emit_ptr_r] && answered_r[emit_ptr_r];

  // A slot whose response is complete first takes the writeback data it
  // needs, then sends its messages. Only a forward or an owner Recall may
  // take a writeback buffer's line, because an Inv or a plain Recall can
  // meet a buffer that home has already retired as stale.
  assign emit_begin = !emit_active_r && emit_ready;
  assign wants_data = emit_fwd.msg != MSG_INV && (emit_fwd.msg != MSG_RECALL || emit_fwd.owner);
  assign wb_take = wants_data && !has_data_r[emit_ptr_r] && i_wb_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_active_r <= 1'b0;
      emit_msg_r    <= 1'b0;
      emit_beat_r   <= '0;
    end else if (emit_begin) begin
      emit_active_r <= 1'b1;
      emit_msg_r    <= 1'b0;
      emit_beat_r   <= '0;
    end else if (emit_take) begin
      emit_active_r <= !emit_done;
      emit_msg_r    <= emit_msg_r || emit_tail;
      emit_beat_r   <= emit_tail ? '0 : emit_beat_r + 1'b1;
    end
  end

  assign o_tx_valid = emit_active_r;
  assign emit_take = o_tx_valid && i_tx_ready;
  assign emit_flits = cz_msg_data_flits(emit_hdr.msg, 1'b0);
  assign emit_tail = emit_beat_r == OUT_BEAT_W'(emit_flits);
  assign emit_done = emit_take && emit_tail && (emit_msg_r || !emit_second);

  // Replies
  // FwdGetS is the only message with two replies: Data to the requester,
  // then CopyBack to home. A forward that finds no owned copy anywhere
  // still answers, with err set and zero data, so neither side hangs.
  assign emit_has_data = has_data_r[emit_ptr_r];
  assign emit_second = emit_fwd.msg == MSG_FWDGETS;

  always_comb begin
    emit_hdr      = '0;
    emit_hdr.dst  = emit_fwd.home;
    emit_hdr.line = emit_fwd.line;
    emit_hdr.txn  = emit_fwd.txn;
    emit_hdr.trk  = emit_fwd.trk;
    emit_hdr.req  = emit_fwd.req;
    unique case (emit_fwd.msg)
      MSG_FWDGETS, MSG_FWDGETM, MSG_FWDREADONCE: begin
        emit_hdr.dst   = emit_fwd.req;
        emit_hdr.msg   = MSG_DATA;
        emit_hdr.dunit = emit_fwd.msg == MSG_FWDREADONCE ? UNIT_IOP : UNIT_AGENT;
        emit_hdr.grant = emit_fwd.msg == MSG_FWDGETM ? GRANT_M : GRANT_S;
        emit_hdr.err   = !emit_has_data;
        if (emit_msg_r) begin
          emit_hdr.dst   = emit_fwd.home;
          emit_hdr.msg   = MSG_COPYBACK;
          emit_hdr.dunit = UNIT_HOME;
          emit_hdr.grant = GRANT_S;
          emit_hdr.dirty = dirty_r[emit_ptr_r];
        end
      end
      MSG_INV: begin
        emit_hdr.dst   = emit_fwd.req;
        emit_hdr.msg   = MSG_INVACK;
        emit_hdr.dunit = UNIT_AGENT;
      end
      default: begin
        emit_hdr.dunit = UNIT_HOME;
        emit_hdr.msg   = emit_fwd.owner && emit_has_data ? MSG_RECALLDATA : MSG_RECALLACK;
        emit_hdr.dirty = emit_fwd.owner && emit_has_data && dirty_r[emit_ptr_r];
      end
    endcase
  end

  always_comb begin
    o_tx_flit.head = emit_beat_r == '0;
    o_tx_flit.tail = emit_tail;
    o_tx_flit.payload = emit_hdr;
    if (emit_beat_r != '0) begin
      o_tx_flit.payload = emit_has_data ? data_r[emit_ptr_r][beat_t'(emit_beat_r-1'b1)] : '0;
    end
  end

  // Error report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= in_take && !in_known;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take && !in_known) begin
      err_r <= '{code: ERR_UNEXPECTED, msg: in_hdr.msg, line: in_hdr.line};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Checks
  a_f_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rxf_valid |-> i_rxf_flit.head && i_rxf_flit.tail);
  a_presp_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      presp_take |-> valid_r[i_presp.id] && probed_r[i_presp.id] && !answered_r[i_presp.id]);
  a_presp_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      presp_take |-> i_presp.last == (presp_owned ? presp_beat_r == BEAT_LAST : presp_beat_r == '0));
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
