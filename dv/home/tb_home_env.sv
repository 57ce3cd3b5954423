// Home slice testbench: the slice against modelled agents, a modelled
// memory bridge and an unordered network with random delays. The agent and
// bridge models follow the coherence protocol specification, and a checker
// watches single ownership, data values, acknowledgement counts and the
// completion of every request. Node 0 also hosts a modelled I/O port, and
// the AMO results are checked against the testbench's own AMO model. With
// two sockets the other socket is one more agent, REMOTE, reached through
// the proxy agent's unit at node K-1 beside that tile's own agent.
module tb_home_env #(
    parameter int unsigned DIR_SETS = 64
) ();
  import cz_pkg::*;
  import tb_home_pkg::*;

  localparam int unsigned K = 8;
  localparam cz_node_t HOME = cz_node_t'(6'd27);
  localparam int unsigned SET_W = $clog2(DIR_SETS);
  localparam int unsigned MAX_LINES = 256;
  localparam cz_node_t IOP = cz_node_t'(6'd0);
  // Agent numbers are nodes, and REMOTE is the other socket
  localparam int REMOTE = MAX_NODES;
  localparam int AGENTS = MAX_NODES + 1;
  localparam cz_node_t SOCK = cz_node_t'(K - 1);

  typedef enum int {
    COPY_I,
    COPY_S,
    COPY_E,
    COPY_M
  } copy_e;

  typedef enum int {
    PEND_NONE,
    PEND_GETS,
    PEND_GETM,
    PEND_UPGRADE,
    PEND_AMO
  } pend_e;

  typedef enum int {
    IOP_NONE,
    IOP_READ,
    IOP_WRITE
  } iop_e;

  typedef enum int {
    WB_NONE,
    WB_E,
    WB_M,
    WB_SERVED
  } wb_e;

  typedef struct {
    copy_e       copy;
    int unsigned val;
    pend_e       pend;
    logic        have;
    logic        granted;
    cz_grant_e   grant;
    int unsigned dval;
    logic        derr;
    int          acks;
    logic [TRK_W-1:0] trk;
    wb_e         wb;
    int unsigned wbval;
    longint      since;
    logic        amo_err;
    logic [63:0] amo_old;
    // The give-up in the writeback buffer is the other socket's Downgrade
    logic        down;
  } agent_line_t;

  // Settings
  string       test_name;
  int          gap_pct;
  int          ready_pct;
  int unsigned delay_max;
  longint      max_cycles;
  int unsigned num_ops;
  int unsigned num_nodes;
  int unsigned num_lines;
  int unsigned num_sets;
  int unsigned outstanding_max;
  int unsigned stall_pct;
  int unsigned amo_pct;
  int unsigned remote_pct;
  logic        trace;

  logic        clk;
  logic        rst_n;
  longint      cycle;
  logic [MAX_NODES-1:0] live;

  logic        rxq_valid;
  logic        rxq_ready;
  cz_flit_t    rxq_flit;
  logic        rxr_valid;
  logic        rxr_ready;
  cz_flit_t    rxr_flit;
  logic        txf_valid;
  logic        txf_ready;
  cz_flit_t    txf_flit;
  logic        txr_valid;
  logic        txr_ready;
  cz_flit_t    txr_flit;
  logic        err_valid;
  cz_err_rec_t err;
  logic        sbe;
  logic        q_idle;
  logic        r_idle;
  logic        q_head_offer;
  logic        r_head_offer;
  int          sink_ready_pct;
  logic        in_order;
  logic [MAX_NODES-1:0] dead_mask;
  logic        two_sockets;
  logic [5:0]  sock_bit;
  logic        socket;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 80;
    if (!$value$plusargs("DELAY_MAX=%d", delay_max)) delay_max = 20;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 2000;
    if (!$value$plusargs("NODES=%d", num_nodes)) num_nodes = 8;
    if (!$value$plusargs("LINES=%d", num_lines)) num_lines = 24;
    if (!$value$plusargs("SETS=%d", num_sets)) num_sets = 4;
    if (!$value$plusargs("OUTSTANDING=%d", outstanding_max)) outstanding_max = 4;
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("AMO_PCT=%d", amo_pct)) amo_pct = 0;
    trace = $test$plusargs("TRACE");
    sink_ready_pct = ready_pct;
    in_order = 1'b0;
    live = '1;
    if ($value$plusargs("DEAD=%h", dead_mask)) live = ~dead_mask;
    two_sockets = $test$plusargs("SOCKETS=2");
    if (!$value$plusargs("SOCK_BIT=%d", sock_bit)) sock_bit = 6'd47;
    if (!$value$plusargs("SOCKET=%d", socket)) socket = 1'b0;
    if (!$value$plusargs("DOWNGRADE_PCT=%d", remote_pct)) remote_pct = 30;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: test still running after %0d cycles", cycle);
    end
  end

  cz_home #(
      .K       (K),
      .DIR_SETS(DIR_SETS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_node     (HOME),
      .i_live       (live),
      .i_two_sockets(two_sockets),
      .i_sock_bit   (sock_bit),
      .i_socket     (socket),
      .i_rxq_valid  (rxq_valid),
      .o_rxq_ready(rxq_ready),
      .i_rxq_flit (rxq_flit),
      .i_rxr_valid(rxr_valid),
      .o_rxr_ready(rxr_ready),
      .i_rxr_flit (rxr_flit),
      .o_txf_valid(txf_valid),
      .i_txf_ready(txf_ready),
      .o_txf_flit (txf_flit),
      .o_txr_valid(txr_valid),
      .i_txr_ready(txr_ready),
      .o_txr_flit (txr_flit),
      .o_err_valid(err_valid),
      .o_err      (err),
      .o_sbe      (sbe),

      // A slice has no link.
      // verilator lint_off PINCONNECTEMPTY
      .i_link('0),
      .o_link()
      // verilator lint_on PINCONNECTEMPTY
  );

  tb_home_src u_q (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_now       (cycle),
      .i_gap_pct   (gap_pct),
      .i_in_order  (in_order),
      .o_valid     (rxq_valid),
      .i_ready     (rxq_ready),
      .o_flit      (rxq_flit),
      .o_idle      (q_idle),
      .o_head_offer(q_head_offer)
  );

  tb_home_src u_r (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_now       (cycle),
      .i_gap_pct   (gap_pct),
      .i_in_order  (in_order),
      .o_valid     (rxr_valid),
      .i_ready     (rxr_ready),
      .o_flit      (rxr_flit),
      .o_idle      (r_idle),
      .o_head_offer(r_head_offer)
  );

  tb_home_sink u_f (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ready_pct(sink_ready_pct),
      .i_valid    (txf_valid),
      .o_ready    (txf_ready),
      .i_flit     (txf_flit)
  );

  tb_home_sink u_rs (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ready_pct(sink_ready_pct),
      .i_valid    (txr_valid),
      .o_ready    (txr_ready),
      .i_flit     (txr_flit)
  );

  // World state
  cz_line_t     lines[$];
  int           nodes[$];
  agent_line_t  ag[AGENTS][MAX_LINES];
  int unsigned  gold[MAX_LINES];
  int unsigned  mem[MAX_LINES];
  int unsigned  mem_busy[MAX_LINES];
  int unsigned  outstanding[AGENTS];
  msg_c         to_agent[$];
  msg_c         to_mem[$];
  int           line_index[cz_line_t];
  longint       hold_until[AGENTS];
  longint       copyback_hold;
  cz_err_rec_t  errors_seen[$];
  int unsigned  sbe_seen;
  int unsigned  ops_issued;
  int unsigned  ops_done;
  int unsigned  err_fills;
  int unsigned  stale_puts;

  // Line contents that are not a plain version pattern (after an AMO or a
  // partial write), by line index and version
  line_data_t   custom[longint];
  int unsigned  custom_vers[MAX_LINES][$];
  // I/O port at node 0
  iop_e         iop_pend[MAX_LINES];
  logic         iop_err[MAX_LINES];
  int unsigned  iop_ver[MAX_LINES];
  // Memory errors injected on the next read or write of a line
  logic         mem_rd_err[MAX_LINES];
  logic         mem_wr_err[MAX_LINES];
  int unsigned  amo_done;
  int unsigned  dma_done;
  int unsigned  partial_writes;
  // A line with an AMO or DMA request in flight takes no other request in
  // random traffic, so the model knows the value each one starts from
  logic         line_locked[MAX_LINES];
  // Lines whose owner may answer its Recall without data
  logic         lost_ok[MAX_LINES];
  // Memory may take values the model never named (AMOs racing on one line)
  logic         loose_mem = 1'b0;
  logic         amo_recalls[MAX_LINES];
  // The other socket lost its copies in a reset, so it answers a forward
  // or an owner Recall of the line with NoCopy
  logic         remote_lost[MAX_LINES];
  int unsigned  nocopies;
  // The one F message to the other socket that home waits on
  int           remote_f_line = -1;
  cz_msg_e      remote_f_msg;
  int unsigned  remote_f_sent;
  int unsigned  remote_reqs;
  int unsigned  downgrades;

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Node and unit of an agent number
  function automatic cz_node_t node_of(input int n);
    return n == REMOTE ? SOCK : cz_node_t'(n);
  endfunction

  function automatic cz_unit_e unit_of(input int n);
    return n == REMOTE ? UNIT_SOCK_AGENT : UNIT_AGENT;
  endfunction

  function automatic logic is_live(input int n);
    return n == REMOTE || live[n];
  endfunction

  function automatic longint due_in();
    return cycle + longint'(rand_range(1, delay_max));
  endfunction

  // Lines of a chosen set: the low line bits select the set
  function automatic cz_line_t line_in_set(input int unsigned set, input int unsigned n);
    cz_line_t line;
    line = cz_line_t'({$urandom, $urandom});
    line[SET_W-1:0] = SET_W'(set);
    line[SET_W+:8] = 8'(n);
    // Lines homed in this socket
    if (two_sockets) line[sock_bit-OFFSET_W] = socket;
    return line;
  endfunction

  function automatic void add_line(input cz_line_t line);
    line_index[line] = lines.size();
    gold[lines.size()] = 0;
    mem[lines.size()] = 0;
    mem_busy[lines.size()] = 0;
    custom_vers[lines.size()].delete();
    lines.push_back(line);
  endfunction

  // Contents of a version of a line, and the version that some data is
  // (-1 when it is none of them)
  function automatic line_data_t line_value(input int l, input int unsigned v);
    longint key;
    key = (longint'(l) << 32) | longint'(v);
    if (custom.exists(key)) return custom[key];
    return line_data(lines[l], v);
  endfunction

  // AMOs can bring a line back to the contents of an earlier version (an
  // XOR and then an AND that clears the bits it set, or a word AMO that
  // leaves a zero in the version word). Data equal to the line's last
  // version is taken as that version, since the two cannot be told apart.
  function automatic int find_version(input int l, input line_data_t data);
    if (line_value(l, gold[l]) == data) return int'(gold[l]);
    if (line_value(l, data_version(data)) == data) return int'(data_version(data));
    foreach (custom_vers[l][i]) begin
      if (line_value(l, custom_vers[l][i]) == data) return int'(custom_vers[l][i]);
    end
    return -1;
  endfunction

  function automatic void set_custom(input int l, input int unsigned v, input line_data_t data);
    custom[(longint'(l) << 32) | longint'(v)] = data;
    custom_vers[l].push_back(v);
  endfunction

  function automatic void reset_world();
    copyback_hold = 0;
    for (int n = 0; n < AGENTS; n++) begin
      outstanding[n] = 0;
      hold_until[n] = 0;
      for (int l = 0; l < int'(MAX_LINES); l++) begin
        ag[n][l] = '{
            copy: COPY_I,
            val: 0,
            pend: PEND_NONE,
            have: 1'b0,
            granted: 1'b0,
            grant: GRANT_S,
            dval: 0,
            derr: 1'b0,
            acks: 0,
            trk: '0,
            wb: WB_NONE,
            wbval: 0,
            since: 0,
            amo_err: 1'b0,
            amo_old: '0,
            down: 1'b0
        };
      end
    end
    for (int l = 0; l < int'(MAX_LINES); l++) begin
      mem_busy[l] = 0;
      iop_pend[l] = IOP_NONE;
      iop_err[l] = 1'b0;
      mem_rd_err[l] = 1'b0;
      mem_wr_err[l] = 1'b0;
      line_locked[l] = 1'b0;
      lost_ok[l] = 1'b0;
      remote_lost[l] = 1'b0;
    end
    remote_f_line = -1;
    to_agent.delete();
    to_mem.delete();
    u_q.clear();
    u_r.clear();
  endfunction

  // Message helpers
  function automatic cz_hdr_t hdr_of(input cz_msg_e msg, input cz_node_t dst,
                                     input cz_node_t src, input cz_line_t line);
    cz_hdr_t hdr;
    hdr = '0;
    hdr.msg = msg;
    hdr.dst = dst;
    hdr.src = src;
    hdr.line = line;
    hdr.txn = TXN_W'(line_index[line]);
    return hdr;
  endfunction

  // Every request of the model names its line index as txn, so a reply is
  // matched to its request by line. The compare uses !== so that an unknown
  // txn fails.
  function automatic void check_txn(input cz_hdr_t h, input int l);
    if (h.txn !== TXN_W'(l)) begin
      fail($sformatf("node %0d: %s for %h carries txn %h, the request has %h", h.dst,
                     h.msg.name(), h.line, h.txn, TXN_W'(l)));
    end
  endfunction

  // Requests and responses to home go through the two input streams, with
  // a node's requests held back while a test asks for it
  function automatic void send_home_q(input cz_hdr_t hdr, input line_data_t data);
    int who;
    longint due;
    msg_c m;
    due = due_in();
    who = hdr.runit == UNIT_SOCK_AGENT ? REMOTE : int'(hdr.src);
    if (hold_until[who] > due) due = hold_until[who];
    m = new(hdr, data, due);
    u_q.post(m);
  endfunction

  function automatic void send_home_r(input cz_hdr_t hdr, input line_data_t data);
    msg_c m;
    longint due;
    hdr.dunit = UNIT_HOME;
    due = due_in();
    if (hdr.msg == MSG_COPYBACK && copyback_hold > due) due = copyback_hold;
    m = new(hdr, data, due);
    u_r.post(m);
  endfunction

  function automatic void send_agent(input cz_hdr_t hdr, input line_data_t data);
    msg_c m;
    m = new(hdr, data, due_in());
    to_agent.push_back(m);
  endfunction

  // Ownership check after every change of an agent's copy
  function automatic void check_line(input int l);
    int owners;
    int sharers;
    owners  = 0;
    sharers = 0;
    foreach (nodes[i]) begin
      if (ag[nodes[i]][l].copy == COPY_E || ag[nodes[i]][l].copy == COPY_M) owners++;
      if (ag[nodes[i]][l].copy == COPY_S) sharers++;
    end
    if (owners > 1 || (owners == 1 && sharers != 0)) begin
      fail($sformatf("line %h: %0d owners and %0d sharers", lines[l], owners, sharers));
    end
  endfunction

  // Agent requests
  function automatic void issue(input int n, input int l, input cz_msg_e msg);
    cz_hdr_t hdr;
    hdr = hdr_of(msg, HOME, node_of(n), lines[l]);
    hdr.runit = unit_of(n);
    unique case (msg)
      MSG_GETS: ag[n][l].pend = PEND_GETS;
      MSG_GETM: ag[n][l].pend = PEND_GETM;
      MSG_UPGRADE: ag[n][l].pend = PEND_UPGRADE;
      MSG_PUTE: begin
        ag[n][l].wb = WB_E;
        ag[n][l].wbval = ag[n][l].val;
        ag[n][l].copy = COPY_I;
      end
      MSG_PUTM: begin
        ag[n][l].wb = WB_M;
        ag[n][l].wbval = ag[n][l].val;
        ag[n][l].copy = COPY_I;
      end
      MSG_DOWNGRADE: begin
        // The socket keeps an S copy, and the buffer holds the line until
        // PutAck. Dirty data travels with it.
        hdr.partial = ag[n][l].copy == COPY_M;
        hdr.dirty = hdr.partial;
        ag[n][l].wb = ag[n][l].copy == COPY_M ? WB_M : WB_E;
        ag[n][l].down = 1'b1;
        ag[n][l].wbval = ag[n][l].val;
        ag[n][l].copy = COPY_S;
      end
      default: ;
    endcase
    if (ag[n][l].pend != PEND_NONE) begin
      ag[n][l].have = 1'b0;
      ag[n][l].granted = 1'b0;
      ag[n][l].acks = 0;
      ag[n][l].derr = 1'b0;
      ag[n][l].since = cycle;
    end
    outstanding[n]++;
    ops_issued++;
    send_home_q(hdr, line_value(l, ag[n][l].wbval));
  endfunction

  // One random step of one agent
  function automatic void agent_step(input int n);
    int l;
    agent_line_t a;
    if (outstanding[n] >= outstanding_max || !is_live(n)) return;
    l = $urandom % lines.size();
    a = ag[n][l];
    if (a.pend != PEND_NONE || a.wb != WB_NONE || line_locked[l]) return;
    if (amo_pct != 0 && chance(amo_pct)) begin
      random_amo_dma(n, l);
      return;
    end
    unique case (a.copy)
      COPY_I: issue(n, l, chance(50) ? MSG_GETS : MSG_GETM);
      COPY_S: begin
        if (chance(40)) begin
          issue(n, l, MSG_UPGRADE);
        end else if (chance(30)) begin
          ag[n][l].copy = COPY_I;
        end
      end
      COPY_E, COPY_M: begin
        if (chance(50)) begin
          ag[n][l].copy = COPY_M;
          gold[l]++;
          ag[n][l].val = gold[l];
        end else if (n == REMOTE && chance(remote_pct)) begin
          issue(n, l, MSG_DOWNGRADE);
        end else begin
          issue(n, l, a.copy == COPY_E ? MSG_PUTE : MSG_PUTM);
        end
      end
    endcase
  endfunction

  // An AMO from n, or a DMA request, on a line with nothing else in flight
  function automatic void random_amo_dma(input int n, input int l);
    logic dw;
    logic [5:0] offset;
    foreach (nodes[i]) begin
      if (ag[nodes[i]][l].pend != PEND_NONE || ag[nodes[i]][l].wb != WB_NONE) return;
    end
    if (iop_pend[l] != IOP_NONE) return;
    if (chance(50)) begin
      dw = chance(50);
      offset = dw ? 6'(8 * ($urandom % 8)) : 6'(4 * ($urandom % 16));
      if (chance(5)) begin
        amo_issue(n, l, AMO_ADD, dw, offset | 6'd2, 64'd1, 1'b1, 1'b1);
      end else begin
        amo_issue(n, l, cz_amo_e'($urandom % 9), dw, offset, {$urandom, $urandom}, 1'b0, 1'b0);
      end
    end else if (chance(40)) begin
      iop_read(l, 1'b0);
    end else if (chance(50)) begin
      iop_write(l, '1, 1'b0);
    end else begin
      iop_write(l, {$urandom, $urandom}, 1'b0);
    end
  endfunction

  // Fill: all data and acknowledgements are in
  function automatic void try_fill(input int n, input int l);
    agent_line_t a;
    cz_hdr_t hdr;
    a = ag[n][l];
    if (a.pend == PEND_NONE || !a.have || a.acks != 0) return;
    if (a.pend == PEND_GETS) begin
      if (a.grant == GRANT_M) fail($sformatf("GetS of %h granted M", lines[l]));
      ag[n][l].copy = a.grant == GRANT_E ? COPY_E : COPY_S;
      ag[n][l].val = a.dval;
    end else if (!a.granted) begin
      if (a.grant != GRANT_M) fail($sformatf("GetM or Upgrade of %h not granted M", lines[l]));
      ag[n][l].copy = COPY_M;
      ag[n][l].val = a.dval;
    end else begin
      if (a.copy != COPY_S) fail($sformatf("node %0d: Grant for %h without an S copy", n, lines[l]));
      ag[n][l].copy = COPY_M;
    end
    if (!a.derr && ag[n][l].val != gold[l]) begin
      fail($sformatf("node %0d line %h: filled version %0d, last store %0d", n, lines[l],
                     ag[n][l].val, gold[l]));
    end
    if (a.derr) begin
      err_fills++;
      ag[n][l].val = gold[l];
    end
    ag[n][l].pend = PEND_NONE;
    ag[n][l].have = 1'b0;
    outstanding[n]--;
    ops_done++;
    check_line(l);
    hdr = hdr_of(MSG_UNBLOCK, HOME, node_of(n), lines[l]);
    hdr.trk = a.trk;
    send_home_r(hdr, '0);
  endfunction

  // Messages delivered to an agent
  function automatic void agent_take(input msg_c m);
    cz_hdr_t h;
    int n;
    cz_node_t self;
    int l;
    agent_line_t a;
    cz_hdr_t out;
    int unsigned value;
    logic dirty;
    logic owned;
    logic from_wb;
    h = m.hdr;
    n = h.dst;
    self = h.dst;
    if (!line_index.exists(h.line)) begin
      fail($sformatf("message for unknown line %h", h.line));
      return;
    end
    l = line_index[h.line];
    if (h.dunit == UNIT_IOP) begin
      iop_take(m);
      return;
    end
    if (h.dunit == UNIT_SOCK_AGENT && two_sockets && h.dst == SOCK) begin
      n = REMOTE;
    end else if (h.dunit != UNIT_AGENT) begin
      fail($sformatf("%s for %h with dunit %0d to node %0d", h.msg.name(), h.line, h.dunit, h.dst));
    end
    a = ag[n][l];
    if (!is_live(n)) fail($sformatf("%s for %h sent to dead node %0d", h.msg.name(), h.line, n));
    owned = a.copy == COPY_E || a.copy == COPY_M;
    from_wb = !owned && (a.wb == WB_E || a.wb == WB_M);
    unique case (h.msg)
      MSG_FWDGETS, MSG_FWDGETM: begin
        if (owned) begin
          value = a.val;
          dirty = a.copy == COPY_M;
          ag[n][l].copy = h.msg == MSG_FWDGETS ? COPY_S : COPY_I;
        end else if (from_wb) begin
          // A Downgrade's buffer serves it, and a FwdGetM also takes the
          // socket's S copy
          value = a.wbval;
          dirty = a.wb == WB_M;
          ag[n][l].wb = WB_SERVED;
          if (h.msg == MSG_FWDGETM) ag[n][l].copy = COPY_I;
        end else if (n == REMOTE && remote_lost[l]) begin
          nocopy(h, l);
          return;
        end else begin
          fail($sformatf("node %0d: %s for %h without an owned copy", n, h.msg.name(), h.line));
          return;
        end
        out = hdr_of(MSG_DATA, h.req, self, h.line);
        out.dunit = h.runit;
        out.txn = h.txn;
        out.trk = h.trk;
        out.grant = h.msg == MSG_FWDGETS ? GRANT_S : GRANT_M;
        send_agent(out, line_value(l, value));
        if (h.msg == MSG_FWDGETS) begin
          out = hdr_of(MSG_COPYBACK, HOME, self, h.line);
          out.trk = h.trk;
          out.dirty = dirty;
          send_home_r(out, line_value(l, value));
        end
        check_line(l);
      end
      MSG_FWDREADONCE: begin
        // The owner sends the line to the I/O port and keeps its state
        if (owned) value = a.val;
        else if (from_wb) value = a.wbval;
        else if (n == REMOTE && remote_lost[l]) begin
          nocopy(h, l);
          return;
        end else begin
          fail($sformatf("node %0d: FwdReadOnce for %h without an owned copy", n, h.line));
          return;
        end
        if (h.req != IOP || h.runit != UNIT_IOP) begin
          fail($sformatf("FwdReadOnce for %h names node %0d unit %0d", h.line, h.req, h.runit));
        end
        out = hdr_of(MSG_DATA, h.req, self, h.line);
        out.dunit = h.runit;
        out.txn = h.txn;
        out.trk = h.trk;
        send_agent(out, line_value(l, value));
      end
      MSG_AMORESULT: begin
        logic [63:0] got;
        if (a.pend != PEND_AMO) begin
          fail($sformatf("node %0d: unexpected AmoResult for %h", n, h.line));
          return;
        end
        check_txn(h, l);
        got = m.data[63:0];
        // Every copy was recalled before the result left home
        if (amo_recalls[l]) begin
          foreach (nodes[i]) begin
            if (ag[nodes[i]][l].copy != COPY_I) begin
              fail($sformatf("AmoResult for %h while node %0d still holds a copy", h.line, nodes[i]));
            end
          end
        end
        if (h.err != a.amo_err) begin
          fail($sformatf("node %0d: AmoResult for %h with err %0d, expected %0d", n, h.line,
                         h.err, a.amo_err));
        end else if (!h.err && got != a.amo_old) begin
          fail($sformatf("node %0d: AmoResult for %h returned %h, expected %h", n, h.line, got,
                         a.amo_old));
        end
        ag[n][l].pend = PEND_NONE;
        line_locked[l] = 1'b0;
        outstanding[n]--;
        ops_done++;
        amo_done++;
      end
      MSG_INV: begin
        if (owned) fail($sformatf("node %0d: Inv for %h while owner", n, h.line));
        if ((a.wb == WB_E || a.wb == WB_M) && !a.down) begin
          fail($sformatf("node %0d: Inv to a writeback owner", n));
        end
        if (h.req == self && h.runit == unit_of(n)) begin
          fail($sformatf("node %0d: Inv to the requester of %h", n, h.line));
        end
        ag[n][l].copy = COPY_I;
        out = hdr_of(MSG_INVACK, h.req, self, h.line);
        out.dunit = h.runit;
        out.txn = h.txn;
        send_agent(out, '0);
      end
      MSG_RECALL: begin
        if (h.owner) begin
          if (owned) begin
            value = a.val;
            dirty = a.copy == COPY_M;
            ag[n][l].copy = COPY_I;
          end else if (from_wb) begin
            value = a.wbval;
            dirty = a.wb == WB_M;
            ag[n][l].wb = WB_SERVED;
            ag[n][l].copy = COPY_I;
          end else if (n == REMOTE && remote_lost[l]) begin
            nocopy(h, l);
            return;
          end else if (lost_ok[l]) begin
            // The excluded case of an owner with no data anywhere
            out = hdr_of(MSG_RECALLACK, HOME, self, h.line);
            out.trk = h.trk;
            send_home_r(out, '0);
            return;
          end else begin
            fail($sformatf("node %0d: owner Recall for %h without an owned copy", n, h.line));
            return;
          end
          out = hdr_of(MSG_RECALLDATA, HOME, self, h.line);
          out.trk = h.trk;
          out.dirty = dirty;
          send_home_r(out, line_value(l, value));
        end else begin
          if (owned) fail($sformatf("node %0d: sharer Recall for %h while owner", n, h.line));
          ag[n][l].copy = COPY_I;
          out = hdr_of(MSG_RECALLACK, HOME, self, h.line);
          out.trk = h.trk;
          send_home_r(out, '0);
        end
      end
      MSG_DATA: begin
        if (a.pend == PEND_NONE || a.have) begin
          fail($sformatf("node %0d: unexpected Data for %h", n, h.line));
          return;
        end
        check_txn(h, l);
        value = find_version(l, m.data);
        if (!h.err && int'(value) < 0) fail($sformatf("node %0d: Data for %h corrupt", n, h.line));
        ag[n][l].have = 1'b1;
        ag[n][l].granted = 1'b0;
        ag[n][l].grant = h.grant;
        ag[n][l].dval = int'(value) < 0 ? 0 : value;
        ag[n][l].derr = h.err;
        ag[n][l].acks = a.acks + int'(h.acks);
        ag[n][l].trk = h.trk;
        try_fill(n, l);
      end
      MSG_GRANT: begin
        if (a.pend != PEND_UPGRADE || a.have) begin
          fail($sformatf("node %0d: unexpected Grant for %h", n, h.line));
          return;
        end
        check_txn(h, l);
        ag[n][l].have = 1'b1;
        ag[n][l].granted = 1'b1;
        ag[n][l].grant = GRANT_M;
        ag[n][l].acks = a.acks + int'(h.acks);
        ag[n][l].trk = h.trk;
        try_fill(n, l);
      end
      MSG_INVACK: begin
        if (a.pend != PEND_GETM && a.pend != PEND_UPGRADE) begin
          fail($sformatf("node %0d: InvAck for %h without a write pending (acks counted short)",
                         n, h.line));
          return;
        end
        check_txn(h, l);
        ag[n][l].acks = a.acks - 1;
        try_fill(n, l);
      end
      MSG_PUTACK: begin
        if (a.wb == WB_NONE) begin
          fail($sformatf("node %0d: unexpected PutAck for %h", n, h.line));
          return;
        end
        check_txn(h, l);
        if (a.wb == WB_SERVED) stale_puts++;
        ag[n][l].wb = WB_NONE;
        ag[n][l].down = 1'b0;
        outstanding[n]--;
        ops_done++;
      end
      default: fail($sformatf("node %0d: unexpected %s", n, h.msg.name()));
    endcase
  endfunction

  // The other socket has nothing for a forward or an owner Recall since
  // its reset
  function automatic void nocopy(input cz_hdr_t h, input int l);
    cz_hdr_t out;
    out = hdr_of(MSG_NOCOPY, HOME, SOCK, h.line);
    out.trk = h.trk;
    nocopies++;
    send_home_r(out, '0);
  endfunction

  // The other socket resets: every copy and give-up of it is gone without
  // a word to home, and a dirty line keeps memory's value from then on
  function automatic void remote_reset();
    foreach (lines[l]) begin
      agent_line_t a;
      a = ag[REMOTE][l];
      if (a.pend != PEND_NONE || a.wb != WB_NONE) fail("the other socket reset with a request open");
      if (a.copy == COPY_E || a.copy == COPY_M) gold[l] = mem[l];
      ag[REMOTE][l].copy = COPY_I;
      remote_lost[l] = 1'b1;
    end
  endfunction

  // I/O port model: one ReadOnce, WriteLine or WritePartial per line
  function automatic void iop_take(input msg_c m);
    cz_hdr_t h;
    cz_hdr_t out;
    int l;
    int v;
    h = m.hdr;
    l = line_index[h.line];
    if (h.dst != IOP) fail($sformatf("%s for the I/O port sent to node %0d", h.msg.name(), h.dst));
    check_txn(h, l);
    unique case (h.msg)
      MSG_DATA: begin
        if (iop_pend[l] != IOP_READ) begin
          fail($sformatf("I/O port: unexpected Data for %h", h.line));
          return;
        end
        if (h.err != iop_err[l]) fail($sformatf("ReadOnce of %h ended with err %0d", h.line, h.err));
        v = find_version(l, m.data);
        if (!h.err && v != int'(iop_ver[l])) begin
          fail($sformatf("ReadOnce of %h returned version %0d, expected %0d", h.line, v,
                         iop_ver[l]));
        end
        iop_pend[l] = IOP_NONE;
        line_locked[l] = 1'b0;
        dma_done++;
        ops_done++;
        out = hdr_of(MSG_UNBLOCK, HOME, IOP, h.line);
        out.trk = h.trk;
        send_home_r(out, '0);
      end
      MSG_WRITEDONE: begin
        if (iop_pend[l] != IOP_WRITE) begin
          fail($sformatf("I/O port: unexpected WriteDone for %h", h.line));
          return;
        end
        if (h.err != iop_err[l]) fail($sformatf("DMA write of %h ended with err %0d", h.line, h.err));
        foreach (nodes[i]) begin
          if (ag[nodes[i]][l].copy != COPY_I) begin
            fail($sformatf("WriteDone for %h while node %0d still holds a copy", h.line, nodes[i]));
          end
        end
        if (!h.err && mem[l] != iop_ver[l]) begin
          fail($sformatf("memory holds version %0d of %h at WriteDone, expected %0d", mem[l],
                         h.line, iop_ver[l]));
        end
        if (h.err) gold[l] = mem[l];
        iop_pend[l] = IOP_NONE;
        line_locked[l] = 1'b0;
        dma_done++;
        ops_done++;
      end
      default: fail($sformatf("I/O port: unexpected %s", h.msg.name()));
    endcase
  endfunction

  // I/O port requests
  function automatic void iop_read(input int l, input logic expect_err);
    cz_hdr_t hdr;
    hdr = hdr_of(MSG_READONCE, HOME, IOP, lines[l]);
    iop_pend[l] = IOP_READ;
    line_locked[l] = 1'b1;
    iop_err[l] = expect_err;
    iop_ver[l] = gold[l];
    ops_issued++;
    send_home_q(hdr, '0);
  endfunction

  // A full mask sends WriteLine, any other WritePartial. The bytes outside
  // the mask carry junk that must never reach memory.
  function automatic void iop_write(input int l, input logic [63:0] mask, input logic expect_err);
    cz_hdr_t hdr;
    msg_c m;
    line_data_t fresh;
    line_data_t junk;
    int unsigned v;
    longint due;
    v = gold[l] + 1;
    if (mask == '1) begin
      hdr = hdr_of(MSG_WRITELINE, HOME, IOP, lines[l]);
      fresh = line_data(lines[l], v);
    end else begin
      hdr = hdr_of(MSG_WRITEPARTIAL, HOME, IOP, lines[l]);
      hdr.partial = 1'b1;
      fresh = line_data(lines[l], v + 32'h4000_0000);
      set_custom(l, v, merge_bytes(line_value(l, gold[l]), fresh, mask));
    end
    for (int w = 0; w < int'(LINE_BITS / 32); w++) junk[w*32+:32] = $urandom;
    gold[l] = v;
    iop_pend[l] = IOP_WRITE;
    line_locked[l] = 1'b1;
    iop_err[l] = expect_err;
    iop_ver[l] = v;
    ops_issued++;
    due = due_in();
    if (hold_until[IOP] > due) due = hold_until[IOP];
    m = new(hdr, merge_bytes(junk, fresh, mask), due);
    m.mask = mask;
    u_q.post(m);
  endfunction

  // Reference AMO: the old value (a word sign-extended) and the new line
  function automatic void amo_model(input line_data_t line, input cz_amo_e op, input logic dw,
                                    input logic [5:0] offset, input logic [63:0] operand,
                                    output line_data_t line_out, output logic [63:0] old);
    logic [63:0] cur;
    logic [63:0] arg;
    logic [63:0] res;
    int size;
    size = dw ? 8 : 4;
    cur = '0;
    for (int b = 0; b < size; b++) cur[b*8+:8] = line[(int'(offset) + b)*8+:8];
    arg = operand;
    if (!dw) begin
      cur = 64'(signed'(cur[31:0]));
      arg = 64'(signed'(arg[31:0]));
    end
    unique case (op)
      AMO_SWAP: res = arg;
      AMO_ADD:  res = cur + arg;
      AMO_XOR:  res = cur ^ arg;
      AMO_AND:  res = cur & arg;
      AMO_OR:   res = cur | arg;
      AMO_MIN:  res = $signed(cur) < $signed(arg) ? cur : arg;
      AMO_MAX:  res = $signed(cur) > $signed(arg) ? cur : arg;
      AMO_MINU: res = (dw ? cur < arg : cur[31:0] < arg[31:0]) ? cur : arg;
      default:  res = (dw ? cur > arg : cur[31:0] > arg[31:0]) ? cur : arg;
    endcase
    line_out = line;
    for (int b = 0; b < size; b++) line_out[(int'(offset) + b)*8+:8] = res[b*8+:8];
    old = cur;
  endfunction

  // An AMO from an agent. A good one changes the line at once in the
  // model, since nothing else touches the line while it runs. A rejected
  // one recalls nothing.
  function automatic void amo_issue(input int n, input int l, input cz_amo_e op,
                                    input logic dw, input logic [5:0] offset,
                                    input logic [63:0] operand, input logic expect_err,
                                    input logic rejected);
    cz_hdr_t hdr;
    line_data_t flit;
    line_data_t line_new;
    logic [63:0] old;
    hdr = hdr_of(MSG_AMO, HOME, node_of(n), lines[l]);
    hdr.runit = unit_of(n);
    hdr.amo_op = op;
    hdr.amo_dw = dw;
    hdr.offset = offset;
    if (!expect_err) begin
      // An operation that leaves the line as it was makes no new version
      amo_model(line_value(l, gold[l]), op, dw, offset, operand, line_new, old);
      if (line_new != line_value(l, gold[l])) begin
        set_custom(l, gold[l] + 1, line_new);
        gold[l]++;
      end
      ag[n][l].amo_old = old;
    end
    ag[n][l].pend = PEND_AMO;
    ag[n][l].amo_err = expect_err;
    amo_recalls[l] = !rejected;
    line_locked[l] = !rejected;
    outstanding[n]++;
    ops_issued++;
    flit = '0;
    flit[127:64] = {$urandom, $urandom};
    flit[63:0] = operand;
    send_home_q(hdr, flit);
  endfunction

  // Memory bridge model
  function automatic void mem_take(input msg_c m);
    cz_hdr_t h;
    cz_hdr_t out;
    int l;
    h = m.hdr;
    l = line_index[h.line];
    if (h.dst != cz_bridge_node(K, cz_fold2(h.line))) begin
      fail($sformatf("%s for %h sent to node %0d", h.msg.name(), h.line, h.dst));
    end
    if (h.msg == MSG_MEMREAD) begin
      out = hdr_of(MSG_DATA, h.req, h.dst, h.line);
      out.dunit = h.dunit;
      out.txn = h.txn;
      out.trk = h.trk;
      out.grant = h.grant;
      out.acks = h.acks;
      out.err = mem_rd_err[l];
      mem_rd_err[l] = 1'b0;
      if (h.dunit == UNIT_HOME) begin
        msg_c r;
        if (h.req != HOME) fail($sformatf("MemRead for home names node %0d", h.req));
        r = new(out, line_value(l, mem[l]), due_in());
        u_r.post(r);
      end else begin
        // The I/O port takes memory's Data when the other socket had no copy
        // for its forward
        if (!(h.dunit == UNIT_AGENT
              || (two_sockets && h.dunit inside {UNIT_SOCK_AGENT, UNIT_IOP}))) begin
          fail($sformatf("MemRead of %h for dunit %0d", h.line, h.dunit));
        end
        send_agent(out, line_value(l, mem[l]));
      end
    end else begin
      // A partial write changes only the bytes under its mask
      line_data_t data;
      int v;
      data = h.partial ? merge_bytes(line_value(l, mem[l]), m.data, m.mask) : m.data;
      if (h.partial) partial_writes++;
      v = find_version(l, data);
      if (v < 0 && loose_mem) begin
        v = int'(32'h2000_0000 + custom_vers[l].size());
        set_custom(l, v, data);
      end
      if (v < 0) fail($sformatf("MemWrite of %h (partial %0d) leaves memory corrupt", h.line, h.partial));
      out = hdr_of(MSG_MEMWRITEACK, HOME, h.dst, h.line);
      out.trk = h.trk;
      out.err = mem_wr_err[l];
      if (!mem_wr_err[l] && v >= 0) mem[l] = v;
      mem_wr_err[l] = 1'b0;
      send_home_r(out, '0);
    end
    mem_busy[l]--;
  endfunction

  // One F message to the other socket at a time: a second leaves only once
  // the answer to the first has reached home. A forward or an Inv whose
  // answer goes to the requester closes on the requester's Unblock.
  function automatic void remote_f_open(input cz_hdr_t h);
    if (!two_sockets || h.dst != SOCK) begin
      fail($sformatf("%s for %h to the proxy agent's unit at node %0d", h.msg.name(), h.line, h.dst));
    end
    if (remote_f_line >= 0) begin
      fail($sformatf("%s for %h to the other socket while %s for %h is open", h.msg.name(), h.line,
                     remote_f_msg.name(), lines[remote_f_line]));
    end
    remote_f_line = line_index[h.line];
    remote_f_msg = h.msg;
    remote_f_sent++;
  endfunction

  function automatic void remote_f_close(input cz_hdr_t h);
    if (remote_f_line < 0 || h.line != lines[remote_f_line]) return;
    unique case (remote_f_msg)
      MSG_FWDGETS: if (h.msg inside {MSG_COPYBACK, MSG_NOCOPY} && h.src == SOCK) remote_f_line = -1;
      MSG_RECALL: begin
        if (h.msg inside {MSG_RECALLACK, MSG_RECALLDATA, MSG_NOCOPY} && h.src == SOCK) begin
          remote_f_line = -1;
        end
      end
      default: if (h.msg == MSG_UNBLOCK || (h.msg == MSG_NOCOPY && h.src == SOCK)) remote_f_line = -1;
    endcase
  endfunction

  // Network
  function automatic void collect(ref msg_c done[$], input cz_class_e cls);
    while (done.size() != 0) begin
      msg_c m;
      m = done.pop_front();
      m.due = due_in();
      if (trace) $display("%0d home -> %0d %s line %h trk %0d req %0d", cycle, m.hdr.dst,
                          m.hdr.msg.name(), m.hdr.line, m.hdr.trk, m.hdr.req);
      if (cz_msg_class(m.hdr.msg) != cls) fail($sformatf("%s on the wrong stream", m.hdr.msg.name()));
      // Fields a message does not use are sent as zero
      if (m.hdr.msg == MSG_RECALL && (m.hdr.req != '0 || m.hdr.txn != '0)) begin
        fail($sformatf("Recall for %h with req or txn set", m.hdr.line));
      end
      if (m.hdr.msg inside {MSG_AMORESULT, MSG_WRITEDONE, MSG_PUTACK, MSG_RECALL, MSG_INV}
          && (m.hdr.grant != GRANT_S || m.hdr.acks != '0)) begin
        fail($sformatf("%s for %h with grant or acks set", m.hdr.msg.name(), m.hdr.line));
      end
      if ((m.hdr.dunit == UNIT_HOME || m.hdr.dunit == UNIT_IOP) && (m.hdr.grant != GRANT_S || m.hdr.acks != '0)) begin
        fail($sformatf("%s for %h to home or the I/O port with grant or acks set", m.hdr.msg.name(), m.hdr.line));
      end
      if (m.hdr.dunit == UNIT_SOCK_AGENT
          && m.hdr.msg inside {MSG_FWDGETS, MSG_FWDGETM, MSG_FWDREADONCE, MSG_INV, MSG_RECALL}) begin
        remote_f_open(m.hdr);
      end
      if (m.hdr.msg == MSG_MEMREAD || m.hdr.msg == MSG_MEMWRITE) begin
        int l;
        l = line_index[m.hdr.line];
        if (mem_busy[l] != 0) fail($sformatf("two memory commands for %h at once", m.hdr.line));
        mem_busy[l]++;
        to_mem.push_back(m);
      end else begin
        to_agent.push_back(m);
      end
    end
  endfunction

  function automatic void deliver(ref msg_c pool[$], input logic to_memory);
    int unsigned picks[$];
    foreach (pool[i]) if (pool[i].due <= cycle) picks.push_back(i);
    picks.shuffle();
    // Deliver in index order from the top so the picks stay valid
    picks.rsort();
    foreach (picks[i]) begin
      msg_c m;
      m = pool[picks[i]];
      pool.delete(picks[i]);
      if (to_memory) mem_take(m);
      else agent_take(m);
    end
  endfunction

  logic traffic_on;

  function automatic void trace_inputs();
    cz_hdr_t h;
    if (rxq_valid && rxq_ready && rxq_flit.head) begin
      h = cz_hdr_t'(rxq_flit.payload);
      $display("%0d %0d -> home %s line %h", cycle, h.src, h.msg.name(), h.line);
    end
    if (rxr_valid && rxr_ready && rxr_flit.head) begin
      h = cz_hdr_t'(rxr_flit.payload);
      $display("%0d %0d -> home %s line %h trk %0d dirty %0d", cycle, h.src, h.msg.name(), h.line,
               h.trk, h.dirty);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && trace) trace_inputs();
    if (rst_n && rxr_valid && rxr_ready && rxr_flit.head) remote_f_close(cz_hdr_t'(rxr_flit.payload));
    if (rst_n && rxq_valid && rxq_ready && rxq_flit.head) begin
      cz_hdr_t h;
      h = cz_hdr_t'(rxq_flit.payload);
      if (h.runit == UNIT_SOCK_AGENT) remote_reqs++;
      if (h.msg == MSG_DOWNGRADE) downgrades++;
    end
    if (rst_n) begin
      collect(u_f.done, CLASS_F);
      collect(u_rs.done, CLASS_R);
      deliver(to_mem, 1'b1);
      deliver(to_agent, 1'b0);
      if (traffic_on && ops_issued < num_ops) begin
        foreach (nodes[i]) if (chance(30)) agent_step(nodes[i]);
      end
      if (err_valid) errors_seen.push_back(err);
      if (sbe) sbe_seen++;
      sink_ready_pct <= chance(stall_pct) ? 0 : ready_pct;
    end
  end

  // Test control
  function automatic logic quiet();
    return u_q.pending() == 0 && u_r.pending() == 0 && to_agent.size() == 0
        && to_mem.size() == 0 && !txf_valid && !txr_valid && u_f.done.size() == 0
        && u_rs.done.size() == 0;
  endfunction

  task automatic wait_quiet(input longint limit);
    longint start;
    start = cycle;
    while (!(quiet() && u_dut.u_trk.o_free_count == HOME_TRACKERS)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "no progress: %0d trackers busy, %0d requests open", HOME_TRACKERS
               - u_dut.u_trk.o_free_count, ops_issued - ops_done);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    reset_world();
    #1 rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!u_dut.u_pipe.o_ready) @(posedge clk);
  endtask

  function automatic void setup_random();
    nodes.delete();
    for (int n = 0; nodes.size() < num_nodes; n++) begin
      if (live[n*5%MAX_NODES]) nodes.push_back(n * 5 % MAX_NODES);
    end
    // The other socket beside tile K-1's own agent
    if (two_sockets) begin
      if (live[SOCK] && !(int'(SOCK) inside {nodes})) nodes.push_back(int'(SOCK));
      nodes.push_back(REMOTE);
    end
    lines.delete();
    line_index.delete();
    for (int l = 0; l < int'(num_lines); l++) add_line(line_in_set(l % num_sets, l));
  endfunction

  function automatic void final_checks();
    foreach (lines[l]) begin
      if (iop_pend[l] != IOP_NONE) fail($sformatf("I/O port request for %h never completed", lines[l]));
    end
    foreach (nodes[i]) begin
      for (int l = 0; l < lines.size(); l++) begin
        if (ag[nodes[i]][l].pend != PEND_NONE || ag[nodes[i]][l].wb != WB_NONE) begin
          fail($sformatf("node %0d line %h never completed", nodes[i], lines[l]));
        end
      end
    end
    if (u_dut.u_trk.o_free_count != HOME_TRACKERS) fail("trackers left busy");
    if (u_dut.u_lbuf.o_free_count != HOME_LINE_BUFS) fail("line buffers left bound");
  endfunction

  // Pipeline events, printed at the end as a coverage summary
  int unsigned ev_sleep[8];
  int unsigned ev_behind;
  int unsigned ev_victim;
  int unsigned ev_fix;

  always @(posedge clk) begin
    if (rst_n && u_dut.s5_valid) begin
      if (u_dut.s5_act.kind == cz_home_pkg::ACT_SLEEP) begin
        if (u_dut.s5_behind) ev_behind++;
        else ev_sleep[u_dut.s5_act.wait_on]++;
      end
      if (u_dut.s5_act.kind == cz_home_pkg::ACT_FIX) ev_fix++;
      if (u_dut.s5_act.kind == cz_home_pkg::ACT_DO && u_dut.s5_act.victim) ev_victim++;
    end
  end

  function automatic void finish();
    $display("COVER victims %0d behind_victim %0d wait_victim %0d wait_buf %0d wait_way %0d fix %0d",
             ev_victim, ev_behind, ev_sleep[1], ev_sleep[2], ev_sleep[3], ev_fix);
    if (two_sockets) begin
      $display("COVER remote F %0d wait_remote %0d nocopy %0d remote requests %0d downgrades %0d",
               remote_f_sent, ev_sleep[4], nocopies, remote_reqs, downgrades);
    end
    final_checks();
    $display("ops %0d done %0d, stale puts %0d, error fills %0d, errors logged %0d, sbe %0d",
             ops_issued, ops_done, stale_puts, err_fills, errors_seen.size(), sbe_seen);
    $display("amo %0d, dma %0d", amo_done, dma_done);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", error_count);
    $finish;
  endfunction

  initial begin
    rst_n = 1'b0;
    traffic_on = 1'b0;
    cycle = 0;
    #1;
    setup_random();
    apply_reset(5);
    tb_home_tests();
    wait_quiet(50000);
    finish();
  end

  `include "tb_home_tests.svh"

endmodule
