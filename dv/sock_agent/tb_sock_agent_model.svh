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
} htx_t;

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
} snp_t;

far_t far[FAR_TRACKERS];
htx_t htx[SOCK_AGENT_TRACKERS];
// Transactions whose Unblock is owed while their tracker already serves a
// new request
htx_t ubw[SOCK_AGENT_TRACKERS];
snp_t snp[MAX_NODES];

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
pkt_t rin_q[$];
bit rin_open;
pkt_t rin_cur;
int unsigned rin_flit;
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
bit a_open;
pkt_t a_cur;
int unsigned a_count;

// Expected error reports
cz_err_rec_t err_expected[$];

// Cover counts
int unsigned cv_req_kind[10];
int unsigned cv_snoop_answer[12];
int unsigned cv_invack_before_data;
int unsigned cv_invack_after_data;
int unsigned cv_snoop_local;
int unsigned cv_link_down;
int unsigned cv_link_up_again;
int unsigned cv_unblock_in_closing;
int unsigned cv_reset_in_traffic;
int unsigned cv_first_cycle_flit;
int unsigned cv_trackers_all_busy;
int unsigned cv_line_buffers_all_busy;
int unsigned cv_snoops_16_open;
int unsigned cv_unexpected_logged;
int unsigned cv_error_answer;
int unsigned cv_same_line_open;
int unsigned cv_copyback_dirty;
int unsigned cv_latency_measured;

function automatic snp_t snp_empty();
  snp_t e;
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
  for (int i = 0; i < MAX_NODES; i++) n += snp[i].live;
  return n;
endfunction

function automatic int unsigned htx_open();
  int unsigned n = 0;
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) n += htx[i].live + ubw[i].live;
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
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) htx[i] = '{default: '0};
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) ubw[i] = '{default: '0};
  for (int i = 0; i < MAX_NODES; i++) snp[i] = snp_empty();
  req_q.delete();
  rin_q.delete();
  f_q.delete();
  rsp_due_q.delete();
  rsp_q.delete();
  err_expected.delete();
  req_flit = 0;
  rin_open = 0;
  rin_flit = 0;
  f_v = 0;
  rsp_flit = 0;
  q_open = 0;
  r_open = 0;
  a_open = 0;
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
      cv_first_cycle_flit++;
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
  if (req_credits == 0) cv_trackers_all_busy++;
  if (r.has_data && line_credits == 0) cv_line_buffers_all_busy++;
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
  htx_t t;
  cz_hdr_t rh;
  pkt_t pkt;
  int unsigned flits;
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
  if (hdr.txn < SOCK_AGENT_TRACKERS && htx[hdr.txn].live && is_read(
          htx[hdr.txn].kind
      ) && htx[hdr.txn].resp_done && (htx[hdr.txn].unblock_due || htx[hdr.txn].closing) &&
          !ubw[hdr.txn].live) begin
    ubw[hdr.txn] = htx[hdr.txn];
    htx[hdr.txn].live = 0;
  end
  if (hdr.txn >= SOCK_AGENT_TRACKERS || htx[hdr.txn].live) begin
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
    if (htx[i].live && htx[i].line == r.line) cv_same_line_open++;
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
  rh = '0;
  rh.dst = DUT_NODE;
  rh.src = t.home;
  rh.dunit = UNIT_SOCK_AGENT;
  rh.txn = hdr.txn;
  rh.trk = t.trk;
  rh.line = r.line;
  rh.err = t.err;
  case (r.kind)
    REQ_GETS: begin
      rh.msg   = MSG_DATA;
      rh.grant = chance(50) ? GRANT_E : GRANT_S;
    end
    REQ_GETM: begin
      rh.msg = MSG_DATA;
      rh.grant = GRANT_M;
      t.acks_left = rand_range(0, ack_max);
    end
    REQ_UPGRADE: begin
      t.granted = chance(50);
      rh.msg = t.granted ? MSG_GRANT : MSG_DATA;
      rh.grant = GRANT_M;
      t.acks_left = rand_range(0, ack_max);
    end
    REQ_READONCE: begin
      rh.msg   = MSG_DATA;
      rh.grant = GRANT_S;
    end
    REQ_AMO: rh.msg = MSG_AMORESULT;
    REQ_WRITELINE, REQ_WRITEPARTIAL: rh.msg = MSG_WRITEDONE;
    default: rh.msg = MSG_PUTACK;
  endcase
  rh.acks = ACK_W'(t.acks_left);
  t.grant = rh.grant;
  htx[hdr.txn] = t;
  pkt.hdr = cz_payload_t'(rh);
  pkt.data = t.data;
  pkt.flits = cz_msg_data_flits(rh.msg, 1'b0);
  pkt.due = cycle + rand_range(1, net_lat_max);
  rin_q.push_back(pkt);
  // InvAcks from other tiles, before and after the Data or Grant
  for (int unsigned a = 0; a < t.acks_left; a++) begin
    rh = '0;
    rh.dst = DUT_NODE;
    rh.src = rand_home();
    rh.msg = MSG_INVACK;
    rh.dunit = UNIT_SOCK_AGENT;
    rh.txn = hdr.txn;
    rh.line = r.line;
    pkt.hdr = cz_payload_t'(rh);
    pkt.flits = 0;
    pkt.due = cycle + rand_range(1, 2 * net_lat_max);
    rin_q.push_back(pkt);
  end
endtask

// Class R into the DUT: any due packet, contiguous, with gaps
task automatic drive_rin();
  int pick;
  cz_hdr_t hdr;
  if (r_valid_in && !r_ready_in) fail("proxy agent holds class R");
  if (!rin_open) begin
    pick = -1;
    for (int i = 0; i < rin_q.size(); i++) begin
      if (rin_q[i].due <= cycle && (pick < 0 || chance(30))) pick = i;
    end
    if (pick >= 0) begin
      rin_cur = rin_q[pick];
      rin_q.delete(pick);
      rin_open = 1;
      rin_flit = 0;
    end
  end
  if (rin_open && !chance(gap_pct)) begin
    r_valid_in <= 1'b1;
    r_flit_in  <= pkt_flit(rin_cur, rin_flit);
    if (rin_flit == rin_cur.flits) begin
      rin_open = 0;
      last_progress = cycle;
      hdr = cz_hdr_t'(rin_cur.hdr);
      delivered_r(hdr);
    end
    rin_flit++;
  end else begin
    r_valid_in <= 1'b0;
  end
endtask

// The last flit of a response is driven this cycle, so the DUT has it all
// from the next
task automatic delivered_r(input cz_hdr_t hdr);
  if (hdr.txn >= SOCK_AGENT_TRACKERS || !htx[hdr.txn].live) return;
  if (hdr.msg == MSG_INVACK) begin
    htx[hdr.txn].acks_left--;
    if (htx[hdr.txn].main_in) cv_invack_after_data++;
    else cv_invack_before_data++;
  end else begin
    htx[hdr.txn].main_left = 0;
    htx[hdr.txn].main_in   = 1;
  end
  if (!htx[hdr.txn].main_left && htx[hdr.txn].acks_left == 0) begin
    htx[hdr.txn].resp_done = 1;
    // While the link is down a request that ends without Unblock closes here
    if (htx[hdr.txn].closing && !is_read(htx[hdr.txn].kind)) begin
      htx[hdr.txn].live = 0;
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
    if (rspa_flit.head != !a_open) fail("RSP flit with a wrong head bit");
    if (rspa_flit.head) begin
      a_cur = '0;
      a_cur.hdr = rspa_flit.payload;
      a_count = 0;
      a_open = 1;
    end else begin
      a_cur.data[a_count*PAYLOAD_W+:PAYLOAD_W] = rspa_flit.payload;
      a_count++;
    end
    hdr = cz_sock_hdr_t'(a_cur.hdr);
    if (rspa_flit.tail != (a_count == cz_sock_data_flits(SCLASS_RSP, hdr.kind, hdr.dirty))) begin
      fail($sformatf("RSP kind %0d with a wrong tail bit", hdr.kind));
    end
    if (rspa_flit.tail) begin
      a_open = 0;
      last_progress = cycle;
      on_answer(hdr, a_cur.data);
    end
  end
  rspa_ready <= link_up_m && chance(rspa_ready_pct);
endtask

task automatic on_answer(input cz_sock_hdr_t hdr, input pkt_data_t data);
  far_t r;
  htx_t t;
  logic [SKIND_W-1:0] kind;
  pkt_t pkt;
  cz_sock_hdr_t uh;
  r = far[hdr.home_trk];
  if (hdr.home_trk >= FAR_TRACKERS || !r.live || !r.issued || r.answered) begin
    fail($sformatf(
         "RSP kind %0d names far tracker %0d, which waits for no answer", hdr.kind, hdr.home_trk));
    return;
  end
  t = htx[r.txn];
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
  cv_req_kind[r.kind]++;
  if (hdr.err) cv_error_answer++;
  if (is_read(r.kind)) begin
    far[hdr.home_trk].answered = 1;
    uh = '0;
    uh.kind = RSP_UNBLOCK;
    uh.line = r.line;
    uh.agent_trk = SOCK_TRK_W'(r.txn);
    pkt.hdr = cz_payload_t'(uh);
    pkt.data = '0;
    pkt.flits = 0;
    pkt.due = cycle + rand_range(1, 3 * link_lat_max);
    rsp_due_q.push_back(pkt);
  end else begin
    if (r.has_data) line_credits++;
    far[hdr.home_trk].live = 0;
    htx[r.txn].live = 0;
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
  htx_t t;
  if (hdr.txn >= SOCK_AGENT_TRACKERS || !(htx[hdr.txn].live || ubw[hdr.txn].live)) begin
    fail($sformatf("Unblock for line %h names txn %0d, which is not open", hdr.line, hdr.txn));
    return;
  end
  if (hdr.txn < SOCK_AGENT_TRACKERS && ubw[hdr.txn].live) begin
    t = ubw[hdr.txn];
    ubw[hdr.txn].live = 0;
  end else begin
    t = htx[hdr.txn];
    htx[hdr.txn].live = 0;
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
  if (t.closing && !t.unblock_due) cv_unblock_in_closing++;
  reqs_done++;
endtask

// ---------------------------------------------------------------------------
// Snoops: the homes send F, the far socket answers over RSP

task automatic gen_snoop();
  cz_node_t h;
  cz_hdr_t hdr;
  pkt_t pkt;
  int unsigned tries;
  int unsigned draw;
  tries = 0;
  do begin
    h = rand_home();
    tries++;
  end while (snp[h].live && tries < 8);
  if (snp[h].live) return;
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
  snp[h] = snp_empty();
  snp[h].live = 1;
  snp[h].f = hdr;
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
  if (snp[hdr.src].live && hdr.line == snp[hdr.src].f.line) begin
    snp[hdr.src].taken = 1;
    if (!link_up_m) begin
      expect_local(hdr.src);
    end
  end
  n = 0;
  for (int i = 0; i < MAX_NODES; i++) n += snp[i].live && snp[i].taken;
  if (n >= 16) cv_snoops_16_open++;
endtask

task automatic expect_local(input cz_node_t h);
  snp[h].expect_set = 1;
  snp[h].relay = 0;
  snp[h].expect_n = 1;
  snp[h].seen = 0;
  snp[h].exp_to_req[0] = 0;
  if (snp[h].f.msg == MSG_INV) begin
    snp[h].exp_msg[0] = MSG_INVACK;
    snp[h].exp_to_req[0] = 1;
  end else if (snp[h].f.msg == MSG_RECALL && !snp[h].f.owner) begin
    snp[h].exp_msg[0] = MSG_RECALLACK;
  end else begin
    snp[h].exp_msg[0] = MSG_NOCOPY;
  end
endtask

task automatic expect_relay(input cz_node_t h);
  snp[h].expect_set = 1;
  snp[h].relay = 1;
  snp[h].expect_n = 1;
  snp[h].seen = 0;
  snp[h].exp_to_req[0] = 0;
  unique case (snp[h].ans_kind)
    RSP_INVACK: begin
      snp[h].exp_msg[0] = MSG_INVACK;
      snp[h].exp_to_req[0] = 1;
    end
    RSP_RECALLACK: snp[h].exp_msg[0] = MSG_RECALLACK;
    RSP_RECALLDATA: snp[h].exp_msg[0] = MSG_RECALLDATA;
    RSP_COPYBACK: begin
      snp[h].expect_n = 2;
      snp[h].exp_msg[0] = MSG_DATA;
      snp[h].exp_to_req[0] = 1;
      snp[h].exp_msg[1] = MSG_COPYBACK;
      snp[h].exp_to_req[1] = 0;
    end
    RSP_FWDDATA: begin
      snp[h].exp_msg[0] = MSG_DATA;
      snp[h].exp_to_req[0] = 1;
    end
    default: snp[h].exp_msg[0] = MSG_NOCOPY;
  endcase
endtask

// SNP toward the far socket, which may take it only with an SNP credit.
// Snoops leave in the order the proxy agent took them.
task automatic snp_step();
  cz_sock_hdr_t hdr;
  cz_node_t h;
  pkt_t pkt;
  cz_sock_hdr_t ah;
  if (snp_valid && !link_up_m) fail("SNP offered while the link is not UP");
  if (snp_valid && snp_ready) begin
    last_progress = cycle;
    hdr = cz_sock_hdr_t'(snp_flit.payload);
    h = hdr.slot;
    if (!snp_flit.head || !snp_flit.tail) fail("SNP flit is not a whole packet");
    if (!snp[h].live || !snp[h].taken || snp[h].forwarded || snp[h].expect_set) begin
      fail($sformatf("SNP for slot %0d line %h that the proxy agent does not hold", h, hdr.line));
    end else begin
      if (hdr.line != snp[h].f.line || hdr.kind != SKIND_W'(snoop_kind(
              snp[h].f.msg
          )) || hdr.owner != snp[h].f.owner || hdr.home_trk != '0 || hdr.agent_trk != '0 ||
              hdr.rsvd != '0) begin
        fail($sformatf(
             "SNP for slot %0d line %h kind %0d owner %0d differs from its F message",
             h,
             hdr.line,
             hdr.kind,
             hdr.owner
             ));
      end
      snp[h].forwarded = 1;
      snp_credits--;
      // The far socket's answer
      ah = '0;
      ah.line = snp[h].f.line;
      ah.slot = h;
      unique case (snp[h].f.msg)
        MSG_INV: ah.kind = RSP_INVACK;
        MSG_RECALL:
        ah.kind = !snp[h].f.owner ? RSP_RECALLACK :
            chance(nocopy_pct) ? RSP_NOCOPY : RSP_RECALLDATA;
        MSG_FWDGETS: ah.kind = chance(nocopy_pct) ? RSP_NOCOPY : RSP_COPYBACK;
        default: ah.kind = chance(nocopy_pct) ? RSP_NOCOPY : RSP_FWDDATA;
      endcase
      if (ah.kind == RSP_RECALLDATA || ah.kind == RSP_COPYBACK) begin
        ah.dirty = chance(50);
      end
      snp[h].ans_kind = ah.kind;
      snp[h].ans_dirty = ah.dirty;
      snp[h].ans_data = rand_data();
      pkt.hdr = cz_payload_t'(ah);
      pkt.data = snp[h].ans_data;
      pkt.flits = cz_sock_data_flits(SCLASS_RSP, ah.kind, ah.dirty);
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
        htx[far[i].txn].unblock_due = 1;
        far[i].live = 0;
      end
    end
  end else if (snp[hdr.slot].live && snp[hdr.slot].forwarded && answer_fits(
          snp[hdr.slot].f, hdr.kind
      )) begin
    snp[hdr.slot].delivered = 1;
    cv_snoop_answer[hdr.kind]++;
    if (hdr.kind == RSP_COPYBACK && hdr.dirty) cv_copyback_dirty++;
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
    if (snp[i].live && snp[i].expect_set && snp[i].seen < snp[i].expect_n
        && snp[i].exp_msg[snp[i].seen] == hdr.msg && snp[i].f.line == hdr.line) begin
      h = i;
    end
  end
  if (h < 0) begin
    fail($sformatf("class R message %0d for line %h answers no snoop", hdr.msg, hdr.line));
    return;
  end
  f = snp[h].f;
  to_req = snp[h].exp_to_req[snp[h].seen];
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
  if ((hdr.msg == MSG_RECALLDATA || hdr.msg == MSG_COPYBACK) && hdr.dirty != snp[h].ans_dirty) begin
    fail($sformatf("message %0d for line %h with dirty %0d", hdr.msg, hdr.line, hdr.dirty));
  end
  for (int fl = 0; fl < cz_msg_data_flits(hdr.msg, 1'b0); fl++) begin
    if (data_flit(data, fl) != data_flit(snp[h].ans_data, fl)) begin
      fail($sformatf("message %0d for line %h: data flit %0d differs", hdr.msg, hdr.line, fl));
    end
  end
  snp[h].seen++;
  if (snp[h].seen == snp[h].expect_n) begin
    if (!snp[h].relay) cv_snoop_local++;
    snp[h].live = 0;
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
  found = 0;
  for (int i = 0; i < err_expected.size(); i++) begin
    if (!found && err_expected[i] == err) begin
      err_expected.delete(i);
      found = 1;
      cv_unexpected_logged++;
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
  cv_link_down++;
  req_q.delete();
  req_flit = 0;
  // The link drops the rest of an RSP packet that it had started to take
  a_open   = 0;
  rsp_q.delete();
  rsp_due_q.delete();
  rsp_flit = 0;
  for (int i = 0; i < FAR_TRACKERS; i++) begin
    if (far[i].live && !far[i].delivered) far[i].live = 0;
    if (far[i].live && !far[i].issued) far[i].maybe = 1;
  end
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
    if (htx[i].live) begin
      htx[i].closing = 1;
      if (htx[i].resp_done && !is_read(htx[i].kind)) begin
        htx[i].live = 0;
        reqs_done++;
      end
    end
  end
  for (int h = 0; h < MAX_NODES; h++) begin
    if (snp[h].live && snp[h].taken && !snp[h].delivered) expect_local(cz_node_t'(h));
  end
endtask

// The link trains again once the proxy agent reports closed
task automatic link_up_again();
  for (int i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
    if (htx[i].live && !htx[i].resp_done) begin
      fail($sformatf(
           "closed reported while %s of line %h still waits for the home",
           req_name(
               htx[i].kind
           ),
           htx[i].line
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
  cv_link_up_again++;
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
  drive_rin();
  drive_rsp();
endtask
