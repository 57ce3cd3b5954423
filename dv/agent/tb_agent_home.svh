// Home and other-tile model of the agent testbench, written from the
// protocol specification. It plays a blocking home for every test line and
// the tiles around the one under test. Included in tb_agent.

typedef enum int {
  OWN_NONE,
  OWN_DUT,
  OWN_OTHER
} own_e;

// Transactions that other tiles start at home
typedef enum int {
  TX_GETS,
  TX_GETM,
  TX_READONCE,
  TX_RECALL,
  TX_STORE
} tx_e;

typedef struct {
  cz_msg_e msg;
  cz_node_t dst;
  cz_unit_e dunit;
  logic [TXN_W-1:0] txn;
  logic [TRK_W-1:0] trk;
  cz_grant_e grant;
} exp_t;

// Directory view of each line
own_e h_own[MAX_LINES];
bit h_dut_shr[MAX_LINES];
bit h_coarse[MAX_LINES];
int unsigned h_others[MAX_LINES];
cz_node_t h_owner_node[MAX_LINES];

// The transaction home is running on each line
bit h_busy[MAX_LINES];
bit h_wait_unblock[MAX_LINES];
bit h_amo_wait[MAX_LINES];
pkt_t h_amo[MAX_LINES];
cz_msg_e h_last_answer[MAX_LINES];
logic [TRK_W-1:0] h_trk[MAX_LINES];
exp_t h_exp[MAX_LINES][$];

// Requests from the agent waiting at home, in arrival order per line
pkt_t hq[MAX_LINES][$];
int unsigned put_pending[MAX_LINES];

// Class F sent to the agent and not yet seen as an L2 probe
int unsigned f_out[MAX_LINES];
cz_probe_e f_kind[MAX_LINES];
line_bits_t fwd_expect[MAX_LINES];
bit fwd_dirty[MAX_LINES];
bit fwd_err_expect[MAX_LINES];

// Fill state of the agent's current request, per line
bit l2_filled[MAX_LINES];
cz_fill_e l2_last_fill[MAX_LINES];

// Race covers: an Inv or Recall probing an S line whose Upgrade is
// outstanding, and an Inv or non-owner Recall taken by the agent while the
// PutAck for its writeback is already on the way
int unsigned probe_inv_upgrade[MAX_LINES];
int unsigned inv_meets_acked_wb[MAX_LINES];

// Directed-test controls
bit home_hold[MAX_LINES];
bit putack_hold[MAX_LINES];
tx_e forced_tx[MAX_LINES][$];
int data_delay;
int ack_delay;
cz_err_rec_t err_expect[$];
bit err_any_order;
logic [AGENT_ERR_SOURCES-1:0] err_meet;
longint unsigned err_reports;
longint unsigned err_reports_expected;

// With two sockets a line whose address bit SOCK_BIT differs from our
// socket is homed in the other socket, and the proxy home serves it here
function automatic bit remote_of(input int unsigned idx);
  logic [PADDR_W-1:0] addr;
  addr = {line_of(idx), 6'd0};
  return two_sockets && addr[sock_bit] != socket;
endfunction

function automatic cz_node_t home_of(input int unsigned idx);
  if (remote_of(idx)) return SOCK_HOME_NODE;
  return cz_node_t'(remap[cz_fold6(line_of(idx))]);
endfunction

function automatic cz_unit_e home_unit_of(input int unsigned idx);
  return remote_of(idx) ? UNIT_SOCK_HOME : UNIT_HOME;
endfunction

function automatic int unsigned net_delay();
  return rand_range(0, net_lat_max);
endfunction

function automatic cz_hdr_t new_hdr(input int unsigned idx, input cz_msg_e msg);
  cz_hdr_t hdr;
  hdr = '0;
  hdr.msg = msg;
  hdr.dst = DUT_NODE;
  hdr.src = home_of(idx);
  hdr.dunit = UNIT_AGENT;
  hdr.line = line_of(idx);
  return hdr;
endfunction

task automatic home_line_reset(input int unsigned idx);
  h_own[idx] = OWN_NONE;
  h_dut_shr[idx] = 1'b0;
  h_coarse[idx] = 1'b0;
  h_others[idx] = 0;
  h_busy[idx] = 1'b0;
  h_wait_unblock[idx] = 1'b0;
  h_amo_wait[idx] = 1'b0;
  h_last_answer[idx] = MSG_DATA;
  h_exp[idx].delete();
  hq[idx].delete();
  put_pending[idx] = 0;
  rsp_undelivered[idx] = 0;
  f_out[idx] = 0;
  fwd_err_expect[idx] = 1'b0;
  l2_filled[idx] = 1'b0;
  expect_fill_err[idx] = 1'b0;
  home_hold[idx] = 1'b0;
  putack_hold[idx] = 1'b0;
  forced_tx[idx].delete();
  probe_inv_upgrade[idx] = 0;
  inv_meets_acked_wb[idx] = 0;
  l2_last_fill[idx] = FILL_S;
endtask

task automatic net_init();
  for (int unsigned i = 0; i < MAX_LINES; i++) begin
    gold[i] = rand_line_data();
    l2_data[i] = '0;
    given[i] = '0;
    home_line_reset(i);
  end
  data_delay = -1;
  ack_delay = -1;
  net_probes_answered = 0;
  err_expect.delete();
  err_any_order = 1'b0;
  err_meet = '0;
  err_reports = 0;
  err_reports_expected = 0;
endtask

task automatic net_reset();
  net_streams_reset();
endtask

// A reset of the agent loses everything in flight. Memory keeps the latest
// value, so gold stays.
task automatic net_lose_state();
  for (int unsigned i = 0; i < MAX_LINES; i++) begin
    home_line_reset(i);
  end
  err_expect.delete();
  err_reports = 0;
endtask

function automatic bit net_idle();
  if (f_q.size() != 0 || r_q.size() != 0 || f_v || r_open || q_open || rr_open) begin
    return 1'b0;
  end
  for (int unsigned i = 0; i < MAX_LINES; i++) begin
    if (h_busy[i] || hq[i].size() != 0 || put_pending[i] != 0 || forced_tx[i].size() != 0) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Expected answers from the agent
task automatic expect_msg(input int unsigned idx, input cz_msg_e msg, input cz_node_t dst,
                          input cz_unit_e dunit, input cz_hdr_t cause, input cz_grant_e grant);
  exp_t e;
  e.msg = msg;
  e.dst = dst;
  e.dunit = dunit;
  e.txn = cause.txn;
  e.trk = cause.trk;
  e.grant = grant;
  h_exp[idx].push_back(e);
endtask

task automatic send_fwd(input int unsigned idx, input cz_hdr_t hdr, input cz_probe_e kind);
  f_out[idx]++;
  f_kind[idx] = kind;
  send_f(hdr, net_delay());
endtask

task automatic line_settle(input int unsigned idx);
  if (h_exp[idx].size() == 0 && !h_wait_unblock[idx] && !h_amo_wait[idx]) begin
    h_busy[idx] = 1'b0;
  end
endtask

// Another tile's transaction on a line that home is not busy with
task automatic start_other(input int unsigned idx, input tx_e kind);
  cz_hdr_t hdr;
  cz_node_t other;
  cz_unit_e unit;
  other = other_node($urandom % OTHER_TILES);
  // The requester may be the other socket's proxy agent, which takes the
  // Data and InvAck in its own unit
  unit = sock_pct != 0 && chance(sock_pct) ? UNIT_SOCK_AGENT : UNIT_AGENT;
  hdr = new_hdr(idx, MSG_INV);
  hdr.req = other;
  hdr.runit = unit;
  hdr.txn = TXN_W'($urandom);
  hdr.trk = TRK_W'($urandom);
  h_trk[idx] = hdr.trk;
  h_busy[idx] = 1'b1;
  h_wait_unblock[idx] = 1'b0;
  unique case (kind)
    TX_GETS: begin
      if (h_own[idx] == OWN_DUT) begin
        hdr.msg = MSG_FWDGETS;
        send_fwd(idx, hdr, PROBE_SHARE);
        expect_msg(idx, MSG_DATA, other, unit, hdr, GRANT_S);
        expect_msg(idx, MSG_COPYBACK, home_of(idx), home_unit_of(idx), hdr, GRANT_S);
        h_dut_shr[idx] = 1'b1;
        h_coarse[idx] = 1'b0;
        h_others[idx] = 1;
      end else if (h_own[idx] == OWN_OTHER) begin
        h_others[idx] = 2;
      end else if (h_others[idx] < 3) begin
        h_others[idx]++;
      end else begin
        h_coarse[idx] = 1'b1;
      end
      h_own[idx] = OWN_NONE;
    end
    TX_GETM: begin
      if (h_own[idx] == OWN_DUT) begin
        hdr.msg = MSG_FWDGETM;
        send_fwd(idx, hdr, PROBE_INV);
        expect_msg(idx, MSG_DATA, other, unit, hdr, GRANT_M);
      end else if (h_own[idx] == OWN_NONE && (h_dut_shr[idx] || h_coarse[idx] || chance(20))) begin
        // A coarse group can name the tile without the line
        send_fwd(idx, hdr, PROBE_INV);
        expect_msg(idx, MSG_INVACK, other, unit, hdr, GRANT_S);
      end
      h_own[idx] = OWN_OTHER;
      h_owner_node[idx] = other;
      h_dut_shr[idx] = 1'b0;
      h_coarse[idx] = 1'b0;
      h_others[idx] = 0;
    end
    TX_READONCE: begin
      if (h_own[idx] == OWN_DUT) begin
        hdr.msg = MSG_FWDREADONCE;
        hdr.req = IOP_NODE;
        hdr.runit = UNIT_IOP;
        send_fwd(idx, hdr, PROBE_READ);
        expect_msg(idx, MSG_DATA, IOP_NODE, UNIT_IOP, hdr, GRANT_S);
      end
    end
    TX_RECALL: begin
      hdr.msg = MSG_RECALL;
      hdr.runit = UNIT_AGENT;
      if (h_own[idx] == OWN_DUT) begin
        hdr.owner = 1'b1;
        send_fwd(idx, hdr, PROBE_INV);
        expect_msg(idx, MSG_RECALLDATA, home_of(idx), home_unit_of(idx), hdr, GRANT_S);
      end else if (h_own[idx] == OWN_NONE && (h_dut_shr[idx] || h_coarse[idx] || chance(20))) begin
        send_fwd(idx, hdr, PROBE_INV);
        expect_msg(idx, MSG_RECALLACK, home_of(idx), home_unit_of(idx), hdr, GRANT_S);
      end
      h_own[idx] = OWN_NONE;
      h_dut_shr[idx] = 1'b0;
      h_coarse[idx] = 1'b0;
      h_others[idx] = 0;
    end
    default: begin
      if (h_own[idx] == OWN_OTHER) begin
        gold[idx] = rand_line_data();
      end
    end
  endcase
  line_settle(idx);
endtask

function automatic tx_e random_tx();
  if (chance(recall_pct)) return TX_RECALL;
  if (chance(readonce_pct)) return TX_READONCE;
  if (chance(20)) return TX_STORE;
  return chance(50) ? TX_GETS : TX_GETM;
endfunction

// RISC-V AMO on a line held as bits: returns the old value, a word
// sign-extended, and writes the new one into the line
function automatic logic [63:0] amo_apply(input cz_hdr_t req, input logic [63:0] operand,
                                          ref line_bits_t line);
  int unsigned at;
  at = 8 * int'(req.offset);
  if (req.amo_dw) begin
    longint unsigned a;
    longint unsigned b;
    longint unsigned r;
    a = line[at+:64];
    b = operand;
    case (req.amo_op)
      AMO_SWAP: r = b;
      AMO_ADD: r = a + b;
      AMO_XOR: r = a ^ b;
      AMO_AND: r = a & b;
      AMO_OR: r = a | b;
      AMO_MIN: r = longint'(a) < longint'(b) ? a : b;
      AMO_MAX: r = longint'(a) > longint'(b) ? a : b;
      AMO_MINU: r = a < b ? a : b;
      default: r = a > b ? a : b;
    endcase
    line[at+:64] = r;
    return a;
  end else begin
    int unsigned a;
    int unsigned b;
    int unsigned r;
    a = line[at+:32];
    b = operand[31:0];
    case (req.amo_op)
      AMO_SWAP: r = b;
      AMO_ADD: r = a + b;
      AMO_XOR: r = a ^ b;
      AMO_AND: r = a & b;
      AMO_OR: r = a | b;
      AMO_MIN: r = int'(a) < int'(b) ? a : b;
      AMO_MAX: r = int'(a) > int'(b) ? a : b;
      AMO_MINU: r = a < b ? a : b;
      default: r = a > b ? a : b;
    endcase
    line[at+:32] = r;
    return longint'(int'(a));
  end
endfunction

// Home takes an AMO: every copy is recalled, the requester's included
task automatic home_take_amo(input int unsigned idx, input pkt_t pkt);
  cz_hdr_t hdr;
  hdr = new_hdr(idx, MSG_RECALL);
  hdr.trk = TRK_W'($urandom);
  h_trk[idx] = hdr.trk;
  h_busy[idx] = 1'b1;
  h_amo_wait[idx] = 1'b1;
  h_amo[idx] = pkt;
  if (h_own[idx] == OWN_DUT) begin
    hdr.owner = 1'b1;
    send_fwd(idx, hdr, PROBE_INV);
    expect_msg(idx, MSG_RECALLDATA, home_of(idx), home_unit_of(idx), hdr, GRANT_S);
  end else if (h_dut_shr[idx] || h_coarse[idx] || chance(20)) begin
    send_fwd(idx, hdr, PROBE_INV);
    expect_msg(idx, MSG_RECALLACK, home_of(idx), home_unit_of(idx), hdr, GRANT_S);
  end
  h_own[idx] = OWN_NONE;
  h_dut_shr[idx] = 1'b0;
  h_coarse[idx] = 1'b0;
  h_others[idx] = 0;
endtask

// Every recall answered: apply the AMO to memory and answer. A misaligned
// AMO, an unknown operation and a memory read error leave memory alone.
task automatic home_finish_amo(input int unsigned idx);
  cz_hdr_t req;
  cz_hdr_t rsp;
  line_bits_t result;
  bit misaligned;
  req = h_amo[idx].hdr;
  misaligned = req.amo_dw ? req.offset[2:0] != 0 : req.offset[1:0] != 0;
  rsp = new_hdr(idx, MSG_AMORESULT);
  rsp.txn = req.txn;
  rsp.trk = h_trk[idx];
  rsp.err = misaligned || req.amo_op > AMO_MAXU || chance(err_pct);
  result = '0;
  if (!rsp.err) begin
    result[63:0] = amo_apply(req, h_amo[idx].data[63:0], gold[idx]);
    expect_amo_old[idx] = result[63:0];
  end
  expect_fill_err[idx] = rsp.err;
  send_r(rsp, result, net_delay());
  rsp_undelivered[idx]++;
  h_amo_wait[idx] = 1'b0;
  line_settle(idx);
endtask

// Home serves a request or writeback from the agent
task automatic home_take_q(input int unsigned idx, input pkt_t pkt);
  cz_hdr_t req;
  cz_hdr_t rsp;
  int unsigned acks;
  int unsigned delay;
  req = pkt.hdr;
  if (req.msg == MSG_PUTE || req.msg == MSG_PUTM) begin
    if (h_own[idx] == OWN_DUT) begin
      if (req.msg == MSG_PUTM && pkt.data !== gold[idx]) begin
        fail($sformatf("PutM data of line %h differs from the latest value", req.line));
      end
      h_own[idx] = OWN_NONE;
    end
    rsp = new_hdr(idx, MSG_PUTACK);
    rsp.txn = req.txn;
    rsp.trk = TRK_W'($urandom);
    send_r(rsp, '0, net_delay());
    return;
  end
  if (req.msg == MSG_AMO) begin
    home_take_amo(idx, pkt);
    return;
  end

  rsp = new_hdr(idx, MSG_DATA);
  rsp.txn = req.txn;
  rsp.trk = TRK_W'($urandom);
  h_trk[idx] = rsp.trk;
  h_busy[idx] = 1'b1;
  h_wait_unblock[idx] = 1'b1;
  l2_filled[idx] = 1'b0;
  acks = 0;
  if (h_own[idx] == OWN_DUT) begin
    fail($sformatf("request %0d for line %h from its owner", req.msg, req.line));
  end
  if (req.msg == MSG_GETS) begin
    if (h_own[idx] == OWN_OTHER) begin
      rsp.src = h_owner_node[idx];
      rsp.grant = GRANT_S;
      h_others[idx] = 1;
    end else if (h_others[idx] > 0 || h_dut_shr[idx] || h_coarse[idx]) begin
      rsp.grant = GRANT_S;
    end else begin
      rsp.grant = GRANT_E;
    end
    if (rsp.grant == GRANT_E) begin
      h_own[idx] = OWN_DUT;
    end else begin
      h_own[idx] = OWN_NONE;
      h_dut_shr[idx] = 1'b1;
      h_coarse[idx] = h_coarse[idx] || h_others[idx] >= 3;
    end
  end else begin
    rsp.grant = GRANT_M;
    if (req.msg == MSG_UPGRADE && h_own[idx] == OWN_NONE && h_dut_shr[idx] && !h_coarse[idx]) begin
      rsp.msg = MSG_GRANT;
    end
    if (h_own[idx] == OWN_OTHER) begin
      rsp.src = h_owner_node[idx];
    end else begin
      acks = h_others[idx];
    end
    h_own[idx] = OWN_DUT;
    h_dut_shr[idx] = 1'b0;
    h_coarse[idx] = 1'b0;
    h_others[idx] = 0;
  end
  rsp.acks = ACK_W'(acks);
  rsp.err = rsp.msg == MSG_DATA && chance(err_pct);
  expect_fill_err[idx] = rsp.err;
  delay = data_delay >= 0 ? data_delay : net_delay();
  send_r(rsp, gold[idx], delay);
  rsp_undelivered[idx] += 1 + acks;

  // Acknowledgements come from the other sharers, in any order against Data
  for (int unsigned a = 0; a < acks; a++) begin
    cz_hdr_t ack;
    ack = new_hdr(idx, MSG_INVACK);
    ack.src = other_node(a);
    ack.txn = req.txn;
    ack.trk = rsp.trk;
    send_r(ack, '0, ack_delay >= 0 ? ack_delay : net_delay());
  end
endtask

task automatic net_home_step();
  pkt_t pkt;
  for (int unsigned i = 0; i < num_lines; i++) begin
    if (h_amo_wait[i] && h_exp[i].size() == 0) begin
      home_finish_amo(i);
    end
    if (h_busy[i]) begin
      continue;
    end
    if (forced_tx[i].size() > 0) begin
      start_other(i, forced_tx[i].pop_front());
    end else if (!home_hold[i] && hq[i].size() > 0 && hq[i][0].due <= cycle && chance(50)) begin
      pkt = hq[i].pop_front();
      home_take_q(i, pkt);
    end else if (generating && chance(other_pct)) begin
      start_other(i, random_tx());
    end
  end
endtask

task automatic net_step();
  net_rx_step();
  net_tx_step();
  net_home_step();
endtask

function automatic bit putack_in_flight(input int unsigned idx);
  foreach (r_q[k]) begin
    if (r_q[k].hdr.msg == MSG_PUTACK && r_q[k].hdr.line == line_of(idx)) begin
      return 1'b1;
    end
  end
  return r_open && r_cur.hdr.msg == MSG_PUTACK && r_cur.hdr.line == line_of(idx);
endfunction

// A PutAck for a line in putack_hold stays in the network
function automatic bit pkt_held(input cz_hdr_t hdr);
  int idx;
  idx = line_index(hdr.line);
  return hdr.msg == MSG_PUTACK && idx >= 0 && putack_hold[idx];
endfunction

task automatic note_f_taken(input cz_hdr_t hdr);
  int idx;
  idx = line_index(hdr.line);
  if (idx >= 0 && (hdr.msg == MSG_INV || hdr.msg == MSG_RECALL && !hdr.owner)
      && put_pending[idx] != 0 && !hq_has(idx, MSG_PUTE) && !hq_has(idx, MSG_PUTM)
      && putack_in_flight(idx)) begin
    inv_meets_acked_wb[idx]++;
  end
endtask

function automatic bit hq_has(input int unsigned idx, input cz_msg_e msg);
  for (int k = 0; k < hq[idx].size(); k++) begin
    if (hq[idx][k].hdr.msg == msg) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Class Q from the agent
task automatic net_on_q(input cz_hdr_t hdr, input line_bits_t data);
  int idx;
  pkt_t pkt;
  idx = line_index(hdr.line);
  if (idx < 0) begin
    fail($sformatf("class Q message %0d for unknown line %h", hdr.msg, hdr.line));
    return;
  end
  if (hdr.dst != home_of(idx) || hdr.dunit != home_unit_of(idx)) begin
    fail($sformatf("class Q message %0d for line %h not sent to its home", hdr.msg, hdr.line));
  end
  if (hdr.runit != UNIT_AGENT) begin
    fail($sformatf("class Q message %0d for line %h with runit %0d", hdr.msg, hdr.line,
                   hdr.runit));
  end
  unique case (hdr.msg)
    MSG_GETS, MSG_GETM, MSG_UPGRADE: begin
      if (hdr.txn >= TXN_W'(AGENT_MSHRS)) begin
        fail($sformatf("request for line %h with txn %0d", hdr.line, hdr.txn));
      end
      if (put_pending[idx] != 0) begin
        fail($sformatf("request for line %h while its writeback is pending", hdr.line));
      end
      if (!l2_out[idx]) begin
        fail($sformatf("request %0d for line %h the L2 did not ask for", hdr.msg, hdr.line));
      end else if (!(hdr.msg == MSG_GETS && l2_out_op[idx] == L2_GETS
                     || hdr.msg == MSG_GETM && l2_out_op[idx] inside {L2_GETM, L2_UPGRADE}
                     || hdr.msg == MSG_UPGRADE && l2_out_op[idx] == L2_UPGRADE)) begin
        fail($sformatf("request %0d for line %h answers L2 op %0d", hdr.msg, hdr.line,
                       l2_out_op[idx]));
      end
    end
`ifndef CZ_NO_AMO
    MSG_AMO: begin
      if (hdr.txn >= TXN_W'(AGENT_MSHRS)) begin
        fail($sformatf("AMO for line %h with txn %0d", hdr.line, hdr.txn));
      end
      if (put_pending[idx] != 0) begin
        fail($sformatf("AMO for line %h while its writeback is pending", hdr.line));
      end
      if (!l2_out[idx] || l2_out_op[idx] != L2_AMO) begin
        fail($sformatf("AMO for line %h the L2 did not ask for", hdr.line));
      end else if (hdr.amo_op != l2_amo[idx].amo_op || hdr.amo_dw != l2_amo[idx].amo_dw
                   || hdr.offset != l2_amo[idx].offset) begin
        fail($sformatf("AMO for line %h with op %0d dw %0d offset %0d, the L2 asked for %0d %0d %0d",
                       hdr.line, hdr.amo_op, hdr.amo_dw, hdr.offset, l2_amo[idx].amo_op,
                       l2_amo[idx].amo_dw, l2_amo[idx].offset));
      end else if (data[PAYLOAD_W-1:0] !== {64'd0, l2_amo[idx].data[63:0]}) begin
        fail($sformatf("AMO for line %h carries operand flit %h, the L2 sent %h", hdr.line,
                       data[PAYLOAD_W-1:0], l2_amo[idx].data[63:0]));
      end
      if (hdr.trk != '0 || hdr.req != '0 || hdr.grant != GRANT_S || hdr.acks != '0 || hdr.err
          || hdr.owner || hdr.dirty || hdr.partial) begin
        fail($sformatf("AMO for line %h sets fields it does not use", hdr.line));
      end
    end
`endif
    MSG_PUTE, MSG_PUTM: begin
      if (hdr.txn < TXN_W'(AGENT_MSHRS) || hdr.txn >= TXN_W'(AGENT_MSHRS + AGENT_WBS)) begin
        fail($sformatf("Put for line %h with txn %0d", hdr.line, hdr.txn));
      end
      if (hdr.dirty != (hdr.msg == MSG_PUTM)) begin
        fail($sformatf("Put for line %h with dirty %0d", hdr.line, hdr.dirty));
      end
      put_pending[idx]++;
    end
    default: fail($sformatf("class Q message %0d from the agent", hdr.msg));
  endcase
  pkt.hdr = hdr;
  pkt.data = data;
  pkt.due = cycle + net_delay();
  if (hdr.msg == MSG_PUTE || hdr.msg == MSG_PUTM) begin
    pkt.due = cycle + rand_range(0, put_delay_max);
  end
  hq[idx].push_back(pkt);
endtask

// Class R from the agent
task automatic net_on_r(input cz_hdr_t hdr, input line_bits_t data);
  int idx;
  int found;
  exp_t e;
  idx = line_index(hdr.line);
  if (idx < 0) begin
    fail($sformatf("class R message %0d for unknown line %h", hdr.msg, hdr.line));
    return;
  end
  if (hdr.msg == MSG_UNBLOCK) begin
    if (!h_busy[idx] || !h_wait_unblock[idx]) begin
      fail($sformatf("Unblock for line %h without a request at home", hdr.line));
    end else if (!l2_filled[idx]) begin
      fail($sformatf("Unblock for line %h before the L2 took the fill", hdr.line));
    end
    if (hdr.dst != home_of(idx) || hdr.dunit != home_unit_of(idx) || hdr.trk != h_trk[idx]) begin
      fail($sformatf("Unblock for line %h with dst %0d unit %0d trk %0d", hdr.line, hdr.dst,
                     hdr.dunit, hdr.trk));
    end
    h_wait_unblock[idx] = 1'b0;
    line_settle(idx);
    return;
  end
  found = -1;
  for (int k = 0; k < h_exp[idx].size(); k++) begin
    if (found < 0 && h_exp[idx][k].msg == hdr.msg) begin
      found = k;
    end
  end
  if (found < 0) begin
    fail($sformatf("unexpected class R message %0d for line %h", hdr.msg, hdr.line));
    return;
  end
  e = h_exp[idx][found];
  h_exp[idx].delete(found);
  h_last_answer[idx] = hdr.msg;
  if (hdr.dst != e.dst || hdr.dunit != e.dunit || hdr.trk != e.trk) begin
    fail($sformatf("message %0d for line %h with dst %0d unit %0d trk %0d", hdr.msg, hdr.line,
                   hdr.dst, hdr.dunit, hdr.trk));
  end
  if (hdr.err != (fwd_err_expect[idx] && hdr.msg == MSG_DATA)) begin
    fail($sformatf("message %0d for line %h with err %0d", hdr.msg, hdr.line, hdr.err));
  end
  if ((hdr.msg == MSG_DATA || hdr.msg == MSG_INVACK) && hdr.txn != e.txn) begin
    fail($sformatf("message %0d for line %h with txn %0d", hdr.msg, hdr.line, hdr.txn));
  end
  if (hdr.msg == MSG_DATA && (hdr.grant != e.grant || hdr.acks != '0)) begin
    fail($sformatf("Data for line %h with grant %0d acks %0d", hdr.line, hdr.grant, hdr.acks));
  end
  if (cz_msg_data_flits(hdr.msg, 1'b0) != 0
      && data !== (fwd_err_expect[idx] ? line_bits_t'(0) : fwd_expect[idx])) begin
    fail($sformatf("message %0d for line %h carries the wrong data", hdr.msg, hdr.line));
  end
  if ((hdr.msg == MSG_COPYBACK || hdr.msg == MSG_RECALLDATA) && hdr.dirty != fwd_dirty[idx]) begin
    fail($sformatf("message %0d for line %h with dirty %0d", hdr.msg, hdr.line, hdr.dirty));
  end
  net_probes_answered++;
  line_settle(idx);
endtask

// Class R packet handed to the agent
task automatic net_delivered_r(input cz_hdr_t hdr);
  int idx;
  idx = line_index(hdr.line);
  if (hdr.msg == MSG_PUTACK && idx >= 0 && put_pending[idx] > 0) begin
    put_pending[idx]--;
  end
  if (hdr.msg inside {MSG_DATA, MSG_GRANT, MSG_INVACK, MSG_AMORESULT} && idx >= 0
      && rsp_undelivered[idx] > 0) begin
    rsp_undelivered[idx]--;
  end
endtask

// Hooks from the L2 model
task automatic fill_done_hook(input int idx, input cz_fill_e kind);
  l2_last_fill[idx] = kind;
  if (kind != FILL_AMO) begin
    l2_filled[idx] = 1'b1;
  end
endtask

task automatic probe_hook(input int idx, input cz_probe_e kind, input cz_l2_state_e state);
  if (idx < 0) begin
    fail("probe for an unknown line");
    return;
  end
  if (f_out[idx] == 0) begin
    fail($sformatf("probe of line %h without a class F message", line_of(idx)));
    return;
  end
  if (kind != f_kind[idx]) begin
    fail($sformatf("probe kind %0d for line %h, expected %0d", kind, line_of(idx), f_kind[idx]));
  end
  f_out[idx]--;
  if (kind == PROBE_INV && state == L2_STATE_S && l2_out[idx] && l2_out_op[idx] == L2_UPGRADE) begin
    probe_inv_upgrade[idx]++;
  end
  // The L2 or the writeback buffer that took its eviction holds the answer
  fwd_expect[idx] = given[idx];
  fwd_dirty[idx] = state == L2_STATE_M || (state != L2_STATE_E && given_dirty[idx]);
endtask

task automatic check_err_report(input cz_err_rec_t rec);
  cz_err_rec_t want;
  err_reports++;
  if (err_expect.size() == 0) begin
    fail($sformatf("error report code %0d msg %0d line %h", rec.code, rec.msg, rec.line));
    return;
  end

  // Reports of one cycle come from different sources in no set order
  if (err_any_order) begin
    foreach (err_expect[i]) begin
      if (err_expect[i] === rec) begin
        err_expect.delete(i);
        return;
      end
    end
    fail($sformatf("error report code %0d msg %0d line %h not expected", rec.code, rec.msg,
                   rec.line));
    return;
  end

  want = err_expect.pop_front();
  if (rec !== want) begin
    fail($sformatf("error report code %0d msg %0d line %h, expected msg %0d line %h", rec.code,
                   rec.msg, rec.line, want.msg, want.line));
  end
endtask

task automatic final_checks();
  if (!net_idle() || l2_out_count != 0) begin
    fail("traffic left open at the end");
  end
  if (err_expect.size() != 0) begin
    fail($sformatf("%0d expected error reports missing", err_expect.size()));
    foreach (err_expect[i]) begin
      $display("missing error report msg %0d line %h", err_expect[i].msg, err_expect[i].line);
    end
  end
  if (err_reports_expected != 0 && err_reports != err_reports_expected) begin
    fail($sformatf("%0d error reports counted, %0d expected", err_reports, err_reports_expected));
  end
  for (int unsigned i = 0; i < num_lines; i++) begin
    if (f_out[i] != 0) begin
      fail($sformatf("class F message for line %h never probed", line_of(i)));
    end
  end
endtask
