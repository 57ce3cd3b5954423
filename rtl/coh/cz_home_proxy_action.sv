// Cycle 4 step of the proxy home. A request that the socket can serve with
// its own permission is handled as at a slice. One that needs more sends a
// remote request and holds its way with no local action (first pass), and
// replays when the answer is in to apply the grant to the entry as it is
// then (second pass).
module cz_home_proxy_action
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    parameter int unsigned TAG_W = 33
) (
    // The tracker, transaction and buffer fields ride along unread.
    // verilator lint_off UNUSEDSIGNAL
    input  pipe_req_t             i_req,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  i_fix,
    input  logic                  i_behind_victim,
    input  logic                  i_hit,
    input  way_t                  i_hit_way,
    input  dir_rec_t              i_hit_rec,
    input  logic                  i_victim_valid,
    input  way_t                  i_victim_way,
    input  logic                  i_victim_invalid,
    input  logic      [TAG_W-1:0] i_victim_tag,
    input  dir_rec_t              i_victim_rec,
    input  logic                  i_retired_any,
    input  logic                  i_victim_avail,
    input  logic                  i_buf_avail,
    input  logic                  i_link_up,
    input  logic                  i_giveup_hit,
    input  buf_idx_t              i_giveup_buf,
    input  logic                  i_giveup_data,
    input  logic                  i_snoop_buf_avail,
    input  logic                  i_snoop_running,
    input  logic                  i_snoop_on_line,
    input  logic                  i_flush_more,
    output act_t                  o_act
);

  localparam int unsigned SET_W = LINE_W - TAG_W;

  // Link REQ kinds, as in the link header
  localparam logic [PROXY_KIND_W-1:0] KIND_GETS = 4'd0;
  localparam logic [PROXY_KIND_W-1:0] KIND_GETM = 4'd1;
  localparam logic [PROXY_KIND_W-1:0] KIND_UPGRADE = 4'd2;
  localparam logic [PROXY_KIND_W-1:0] KIND_READONCE = 4'd3;
  localparam logic [PROXY_KIND_W-1:0] KIND_AMO = 4'd4;
  localparam logic [PROXY_KIND_W-1:0] KIND_WRITELINE = 4'd5;
  localparam logic [PROXY_KIND_W-1:0] KIND_WRITEPARTIAL = 4'd6;
  localparam logic [PROXY_KIND_W-1:0] KIND_PUTE = 4'd7;
  localparam logic [PROXY_KIND_W-1:0] KIND_PUTM = 4'd8;
  localparam logic [PROXY_KIND_W-1:0] KIND_DOWNGRADE = 4'd9;

  // Link RSP kinds of snoop answers
  localparam logic [PROXY_KIND_W-1:0] ANS_INVACK = 4'd5;
  localparam logic [PROXY_KIND_W-1:0] ANS_RECALLACK = 4'd6;
  localparam logic [PROXY_KIND_W-1:0] ANS_RECALLDATA = 4'd7;
  localparam logic [PROXY_KIND_W-1:0] ANS_COPYBACK = 4'd8;
  localparam logic [PROXY_KIND_W-1:0] ANS_DATA = 4'd9;
  localparam logic [PROXY_KIND_W-1:0] ANS_NOCOPY = 4'd10;

  typedef logic [$clog2(DIR_PTRS+1)-1:0] ptr_count_t;

  dir_rec_t                  cur;
  cz_node_t                  owner;
  logic                      put;
  logic                      shared;
  logic                      owned;
  logic                      req_owner;
  logic                      req_named;
  logic                      pass2;
  logic                      revoke;
  logic                      other_req;
  logic                      snoop;
  logic                      read_once;
  logic                      amo_bad;
  link_kind_t                other_kind;
  cz_msg_e                   other_answer;
  logic                      wants_data;
  link_kind_t                ans_data_kind;
  link_kind_t                ans_none_kind;
  ptr_count_t                ptr_count;
  dir_rec_t                  rec_owner;
  dir_rec_t                  rec_shared;
  dir_rec_t                  rec_none;
  logic       [COARSE_W-1:0] coarse_grown;

  // A miss reads as an invalid entry
  assign cur = i_hit ? i_hit_rec : '{state: DIR_I, sharers: '0};
  assign owner = cz_ptr(cur.sharers, 0);
  assign put = i_req.msg == MSG_PUTE || i_req.msg == MSG_PUTM;
  assign shared = cur.state inside {DIR_S1, DIR_S2, DIR_S3, DIR_S4};
  assign owned = cur.state == DIR_O;
  assign req_owner = owned && owner == i_req.req;
  assign pass2 = i_req.remote.pass2;
  // The replay that recalls an error completion's copy is the one pass
  // with nolink but no err. A bit of its own would widen the request and
  // tracker fields, which a slice carries too.
  assign revoke = pass2 && i_req.remote.nolink && !i_req.remote.err;
  assign other_req = !(i_req.msg inside {MSG_GETS, MSG_GETM, MSG_UPGRADE, MSG_PUTE, MSG_PUTM});
  assign snoop = i_req.remote.snoop;
  assign read_once = i_req.msg == MSG_READONCE;
  assign amo_bad = i_req.msg == MSG_AMO && cz_amo_bad(
      i_req.amo_op, i_req.amo_dw, i_req.offset[2:0]
  );

  // Remote kind and local answer of a DMA request or an AMO
  always_comb begin
    unique case (i_req.msg)
      MSG_READONCE: begin
        other_kind   = KIND_READONCE;
        other_answer = MSG_DATA;
      end
      MSG_AMO: begin
        other_kind   = KIND_AMO;
        other_answer = MSG_AMORESULT;
      end
      MSG_WRITEPARTIAL: begin
        other_kind   = KIND_WRITEPARTIAL;
        other_answer = MSG_WRITEDONE;
      end
      default: begin
        other_kind   = KIND_WRITELINE;
        other_answer = MSG_WRITEDONE;
      end
    endcase
  end

  // Answers of a snoop with the line, and of a socket that holds nothing
  assign wants_data = i_req.msg inside {MSG_FWDGETS, MSG_FWDGETM, MSG_FWDREADONCE}
      || (i_req.msg == MSG_RECALL && i_req.remote.owner);

  always_comb begin
    unique case (i_req.msg)
      MSG_FWDGETS: ans_data_kind = ANS_COPYBACK;
      MSG_RECALL:  ans_data_kind = ANS_RECALLDATA;
      default:     ans_data_kind = ANS_DATA;
    endcase
    unique case (i_req.msg)
      MSG_INV:    ans_none_kind = ANS_INVACK;
      MSG_RECALL: ans_none_kind = i_req.remote.owner ? ANS_NOCOPY : ANS_RECALLACK;
      default:    ans_none_kind = ANS_NOCOPY;
    endcase
  end

  // Pointers in use and the requester among them
  always_comb begin
    unique case (cur.state)
      DIR_S1:  ptr_count = ptr_count_t'(1);
      DIR_S2:  ptr_count = ptr_count_t'(2);
      DIR_S3:  ptr_count = ptr_count_t'(3);
      DIR_S4:  ptr_count = ptr_count_t'(4);
      default: ptr_count = '0;
    endcase
    req_named = 1'b0;
    for (int unsigned p = 0; p < DIR_PTRS; p++) begin
      if (ptr_count_t'(p) < ptr_count && cz_ptr(cur.sharers, p) == i_req.req) begin
        req_named = 1'b1;
      end
    end
  end

  // Next entries
  always_comb begin
    coarse_grown = '0;
    if (shared) begin
      for (int unsigned p = 0; p < DIR_PTRS; p++) begin
        coarse_grown[cz_group(cz_ptr(cur.sharers, p))] = 1'b1;
      end
    end else if (cur.state == DIR_C) begin
      coarse_grown = cur.sharers[COARSE_W-1:0];
    end
    coarse_grown[cz_group(i_req.req)] = 1'b1;
  end

  always_comb begin
    rec_none   = '{state: DIR_I, sharers: '0};
    rec_owner  = '{state: DIR_O, sharers: SHARER_W'(i_req.req)};
    rec_shared = '{state: DIR_S1, sharers: SHARER_W'(i_req.req)};
    if (owned) begin
      rec_shared = '{state: DIR_S2, sharers: SHARER_W'({i_req.req, owner})};
    end else if (shared && req_named) begin
      rec_shared = cur;
    end else if (shared && ptr_count < ptr_count_t'(DIR_PTRS)) begin
      rec_shared = cur;
      rec_shared.state = cz_dir_state_e'(cur.state + 1'b1);
      rec_shared.sharers[ptr_count*NODE_W+:NODE_W] = i_req.req;
    end else if (shared || cur.state == DIR_C) begin
      rec_shared = '{state: DIR_C, sharers: SHARER_W'(coarse_grown)};
    end
  end

  always_comb begin
    o_act             = '0;
    o_act.kind        = ACT_DO;
    o_act.way         = i_hit ? i_hit_way : i_victim_way;
    o_act.inv_rec     = rec_none;
    o_act.victim_line = {i_victim_tag, i_req.line[SET_W-1:0]};
    o_act.victim_rec  = i_victim_rec;
    o_act.f_dst       = owner;
    o_act.grant       = i_req.msg == MSG_GETS ? GRANT_S : GRANT_M;
    o_act.req_kind    = i_req.msg == MSG_GETS ? KIND_GETS : KIND_GETM;

    if (i_fix) begin
      o_act.kind = ACT_FIX;

    end else if (i_behind_victim) begin
      o_act.kind    = ACT_SLEEP;
      o_act.wait_on = WAIT_LINE;

    end else if (i_req.remote.flush) begin
      // Directory flush of a link close: one valid way of the set goes
      // through the victim path, and the set comes again while more remain
      o_act.flush_again = i_flush_more;
      if (i_victim_valid && (!i_victim_avail || (i_victim_rec.state == DIR_O && !i_buf_avail))) begin
        o_act.flush_again = 1'b1;
      end else if (i_victim_valid) begin
        o_act.victim = 1'b1;
        o_act.write  = 1'b1;
        o_act.entry  = rec_none;
        o_act.way    = i_victim_way;
      end

    end else if (i_snoop_on_line && !snoop) begin
      // A snoop runs on the line, so the request waits for it
      o_act.kind    = ACT_SLEEP;
      o_act.wait_on = WAIT_LINE;

    end else if (snoop) begin
      // Served at once unless a local transaction runs on the line. A
      // pending give-up holds the line's data for the answer.
      o_act.send_ans   = 1'b1;
      o_act.ans_kind   = i_giveup_hit && wants_data ? ans_data_kind : ans_none_kind;
      o_act.ans_data   = i_giveup_hit && wants_data;
      o_act.ans_dirty  = i_giveup_data;
      o_act.ans_giveup = i_giveup_hit && wants_data;
      o_act.ans_buf    = i_giveup_buf;
      if (i_snoop_running) begin
        o_act         = '0;
        o_act.kind    = ACT_SLEEP;
        o_act.wait_on = WAIT_LINE;
      end else if (owned && !i_snoop_buf_avail && i_req.msg != MSG_INV) begin
        o_act          = '0;
        o_act.kind     = ACT_SLEEP;
        o_act.wait_on  = WAIT_BUF;
        o_act.hold_way = 1'b1;
        o_act.way      = i_hit_way;
      end else if (owned && i_req.msg inside {MSG_FWDGETS, MSG_FWDREADONCE}) begin
        // The owner sends its Data, and for FwdGetS its CopyBack, to this
        // home, which answers from the buffer
        o_act.send_f     = 1'b1;
        o_act.f_msg      = i_req.msg;
        o_act.f_dst      = owner;
        o_act.grant      = GRANT_S;
        o_act.bind_buf   = 1'b1;
        o_act.wait_data  = 1'b1;
        o_act.ans_kind   = ans_data_kind;
        o_act.ans_data   = 1'b1;
        o_act.ans_dirty  = 1'b0;
        o_act.ans_giveup = 1'b0;
        o_act.hold_way   = 1'b1;
        if (i_req.msg == MSG_FWDGETS) begin
          o_act.wait_copyback = 1'b1;
          o_act.write         = 1'b1;
          o_act.entry         = '{state: DIR_S1, sharers: SHARER_W'(owner)};
        end
      end else if (owned) begin
        // Owner Recall into a buffer
        o_act.recall     = 1'b1;
        o_act.inv_rec    = cur;
        o_act.wait_owner = 1'b1;
        o_act.bind_buf   = i_req.msg != MSG_INV;
        o_act.write      = 1'b1;
        o_act.entry      = rec_none;
        o_act.ans_kind   = i_req.msg == MSG_INV ? ANS_INVACK : ans_data_kind;
        o_act.ans_data   = i_req.msg != MSG_INV;
        o_act.ans_dirty  = 1'b0;
        o_act.ans_giveup = 1'b0;
      end else if (i_hit && !(i_req.msg inside {MSG_FWDGETS, MSG_FWDREADONCE})) begin
        // Every local sharer is recalled, then the answer goes
        o_act.recall  = 1'b1;
        o_act.inv_rec = cur;
        o_act.write   = 1'b1;
        o_act.entry   = rec_none;
      end

    end else if (revoke) begin
      // After its Unblock, the requester's copy from an error completion
      // is recalled (plain for FILL_S, owner for FILL_M) and the answer
      // dropped. A hit keeps its way, so the flush cannot send a plain
      // Recall to an L2 that the fill left in M.
      o_act.hold_way   = i_hit;
      o_act.recall     = 1'b1;
      o_act.inv_rec    = rec_owner;
      o_act.wait_owner = i_req.msg != MSG_GETS;
      if (i_req.msg == MSG_GETS) begin
        o_act.inv_rec = '{state: DIR_S1, sharers: SHARER_W'(i_req.req)};
      end

    end else if (pass2 && other_req) begin
      // Second pass of a DMA request or an AMO. The entry is left as it is,
      // and the answer's line or old value is in the fill line. A hit keeps
      // its way until the tracker retires.
      o_act.hold_way     = i_hit;
      o_act.send_r       = 1'b1;
      o_act.r_msg        = other_answer;
      o_act.r_err        = i_req.remote.err;
      o_act.r_fill       = !i_req.remote.err && other_answer != MSG_WRITEDONE;
      o_act.wait_unblock = read_once;

    end else if (pass2) begin
      // Second pass on the way held since the first. The close's error
      // completion leaves the entry as it is and recalls the copy after
      // the Unblock. RemoteData with err still carries the global home's
      // grant, which is recorded as any other.
      o_act.way          = i_req.remote.way;
      o_act.hold_way     = 1'b1;
      o_act.send_r       = 1'b1;
      o_act.r_msg        = MSG_DATA;
      o_act.wait_unblock = 1'b1;
      if (i_req.remote.nolink) begin
        o_act.r_err = 1'b1;
      end else if (i_req.remote.data) begin
        o_act.r_fill = 1'b1;
        o_act.r_err  = i_req.remote.err;
        o_act.write  = 1'b1;
        o_act.grant  = i_req.remote.grant;
        if (i_req.remote.grant == GRANT_S) begin
          o_act.entry = rec_shared;
        end else begin
          o_act.entry    = rec_owner;
          o_act.send_inv = i_req.remote.grant == GRANT_M;
          o_act.inv_rec  = cur;
        end
      end else if (req_named) begin
        o_act.r_msg    = MSG_GRANT;
        o_act.grant    = GRANT_M;
        o_act.write    = 1'b1;
        o_act.entry    = rec_owner;
        o_act.send_inv = 1'b1;
        o_act.inv_rec  = cur;
      end else begin
        o_act.unexpected = 1'b1;
        o_act.r_err      = 1'b1;
      end

    end else if (put && req_owner && i_req.msg == MSG_PUTE) begin
      // The owner's writeback buffer is recalled into the bound line
      // buffer first, because a snoop that crosses the RemotePutE must be
      // answered with the line.
      o_act.write       = 1'b1;
      o_act.entry       = rec_none;
      o_act.recall      = 1'b1;
      o_act.inv_rec     = cur;
      o_act.wait_owner  = 1'b1;
      o_act.r_msg       = MSG_PUTACK;
      o_act.pend_r      = 1'b1;
      o_act.giveup      = 1'b1;
      o_act.giveup_kind = KIND_PUTE;

    end else if (put) begin
      // Only the owner's Put changes the entry, and its buffer becomes a
      // RemotePutM once the data is in
      o_act.send_r      = 1'b1;
      o_act.r_msg       = MSG_PUTACK;
      o_act.hold_way    = i_hit && !req_owner;
      o_act.giveup      = req_owner;
      o_act.giveup_kind = KIND_PUTM;
      if (req_owner) begin
        o_act.write = 1'b1;
        o_act.entry = rec_none;
      end

    end else if (amo_bad) begin
      // Refused as at a slice, before anything goes over the link
      o_act.unexpected = 1'b1;
      o_act.hold_way   = i_hit;
      o_act.send_r     = 1'b1;
      o_act.r_msg      = MSG_AMORESULT;
      o_act.r_err      = 1'b1;

    end else if (other_req && read_once && owned) begin
      // The local owner sends the line to the I/O port and keeps its state
      o_act.hold_way     = 1'b1;
      o_act.wait_unblock = 1'b1;
      o_act.send_f       = 1'b1;
      o_act.f_msg        = MSG_FWDREADONCE;
      o_act.r_msg        = MSG_DATA;

    end else if (other_req && i_giveup_hit) begin
      // Held like any remote request behind the line's give-up
      o_act.kind     = ACT_SLEEP;
      o_act.wait_on  = WAIT_BUF;
      o_act.held     = 1'b1;
      o_act.hold_way = i_hit;
      o_act.way      = i_hit_way;

    end else if (other_req && (!i_link_up || (!i_hit && i_retired_any))) begin
      o_act.link_err     = !i_link_up;
      o_act.hold_way     = i_hit;
      o_act.send_r       = 1'b1;
      o_act.r_msg        = other_answer;
      o_act.r_err        = 1'b1;
      o_act.wait_unblock = read_once;

    end else if (other_req) begin
      // First pass of a DMA request or an AMO: a miss takes no way and
      // nothing local is done, even on a hit. A hit keeps its way, so that
      // no victim starts on the line before the second pass. The global
      // home recalls the socket's copies for an AMO or a write, and that
      // snoop is served meanwhile.
      o_act.hold_way = i_hit;
      o_act.send_req = 1'b1;
      o_act.req_kind = other_kind;

    end else if (req_owner) begin
      o_act.unexpected   = 1'b1;
      o_act.hold_way     = 1'b1;
      o_act.send_r       = 1'b1;
      o_act.r_msg        = MSG_DATA;
      o_act.r_err        = 1'b1;
      o_act.wait_unblock = 1'b1;

    end else if (owned && i_req.msg == MSG_GETS) begin
      // Local forward, the CopyBack lands in a line buffer
      o_act.hold_way      = 1'b1;
      o_act.write         = 1'b1;
      o_act.entry         = rec_shared;
      o_act.wait_unblock  = 1'b1;
      o_act.send_f        = 1'b1;
      o_act.f_msg         = MSG_FWDGETS;
      o_act.bind_buf      = 1'b1;
      o_act.wait_copyback = 1'b1;
      o_act.giveup        = 1'b1;
      o_act.giveup_kind   = KIND_DOWNGRADE;
      if (!i_buf_avail) begin
        o_act          = '0;
        o_act.kind     = ACT_SLEEP;
        o_act.wait_on  = WAIT_BUF;
        o_act.hold_way = 1'b1;
        o_act.way      = i_hit_way;
      end

    end else if (owned) begin
      o_act.hold_way     = 1'b1;
      o_act.write        = 1'b1;
      o_act.entry        = rec_owner;
      o_act.wait_unblock = 1'b1;
      o_act.send_f       = 1'b1;
      o_act.f_msg        = MSG_FWDGETM;

    end else if (i_giveup_hit) begin
      // The global home cannot tell the pending give-up from a new request
      // of this socket, so the request waits for its RemoteAck
      o_act.kind     = ACT_SLEEP;
      o_act.wait_on  = WAIT_BUF;
      o_act.held     = 1'b1;
      o_act.hold_way = i_hit;
      o_act.way      = i_hit_way;

    end else if (!i_link_up || (!i_hit && i_retired_any)) begin
      // A hit keeps its way until the requester's Unblock, so that the
      // line cannot become a victim meanwhile
      o_act.link_err     = !i_link_up;
      o_act.hold_way     = i_hit;
      // No remote request while the link is not up, and none for a line
      // that a retired way may have held
      o_act.send_r       = 1'b1;
      o_act.r_msg        = MSG_DATA;
      o_act.r_err        = 1'b1;
      o_act.wait_unblock = 1'b1;

    end else if (i_hit) begin
      // First pass on a shared entry: the way is held, the entry unchanged
      o_act.hold_way = 1'b1;
      o_act.send_req = 1'b1;
      if (i_req.msg == MSG_UPGRADE && req_named && shared) begin
        o_act.req_kind = KIND_UPGRADE;
      end

    end else if (!i_victim_valid) begin
      o_act.kind    = ACT_SLEEP;
      o_act.wait_on = WAIT_WAY;

    end else if (!i_victim_invalid && !i_victim_avail) begin
      o_act.kind    = ACT_SLEEP;
      o_act.wait_on = WAIT_VICTIM;

    end else if (!i_victim_invalid && i_victim_rec.state == DIR_O && !i_buf_avail) begin
      o_act.kind    = ACT_SLEEP;
      o_act.wait_on = WAIT_BUF;

    end else begin
      // First pass on a miss: the way is taken and written invalid with
      // this line's tag, so no other request can choose it
      o_act.victim   = !i_victim_invalid;
      o_act.hold_way = 1'b1;
      o_act.write    = 1'b1;
      o_act.entry    = rec_none;
      o_act.send_req = 1'b1;
    end
  end

endmodule
