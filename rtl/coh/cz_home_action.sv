// Protocol step of a request in cycle 4. From the request, the hit entry or
// the chosen victim, and the trackers and line buffers at hand, it decides
// the next entry, the messages of cycle 5 and what the tracker waits for,
// or sends the request to sleep. Requests that the entry cannot explain get
// an error fill, so that no requester hangs. With two sockets the entry's
// remote-socket bit names the other socket, which only a request from the
// proxy agent matches, and a step that needs the one open F message to the
// other socket sleeps while another tracker holds it.
module cz_home_action
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    parameter int unsigned K = 8,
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
    input  logic                  i_hit_remote,
    input  logic                  i_victim_valid,
    input  way_t                  i_victim_way,
    input  logic                  i_victim_invalid,
    input  logic      [TAG_W-1:0] i_victim_tag,
    input  dir_rec_t              i_victim_rec,
    input  logic                  i_victim_remote,
    input  logic                  i_remote_busy,
    input  logic                  i_retired_any,
    input  logic                  i_victim_avail,
    input  logic                  i_buf_avail,
    output act_t                  o_act
);

  localparam int unsigned SET_W = LINE_W - TAG_W;

  typedef logic [$clog2(DIR_PTRS+1)-1:0] ptr_count_t;

  cz_node_t                  owner;
  cz_node_t                  bridge;
  cz_node_t                  sock_node;
  logic                      put;
  logic                      downgrade;
  logic                      shared;
  logic                      owned;
  logic                      remote;
  logic                      remote_owner;
  logic                      remote_lost;
  logic                      req_owner;
  logic                      req_named;
  logic       [DIR_PTRS-1:0] ptr_is_req;
  ptr_count_t                ptr_count;
  dir_rec_t                  rec_owner;
  dir_rec_t                  rec_shared;
  dir_rec_t                  rec_none;
  cz_grant_e                 grant_asked;

  logic                      amo;
  logic                      amo_bad;
  logic                      read_once;
  logic                      dma_write;
  logic                      partial;
  logic                      recaller;

  assign owner = remote_owner ? sock_node : cz_ptr(i_hit_rec.sharers, 0);
  assign bridge = cz_bridge_node(K, cz_fold2(i_req.line));
  assign sock_node = cz_sock_node(K);
  assign put = i_req.msg == MSG_PUTE || i_req.msg == MSG_PUTM;
  assign downgrade = i_req.msg == MSG_DOWNGRADE;

  // AMO and DMA requests, constant zero in a build without their unit
  assign amo = HAS_AMO && i_req.msg == MSG_AMO;
  assign read_once = HAS_IOP && i_req.msg == MSG_READONCE;
  assign dma_write = HAS_IOP && (i_req.msg == MSG_WRITELINE || i_req.msg == MSG_WRITEPARTIAL);
  assign partial = HAS_IOP && i_req.msg == MSG_WRITEPARTIAL;
  assign recaller = amo || dma_write;

  assign amo_bad = amo && cz_amo_bad(i_req.amo_op, i_req.amo_dw, i_req.offset[2:0]);
  assign shared = i_hit_rec.state inside {DIR_S1, DIR_S2, DIR_S3, DIR_S4};
  assign owned = i_hit_rec.state == DIR_O;
  assign remote = i_hit && i_hit_remote;
  assign remote_owner = remote && owned;
  // The proxy agent matches only the remote-socket bit, an agent only a pointer
  assign req_owner = i_hit && owned && (i_req.from_sock ? remote_owner
      : !remote_owner && owner == i_req.req);
  // The other socket asks for a line that the entry says it owns, so it
  // lost the line in a reset
  assign remote_lost = i_req.from_sock && req_owner
      && i_req.msg inside {MSG_GETS, MSG_GETM, MSG_UPGRADE, MSG_READONCE};
  assign grant_asked = i_req.msg == MSG_GETS ? GRANT_S : GRANT_M;

  // Pointers in use and the requester among them
  always_comb begin
    unique case (i_hit_rec.state)
      DIR_S1:  ptr_count = ptr_count_t'(1);
      DIR_S2:  ptr_count = ptr_count_t'(2);
      DIR_S3:  ptr_count = ptr_count_t'(3);
      DIR_S4:  ptr_count = ptr_count_t'(4);
      default: ptr_count = '0;
    endcase
    for (int unsigned p = 0; p < DIR_PTRS; p++) begin
      ptr_is_req[p] = !i_req.from_sock && ptr_count_t'(p) < ptr_count &&
          cz_ptr(i_hit_rec.sharers, p) == i_req.req;
    end
  end

  // The remote-socket bit is exact, so it earns a Grant in a coarse entry too
  assign req_named = i_req.from_sock ? remote && !owned : |ptr_is_req;

  // Next entries
  // A fifth sharer turns the pointers into a coarse vector.
  logic [COARSE_W-1:0] coarse_grown;

  always_comb begin
    coarse_grown = '0;
    if (shared) begin
      for (int unsigned p = 0; p < DIR_PTRS; p++) begin
        coarse_grown[cz_group(cz_ptr(i_hit_rec.sharers, p))] = 1'b1;
      end
    end else if (owned) begin
      coarse_grown[cz_group(owner)] = 1'b1;
    end else begin
      coarse_grown = i_hit_rec.sharers[COARSE_W-1:0];
    end
    coarse_grown[cz_group(i_req.req)] = 1'b1;
  end

  // Next entries with the other socket
  // A remote owner becomes a remote sharer, and a request from the proxy
  // adds only the bit. The other socket alone as sharer is a coarse entry
  // with no group set, which the first agent turns into S1.
  logic shared_remote;
  logic shared_empty;

  assign shared_remote = (remote || i_req.from_sock) && !remote_lost;
  assign shared_empty  = i_hit_rec.state == DIR_C && i_hit_rec.sharers[COARSE_W-1:0] == '0;

  always_comb begin
    rec_none   = '{state: DIR_I, sharers: '0};
    rec_owner  = '{state: DIR_O, sharers: i_req.from_sock ? '0 : SHARER_W'(i_req.req)};
    rec_shared = i_hit_rec;
    if (owned && i_req.from_sock) begin
      rec_shared = '{state: DIR_S1, sharers: SHARER_W'(owner)};
    end else if (remote_owner) begin
      rec_shared = '{state: DIR_S1, sharers: SHARER_W'(i_req.req)};
    end else if (owned) begin
      rec_shared = '{state: DIR_S2, sharers: SHARER_W'({i_req.req, owner})};
    end else if (i_req.from_sock) begin
      rec_shared = i_hit_rec;
    end else if (shared_empty) begin
      rec_shared = '{state: DIR_S1, sharers: SHARER_W'(i_req.req)};
    end else if (shared && !req_named) begin
      if (ptr_count < ptr_count_t'(DIR_PTRS)) begin
        rec_shared.state = cz_dir_state_e'(i_hit_rec.state + 1'b1);
        rec_shared.sharers[ptr_count*NODE_W+:NODE_W] = i_req.req;
      end else begin
        rec_shared = '{state: DIR_C, sharers: SHARER_W'(coarse_grown)};
      end
    end else if (i_hit_rec.state == DIR_C) begin
      rec_shared.sharers = SHARER_W'(coarse_grown);
    end
  end

  always_comb begin
    o_act             = '0;
    o_act.kind        = ACT_DO;
    o_act.way         = i_hit ? i_hit_way : i_victim_way;
    o_act.inv_rec     = rec_none;
    o_act.victim_line = {i_victim_tag, i_req.line[SET_W-1:0]};
    o_act.victim_rec  = i_victim_rec;
    o_act.f_dst       = bridge;
    o_act.f_msg       = MSG_MEMREAD;
    o_act.grant       = grant_asked;

    if (i_fix) begin
      o_act.kind = ACT_FIX;

    end else if (i_behind_victim) begin
      o_act.kind    = ACT_SLEEP;
      o_act.wait_on = WAIT_LINE;

    end else if (put || downgrade) begin
      // Only the owner's Put changes the entry, every other Put is stale.
      // A stale Put that hits still holds the way, so that the line cannot
      // become a victim before the next request of its chain replays. A
      // Downgrade from the remote owner leaves it a sharer.
      o_act.send_r = 1'b1;
      o_act.r_msg = MSG_PUTACK;
      o_act.hold_way = i_hit && !(req_owner && put);
      if (req_owner && put) begin
        o_act.write       = 1'b1;
        o_act.entry       = rec_none;
        o_act.wait_memack = i_req.msg == MSG_PUTM;
      end else if (req_owner) begin
        o_act.write        = 1'b1;
        o_act.entry        = '{state: DIR_C, sharers: '0};
        o_act.entry_remote = 1'b1;
        o_act.wait_memack  = i_req.has_buf;
      end

    end else if (amo_bad) begin
      // Rejected before any recall, so no cache is touched
      o_act.unexpected = 1'b1;
      o_act.hold_way   = i_hit;
      o_act.send_r     = 1'b1;
      o_act.r_msg      = MSG_AMORESULT;
      o_act.r_err      = 1'b1;

    end else if (recaller && i_hit) begin
      // Every copy is recalled, the requester's own included, and the
      // entry is written invalid at once. The tracker keeps the line busy.
      o_act.recall       = 1'b1;
      o_act.inv_rec      = i_hit_rec;
      o_act.inv_remote   = remote;
      o_act.remote_claim = remote;
      o_act.wait_owner   = owned;
      o_act.write        = 1'b1;
      o_act.entry        = rec_none;
      o_act.home_read    = 1'b1;
      if (amo) begin
        // The line comes from the owner's RecallData or from memory
        o_act.do_amo    = 1'b1;
        o_act.r_msg     = MSG_AMORESULT;
        o_act.send_f    = !owned;
        o_act.wait_data = !owned;
      end else begin
        // A partial write to an owned line waits for the owner's data
        o_act.r_msg       = MSG_WRITEDONE;
        o_act.pend_r      = 1'b1;
        o_act.wait_memack = !(partial && owned);
      end

    end else if ((recaller || read_once) && !i_hit && i_retired_any) begin
      // The retired way may have held this line
      o_act.send_r       = 1'b1;
      o_act.r_err        = 1'b1;
      o_act.r_msg        = amo ? MSG_AMORESULT : dma_write ? MSG_WRITEDONE : MSG_DATA;
      o_act.wait_unblock = read_once;

    end else if (recaller) begin
      // A miss has no copies and takes no way
      o_act.home_read = 1'b1;
      if (amo) begin
        o_act.do_amo    = 1'b1;
        o_act.r_msg     = MSG_AMORESULT;
        o_act.send_f    = 1'b1;
        o_act.wait_data = 1'b1;
      end else begin
        o_act.r_msg       = MSG_WRITEDONE;
        o_act.pend_r      = 1'b1;
        o_act.wait_memack = 1'b1;
      end

    end else if (read_once) begin
      // An owner sends the line to the requester and keeps its state.
      // Otherwise memory answers to home, which passes the line on.
      o_act.hold_way     = i_hit;
      o_act.wait_unblock = 1'b1;
      o_act.send_f       = 1'b1;
      o_act.r_msg        = MSG_DATA;
      if (i_hit && owned && !remote_lost) begin
        o_act.f_msg        = MSG_FWDREADONCE;
        o_act.f_dst        = owner;
        o_act.f_remote     = remote_owner;
        o_act.remote_claim = remote_owner;
      end else begin
        o_act.lost      = remote_lost;
        o_act.home_read = 1'b1;
        o_act.bind_buf  = 1'b1;
        o_act.wait_data = 1'b1;
        if (!i_buf_avail) begin
          o_act          = '0;
          o_act.kind     = ACT_SLEEP;
          o_act.wait_on  = WAIT_BUF;
          o_act.hold_way = i_hit;
          o_act.way      = i_hit_way;
        end
      end

    end else if (remote_lost) begin
      // Served from memory as a miss, and the entry names the other socket
      // as the new owner
      o_act.lost         = 1'b1;
      o_act.hold_way     = 1'b1;
      o_act.write        = 1'b1;
      o_act.entry        = rec_owner;
      o_act.entry_remote = 1'b1;
      o_act.send_f       = 1'b1;
      o_act.grant        = i_req.msg == MSG_GETS ? GRANT_E : GRANT_M;
      o_act.wait_unblock = 1'b1;

    end else if (req_owner) begin
      // The owner cannot ask for its own line, so it gets an error fill
      // and the entry stays as it is.
      o_act.unexpected   = 1'b1;
      o_act.hold_way     = 1'b1;
      o_act.send_r       = 1'b1;
      o_act.r_msg        = MSG_DATA;
      o_act.r_err        = 1'b1;
      o_act.wait_unblock = 1'b1;

    end else if (i_hit && i_req.msg == MSG_GETS) begin
      o_act.hold_way     = 1'b1;
      o_act.write        = 1'b1;
      o_act.entry        = rec_shared;
      o_act.entry_remote = shared_remote;
      o_act.wait_unblock = 1'b1;
      o_act.send_f       = 1'b1;
      if (owned) begin
        // The CopyBack needs a line buffer
        o_act.f_msg         = MSG_FWDGETS;
        o_act.f_dst         = owner;
        o_act.f_remote      = remote_owner;
        o_act.remote_claim  = remote_owner;
        o_act.bind_buf      = 1'b1;
        o_act.wait_copyback = 1'b1;
        if (!i_buf_avail) begin
          o_act          = '0;
          o_act.kind     = ACT_SLEEP;
          o_act.wait_on  = WAIT_BUF;
          o_act.hold_way = 1'b1;
          o_act.way      = i_hit_way;
        end
      end

    end else if (i_hit) begin
      // GetM, and an Upgrade that the entry does not name
      o_act.hold_way     = 1'b1;
      o_act.write        = 1'b1;
      o_act.entry        = rec_owner;
      o_act.entry_remote = i_req.from_sock;
      o_act.wait_unblock = 1'b1;
      if (owned) begin
        o_act.send_f       = 1'b1;
        o_act.f_msg        = MSG_FWDGETM;
        o_act.f_dst        = owner;
        o_act.f_remote     = remote_owner;
        o_act.remote_claim = remote_owner;
      end else if (i_req.msg == MSG_UPGRADE && req_named) begin
        o_act.send_r       = 1'b1;
        o_act.r_msg        = MSG_GRANT;
        o_act.send_inv     = 1'b1;
        o_act.inv_rec      = i_hit_rec;
        o_act.inv_remote   = remote && !i_req.from_sock;
        o_act.remote_claim = remote && !i_req.from_sock;
      end else begin
        o_act.send_f       = 1'b1;
        o_act.send_inv     = 1'b1;
        o_act.inv_rec      = i_hit_rec;
        o_act.inv_remote   = remote && !i_req.from_sock;
        o_act.remote_claim = remote && !i_req.from_sock;
      end

    end else if (i_retired_any) begin
      // The retired way may have held this line
      o_act.send_r       = 1'b1;
      o_act.r_msg        = MSG_DATA;
      o_act.r_err        = 1'b1;
      o_act.wait_unblock = 1'b1;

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
      o_act.victim        = !i_victim_invalid;
      o_act.victim_remote = !i_victim_invalid && i_victim_remote;
      o_act.remote_claim  = !i_victim_invalid && i_victim_remote;
      o_act.hold_way      = 1'b1;
      o_act.write         = 1'b1;
      o_act.entry         = rec_owner;
      o_act.entry_remote  = i_req.from_sock;
      o_act.send_f        = 1'b1;
      o_act.grant         = i_req.msg == MSG_GETS ? GRANT_E : GRANT_M;
      o_act.wait_unblock  = 1'b1;
    end

    // One F message to the other socket at a time. The request sleeps
    // until the tracker that holds it retires.
    if (o_act.kind == ACT_DO && o_act.remote_claim && i_remote_busy) begin
      o_act          = '0;
      o_act.kind     = ACT_SLEEP;
      o_act.wait_on  = WAIT_REMOTE;
      o_act.hold_way = i_hit;
      o_act.way      = i_hit_way;
    end
  end

endmodule
