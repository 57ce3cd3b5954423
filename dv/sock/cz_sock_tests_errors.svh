// Requests the proxy home must reject, and copies given by error completions

longint unsigned req_sent[16];

function void note_requests(int s);
  for (int kind = 0; kind < 16; kind++) req_sent[kind] = env.phy.kind_heads[s][int'(SCLASS_REQ)][kind];
endfunction

function longint unsigned requests_since(int s, int kind);
  return env.phy.kind_heads[s][int'(SCLASS_REQ)][kind] - req_sent[kind];
endfunction

function bit requests_sent(int s, int kinds[$]);
  foreach (kinds[i]) if (requests_since(s, kinds[i]) == 0) return 1'b0;
  return 1'b1;
endfunction

// The far socket disables its link while the REQ heads of these kinds from
// the near one are held in the PHY, so that it drops them and answers none.
// The hold is released after the LinkDown has left, well within the 33
// cycles after which the PHY model would let a held flit pass.
task drop_behind(int near, int kinds[$], int timeout = 2000);
  int far;
  int waited;
  int held;
  far = 1 - near;
  waited = 0;
  held = 0;
  while (!requests_sent(near, kinds) && waited < timeout && held < 12) begin
    foreach (kinds[i]) if (requests_since(near, kinds[i]) > 0) env.phy.hold[near] = 1'b1;
    env.wait_cycles(1);
    waited++;
    if (env.phy.hold[near]) held++;
  end
  env.phy.hold[near] = 1'b1;
  foreach (kinds[i]) begin
    if (requests_since(near, kinds[i]) != 1) begin
      rm.error($sformatf(
               "socket %0d sent %0d REQ heads of kind %0d, expected one before socket %0d goes down",
               near,
               requests_since(
                   near, kinds[i]
               ),
               kinds[i],
               far
               ));
    end
  end

  foreach (env.side[s]) env.side[s].set_phase(PHASE_MOVING);
  env.side[far].enable_link(1'b0);
  waited = 0;
  while (env.phy.last_ctrl[far].kind != CTRL_DOWN && waited < 16) begin
    env.wait_cycles(1);
    waited++;
  end
  if (env.phy.last_ctrl[far].kind != CTRL_DOWN)
    rm.error($sformatf("socket %0d sent no LinkDown after ENABLE = 0", far));
  env.wait_cycles(2);
  env.phy.hold[near] = 1'b0;
endtask

function void expect_error_fill(int s, int t, cz_tb_op op, cz_fill_e kind, string step);
  if (!op.done || !op.got_fill || op.fill_kind != kind || !op.fill_err) begin
    rm.error($sformatf(
             "%s: socket %0d tile %0d line %h completed %0b with %s err %0b, expected %s with err",
             step,
             s,
             t,
             op.line,
             op.done,
             op.fill_kind.name(),
             op.fill_err,
             kind.name()
             ));
  end
endfunction

// A tile that kept the line of its error completion must have lost it to
// PROBE_INV by now
function void expect_flushed(int s, int t, cz_line_t line, string step);
  cz_sock_l2 l2;
  l2 = env.side[s].l2[t];
  if (l2.holds_error_copy(line)) begin
    rm.error($sformatf(
             "%s: socket %0d tile %0d still holds line %h, the %s, expected a PROBE_INV before the end left CLOSING",
             step,
             s,
             t,
             line,
             l2.error_copy_text(
                 line
             )
             ));
  end else if (l2.state_of(line) != L2_STATE_I) begin
    rm.error($sformatf(
             "%s: socket %0d tile %0d holds line %h in %s, expected I",
             step,
             s,
             t,
             line,
             l2.state_of(
                 line
             ).name()
             ));
  end else if (l2.probes_seen(line, PROBE_INV) == 0) begin
    rm.error($sformatf("%s: socket %0d tile %0d got no PROBE_INV for line %h", step, s, t, line));
  end
endfunction

task link_state_text(int s, output string text);
  cz_link_state_e state;
  logic [31:0] word;
  env.side[s].read_link(state, word);
  text = $sformatf("socket %0d LINK_STATUS.STATE reads %s", s, state.name());
endtask

// A misaligned AMOADD and an AMO of unknown operation on remote lines must
// be rejected at the proxy home: FILL_AMO with err, nothing on the link, and
// one UNEXPECTED record with MSG AMO at node K-1
task t_amo_rejected();
  cz_line_t lines[2];
  int node;
  logic [31:0] info;
  logic [31:0] causes;
  logic [31:0] expect_info;
  cz_line_t seen_line;
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  node = int'(tile_node(k, corner));
  clear_all_errors();

  foreach (lines[i]) begin
    cz_tb_op op;
    longint unsigned heads_before;
    lines[i] = new_line(1);
    heads_before = env.phy.heads[0][int'(SCLASS_REQ)];
    op = start_amo(0, 0, lines[i], i == 0 ? AMO_ADD : cz_amo_e'(13));
    // Sent as given, past the L2 model's alignment
    op.amo_dw = 1'b1;
    op.offset = i == 0 ? 6'd4 : 6'd8;
    env.wait_op(op);
    expect_error_fill(0, 0, op, FILL_AMO, $sformatf("AMO op %0d offset %0d", op.amo_op, op.offset));
    if (env.phy.heads[0][int'(SCLASS_REQ)] != heads_before) begin
      rm.error($sformatf(
               "AMO op %0d dw 1 offset %0d on remote line %h: %0d REQ packets left socket 0 (RemoteAMO %0d), expected none",
               op.amo_op,
               op.offset,
               lines[i],
               env.phy.heads[0][int'(SCLASS_REQ)] - heads_before,
               env.phy.kind_heads[0][int'(SCLASS_REQ)][REQ_AMO]
               ));
    end
  end
  env.wait_idle(20000, "rejected AMOs");

  // Both logged at node K-1, the first as the record
  expect_info = 32'h1 | 32'h2 | (32'(ERR_UNEXPECTED) << 4) | (32'(MSG_AMO) << 8) | (32'd2 << 16);
  env.side[0].read_record(node, info, seen_line);
  if (info != expect_info || seen_line != lines[0]) begin
    rm.error($sformatf(
             "socket 0 node %0d ERR_INFO %h (code %0d msg %0d count %0d) line %h, expected %h (UNEXPECTED, AMO, count 2) line %h",
             node,
             info,
             info[7:4],
             info[12:8],
             info[31:16],
             seen_line,
             expect_info,
             lines[0]
             ));
  end else begin
    rm.hit("sock_amo_rejected_logged");
  end
  env.side[0].apb.read(env.side[0].apb.REG_ERR_CAUSE, causes);
  if (causes != 32'h4)
    rm.error($sformatf("socket 0 node %0d ERR_CAUSE %h, expected 00000004", node, causes));
  env.side[0].read_irq_status(causes);
  if (causes != 32'h4) rm.error($sformatf("socket 0 IRQ_STATUS %h, expected 00000004", causes));
  env.side[1].read_irq_status(causes);
  if (causes != 32'h0)
    rm.error($sformatf("socket 1 IRQ_STATUS %h, expected 0 since no AMO may reach it", causes));
  env.finish();
endtask

// A GetS and a GetM of remote lines wait on the link when the other socket
// goes down and resets. Both tiles keep what their error completions give,
// and the flush must take both copies before the link is UP again, when a
// third tile takes both lines in M.
task t_error_copies_flushed();
  int reader;
  int writer;
  int other;
  cz_line_t x;
  cz_line_t y;
  cz_tb_op get_s;
  cz_tb_op get_m;
  string state_text;
  reader = 0;
  writer = k == 8 ? 28 : tiles - 2;
  other  = k == 8 ? 45 : tiles - 1;
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  x = new_line(1);
  y = new_line(1);
  clear_all_errors();

  note_requests(0);
  get_s = start(0, reader, OP_LOAD, x);
  get_m = start(0, writer, OP_STORE, y);
  drop_behind(0, '{int'(REQ_GETS), int'(REQ_GETM)});
  env.side[1].reset_left = 20;
  env.wait_cycles(2);
  env.side[1].rebase_home_lines();
  env.wait_op(get_s);
  env.wait_op(get_m);
  expect_error_fill(0, reader, get_s, FILL_S, "GetS waiting on the link");
  expect_error_fill(0, writer, get_m, FILL_M, "GetM waiting on the link");

  env.wait_closed(0);
  env.side[0].set_phase(PHASE_DOWN);
  link_state_text(0, state_text);
  expect_flushed(0, reader, x, state_text);
  expect_flushed(0, writer, y, state_text);
  expect_link_err(0, 1, 0, 2, 0, "after the close");

  // Socket 1 boots again and a third tile takes both lines
  env.side[1].wait_reset_done();
  env.side[1].configure(2);
  env.link_up();
  store(0, other, x, FILL_M);
  store(0, other, y, FILL_M);
  expect_flushed(0, reader, x, "after the third tile's GetM");
  expect_flushed(0, writer, y, "after the third tile's GetM");
  env.finish();
endtask

// Two tiles share a remote line and one's Upgrade waits on the link when the
// other socket disables it. The FILL_M with err is kept in M, and the
// flush's PROBE_INV finds it there with data, which is no error at the agent
// and no lost line.
task t_error_upgrade_flushed();
  int first;
  int second;
  int node;
  cz_line_t x;
  cz_tb_op upgrade;
  string state_text;
  logic [31:0] causes;
  logic [31:0] info;
  cz_line_t seen_line;
  first  = 0;
  second = tiles - 1;
  node   = int'(tile_node(k, first));
  env.boot(2);
  foreach (env.side[s]) env.side[s].irq_allowed = 1'b1;
  x = new_line(1);
  load(0, first, x, FILL_E);
  load(0, second, x, FILL_S);
  expect_state(0, first, x, L2_STATE_S, "owner after a local GetS");
  env.wait_idle(20000, "Downgrade");
  clear_all_errors();

  note_requests(0);
  upgrade = start(0, first, OP_STORE, x);
  drop_behind(0, '{int'(REQ_UPGRADE)});
  env.wait_op(upgrade);
  expect_error_fill(0, first, upgrade, FILL_M, "Upgrade waiting on the link");
  fork
    env.wait_closed(0);
    env.wait_closed(1);
  join
  foreach (env.side[s]) env.side[s].set_phase(PHASE_DOWN);
  env.wait_idle(20000, "flush of the shared line");
  link_state_text(0, state_text);
  expect_flushed(0, first, x, state_text);
  expect_state(0, second, x, L2_STATE_I, "sharer after the flush");

  // Only the link-down is logged
  env.side[0].read_irq_status(causes);
  if (causes != 32'h40) begin
    rm.error($sformatf("socket 0 IRQ_STATUS %h, expected 00000040 (LINK only)", causes));
  end
  env.side[0].read_record(node, info, seen_line);
  if (info[0]) begin
    rm.error($sformatf(
             "socket 0 node %0d ERR_INFO %h (code %0d msg %0d) line %h, expected no record",
             node,
             info,
             info[7:4],
             info[12:8],
             seen_line
             ));
  end
  expect_link_err(0, 1, 0, 1, 0, "after the flush");
  env.link_up();
  env.finish();
endtask
