// Link and network models of the proxy agent testbench. Included in
// tb_sock_agent.

// Requests of the far proxy home, by its tracker number
typedef struct {
  bit live;
  bit delivered;
  bit issued;
  bit answered;
  bit maybe;
  logic [SKIND_W-1:0] kind;
  cz_line_t line;
  logic dirty;
  logic has_data;
  pkt_data_t data;
  logic [3:0] amo_op;
  logic amo_dw;
  logic [OFFSET_W-1:0] offset;
  int unsigned txn;
  int expect_txn;
} far_t;

// Transactions at this socket's homes, by the proxy agent's txn
typedef struct {
  bit live;
  int unsigned far_idx;
  logic [SKIND_W-1:0] kind;
  cz_line_t line;
  cz_node_t home;
  logic [TRK_W-1:0] trk;
  logic [1:0] grant;
  logic err;
  bit granted;
  pkt_data_t data;
  int unsigned acks_left;
  bit main_left;
  bit main_in;
  bit resp_done;
  bit unblock_due;
  bit closing;
  bit answered;
  bit give;
  bit give_sent;
  bit served;
} home_txn_t;

// Snoops, by the home node that sent them
typedef struct {
  bit live;
  bit taken;
  bit forwarded;
  bit delivered;
  bit expect_set;
  cz_hdr_t f;
  logic [SKIND_W-1:0] ans_kind;
  logic ans_dirty;
  pkt_data_t ans_data;
  int unsigned expect_n;
  int unsigned seen;
  logic [MSG_W-1:0] exp_msg[2];
  bit exp_to_req[2];
  bit relay;
} snoop_t;

far_t far[FAR_TRACKERS];
home_txn_t home_txn[SOCK_AGENT_TRACKERS];
// Transactions whose Unblock is owed while their tracker already serves a
// new request
home_txn_t owed_unblock[SOCK_AGENT_TRACKERS];
snoop_t snoop[MAX_NODES];

// Link state and the credits of the far side
bit link_up_m;
bit link_down_req;
bit link_up_req;
int unsigned req_credits;
int unsigned line_credits;
int unsigned snp_credits;
bit generating;
bit snooping;
longint unsigned reqs_made;
longint unsigned snoops_made;
longint unsigned reqs_done;
longint unsigned snoops_done;
longint unsigned closed_since;

// Streams into the DUT
pkt_t req_q[$];
int unsigned req_flit;
pkt_t resp_in_q[$];
bit resp_in_open;
pkt_t resp_in_cur;
int unsigned resp_in_flit;
pkt_t f_q[$];
bit f_v;
pkt_t f_cur;
pkt_t rsp_due_q[$];
pkt_t rsp_q[$];
int unsigned rsp_flit;

// Packets being collected from the DUT
bit q_open;
pkt_t q_cur;
int unsigned q_count;
bit r_open;
pkt_t r_cur;
int unsigned r_count;
bit answer_open;
pkt_t answer_cur;
int unsigned answer_count;

// Expected error reports. While err_collect is set, reports are only
// collected, for a test that checks them as a whole.
cz_err_rec_t err_expected[$];
bit err_collect;
cz_err_rec_t err_seen[$];

// Tracker choice: while lowest_check is set, every REQ head must take the
// lowest tracker that the model sees free. RemoteUnblocks can be held back
// so that trackers stay busy until the test frees them.
bit lowest_check;
int unsigned lowest_predicted;
bit tracker_busy[SOCK_AGENT_TRACKERS];
bit hold_unblocks;
pkt_t held_unblock_q[$];
// The far socket's snoop answers can be held back too, and so can the
// PutAcks of hand-backs
bit hold_answers;
bit hold_put_acks;
pkt_t held_put_ack_q[$];

// Cover counts
int unsigned cover_req_kind[10];
int unsigned cover_snoop_answer[12];
int unsigned cover_invack_before_data;
int unsigned cover_invack_after_data;
int unsigned cover_snoop_local;
int unsigned cover_link_down;
int unsigned cover_link_up_again;
int unsigned cover_unblock_in_closing;
int unsigned cover_hand_back[2];
int unsigned cover_hand_back_snoop;
int unsigned cover_reset_in_traffic;
int unsigned cover_first_cycle_flit;
int unsigned cover_trackers_all_busy;
int unsigned cover_line_buffers_all_busy;
int unsigned cover_snoops_16_open;
int unsigned cover_unexpected_logged;
int unsigned cover_error_answer;
int unsigned cover_same_line_open;
int unsigned cover_copyback_dirty;
int unsigned cover_latency_measured;
int unsigned cover_rsp_back_to_back;
int unsigned cover_lowest_free_checked;
int unsigned cover_second_snoop_reported;
int unsigned cover_snoop_home_reused;
int unsigned cover_error_repeated;

function automatic snoop_t snoop_empty();
  snoop_t e;
  e.live = 0;
  e.taken = 0;
  e.forwarded = 0;
  e.delivered = 0;
  e.expect_set = 0;
  e.f = '0;
  e.ans_kind = '0;
  e.ans_dirty = 0;
  e.ans_data = '0;
  e.expect_n = 0;
  e.seen = 0;
  e.exp_msg[0] = '0;
  e.exp_msg[1] = '0;
  e.exp_to_req[0] = 0;
  e.exp_to_req[1] = 0;
  e.relay = 0;
  return e;
endfunction

function automatic int unsigned far_open();
  int unsigned n = 0;
  for (int i = 0; i < FAR_TRACKERS; i++) n += far[i].live;
  return n;
endfunction

function automatic int unsigned snoops_open();
  int unsigned n = 0;
  for (int i = 0; i < MAX_NODES; i++) n += snoop[i].live;
  return n;
endfunction

function automatic int unsigned home_txn_open();
  int unsigned n = 0;
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) n += home_txn[i].live + owed_unblock[i].live;
  return n;
endfunction

function automatic cz_node_t home_of(input cz_line_t line);
  return cz_node_t'(remap[cz_fold6(line)]);
endfunction

function automatic cz_payload_t data_flit(input pkt_data_t data, input int unsigned f);
  return data[f*PAYLOAD_W+:PAYLOAD_W];
endfunction

function automatic cz_flit_t pkt_flit(input pkt_t pkt, input int unsigned f);
  cz_flit_t flit;
  flit.head = f == 0;
  flit.tail = f == pkt.flits;
  flit.payload = f == 0 ? pkt.hdr : data_flit(pkt.data, f - 1);
  return flit;
endfunction

task automatic model_init();
  for (int i = 0; i < FAR_TRACKERS; i++) far[i] = '{default: '0};
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) home_txn[i] = '{default: '0};
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) owed_unblock[i] = '{default: '0};
  for (int i = 0; i < MAX_NODES; i++) snoop[i] = snoop_empty();
  req_q.delete();
  resp_in_q.delete();
  f_q.delete();
  rsp_due_q.delete();
  rsp_q.delete();
  err_expected.delete();
  err_collect = 0;
  err_seen.delete();
  lowest_check = 0;
  lowest_predicted = 0;
  hold_unblocks = 0;
  held_unblock_q.delete();
  hold_answers = 0;
  hold_put_acks = 0;
  held_put_ack_q.delete();
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) tracker_busy[i] = 0;
  req_flit = 0;
  resp_in_open = 0;
  resp_in_flit = 0;
  f_v = 0;
  rsp_flit = 0;
  q_open = 0;
  r_open = 0;
  answer_open = 0;
  link_up_m = 1;
  req_credits = REQ_CREDITS;
  line_credits = LINE_CREDITS;
  snp_credits = SNP_CREDITS;
  closed_since = 0;
  link_down_req = 0;
  link_up_req = 0;
  link_up <= 1'b1;
  closing <= 1'b0;
  req_rx_valid <= 1'b0;
  req_rx_flit <= '0;
  rspa_rx_valid <= 1'b0;
  rspa_rx_flit <= '0;
  f_valid <= 1'b0;
  f_flit <= '0;
  r_valid_in <= 1'b0;
  r_flit_in <= '0;
  q_ready <= 1'b0;
  r_ready <= 1'b0;
  rspa_ready <= 1'b0;
  snp_ready <= 1'b0;
endtask

// Reset loses every transaction on both sides
task automatic model_reset();
  model_init();
endtask

// Reset release. A REQ head and a snoop are already on the inputs in the
// first cycle after reset.
task automatic release_reset();
  @(posedge clk);
  #1;
  rst_n = 1'b1;
  if (generating) begin
    gen_request(1'b0);
    gen_snoop();
    if (req_q.size() > 0 && f_q.size() > 0) begin
      req_rx_valid <= 1'b1;
      req_rx_flit  <= pkt_flit(req_q[0], 0);
      f_cur = f_q.pop_front();
      f_v   = 1;
      f_valid <= 1'b1;
      f_flit  <= pkt_flit(f_cur, 0);
      cover_first_cycle_flit++;
    end
  end
endtask

// ---------------------------------------------------------------------------
// Far proxy home: REQ packets under REQ and line credits

function automatic int far_free();
  for (int i = 0; i < FAR_TRACKERS; i++) begin
    if (!far[i].live) return i;
  end
  return -1;
endfunction

// A line that no request of the far side waits to issue, so that each
// network request names exactly one REQ. Some share the line of an issued
// request.
function automatic cz_line_t pick_line();
  cz_line_t line;
  bit clash;
  if (chance(same_line_pct)) begin
    for (int i = 0; i < FAR_TRACKERS; i++) begin
      if (far[i].live && far[i].issued) begin
        clash = 0;
        for (int j = 0; j < FAR_TRACKERS; j++) begin
          if (far[j].live && !far[j].issued && far[j].line == far[i].line) clash = 1;
        end
        if (!clash) return far[i].line;
      end
    end
  end
  do begin
    line  = rand_line();
    clash = 0;
    for (int i = 0; i < FAR_TRACKERS; i++) begin
      if (far[i].live && far[i].line == line) clash = 1;
    end
  end while (clash);
  return line;
endfunction

task automatic gen_request(input bit with_data_only, input int force_kind = -1);
  int idx;
  int unsigned pick;
  far_t r;
  cz_sock_hdr_t hdr;
  pkt_t pkt;
  logic [2:0] flits;
  int unsigned draw;
  idx = far_free();
  if (idx < 0 || req_credits == 0 || !link_up_m) return;
  r = '{default: '0};
  r.expect_txn = -1;
  pick = $urandom % 100;
  if (with_data_only || pick < data_pct) begin
    draw = $urandom % 6;
    case (draw)
      0: r.kind = REQ_AMO;
      1: r.kind = REQ_WRITELINE;
      2: r.kind = REQ_WRITEPARTIAL;
      3: r.kind = REQ_PUTM;
      4: r.kind = REQ_DOWNGRADE;
      default: r.kind = REQ_PUTE;
    endcase
    r.dirty = r.kind == REQ_DOWNGRADE && chance(60);
  end else begin
    draw = $urandom % 7;
    case (draw)
      0, 1: r.kind = REQ_GETS;
      2, 3: r.kind = REQ_GETM;
      4: r.kind = REQ_UPGRADE;
      5: r.kind = REQ_READONCE;
      default: begin
        r.kind  = REQ_DOWNGRADE;
        r.dirty = 1'b0;
      end
    endcase
  end
  if (force_kind >= 0) begin
    r.kind  = SKIND_W'(force_kind);
    r.dirty = 1'b0;
  end
  r.has_data = cz_sock_req_has_line(r.kind, r.dirty);
  if (r.has_data && line_credits == 0) return;
  r.line = pick_line();
  r.data = rand_data();
  flits  = cz_sock_data_flits(SCLASS_REQ, r.kind, r.dirty);
  // An operand or a byte mask fills only payload[63:0]
  if (r.kind == REQ_AMO || r.kind == REQ_WRITEPARTIAL) begin
    r.data[PAYLOAD_W-1:64] = '0;
  end
  r.amo_op = 4'($urandom % 9);
  r.amo_dw = $urandom % 2;
  r.offset = r.amo_dw ? {3'($urandom), 3'b000} : {4'($urandom), 2'b00};
  r.live = 1;
  far[idx] = r;
  hdr = '0;
  hdr.kind = r.kind;
  hdr.line = r.line;
  hdr.home_trk = SOCK_TRK_W'(idx);
  hdr.dirty = r.dirty;
  if (r.kind == REQ_AMO) begin
    hdr.amo_op = cz_amo_e'(r.amo_op);
    hdr.amo_dw = r.amo_dw;
    hdr.offset = r.offset;
  end
  pkt.hdr   = cz_payload_t'(hdr);
  pkt.data  = r.data;
  pkt.flits = flits;
  pkt.due   = 0;
  req_q.push_back(pkt);
  req_credits--;
  if (r.has_data) begin
    line_credits--;
  end
  if (req_credits == 0) cover_trackers_all_busy++;
  if (r.has_data && line_credits == 0) cover_line_buffers_all_busy++;
  reqs_made++;
endtask

// REQ is a push stream with gaps between flits, as other classes share
// the link
task automatic drive_req();
  if (link_up_m && req_q.size() > 0 && (req_flit > 0 || !chance(gap_pct))) begin
    req_rx_valid <= 1'b1;
    req_rx_flit  <= pkt_flit(req_q[0], req_flit);
  end else begin
    req_rx_valid <= 1'b0;
  end
endtask

task automatic req_taken();
  cz_sock_hdr_t hdr;
  if (!req_rx_valid) return;
  hdr = cz_sock_hdr_t'(req_q[0].hdr);
  if (req_flit == 0) begin
    far[hdr.home_trk].expect_txn = -1;
    if (lowest_check) begin
      for (int i = SOCK_AGENT_TRACKERS - 1; i >= 0; i--) begin
        if (!tracker_busy[i]) far[hdr.home_trk].expect_txn = i;
      end
      if (far[hdr.home_trk].expect_txn < 0) begin
        fail("REQ head while the model sees every tracker busy");
      end else begin
        tracker_busy[far[hdr.home_trk].expect_txn] = 1;
        lowest_predicted++;
      end
    end
  end
  if (req_flit == req_q[0].flits) begin
    far[hdr.home_trk].delivered = 1;
    req_q.pop_front();
    req_flit = 0;
  end else begin
    req_flit++;
  end
  last_progress = cycle;
endtask

// ---------------------------------------------------------------------------
// Network: requests from the proxy agent and the homes' answers

task automatic q_step();
  int unsigned flits;
  cz_hdr_t hdr;
  if (q_valid && q_ready) begin
    if (q_flit.head != !q_open) fail("class Q flit with a wrong head bit");
    if (q_flit.head) begin
      q_cur = '0;
      q_cur.hdr = q_flit.payload;
      q_count = 0;
      q_open = 1;
    end else begin
      q_cur.data[q_count*PAYLOAD_W+:PAYLOAD_W] = q_flit.payload;
      q_count++;
    end
    hdr   = cz_hdr_t'(q_cur.hdr);
    flits = cz_msg_data_flits(hdr.msg, hdr.partial);
    if (q_flit.tail != (q_count == flits)) begin
      fail($sformatf("class Q message %0d for line %h with a wrong tail bit", hdr.msg, hdr.line));
    end
    if (q_flit.tail) begin
      q_open = 0;
      last_progress = cycle;
      on_request(hdr, q_cur.data);
    end
  end
  q_ready <= chance(q_ready_pct);
endtask

// A network request must stand for exactly one REQ that waits to issue
task automatic on_request(input cz_hdr_t hdr, input pkt_data_t data);
  int idx;
  far_t r;
  home_txn_t t;
  cz_hdr_t resp_hdr;
  pkt_t pkt;
  int unsigned flits;
  // The hand-back can overtake its Unblock, which then stays owed
  if (hdr.txn < SOCK_AGENT_TRACKERS && home_txn[hdr.txn].live && is_read(home_txn[hdr.txn].kind)
      && home_txn[hdr.txn].resp_done && hand_back_due(home_txn[hdr.txn])
      && (hdr.msg == MSG_PUTE || hdr.msg == MSG_PUTM) && !owed_unblock[hdr.txn].live) begin
    owed_unblock[hdr.txn] = home_txn[hdr.txn];
    owed_unblock[hdr.txn].give = 1;
    home_txn[hdr.txn] = hand_back_txn(home_txn[hdr.txn]);
  end
  if (hdr.txn < SOCK_AGENT_TRACKERS && home_txn[hdr.txn].live && home_txn[hdr.txn].give
      && !home_txn[hdr.txn].give_sent) begin
    on_hand_back(hdr, data);
    return;
  end
  idx = -1;
  for (int i = 0; i < FAR_TRACKERS; i++) begin
    if (far[i].live && far[i].delivered && !far[i].issued && far[i].line == hdr.line
        && expected_msg(
            far[i].kind
        ) == hdr.msg) begin
      idx = i;
    end
  end
  if (idx < 0) begin
    fail($sformatf("request %0d for line %h stands for no REQ", hdr.msg, hdr.line));
    return;
  end
  r = far[idx];
  if (hdr.dst != home_of(
          r.line
      ) || hdr.dunit != UNIT_HOME || hdr.runit != UNIT_SOCK_AGENT || hdr.src != '0 || hdr.ybit ||
          hdr.route != '0) begin
    fail($sformatf(
         "%s for line %h: wrong dst %0d, units %0d/%0d or NI fields",
         req_name(
             r.kind
         ),
         r.line,
         hdr.dst,
         hdr.dunit,
         hdr.runit
         ));
  end
  if (hdr.txn < SOCK_AGENT_TRACKERS && home_txn[hdr.txn].live && is_read(
          home_txn[hdr.txn].kind
      ) && home_txn[hdr.txn].resp_done && (home_txn[hdr.txn].unblock_due || home_txn[
                                           hdr.txn].closing) && !owed_unblock[hdr.txn].live) begin
    owed_unblock[hdr.txn]  = home_txn[hdr.txn];
    home_txn[hdr.txn].live = 0;
  end
  if (hdr.txn >= SOCK_AGENT_TRACKERS || home_txn[hdr.txn].live) begin
    fail($sformatf(
         "%s for line %h names tracker %0d, which is busy or out of range",
         req_name(
             r.kind
         ),
         r.line,
         hdr.txn
         ));
    return;
  end
  if (r.expect_txn >= 0) begin
    if (hdr.txn != TXN_W'(r.expect_txn)) begin
      fail($sformatf(
           "%s for line %h took tracker %0d, not the lowest free %0d",
           req_name(
               r.kind
           ),
           r.line,
           hdr.txn,
           r.expect_txn
           ));
    end else begin
      cover_lowest_free_checked++;
    end
  end
  if (r.kind == REQ_AMO && (hdr.amo_op != cz_amo_e'(r.amo_op) || hdr.amo_dw != r.amo_dw
      || hdr.offset != r.offset)) begin
    fail($sformatf("AMO for line %h with wrong operation fields", r.line));
  end
  if (hdr.partial != (r.kind == REQ_WRITEPARTIAL || (r.kind == REQ_DOWNGRADE && r.dirty))) begin
    fail($sformatf("%s for line %h with partial %0d", req_name(r.kind), r.line, hdr.partial));
  end
  if (r.kind == REQ_DOWNGRADE && hdr.dirty != r.dirty) begin
    fail($sformatf("Downgrade for line %h with dirty %0d", r.line, hdr.dirty));
  end
  flits = cz_msg_data_flits(hdr.msg, hdr.partial);
  if (flits != cz_sock_data_flits(SCLASS_REQ, r.kind, r.dirty)) begin
    fail($sformatf("%s for line %h with %0d data flits", req_name(r.kind), r.line, flits));
  end
  for (int f = 0; f < flits; f++) begin
    if (data_flit(data, f) != data_flit(r.data, f)) begin
      fail($sformatf("%s for line %h: data flit %0d differs", req_name(r.kind), r.line, f));
    end
  end
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
    if (home_txn[i].live && home_txn[i].line == r.line) cover_same_line_open++;
  end
  far[idx].issued = 1;
  far[idx].txn = hdr.txn;

  // The home's plan
  t = '{default: '0};
  t.live = 1;
  t.far_idx = idx;
  t.kind = r.kind;
  t.line = r.line;
  t.home = home_of(r.line);
  t.trk = TRK_W'($urandom);
  t.err = chance(err_pct) && r.kind != REQ_UPGRADE;
  t.data = rand_data();
  t.closing = !link_up_m;
  t.main_left = 1;
  resp_hdr = '0;
  resp_hdr.dst = DUT_NODE;
  resp_hdr.src = t.home;
  resp_hdr.dunit = UNIT_SOCK_AGENT;
  resp_hdr.txn = hdr.txn;
  resp_hdr.trk = t.trk;
  resp_hdr.line = r.line;
  resp_hdr.err = t.err;
  case (r.kind)
    REQ_GETS: begin
      resp_hdr.msg   = MSG_DATA;
      resp_hdr.grant = chance(50) ? GRANT_E : GRANT_S;
    end
    REQ_GETM: begin
      resp_hdr.msg = MSG_DATA;
      resp_hdr.grant = GRANT_M;
      t.acks_left = rand_range(0, ack_max);
    end
    REQ_UPGRADE: begin
      t.granted = chance(50);
      resp_hdr.msg = t.granted ? MSG_GRANT : MSG_DATA;
      resp_hdr.grant = GRANT_M;
      t.acks_left = rand_range(0, ack_max);
    end
    REQ_READONCE: begin
      resp_hdr.msg   = MSG_DATA;
      resp_hdr.grant = GRANT_S;
    end
    REQ_AMO: resp_hdr.msg = MSG_AMORESULT;
    REQ_WRITELINE, REQ_WRITEPARTIAL: resp_hdr.msg = MSG_WRITEDONE;
    default: resp_hdr.msg = MSG_PUTACK;
  endcase
  resp_hdr.acks = ACK_W'(t.acks_left);
  t.grant = resp_hdr.grant;
  home_txn[hdr.txn] = t;
  pkt.hdr = cz_payload_t'(resp_hdr);
  pkt.data = t.data;
  pkt.flits = cz_msg_data_flits(resp_hdr.msg, 1'b0);
  pkt.due = cycle + rand_range(1, net_lat_max);
  resp_in_q.push_back(pkt);
  // InvAcks from other tiles, before and after the Data or Grant
  for (int unsigned a = 0; a < t.acks_left; a++) begin
    resp_hdr = '0;
    resp_hdr.dst = DUT_NODE;
    resp_hdr.src = rand_home();
    resp_hdr.msg = MSG_INVACK;
    resp_hdr.dunit = UNIT_SOCK_AGENT;
    resp_hdr.txn = hdr.txn;
    resp_hdr.line = r.line;
    pkt.hdr = cz_payload_t'(resp_hdr);
    pkt.flits = 0;
    pkt.due = cycle + rand_range(1, 2 * net_lat_max);
    resp_in_q.push_back(pkt);
  end
endtask

// A read granted E or M whose answer never crossed the link is handed back
// to its home after the Unblock: PutM with the home's data for grant M,
// PutE for grant E or a Grant
function automatic bit hand_back_due(input home_txn_t t);
  return t.closing && !t.answered && !t.err && t.kind != REQ_READONCE
      && (t.granted || t.grant != GRANT_S);
endfunction

function automatic home_txn_t hand_back_txn(input home_txn_t read);
  home_txn_t t;
  t = read;
  t.give = 1;
  t.give_sent = 0;
  t.kind = read.grant == GRANT_M && !read.granted ? REQ_PUTM : REQ_PUTE;
  t.live = 1;
  t.main_in = 0;
  t.main_left = 0;
  t.resp_done = 0;
  t.acks_left = 0;
  return t;
endfunction

task automatic on_hand_back(input cz_hdr_t hdr, input pkt_data_t data);
  home_txn_t t;
  cz_hdr_t resp_hdr;
  pkt_t pkt;
  cz_msg_e msg;
  t = home_txn[hdr.txn];
  msg = t.kind == REQ_PUTM ? MSG_PUTM : MSG_PUTE;
  if (hdr.msg != msg || hdr.line != t.line || hdr.dst != t.home || hdr.dunit != UNIT_HOME
      || hdr.runit != UNIT_SOCK_AGENT || hdr.src != '0 || hdr.ybit || hdr.route != '0
      || hdr.partial || hdr.dirty) begin
    fail($sformatf(
         "hand-back of tracker %0d for line %h: message %0d to %0d unit %0d, not %0d to %0d",
         hdr.txn,
         hdr.line,
         hdr.msg,
         hdr.dst,
         hdr.dunit,
         msg,
         t.home
         ));
  end
  for (int f = 0; f < cz_msg_data_flits(msg, 1'b0); f++) begin
    if (data_flit(data, f) != data_flit(t.data, f)) begin
      fail($sformatf("PutM hand-back of line %h: data flit %0d differs", t.line, f));
    end
  end
  cover_hand_back[msg == MSG_PUTM]++;
  home_txn[hdr.txn].give_sent = 1;
  home_txn[hdr.txn].main_left = 1;
  resp_hdr = '0;
  resp_hdr.dst = DUT_NODE;
  resp_hdr.src = t.home;
  resp_hdr.msg = MSG_PUTACK;
  resp_hdr.dunit = UNIT_SOCK_AGENT;
  resp_hdr.txn = hdr.txn;
  resp_hdr.trk = TRK_W'($urandom);
  resp_hdr.line = t.line;
  pkt.hdr = cz_payload_t'(resp_hdr);
  pkt.data = '0;
  pkt.flits = 0;
  pkt.due = cycle + rand_range(1, net_lat_max);
  if (hold_put_acks) held_put_ack_q.push_back(pkt);
  else resp_in_q.push_back(pkt);
endtask

// Class R into the DUT: any due packet, contiguous, with gaps
task automatic drive_resp_in();
  int pick;
  cz_hdr_t hdr;
  if (r_valid_in && !r_ready_in) fail("proxy agent holds class R");
  if (!resp_in_open) begin
    pick = -1;
    for (int i = 0; i < resp_in_q.size(); i++) begin
      if (resp_in_q[i].due <= cycle && (pick < 0 || chance(30))) pick = i;
    end
    if (pick >= 0) begin
      resp_in_cur = resp_in_q[pick];
      resp_in_q.delete(pick);
      resp_in_open = 1;
      resp_in_flit = 0;
    end
  end
  if (resp_in_open && !chance(gap_pct)) begin
    r_valid_in <= 1'b1;
    r_flit_in  <= pkt_flit(resp_in_cur, resp_in_flit);
    if (resp_in_flit == resp_in_cur.flits) begin
      resp_in_open = 0;
      last_progress = cycle;
      hdr = cz_hdr_t'(resp_in_cur.hdr);
      delivered_r(hdr);
    end
    resp_in_flit++;
  end else begin
    r_valid_in <= 1'b0;
  end
endtask

// The last flit of a response is driven this cycle, so the DUT has it all
// from the next
task automatic delivered_r(input cz_hdr_t hdr);
  if (hdr.txn >= SOCK_AGENT_TRACKERS || !home_txn[hdr.txn].live) return;
  if (hdr.msg == MSG_INVACK) begin
    home_txn[hdr.txn].acks_left--;
    if (home_txn[hdr.txn].main_in) cover_invack_after_data++;
    else cover_invack_before_data++;
  end else begin
    home_txn[hdr.txn].main_left = 0;
    home_txn[hdr.txn].main_in   = 1;
  end
  if (!home_txn[hdr.txn].main_left && home_txn[hdr.txn].acks_left == 0) begin
    home_txn[hdr.txn].resp_done = 1;
    // While the link is down a request that ends without Unblock closes here
    if (home_txn[hdr.txn].closing && !is_read(home_txn[hdr.txn].kind)) begin
      if (home_txn[hdr.txn].give) tracker_busy[hdr.txn] = 0;
      home_txn[hdr.txn].live = 0;
      reqs_done++;
    end
  end
endtask

// ---------------------------------------------------------------------------
// Combined answers over RSP

task automatic rspa_step();
  cz_sock_hdr_t hdr;
  if (rspa_valid && !link_up_m) fail("RSP offered while the link is not UP");
  if (rspa_valid && rspa_ready) begin
    if (rspa_flit.head != !answer_open) fail("RSP flit with a wrong head bit");
    if (rspa_flit.head) begin
      answer_cur = '0;
      answer_cur.hdr = rspa_flit.payload;
      answer_count = 0;
      answer_open = 1;
    end else begin
      answer_cur.data[answer_count*PAYLOAD_W+:PAYLOAD_W] = rspa_flit.payload;
      answer_count++;
    end
    hdr = cz_sock_hdr_t'(answer_cur.hdr);
    if (rspa_flit.tail != (answer_count == cz_sock_data_flits(
            SCLASS_RSP, hdr.kind, hdr.dirty
        ))) begin
      fail($sformatf("RSP kind %0d with a wrong tail bit", hdr.kind));
    end
    if (rspa_flit.tail) begin
      answer_open   = 0;
      last_progress = cycle;
      on_answer(hdr, answer_cur.data);
    end
  end
  rspa_ready <= link_up_m && chance(rspa_ready_pct);
endtask

task automatic on_answer(input cz_sock_hdr_t hdr, input pkt_data_t data);
  far_t r;
  home_txn_t t;
  logic [SKIND_W-1:0] kind;
  pkt_t pkt;
  cz_sock_hdr_t unblock_hdr;
  r = far[hdr.home_trk];
  if (hdr.home_trk >= FAR_TRACKERS || !r.live || !r.issued || r.answered) begin
    fail($sformatf(
         "RSP kind %0d names far tracker %0d, which waits for no answer", hdr.kind, hdr.home_trk));
    return;
  end
  t = home_txn[r.txn];
  if (!t.live || !t.resp_done) begin
    fail($sformatf(
         "%s for line %h answered before the home's responses were in", req_name(r.kind), r.line));
    return;
  end
  if (is_read(r.kind)) begin
    kind = t.granted ? RSP_GRANT : RSP_DATA;
  end else if (r.kind == REQ_AMO) begin
    kind = RSP_AMORESULT;
  end else if (r.kind == REQ_WRITELINE || r.kind == REQ_WRITEPARTIAL) begin
    kind = RSP_WRITEDONE;
  end else begin
    kind = RSP_ACK;
  end
  if (hdr.kind != kind || hdr.line != r.line || hdr.rsvd != '0 || hdr.slot != '0
      || hdr.dirty || hdr.owner) begin
    fail($sformatf(
         "%s for line %h answered with kind %0d line %h or stray fields",
         req_name(
             r.kind
         ),
         r.line,
         hdr.kind,
         hdr.line
         ));
  end
  if (kind != RSP_GRANT && hdr.err != t.err) begin
    fail($sformatf("%s for line %h answered with err %0d", req_name(r.kind), r.line, hdr.err));
  end
  if (kind == RSP_DATA && hdr.grant != cz_grant_e'(t.grant)) begin
    fail($sformatf("%s for line %h answered with grant %0d", req_name(r.kind), r.line, hdr.grant));
  end
  if (is_read(r.kind) && hdr.agent_trk != SOCK_TRK_W'(r.txn)) begin
    fail($sformatf(
         "%s for line %h names agent tracker %0d, not %0d",
         req_name(
             r.kind
         ),
         r.line,
         hdr.agent_trk,
         r.txn
         ));
  end
  for (int f = 0; f < cz_sock_data_flits(SCLASS_RSP, kind, 1'b0); f++) begin
    if (data_flit(data, f) != data_flit(t.data, f)) begin
      fail($sformatf("%s for line %h: answer data flit %0d differs", req_name(r.kind), r.line, f));
    end
  end
  cover_req_kind[r.kind]++;
  if (hdr.err) cover_error_answer++;
  if (is_read(r.kind)) begin
    far[hdr.home_trk].answered = 1;
    home_txn[r.txn].answered = 1;
    unblock_hdr = '0;
    unblock_hdr.kind = RSP_UNBLOCK;
    unblock_hdr.line = r.line;
    unblock_hdr.agent_trk = SOCK_TRK_W'(r.txn);
    pkt.hdr = cz_payload_t'(unblock_hdr);
    pkt.data = '0;
    pkt.flits = 0;
    pkt.due = cycle + rand_range(1, 3 * link_lat_max);
    if (hold_unblocks) held_unblock_q.push_back(pkt);
    else rsp_due_q.push_back(pkt);
  end else begin
    tracker_busy[r.txn] = 0;
    if (r.has_data) line_credits++;
    far[hdr.home_trk].live = 0;
    home_txn[r.txn].live   = 0;
    reqs_done++;
  end
endtask

// Unblock and snoop answers on class R
task automatic r_step();
  cz_hdr_t hdr;
  if (r_valid && r_ready) begin
    if (r_flit.head != !r_open) fail("class R flit with a wrong head bit");
    if (r_flit.head) begin
      r_cur = '0;
      r_cur.hdr = r_flit.payload;
      r_count = 0;
      r_open = 1;
    end else begin
      r_cur.data[r_count*PAYLOAD_W+:PAYLOAD_W] = r_flit.payload;
      r_count++;
    end
    hdr = cz_hdr_t'(r_cur.hdr);
    if (r_flit.tail != (r_count == cz_msg_data_flits(hdr.msg, hdr.partial))) begin
      fail($sformatf("class R message %0d with a wrong tail bit", hdr.msg));
    end
    if (r_flit.tail) begin
      r_open = 0;
      last_progress = cycle;
      if (hdr.src != '0 || hdr.ybit || hdr.route != '0) begin
        fail($sformatf("class R message %0d for line %h sets NI fields", hdr.msg, hdr.line));
      end
      if (hdr.msg == MSG_UNBLOCK) begin
        on_unblock(hdr);
      end else begin
        on_snoop_message(hdr, r_cur.data);
      end
    end
  end
  r_ready <= chance(r_ready_pct);
endtask

task automatic on_unblock(input cz_hdr_t hdr);
  home_txn_t t;
  if (hdr.txn >= SOCK_AGENT_TRACKERS || !(home_txn[hdr.txn].live || owed_unblock[hdr.txn].live)) begin
    fail($sformatf("Unblock for line %h names txn %0d, which is not open", hdr.line, hdr.txn));
    return;
  end
  if (hdr.txn < SOCK_AGENT_TRACKERS && owed_unblock[hdr.txn].live) begin
    t = owed_unblock[hdr.txn];
    owed_unblock[hdr.txn].live = 0;
  end else begin
    t = home_txn[hdr.txn];
    home_txn[hdr.txn].live = 0;
  end
  if (!is_read(t.kind) || !t.resp_done || !(t.unblock_due || t.closing)) begin
    fail($sformatf(
         "Unblock for %s of line %h before its RemoteUnblock or a link-down",
         req_name(
             t.kind
         ),
         t.line
         ));
  end
  if (hdr.dst != t.home || hdr.dunit != UNIT_HOME || hdr.trk != t.trk || hdr.line != t.line) begin
    fail($sformatf(
         "Unblock for line %h to %0d unit %0d trk %0d, not %0d trk %0d",
         hdr.line,
         hdr.dst,
         hdr.dunit,
         hdr.trk,
         t.home,
         t.trk
         ));
  end
  if (t.closing && !t.unblock_due) cover_unblock_in_closing++;
  // A hand-back seen before this Unblock keeps the tracker until its PutAck
  if (t.give) return;
  if (hand_back_due(t) && !home_txn[hdr.txn].live) begin
    home_txn[hdr.txn] = hand_back_txn(t);
    return;
  end
  tracker_busy[hdr.txn] = 0;
  reqs_done++;
endtask

// ---------------------------------------------------------------------------
// Snoops: the homes send F, the far socket answers over RSP

task automatic gen_snoop(input int home = -1);
  cz_node_t h;
  cz_hdr_t hdr;
  pkt_t pkt;
  int unsigned tries;
  int unsigned draw;
  tries = 0;
  do begin
    h = home >= 0 ? cz_node_t'(home) : rand_home();
    tries++;
  end while (snoop[h].live && tries < 8);
  if (snoop[h].live) return;
  hdr = '0;
  hdr.dst = DUT_NODE;
  hdr.src = h;
  hdr.dunit = UNIT_SOCK_AGENT;
  draw = $urandom % 6;
  case (draw)
    0: hdr.msg = MSG_FWDGETS;
    1: hdr.msg = MSG_FWDGETM;
    2: hdr.msg = MSG_FWDREADONCE;
    3: hdr.msg = MSG_INV;
    default: hdr.msg = MSG_RECALL;
  endcase
  hdr.runit = hdr.msg == MSG_FWDREADONCE ? UNIT_IOP : UNIT_AGENT;
  hdr.line  = rand_line();
  if (hdr.msg != MSG_RECALL) begin
    hdr.req = rand_home();
    hdr.txn = TXN_W'($urandom);
  end
  hdr.trk = TRK_W'($urandom);
  hdr.owner = hdr.msg == MSG_RECALL && chance(50);
  snoop[h] = snoop_empty();
  snoop[h].live = 1;
  snoop[h].f = hdr;
  pkt.hdr = cz_payload_t'(hdr);
  pkt.data = '0;
  pkt.flits = 0;
  pkt.due = cycle;
  f_q.push_back(pkt);
  snoops_made++;
endtask

task automatic drive_f();
  int pick;
  if (!f_v && f_q.size() > 0 && !chance(gap_pct)) begin
    pick  = $urandom % f_q.size();
    f_cur = f_q[pick];
    f_q.delete(pick);
    f_v = 1;
  end
  f_valid <= f_v;
  f_flit  <= f_v ? pkt_flit(f_cur, 0) : '0;
endtask

task automatic f_taken();
  cz_hdr_t hdr;
  int unsigned n;
  if (!f_valid) return;
  if (!f_ready) begin
    fail("proxy agent holds class F");
    return;
  end
  hdr = cz_hdr_t'(f_cur.hdr);
  f_v = 0;
  last_progress = cycle;
  if (snoop[hdr.src].live && hdr.line == snoop[hdr.src].f.line) begin
    snoop[hdr.src].taken = 1;
    if (!link_up_m) begin
      expect_local(hdr.src);
    end
  end
  n = 0;
  for (int i = 0; i < MAX_NODES; i++) n += snoop[i].live && snoop[i].taken;
  if (n >= 16) cover_snoops_16_open++;
endtask

task automatic expect_local(input cz_node_t h);
  int keep;
  snoop[h].expect_set = 1;
  snoop[h].relay = 0;
  snoop[h].expect_n = 1;
  snoop[h].seen = 0;
  snoop[h].exp_to_req[0] = 0;
  // A line that a tracker hands back is served from the tracker's data
  keep = -1;
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
    if (home_txn[i].live && home_txn[i].give && !home_txn[i].granted && !home_txn[i].served
        && home_txn[i].line == snoop[h].f.line) begin
      keep = i;
    end
  end
  if (keep >= 0 && (snoop[h].f.msg != MSG_INV && (snoop[h].f.msg != MSG_RECALL || snoop[h].f.owner)))
      begin
    snoop[h].ans_data = home_txn[keep].data;
    snoop[h].ans_dirty = home_txn[keep].grant == GRANT_M;
    snoop[h].exp_to_req[0] = 1;
    snoop[h].exp_msg[0] = MSG_DATA;
    if (snoop[h].f.msg == MSG_FWDGETS) begin
      snoop[h].expect_n = 2;
      snoop[h].exp_msg[1] = MSG_COPYBACK;
      snoop[h].exp_to_req[1] = 0;
    end else if (snoop[h].f.msg == MSG_RECALL) begin
      snoop[h].exp_msg[0] = MSG_RECALLDATA;
      snoop[h].exp_to_req[0] = 0;
    end
    if (snoop[h].f.msg != MSG_FWDREADONCE) home_txn[keep].served = 1;
    cover_hand_back_snoop++;
  end else if (snoop[h].f.msg == MSG_INV) begin
    snoop[h].exp_msg[0] = MSG_INVACK;
    snoop[h].exp_to_req[0] = 1;
  end else if (snoop[h].f.msg == MSG_RECALL && !snoop[h].f.owner) begin
    snoop[h].exp_msg[0] = MSG_RECALLACK;
  end else begin
    snoop[h].exp_msg[0] = MSG_NOCOPY;
  end
endtask

task automatic expect_relay(input cz_node_t h);
  snoop[h].expect_set = 1;
  snoop[h].relay = 1;
  snoop[h].expect_n = 1;
  snoop[h].seen = 0;
  snoop[h].exp_to_req[0] = 0;
  unique case (snoop[h].ans_kind)
    RSP_INVACK: begin
      snoop[h].exp_msg[0] = MSG_INVACK;
      snoop[h].exp_to_req[0] = 1;
    end
    RSP_RECALLACK: snoop[h].exp_msg[0] = MSG_RECALLACK;
    RSP_RECALLDATA: snoop[h].exp_msg[0] = MSG_RECALLDATA;
    RSP_COPYBACK: begin
      snoop[h].expect_n = 2;
      snoop[h].exp_msg[0] = MSG_DATA;
      snoop[h].exp_to_req[0] = 1;
      snoop[h].exp_msg[1] = MSG_COPYBACK;
      snoop[h].exp_to_req[1] = 0;
    end
    RSP_FWDDATA: begin
      snoop[h].exp_msg[0] = MSG_DATA;
      snoop[h].exp_to_req[0] = 1;
    end
    default: snoop[h].exp_msg[0] = MSG_NOCOPY;
  endcase
endtask

// SNP toward the far socket, which may take it only with an SNP credit.
// Snoops leave in the order the proxy agent took them.
task automatic snp_step();
  cz_sock_hdr_t hdr;
  cz_node_t h;
  pkt_t pkt;
  cz_sock_hdr_t answer_hdr;
  if (snp_valid && !link_up_m) fail("SNP offered while the link is not UP");
  if (snp_valid && snp_ready) begin
    last_progress = cycle;
    hdr = cz_sock_hdr_t'(snp_flit.payload);
    h = hdr.slot;
    if (!snp_flit.head || !snp_flit.tail) fail("SNP flit is not a whole packet");
    if (!snoop[h].live || !snoop[h].taken || snoop[h].forwarded || snoop[h].expect_set) begin
      fail($sformatf("SNP for slot %0d line %h that the proxy agent does not hold", h, hdr.line));
    end else begin
      if (hdr.line != snoop[h].f.line || hdr.kind != SKIND_W'(snoop_kind(
              snoop[h].f.msg
          )) || hdr.owner != snoop[h].f.owner || hdr.home_trk != '0 || hdr.agent_trk != '0 ||
              hdr.rsvd != '0) begin
        fail($sformatf(
             "SNP for slot %0d line %h kind %0d owner %0d differs from its F message",
             h,
             hdr.line,
             hdr.kind,
             hdr.owner
             ));
      end
      snoop[h].forwarded = 1;
      snp_credits--;
      // The far socket's answer
      answer_hdr = '0;
      answer_hdr.line = snoop[h].f.line;
      answer_hdr.slot = h;
      unique case (snoop[h].f.msg)
        MSG_INV: answer_hdr.kind = RSP_INVACK;
        MSG_RECALL:
        answer_hdr.kind = !snoop[h].f.owner ? RSP_RECALLACK :
            chance(nocopy_pct) ? RSP_NOCOPY : RSP_RECALLDATA;
        MSG_FWDGETS: answer_hdr.kind = chance(nocopy_pct) ? RSP_NOCOPY : RSP_COPYBACK;
        default: answer_hdr.kind = chance(nocopy_pct) ? RSP_NOCOPY : RSP_FWDDATA;
      endcase
      if (answer_hdr.kind == RSP_RECALLDATA || answer_hdr.kind == RSP_COPYBACK) begin
        answer_hdr.dirty = chance(50);
      end
      snoop[h].ans_kind = answer_hdr.kind;
      snoop[h].ans_dirty = answer_hdr.dirty;
      snoop[h].ans_data = rand_data();
      pkt.hdr = cz_payload_t'(answer_hdr);
      pkt.data = snoop[h].ans_data;
      pkt.flits = cz_sock_data_flits(SCLASS_RSP, answer_hdr.kind, answer_hdr.dirty);
      pkt.due = cycle + rand_range(1, 2 * link_lat_max);
      rsp_due_q.push_back(pkt);
    end
  end
  snp_ready <= link_up_m && snp_credits > 0 && chance(snp_ready_pct);
endtask

function automatic logic [SKIND_W-1:0] snoop_kind(input cz_msg_e msg);
  case (msg)
    MSG_FWDGETS: return SNP_FWDGETS;
    MSG_FWDGETM: return SNP_FWDGETM;
    MSG_FWDREADONCE: return SNP_FWDREADONCE;
    MSG_INV: return SNP_INV;
    default: return SNP_RECALL;
  endcase
endfunction

// The far side's answers and RemoteUnblocks enter the link's RSP buffer
// when due, in that order, and leave it in order
task automatic rsp_due_step();
  cz_sock_hdr_t hdr;
  if (hold_answers) return;
  for (int i = 0; i < rsp_due_q.size(); i++) begin
    if (rsp_due_q[i].due <= cycle) begin
      hdr = cz_sock_hdr_t'(rsp_due_q[i].hdr);
      if (hdr.kind != RSP_UNBLOCK) snp_credits++;
      rsp_q.push_back(rsp_due_q[i]);
      rsp_due_q.delete(i);
      break;
    end
  end
endtask

task automatic drive_rsp();
  if (link_up_m && rsp_q.size() > 0 && (rsp_flit > 0 || !chance(gap_pct))) begin
    rspa_rx_valid <= 1'b1;
    rspa_rx_flit  <= pkt_flit(rsp_q[0], rsp_flit);
  end else begin
    rspa_rx_valid <= 1'b0;
  end
endtask

task automatic rsp_taken();
  cz_sock_hdr_t hdr;
  if (!rspa_rx_valid || !rspa_rx_ready) return;
  last_progress = cycle;
  hdr = cz_sock_hdr_t'(rsp_q[0].hdr);
  if (rsp_flit < rsp_q[0].flits) begin
    rsp_flit++;
    return;
  end
  rsp_q.pop_front();
  rsp_flit = 0;
  if (hdr.kind == RSP_UNBLOCK) begin
    for (int i = 0; i < FAR_TRACKERS; i++) begin
      if (far[i].live && far[i].answered && far[i].txn == hdr.agent_trk) begin
        home_txn[far[i].txn].unblock_due = 1;
        far[i].live = 0;
      end
    end
  end else if (snoop[hdr.slot].live && snoop[hdr.slot].forwarded && answer_fits(
          snoop[hdr.slot].f, hdr.kind
      )) begin
    snoop[hdr.slot].delivered = 1;
    cover_snoop_answer[hdr.kind]++;
    if (hdr.kind == RSP_COPYBACK && hdr.dirty) cover_copyback_dirty++;
    expect_relay(hdr.slot);
  end
endtask

// Answers a snoop can have, from the snoop table of the protocol
function automatic bit answer_fits(input cz_hdr_t f, input logic [SKIND_W-1:0] kind);
  case (f.msg)
    MSG_INV: return kind == RSP_INVACK;
    MSG_RECALL:
    return f.owner ? kind == RSP_RECALLDATA || kind == RSP_NOCOPY : kind == RSP_RECALLACK;
    MSG_FWDGETS: return kind == RSP_COPYBACK || kind == RSP_NOCOPY;
    default: return kind == RSP_FWDDATA || kind == RSP_NOCOPY;
  endcase
endfunction

// One of a snoop's expected messages on class R
task automatic on_snoop_message(input cz_hdr_t hdr, input pkt_data_t data);
  int h;
  cz_hdr_t f;
  bit to_req;
  h = -1;
  for (int i = 0; i < MAX_NODES; i++) begin
    if (snoop[i].live && snoop[i].expect_set && snoop[i].seen < snoop[i].expect_n
        && snoop[i].exp_msg[snoop[i].seen] == hdr.msg && snoop[i].f.line == hdr.line) begin
      h = i;
    end
  end
  if (h < 0) begin
    fail($sformatf("class R message %0d for line %h answers no snoop", hdr.msg, hdr.line));
    return;
  end
  f = snoop[h].f;
  to_req = snoop[h].exp_to_req[snoop[h].seen];
  if (to_req) begin
    if (hdr.dst != f.req || hdr.dunit != f.runit || hdr.txn != f.txn) begin
      fail($sformatf(
           "message %0d for line %h to %0d unit %0d txn %0d, not %0d unit %0d txn %0d",
           hdr.msg,
           hdr.line,
           hdr.dst,
           hdr.dunit,
           hdr.txn,
           f.req,
           f.runit,
           f.txn
           ));
    end
  end else if (hdr.dst != cz_node_t'(h) || hdr.dunit != UNIT_HOME || hdr.trk != f.trk) begin
    fail($sformatf(
         "message %0d for line %h to %0d unit %0d trk %0d, not home %0d trk %0d",
         hdr.msg,
         hdr.line,
         hdr.dst,
         hdr.dunit,
         hdr.trk,
         h,
         f.trk
         ));
  end
  if (hdr.msg == MSG_DATA) begin
    if (hdr.trk != f.trk || hdr.acks != '0 || hdr.err
        || hdr.grant != (f.msg == MSG_FWDGETM ? GRANT_M : GRANT_S)) begin
      fail($sformatf(
           "Data for line %h with trk %0d acks %0d err %0d grant %0d",
           hdr.line,
           hdr.trk,
           hdr.acks,
           hdr.err,
           hdr.grant
           ));
    end
  end
  if ((hdr.msg == MSG_RECALLDATA || hdr.msg == MSG_COPYBACK) && hdr.dirty != snoop[h].ans_dirty) begin
    fail($sformatf("message %0d for line %h with dirty %0d", hdr.msg, hdr.line, hdr.dirty));
  end
  for (int fl = 0; fl < cz_msg_data_flits(hdr.msg, 1'b0); fl++) begin
    if (data_flit(data, fl) != data_flit(snoop[h].ans_data, fl)) begin
      fail($sformatf("message %0d for line %h: data flit %0d differs", hdr.msg, hdr.line, fl));
    end
  end
  snoop[h].seen++;
  if (snoop[h].seen == snoop[h].expect_n) begin
    if (!snoop[h].relay) cover_snoop_local++;
    snoop[h].live = 0;
    snoops_done++;
  end
endtask

// ---------------------------------------------------------------------------
// Credits, errors and the link's state

task automatic credit_step();
  if (req_credit_ret && link_up_m) begin
    req_credits++;
    if (req_credits > REQ_CREDITS) begin
      fail($sformatf("REQ credit returned beyond the %0d trackers", REQ_CREDITS));
      req_credits = REQ_CREDITS;
    end
  end
endtask

task automatic err_step();
  bit found;
  if (!err_valid) return;
  if (err_collect) begin
    err_seen.push_back(err);
    return;
  end
  found = 0;
  for (int i = 0; i < err_expected.size(); i++) begin
    if (!found && err_expected[i] == err) begin
      err_expected.delete(i);
      found = 1;
      cover_unexpected_logged++;
    end
  end
  if (!found) begin
    fail($sformatf(
         "error report code %0d message %0d line %h that no test provoked",
         err.code,
         err.msg,
         err.line
         ));
  end
endtask

// The link leaves UP: everything on it is lost, in both directions
task automatic link_down();
  link_up_m = 0;
  link_up <= 1'b0;
  closing <= 1'b1;
  cover_link_down++;
  req_q.delete();
  req_flit = 0;
  // The link drops the rest of an RSP packet that it had started to take
  answer_open = 0;
  rsp_q.delete();
  rsp_due_q.delete();
  rsp_flit = 0;
  for (int i = 0; i < FAR_TRACKERS; i++) begin
    if (far[i].live && !far[i].delivered) far[i].live = 0;
    if (far[i].live && !far[i].issued) far[i].maybe = 1;
  end
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
    if (home_txn[i].live) begin
      home_txn[i].closing = 1;
      if (home_txn[i].resp_done && !is_read(home_txn[i].kind)) begin
        home_txn[i].live = 0;
        reqs_done++;
      end
    end
  end
  for (int h = 0; h < MAX_NODES; h++) begin
    if (snoop[h].live && snoop[h].taken && !snoop[h].delivered) expect_local(cz_node_t'(h));
  end
endtask

// The link trains again once the proxy agent reports closed
task automatic link_up_again();
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
    if (home_txn[i].live && !home_txn[i].resp_done) begin
      fail($sformatf(
           "closed reported while %s of line %h still waits for the home",
           req_name(
               home_txn[i].kind
           ),
           home_txn[i].line
           ));
    end
  end
  for (int i = 0; i < FAR_TRACKERS; i++) far[i].live = 0;
  link_up_m = 1;
  link_up <= 1'b1;
  closing <= 1'b0;
  req_credits  = REQ_CREDITS;
  line_credits = LINE_CREDITS;
  snp_credits  = SNP_CREDITS;
  cover_link_up_again++;
endtask

// ---------------------------------------------------------------------------
// One cycle

task automatic model_step();
  // What the DUT took at this edge
  req_taken();
  f_taken();
  rsp_taken();
  credit_step();
  err_step();
  q_step();
  r_step();
  rspa_step();
  snp_step();
  if (closed) closed_since++;
  else closed_since = 0;
  if (link_down_req) begin
    link_down_req = 0;
    link_down();
  end
  if (link_up_req) begin
    link_up_req = 0;
    link_up_again();
  end

  // New traffic
  if (generating && reqs_made < num_ops && chance(req_pct)) gen_request(1'b0);
  if (snooping && snoops_made < num_snoops && chance(snoop_pct)) gen_snoop();
  rsp_due_step();
  drive_req();
  drive_f();
  drive_resp_in();
  drive_rsp();
endtask
