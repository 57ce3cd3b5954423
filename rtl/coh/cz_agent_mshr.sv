// Miss trackers of the agent. Each L2 miss, upgrade or AMO takes one of 16
// trackers, which sends the request to the line's home, collects the Data,
// Grant or AmoResult and the invalidation acknowledgements in any order, and
// asks the fill sequencer for the fill once nothing is missing. Unblock
// leaves only after the L2 has accepted the last beat of a line fill, and the
// tracker is freed when its Unblock is taken by the class R multiplexer. An
// AMO needs no Unblock and is freed with its one-beat fill.
module cz_agent_mshr
  import cz_pkg::*;
  import cz_agent_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Allocation from the L2 request channel
    input  logic                          i_alloc_valid,
    output logic                          o_alloc_ready,
    // An AMO waits to be sent, and the next AMO must wait for it
    output logic                          o_amo_busy,
    // Only the fields of a one-beat request are read
    // verilator lint_off UNUSEDSIGNAL
    input  cz_l2_req_t                    i_alloc_req,
    // verilator lint_on UNUSEDSIGNAL
    input  cz_node_t                      i_alloc_home,
    input  cz_unit_e                      i_alloc_unit,
    output logic                          o_line_hit,
    // Responses from the class R decoder, of which a tracker reads only the
    // fields home fills for it
    input  logic                          i_rsp_head_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  cz_hdr_t                       i_rsp_head,
    // verilator lint_on UNUSEDSIGNAL
    output logic                          o_rsp_keep_data,
    input  logic                          i_rsp_tail_valid,
    // Only the message type of a tail is needed
    // verilator lint_off UNUSEDSIGNAL
    input  cz_hdr_t                       i_rsp_tail,
    // verilator lint_on UNUSEDSIGNAL
    // Inv or Recall taken by the probe engine
    input  logic                          i_inv_valid,
    input  cz_line_t                      i_inv_line,
    // Line of the next L2 probe, held back while a fill of it is under way
    input  cz_line_t                      i_probe_line,
    output logic                          o_probe_hold,
    // Fill sequencer
    output logic        [AGENT_MSHRS-1:0] o_fill_ready,
    output cz_fill_e                      o_fill_kind     [AGENT_MSHRS],
    output cz_line_t                      o_fill_line     [AGENT_MSHRS],
    output logic        [AGENT_MSHRS-1:0] o_fill_err,
    input  logic                          i_fill_start,
    input  mshr_id_t                      i_fill_start_id,
    input  logic                          i_fill_done,
    input  mshr_id_t                      i_fill_done_id,
    // Requests to the class Q multiplexer
    output logic                          o_txq_valid,
    input  logic                          i_txq_ready,
    output cz_flit_t                      o_txq_flit,
    // Unblock to the class R multiplexer
    output logic                          o_txr_valid,
    input  logic                          i_txr_ready,
    output cz_flit_t                      o_txr_flit,
    // Occupancy and unexpected responses
    output logic        [AGENT_MSHRS-1:0] o_busy,
    output logic                          o_err_valid,
    output cz_err_rec_t                   o_err
);

  // In a build without the AMO unit an AMO sends nothing and is answered
  // here with an error fill, so its tracker is complete from the start
`ifdef CZ_NO_AMO
  localparam logic AMO_LOCAL = 1'b1;
`else
  localparam logic AMO_LOCAL = 1'b0;
`endif

  typedef enum logic [1:0] {
    OP_GETS    = 2'd0,
    OP_GETM    = 2'd1,
    OP_UPGRADE = 2'd2,
    OP_AMO     = 2'd3
  } mshr_op_e;

  // A request picked for sending, and whether an Upgrade leaves as GetM
  typedef struct packed {
    mshr_id_t id;
    logic     as_getm;
  } q_entry_t;

  // Tracker control
  logic        [AGENT_MSHRS-1:0] valid_r;
  logic        [AGENT_MSHRS-1:0] sent_r;
  logic        [AGENT_MSHRS-1:0] lost_r;
  logic        [AGENT_MSHRS-1:0] have_r;
  logic        [AGENT_MSHRS-1:0] data_wait_r;
  logic        [AGENT_MSHRS-1:0] granted_r;
  logic        [AGENT_MSHRS-1:0] started_r;
  logic        [AGENT_MSHRS-1:0] filled_r;
  ack_bal_t                      bal_r         [AGENT_MSHRS];

  // Tracker fields
  mshr_op_e                      op_r          [AGENT_MSHRS];
  cz_line_t                      line_r        [AGENT_MSHRS];
  cz_node_t                      home_r        [AGENT_MSHRS];
  cz_unit_e                      home_unit_r   [AGENT_MSHRS];
  cz_grant_e                     grant_r       [AGENT_MSHRS];
  logic        [AGENT_MSHRS-1:0] err_r;
  logic        [      TRK_W-1:0] trk_r         [AGENT_MSHRS];

  // Allocation
  logic                          free_any;
  mshr_id_t                      free_id;
  logic                          alloc;
  mshr_op_e                      alloc_op;
  logic        [AGENT_MSHRS-1:0] line_match;

  // Response decode
  mshr_id_t                      rsp_id;
  logic                          rsp_in_range;
  logic                          rsp_live;
  mshr_op_e                      rsp_op;
  logic                          data_ok;
  logic                          grant_ok;
  logic                          invack_ok;
  logic                          rsp_ok;
  logic                          data_open_r;
  mshr_id_t                      data_id_r;
  logic                          data_end;
  ack_bal_t                      rsp_acks;

  // Inv or Recall hits
  logic        [AGENT_MSHRS-1:0] inv_hit;

  // AMO operand, held from allocation until its flit has left. One AMO at a
  // time waits to be sent, so the 16 trackers need no operand storage.
  logic                          amo_staged;
  cz_amo_e                       amo_op;
  logic                          amo_dw;
  logic        [   OFFSET_W-1:0] amo_offset;
  logic        [           63:0] amo_operand;
  logic                          amo_ok;

  // Request output
  logic        [AGENT_MSHRS-1:0] q_want;
  // Only the grant index is used
  // verilator lint_off UNUSEDSIGNAL
  logic        [AGENT_MSHRS-1:0] q_grant;
  // verilator lint_on UNUSEDSIGNAL
  mshr_id_t                      q_grant_id;
  logic                          q_grant_valid;
  logic                          q_load;
  logic                          q_fifo_ready;
  q_entry_t                      q_entry;
  q_entry_t                      q_head;
  logic                          q_valid;
  logic                          q_amo;
  logic                          q_second_r;
  logic                          q_last;
  logic                          q_pop;
  cz_hdr_t                       q_hdr;

  // Unblock output
  logic        [AGENT_MSHRS-1:0] r_want;
  // Only the grant index is used
  // verilator lint_off UNUSEDSIGNAL
  logic        [AGENT_MSHRS-1:0] r_grant;
  // verilator lint_on UNUSEDSIGNAL
  mshr_id_t                      r_grant_id;
  logic                          r_grant_valid;
  logic                          r_load;
  logic                          r_fifo_ready;
  logic                          r_valid;
  mshr_id_t                      r_id;
  logic                          r_take;
  logic        [AGENT_MSHRS-1:0] queued_r;
  cz_hdr_t                       r_hdr;

  // Error report
  logic                          err_valid_r;
  cz_err_rec_t                   err_rec_r;

  // Allocation, lowest free tracker first
  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int unsigned i = AGENT_MSHRS; i > 0; i--) begin
      if (!valid_r[i-1]) begin
        free_any = 1'b1;
        free_id  = mshr_id_t'(i - 1);
      end
    end
  end

  assign o_alloc_ready = free_any;
  assign alloc = i_alloc_valid && free_any;

  always_comb begin
    unique case (i_alloc_req.op)
      L2_GETM: alloc_op = OP_GETM;
      L2_UPGRADE: alloc_op = OP_UPGRADE;
      L2_AMO: alloc_op = OP_AMO;
      default: alloc_op = OP_GETS;
    endcase
  end

  // A request or eviction for a line whose tracker is still live waits, so
  // nothing leaves for the line before its Unblock.
  always_comb begin
    for (int unsigned i = 0; i < AGENT_MSHRS; i++) begin
      line_match[i] = valid_r[i] && line_r[i] == i_alloc_req.line;
    end
  end

  assign o_line_hit = |line_match;

  // Response decode
  assign rsp_id = mshr_id_t'(i_rsp_head.txn);
  assign rsp_in_range = i_rsp_head.txn < TXN_W'(AGENT_MSHRS);
  assign rsp_live = rsp_in_range && valid_r[rsp_id] && sent_r[rsp_id];
  assign rsp_op = op_r[rsp_id];

  assign data_ok = i_rsp_head.msg == MSG_DATA && rsp_live && !have_r[rsp_id] && rsp_op != OP_AMO
      && ((rsp_op == OP_GETS) ? i_rsp_head.grant != GRANT_M : i_rsp_head.grant == GRANT_M);
  assign grant_ok = i_rsp_head.msg == MSG_GRANT && rsp_live && !have_r[rsp_id]
      && rsp_op == OP_UPGRADE;
  assign invack_ok = i_rsp_head.msg == MSG_INVACK && rsp_live && !started_r[rsp_id]
      && (rsp_op == OP_GETM || rsp_op == OP_UPGRADE);
  assign rsp_ok = data_ok || grant_ok || invack_ok || amo_ok;

  // AmoResult's one data flit is kept in the tracker's first miss data row,
  // where the fill sequencer reads the old value
  assign o_rsp_keep_data = i_rsp_head_valid && (data_ok || amo_ok);
  assign rsp_acks = ack_bal_t'({1'b0, i_rsp_head.acks});
  assign data_end = i_rsp_tail_valid && !i_rsp_head_valid && data_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_open_r <= 1'b0;
      data_id_r   <= '0;
    end else if (i_rsp_head_valid && (data_ok || amo_ok)) begin
      data_open_r <= 1'b1;
      data_id_r   <= rsp_id;
    end else if (data_end) begin
      data_open_r <= 1'b0;
    end
  end

  // Inv or Recall reaching a pending Upgrade
  always_comb begin
    for (int unsigned i = 0; i < AGENT_MSHRS; i++) begin
      inv_hit[i] = i_inv_valid && valid_r[i] && op_r[i] == OP_UPGRADE && line_r[i] == i_inv_line;
    end
  end

  // A probe never meets a fill of its own line at the L2 port. Home orders
  // its own messages, but the local AMO error answer of a build without the
  // AMO unit can otherwise run into one.
  always_comb begin
    o_probe_hold = 1'b0;
    for (int unsigned i = 0; i < AGENT_MSHRS; i++) begin
      if (valid_r[i] && started_r[i] && !filled_r[i] && line_r[i] == i_probe_line) begin
        o_probe_hold = 1'b1;
      end
    end
  end

  // Tracker control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      sent_r      <= '0;
      lost_r      <= '0;
      have_r      <= '0;
      queued_r    <= '0;
      data_wait_r <= '0;
      granted_r   <= '0;
      started_r   <= '0;
      filled_r    <= '0;
      for (int unsigned i = 0; i < AGENT_MSHRS; i++) begin
        bal_r[i] <= '0;
      end
    end else begin
      lost_r <= lost_r | inv_hit;
      if (alloc) begin
        valid_r[free_id]     <= 1'b1;
        sent_r[free_id]      <= AMO_LOCAL && alloc_op == OP_AMO;
        have_r[free_id]      <= AMO_LOCAL && alloc_op == OP_AMO;
        queued_r[free_id]    <= 1'b0;
        lost_r[free_id]      <= 1'b0;
        data_wait_r[free_id] <= 1'b0;
        granted_r[free_id]   <= 1'b0;
        started_r[free_id]   <= 1'b0;
        filled_r[free_id]    <= 1'b0;
        bal_r[free_id]       <= '0;
      end
      if (q_load) begin
        sent_r[q_grant_id] <= 1'b1;
      end
      if (i_rsp_head_valid && rsp_ok) begin
        if (invack_ok) begin
          bal_r[rsp_id] <= bal_r[rsp_id] - ack_bal_t'(1);
        end else begin
          have_r[rsp_id]      <= 1'b1;
          data_wait_r[rsp_id] <= data_ok || amo_ok;
          granted_r[rsp_id]   <= grant_ok;
          bal_r[rsp_id]       <= bal_r[rsp_id] + rsp_acks;
        end
      end
      if (data_end) begin
        data_wait_r[data_id_r] <= 1'b0;
      end
      if (i_fill_start) begin
        started_r[i_fill_start_id] <= 1'b1;
      end
      if (i_fill_done) begin
        filled_r[i_fill_done_id] <= 1'b1;
        if (op_r[i_fill_done_id] == OP_AMO) begin
          valid_r[i_fill_done_id] <= 1'b0;
        end
      end
      if (r_load) begin
        queued_r[r_grant_id] <= 1'b1;
      end
      if (r_take) begin
        valid_r[r_id] <= 1'b0;
      end
    end
  end

  // Tracker fields
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      op_r[free_id] <= alloc_op;
      line_r[free_id] <= i_alloc_req.line;
      home_r[free_id] <= i_alloc_home;
      home_unit_r[free_id] <= i_alloc_unit;
      err_r[free_id] <= AMO_LOCAL && alloc_op == OP_AMO;
    end
    if (i_rsp_head_valid && (data_ok || grant_ok || amo_ok)) begin
      grant_r[rsp_id] <= i_rsp_head.grant;
      err_r[rsp_id]   <= i_rsp_head.err;
      trk_r[rsp_id]   <= i_rsp_head.trk;
    end
  end

  // Fill requests
  always_comb begin
    for (int unsigned i = 0; i < AGENT_MSHRS; i++) begin
      o_fill_ready[i] = valid_r[i] && have_r[i] && !data_wait_r[i] && bal_r[i] == '0
          && !started_r[i];
      o_fill_line[i] = line_r[i];
      o_fill_err[i] = err_r[i];
      unique case (op_r[i])
        OP_GETS: o_fill_kind[i] = grant_r[i] == GRANT_E ? FILL_E : FILL_S;
        OP_UPGRADE: o_fill_kind[i] = granted_r[i] ? FILL_UPGRADE : FILL_M;
        OP_AMO: o_fill_kind[i] = FILL_AMO;
        default: o_fill_kind[i] = FILL_M;
      endcase
    end
  end

  // Requests to home
  // Picked trackers queue in a two-entry FIFO whose ready is a flop, so the
  // NI's ready never reaches this arbiter. An Upgrade whose S copy was taken
  // by an Inv or Recall before it was picked leaves as GetM, and the choice
  // is queued with it so that the presented header never changes. An AMO is
  // the only two-flit request, with its operand in the second flit.
  assign q_want  = valid_r & ~sent_r;
  assign q_load  = q_grant_valid && q_fifo_ready;
  assign q_entry = '{id: q_grant_id, as_getm: lost_r[q_grant_id] || inv_hit[q_grant_id]};

  cz_rr_arb #(
      .N(AGENT_MSHRS)
  ) u_q_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (q_want),
      .i_advance  (q_load),
      .o_grant    (q_grant),
      .o_grant_idx(q_grant_id),
      .o_valid    (q_grant_valid)
  );

  // The count is not needed
  // verilator lint_off PINCONNECTEMPTY
  cz_fifo #(
      .WIDTH($bits(q_entry_t)),
      .DEPTH(2)
  ) u_request_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(q_load),
      .o_ready(q_fifo_ready),
      .i_data (q_entry),
      .o_valid(q_valid),
      .i_ready(q_pop),
      .o_data (q_head),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    q_hdr = '0;
    q_hdr.dst = home_r[q_head.id];
    q_hdr.dunit = home_unit_r[q_head.id];
    q_hdr.runit = UNIT_AGENT;
    q_hdr.txn = TXN_W'(q_head.id);
    q_hdr.line = line_r[q_head.id];
    unique case (op_r[q_head.id])
      OP_GETM: q_hdr.msg = MSG_GETM;
      OP_UPGRADE: q_hdr.msg = q_head.as_getm ? MSG_GETM : MSG_UPGRADE;
      OP_AMO: begin
        q_hdr.msg = MSG_AMO;
        q_hdr.amo_op = amo_op;
        q_hdr.amo_dw = amo_dw;
        q_hdr.offset = amo_offset;
      end
      default: q_hdr.msg = MSG_GETS;
    endcase
  end

  assign q_amo  = op_r[q_head.id] == OP_AMO;
  assign q_last = !q_amo || q_second_r;
  assign q_pop  = q_valid && i_txq_ready && q_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_second_r <= 1'b0;
    end else if (q_valid && i_txq_ready) begin
      q_second_r <= !q_last;
    end
  end

  assign o_txq_valid = q_valid;

  always_comb begin
    o_txq_flit.head = !q_second_r;
    o_txq_flit.tail = q_last;
    o_txq_flit.payload = cz_payload_t'(q_hdr);
    if (q_second_r) begin
      o_txq_flit.payload = cz_payload_t'(amo_operand);
    end
  end

  // AMO staging
`ifdef CZ_NO_AMO
  assign amo_ok = 1'b0;
  assign amo_staged = 1'b0;
  assign amo_op = AMO_SWAP;
  assign amo_dw = 1'b0;
  assign amo_offset = '0;
  assign amo_operand = '0;
`else
  logic                   amo_staged_r;
  cz_amo_e                amo_op_r;
  logic                   amo_dw_r;
  logic    [OFFSET_W-1:0] amo_offset_r;
  logic    [        63:0] amo_operand_r;

  assign amo_ok = i_rsp_head.msg == MSG_AMORESULT && rsp_live && !have_r[rsp_id]
      && rsp_op == OP_AMO;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amo_staged_r <= 1'b0;
    end else if (alloc && alloc_op == OP_AMO) begin
      amo_staged_r <= 1'b1;
    end else if (q_valid && q_second_r && i_txq_ready) begin
      amo_staged_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc && alloc_op == OP_AMO) begin
      amo_op_r      <= i_alloc_req.amo_op;
      amo_dw_r      <= i_alloc_req.amo_dw;
      amo_offset_r  <= i_alloc_req.offset;
      amo_operand_r <= i_alloc_req.data[63:0];
    end
  end

  assign amo_staged = amo_staged_r;
  assign amo_op = amo_op_r;
  assign amo_dw = amo_dw_r;
  assign amo_offset = amo_offset_r;
  assign amo_operand = amo_operand_r;
`endif

  // Unblock to home
  // Picked trackers queue their number in a two-entry FIFO. Its ready is a
  // flop, so the NI's ready never reaches this arbiter's pointer.
  assign r_want = filled_r & valid_r & ~queued_r;
  assign r_load = r_grant_valid && r_fifo_ready;
  assign r_take = r_valid && i_txr_ready;

  cz_rr_arb #(
      .N(AGENT_MSHRS)
  ) u_r_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (r_want),
      .i_advance  (r_load),
      .o_grant    (r_grant),
      .o_grant_idx(r_grant_id),
      .o_valid    (r_grant_valid)
  );

  // The count is not needed
  // verilator lint_off PINCONNECTEMPTY
  cz_fifo #(
      .WIDTH(MSHR_W),
      .DEPTH(2)
  ) u_unblock_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_load),
      .o_ready(r_fifo_ready),
      .i_data (r_grant_id),
      .o_valid(r_valid),
      .i_ready(i_txr_ready),
      .o_data (r_id),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    r_hdr = '0;
    r_hdr.dst = home_r[r_id];
    r_hdr.msg = MSG_UNBLOCK;
    r_hdr.dunit = home_unit_r[r_id];
    r_hdr.txn = TXN_W'(r_id);
    r_hdr.trk = trk_r[r_id];
    r_hdr.line = line_r[r_id];
  end

  assign o_txr_valid = r_valid;
  assign o_txr_flit = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(r_hdr)};

  assign o_busy = valid_r;
  assign o_amo_busy = amo_staged;

  // Error report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= i_rsp_head_valid && !rsp_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_head_valid && !rsp_ok) begin
      err_rec_r <= '{code: ERR_UNEXPECTED, msg: i_rsp_head.msg, line: i_rsp_head.line};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_rec_r;

  // Checks
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !valid_r[free_id]);
  a_alloc_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !o_line_hit);
  a_fill_after_acks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_start |-> valid_r[i_fill_start_id] && have_r[i_fill_start_id]
          && !data_wait_r[i_fill_start_id] && bal_r[i_fill_start_id] == '0);
  a_done_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_done |-> valid_r[i_fill_done_id] && started_r[i_fill_done_id]
          && !filled_r[i_fill_done_id]);
  a_unblock_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_load |-> filled_r[r_grant_id] && op_r[r_grant_id] != OP_AMO);
  a_data_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_end |-> i_rsp_tail.msg == MSG_DATA || i_rsp_tail.msg == MSG_AMORESULT);
  a_amo_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc && alloc_op == OP_AMO |-> !amo_staged);
  a_amo_one_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_load && op_r[q_grant_id] == OP_AMO |-> amo_staged);
  a_request_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      q_valid |-> valid_r[q_head.id] && sent_r[q_head.id] && !have_r[q_head.id]);
  a_unblock_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      r_valid |-> valid_r[r_id] && queued_r[r_id] && filled_r[r_id]);
  a_q_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_txq_valid && !i_txq_ready |=> o_txq_valid && $stable(
      o_txq_flit
  ));
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_txr_valid && !i_txr_ready |=> o_txr_valid && $stable(
      o_txr_flit
  ));
  for (genvar i = 0; i < AGENT_MSHRS; i++) begin : g_pair
    for (genvar j = i + 1; j < AGENT_MSHRS; j++) begin : g_other
      a_one_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(valid_r[i] && valid_r[j] && line_r[i] == line_r[j]));
    end
  end

endmodule
