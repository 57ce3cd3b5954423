// Proxy home testbench: local agents and the far global home around one cz_sock_home.
module tb_sock_home_env #(
    parameter int unsigned DIR_SETS = 64,
    parameter int unsigned AGENTS   = 3
);
  import cz_pkg::*;
  import cz_home_pkg::*;
  import cz_sock_pkg::*;

  
  localparam int unsigned MAX_LINES = 64;
  localparam int unsigned FAR_IDS = SOCK_AGENT_TRACKERS;

  typedef logic [LINE_BITS-1:0] line_data_t;

  typedef enum logic [2:0] {
    L2_I  = 3'd0,
    L2_S  = 3'd1,
    L2_E  = 3'd2,
    L2_M  = 3'd3,
    L2_WB = 3'd4
  } l2_state_e;

  typedef enum logic [1:0] {
    PERM_NONE = 2'd0,
    PERM_S    = 2'd1,
    PERM_EM   = 2'd2
  } perm_e;

  // A request of one agent, from intake to Unblock
  typedef struct {
    logic       valid;
    int         line;
    cz_msg_e    msg;
    logic [5:0] txn;
    logic       got_resp;
    logic       got_data;
    logic       err;
    cz_grant_e  grant;
    int         acks_need;
    int         acks_got;
    line_data_t data;
    logic [5:0] trk;
    longint     since;
    // AMO: the operation, and the old value once the far home has done it
    cz_amo_e     amo_op;
    logic        amo_dw;
    logic [5:0]  amo_offset;
    logic [63:0] operand;
    logic        far_done;
    logic [63:0] amo_old;
    // An AMO that home must refuse with AmoResult err and no REQ
    logic        reject;
  } pending_t;

  // The I/O port's one open request
  typedef struct {
    logic        valid;
    int          line;
    cz_msg_e     msg;
    logic [5:0]  txn;
    line_data_t  data;
    logic [63:0] mask;
    logic        far_done;
    longint      since;
  } iop_pending_t;

  // An answer of the far global home, due on the link's RSP class
  typedef struct packed {
    logic [63:0]    due;
    logic [31:0]    ack_line;
    logic [2:0]     flits;
    cz_flit_t [4:0] flit;
  } far_rsp_t;

  // A REQ that waits at the far home for the line's RemoteUnblock
  typedef struct packed {
    cz_sock_hdr_t hdr;
    logic [2:0]   flits;
    line_data_t   data;
    logic [63:0]  side;
  } deferred_t;

  // Requests of the other kinds by entry at issue, for the kind cover
  localparam int unsigned KINDS = 4;
  localparam int unsigned KIND_MISS = 0;
  localparam int unsigned KIND_SHARED = 1;
  localparam int unsigned KIND_OWNED = 2;

  // Settings
  string       test_name;
  int unsigned num_ops;
  int unsigned num_lines;
  int unsigned num_sets;
  int unsigned ready_pct;
  int unsigned link_ready_pct;
  int unsigned issue_pct;
  int unsigned delay_min;
  int unsigned delay_max;
  int unsigned data_grant_pct;
  int unsigned put_pct;
  int unsigned snoop_pct;
  int unsigned amo_pct;
  int unsigned dma_pct;
  int unsigned data_err_pct;
  int unsigned recall_hold;
  logic        err_put;
  logic        no_loss;
  logic        kind_cover;
  int unsigned want_closes;
  int unsigned downs;
  int unsigned down_gap;
  longint      up_after;
  longint      max_cycles;
  logic        link_up;
  logic        expect_err;
  logic        expect_victims;
  longint      down_at;
  longint      down_cycles;
  longint      down_start;
  longint      up_time;
  logic        down_seen;
  int unsigned closes;
  int unsigned lost_lines;
  int unsigned err_compls;
  logic        trace;

  logic        clk;
  logic        rst_n;
  longint      cycle;
  int unsigned error_count;

  // DUT ports
  cz_node_t    home_node;
  logic [MAX_NODES-1:0] live;
  logic        closing;
  logic        closed;
  logic        settled;
  logic        sweep_done;
  logic        req_valid;
  logic        req_ready;
  cz_flit_t    req_flit;
  logic        rsph_valid;
  logic        rsph_ready;
  cz_flit_t    rsph_flit;
  logic        line_credit;
  logic        snp_valid;
  cz_flit_t    snp_flit;
  logic        snp_credit_ret;
  logic        rsp_rx_valid;
  logic        rsp_rx_ready;
  cz_flit_t    rsp_rx_flit;
  logic        q_valid;
  logic        q_ready;
  cz_flit_t    q_flit;
  logic        f_valid;
  logic        f_ready;
  cz_flit_t    f_flit;
  logic        r_valid;
  logic        r_ready;
  cz_flit_t    r_flit;
  logic        rin_valid;
  logic        rin_ready;
  cz_flit_t    rin_flit;
  logic        err_valid;
  cz_err_rec_t err;
  logic        sbe;
  logic        err_compl_inc;
  logic        lost_inc;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "remote";
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 400;
    if (!$value$plusargs("LINES=%d", num_lines)) num_lines = 6;
    if (!$value$plusargs("SETS=%d", num_sets)) num_sets = 2;
    if (!$value$plusargs("READY_PCT=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("LINK_READY_PCT=%d", link_ready_pct)) link_ready_pct = 100;
    if (!$value$plusargs("ISSUE_PCT=%d", issue_pct)) issue_pct = 20;
    if (!$value$plusargs("DELAY_MIN=%d", delay_min)) delay_min = 4;
    if (!$value$plusargs("DELAY_MAX=%d", delay_max)) delay_max = 40;
    if (!$value$plusargs("DATA_GRANT_PCT=%d", data_grant_pct)) data_grant_pct = 25;
    if (!$value$plusargs("PUT_PCT=%d", put_pct)) put_pct = 0;
    if (!$value$plusargs("SNOOP_PCT=%d", snoop_pct)) snoop_pct = 0;
    if (!$value$plusargs("AMO_PCT=%d", amo_pct)) amo_pct = 0;
    if (!$value$plusargs("DMA_PCT=%d", dma_pct)) dma_pct = 0;
    if (!$value$plusargs("DATA_ERR_PCT=%d", data_err_pct)) data_err_pct = 0;
    if (!$value$plusargs("RECALL_HOLD=%d", recall_hold)) recall_hold = 0;
    err_put = $test$plusargs("ERR_PUT");
    no_loss = $test$plusargs("NO_LOSS");
    kind_cover = $test$plusargs("KIND_COVER");
    if (!$value$plusargs("DOWNS=%d", downs)) downs = 1;
    if (!$value$plusargs("DOWN_GAP=%d", down_gap)) down_gap = 1000;
    if (!$value$plusargs("UP_AFTER=%d", up_after)) up_after = -1;
    want_closes = downs;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
    trace = $test$plusargs("TRACE");
    link_up = test_name != "link_not_up";
    expect_err = !link_up;
    expect_victims = $test$plusargs("VICTIMS");
    if (!$value$plusargs("DOWN_AT=%d", down_at)) down_at = -1;
    if (!$value$plusargs("DOWN_CYCLES=%d", down_cycles)) down_cycles = 100;
    down_seen = 1'b0;
    up_time = 0;
    closes = 0;
    lost_lines = 0;
    err_compls = 0;
    closing = 1'b0;
    if (num_lines > MAX_LINES) num_lines = MAX_LINES;
  end

  assign home_node = cz_node_t'(6'd9);
  
  

  always_comb begin
    live = '0;
    for (int a = 0; a < AGENTS; a++) begin
      live[agent_node(a)] = 1'b1;
    end
    
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > max_cycles) begin
        $fatal(1, "watchdog: test still running after %0d cycles", cycle);
      end
    end
  end

  cz_sock_home #(
      .K         (2),
      .DIR_SETS_P(DIR_SETS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_node          (home_node),
      .i_live          (live),
      .i_link_up       (link_up),
      .i_closing       (closing),
      .o_closed        (closed),
      .o_settled       (settled),
      .o_sweep_done    (sweep_done),
      .o_req_valid     (req_valid),
      .i_req_ready     (req_ready),
      .o_req_flit      (req_flit),
      .o_rsph_valid    (rsph_valid),
      .i_rsph_ready    (rsph_ready),
      .o_rsph_flit     (rsph_flit),
      .o_line_credit   (line_credit),
      .i_snp_rx_valid  (snp_valid),
      .i_snp_rx_flit   (snp_flit),
      .o_snp_credit_ret(snp_credit_ret),
      .i_rsph_rx_valid (rsp_rx_valid),
      .o_rsph_rx_ready (rsp_rx_ready),
      .i_rsph_rx_flit  (rsp_rx_flit),
      .i_q_valid       (q_valid),
      .o_q_ready       (q_ready),
      .i_q_flit        (q_flit),
      .o_f_valid       (f_valid),
      .i_f_ready       (f_ready),
      .o_f_flit        (f_flit),
      .o_r_valid       (r_valid),
      .i_r_ready       (r_ready),
      .o_r_flit        (r_flit),
      .i_rin_valid     (rin_valid),
      .o_rin_ready     (rin_ready),
      .i_rin_flit      (rin_flit),
      .o_err_valid     (err_valid),
      .o_err           (err),
      .o_sbe           (sbe),
      .o_err_compl_inc (err_compl_inc),
      .o_lost_inc      (lost_inc)
  );

  // Helpers
  function automatic cz_node_t agent_node(input int a);
    // Node 9 is the proxy home's own
    return cz_node_t'(a == 2 ? 6'd8 : a < 8 ? 6'(a) : a < 9 ? 6'd2 : 6'(a + 1));
  endfunction

  function automatic int agent_of(input cz_node_t node);
    for (int a = 0; a < AGENTS; a++) begin
      if (agent_node(a) == node) return a;
    end
    return -1;
  endfunction

  function automatic cz_line_t line_addr(input int l);
    return cz_line_t'(42'h1000 * DIR_SETS) + cz_line_t'(l % num_sets)
        + cz_line_t'((l / num_sets) * DIR_SETS);
  endfunction

  function automatic int line_index(input cz_line_t line);
    for (int l = 0; l < num_lines; l++) begin
      if (line_addr(l) == line) return l;
    end
    return -1;
  endfunction

  function automatic line_data_t random_line();
    line_data_t d;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      d[w*32+:32] = $urandom();
    end
    return d;
  endfunction

  function automatic void fail(input string text);
    error_count++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Model state
  l2_state_e    l2_state    [AGENTS][MAX_LINES];
  line_data_t   l2_data     [AGENTS][MAX_LINES];
  // The copy came from an error completion of the link and must be recalled
  logic         l2_err      [AGENTS][MAX_LINES];
  line_data_t   golden      [MAX_LINES];
  perm_e        perm        [MAX_LINES];
  logic         far_busy    [MAX_LINES];
  logic         far_id_used [FAR_IDS];
  int           far_id_line [FAR_IDS];
  pending_t     pend        [AGENTS];
  iop_pending_t iop;
  logic [5:0]   iop_txn;
  int unsigned  kind_seen   [KINDS][3];
  int unsigned  kind_errs   [KINDS];
  int unsigned  data_reqs;
  logic [5:0]   txn_next    [AGENTS];
  int unsigned  ops_issued;
  int unsigned  ops_done;
  int unsigned  err_fills;
  int unsigned  remote_reqs;
  int unsigned  remote_unblocks;
  int unsigned  local_fwds;
  int unsigned  errors_logged;
  int unsigned  giveups;
  int unsigned  giveup_lines;
  int unsigned  line_credits;
  int unsigned  puts;
  int unsigned  inflight;
  int unsigned  inflight_max;
  int unsigned  min_inflight;
  int unsigned  recalls;
  int unsigned  victim_recalls;
  int unsigned  err_copies;
  int unsigned  err_recalls;
  int unsigned  err_wb_recalls;
  int unsigned  err_grants;
  logic         far_giveup  [MAX_LINES];
  // The far home's open answer for the line is a grant with err set
  logic         far_err     [MAX_LINES];
  logic         far_written [MAX_LINES];
  logic         far_snooped [MAX_LINES];
  logic         snp_out     [MAX_LINES];
  cz_msg_e      snp_msg     [MAX_LINES];
  logic         snp_owner   [MAX_LINES];
  logic         snp_nocopy  [MAX_LINES];
  int unsigned  snp_credits;
  int unsigned  snp_ignore;
  int unsigned  snoops;
  int unsigned  snoop_answers;
  logic         snp_send;
  logic         forced_snoop;
  cz_flit_t     forced_flit;
  cz_flit_t     snp_send_flit;
  cz_flit_t     rsp_packet  [$];
  cz_flit_t     req_packet  [$];
  deferred_t    deferred    [$];
  cz_err_rec_t  err_want    [$];

  cz_flit_t     q_queue     [$];
  cz_flit_t     rin_queue   [$];
  cz_flit_t     rsp_queue   [$];
  far_rsp_t     far_list    [$];

  // Recalls whose answer an agent holds back, with the cycle it answers
  typedef struct {
    longint  due;
    cz_hdr_t hdr;
  } held_recall_t;

  held_recall_t held_recalls[$];

  // Settled flag. The copy of an error fill is open from the first cycle
  // its head is offered on R until the proxy home takes the head of its
  // Recall answer.
  localparam int SETTLE_LAG = 32;

  logic        err_open     [AGENTS][MAX_LINES];
  logic        err_answered [AGENTS][MAX_LINES];
  logic        err_sleeper  [AGENTS][MAX_LINES];
  longint      err_since    [AGENTS][MAX_LINES];
  longint      accepted_at  [AGENTS];
  logic        accepted_down[AGENTS];
  int unsigned hold_for     [AGENTS];
  int unsigned err_open_count;
  int unsigned open_max;
  longint      settled_ups;
  longint      ups_at_down;
  longint      quiet_since;
  longint      lag_max;
  longint      last_answer;
  longint      settled_rose;
  longint      up_at;
  longint      sched_at;
  int          sched_agent;
  int          sched_line;
  cz_msg_e     sched_msg;
  longint      r_hold_until;
  logic        settled_prev;
  logic        link_up_prev;
  logic        open_flagged;
  logic        late_flagged;
  int unsigned cover_count  [string];

  initial begin
    error_count = 0;
    ops_issued = 0;
    ops_done = 0;
    err_fills = 0;
    remote_reqs = 0;
    remote_unblocks = 0;
    local_fwds = 0;
    errors_logged = 0;
    giveups = 0;
    snp_credits = SNP_CREDITS;
    snp_ignore = 0;
    forced_snoop = 1'b0;
    snoops = 0;
    snoop_answers = 0;
    giveup_lines = 0;
    line_credits = 0;
    puts = 0;
    inflight = 0;
    inflight_max = 0;
    if (!$value$plusargs("MIN_INFLIGHT=%d", min_inflight)) min_inflight = 0;
    recalls = 0;
    victim_recalls = 0;
    err_copies = 0;
    err_recalls = 0;
    err_wb_recalls = 0;
    err_grants = 0;
    err_open_count = 0;
    open_max = 0;
    settled_ups = 0;
    ups_at_down = 0;
    quiet_since = 0;
    lag_max = 0;
    last_answer = 0;
    settled_rose = 0;
    up_at = -1;
    sched_at = -1;
    r_hold_until = 0;
    settled_prev = 1'b0;
    link_up_prev = 1'b0;
    open_flagged = 1'b0;
    late_flagged = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      accepted_at[a] = 0;
      accepted_down[a] = 1'b0;
      hold_for[a] = 0;
      for (int l = 0; l < MAX_LINES; l++) begin
        err_open[a][l] = 1'b0;
        err_answered[a][l] = 1'b0;
        err_sleeper[a][l] = 1'b0;
        err_since[a][l] = 0;
      end
    end
    for (int l = 0; l < MAX_LINES; l++) begin
      golden[l] = random_line();
      perm[l] = PERM_NONE;
      far_busy[l] = 1'b0;
      far_giveup[l] = 1'b0;
      far_err[l] = 1'b0;
      far_written[l] = 1'b0;
      far_snooped[l] = 1'b0;
      snp_out[l] = 1'b0;
      snp_nocopy[l] = 1'b0;
      for (int a = 0; a < AGENTS; a++) begin
        l2_state[a][l] = L2_I;
        l2_data[a][l] = '0;
        l2_err[a][l] = 1'b0;
      end
    end
    for (int i = 0; i < FAR_IDS; i++) begin
      far_id_used[i] = 1'b0;
      far_id_line[i] = -1;
    end
    for (int a = 0; a < AGENTS; a++) begin
      clear_pending(a);
      txn_next[a] = '0;
    end
    iop.valid = 1'b0;
    iop_txn = '0;
    data_reqs = 0;
    for (int k = 0; k < KINDS; k++) begin
      kind_errs[k] = 0;
      for (int e = 0; e < 3; e++) kind_seen[k][e] = 0;
    end
  end

  function automatic void clear_pending(input int a);
    pend[a].valid = 1'b0;
    pend[a].line = 0;
    pend[a].msg = MSG_GETS;
    pend[a].txn = '0;
    pend[a].got_resp = 1'b0;
    pend[a].got_data = 1'b0;
    pend[a].err = 1'b0;
    pend[a].grant = GRANT_S;
    pend[a].acks_need = 0;
    pend[a].acks_got = 0;
    pend[a].data = '0;
    pend[a].trk = '0;
    pend[a].since = 0;
    pend[a].amo_op = AMO_SWAP;
    pend[a].amo_dw = 1'b0;
    pend[a].amo_offset = '0;
    pend[a].operand = '0;
    pend[a].far_done = 1'b0;
    pend[a].amo_old = '0;
    pend[a].reject = 1'b0;
  endfunction

  // The I/O port sits at agent 0's node, as in a tile with both
  function automatic cz_node_t iop_node();
    return agent_node(0);
  endfunction

  function automatic int kind_of(input cz_msg_e msg);
    unique case (msg)
      MSG_READONCE: return 0;
      MSG_AMO: return 1;
      MSG_WRITELINE: return 2;
      default: return 3;
    endcase
  endfunction

  // What the socket's agents hold of a line, which the proxy entry follows
  function automatic int entry_of(input int l);
    int found;
    found = KIND_MISS;
    for (int a = 0; a < AGENTS; a++) begin
      if (l2_state[a][l] inside {L2_E, L2_M, L2_WB}) return KIND_OWNED;
      if (l2_state[a][l] == L2_S) found = KIND_SHARED;
    end
    return found;
  endfunction

  // Reference AMO on a line: the old value, a word sign-extended, and the
  // line with the result in place
  function automatic logic [63:0] amo_apply(inout line_data_t line, input cz_amo_e op,
                                            input logic dw, input logic [5:0] offset,
                                            input logic [63:0] operand);
    logic [63:0] old;
    logic [63:0] arg;
    logic [63:0] result;
    int          bytes;
    bytes = dw ? 8 : 4;
    old = '0;
    for (int b = 0; b < bytes; b++) old[b*8+:8] = line[(int'(offset)+b)*8+:8];
    arg = operand;
    if (!dw) begin
      old = {{32{old[31]}}, old[31:0]};
      arg = {{32{arg[31]}}, arg[31:0]};
    end
    if (op == AMO_SWAP) result = arg;
    else if (op == AMO_ADD) result = old + arg;
    else if (op == AMO_XOR) result = old ^ arg;
    else if (op == AMO_AND) result = old & arg;
    else if (op == AMO_OR) result = old | arg;
    else if (op == AMO_MIN) result = $signed(old) <= $signed(arg) ? old : arg;
    else if (op == AMO_MAX) result = $signed(old) >= $signed(arg) ? old : arg;
    else if (op == AMO_MINU) result = (dw ? old <= arg : old[31:0] <= arg[31:0]) ? old : arg;
    else result = (dw ? old >= arg : old[31:0] >= arg[31:0]) ? old : arg;
    for (int b = 0; b < bytes; b++) line[(int'(offset)+b)*8+:8] = result[b*8+:8];
    return old;
  endfunction

  // Packets into the streams
  function automatic void push_packet(inout cz_flit_t queue[$], input cz_hdr_t hdr,
                                      input logic with_data, input line_data_t data);
    queue.push_back('{head: 1'b1, tail: !with_data, payload: cz_payload_t'(hdr)});
    if (with_data) begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        queue.push_back('{head: 1'b0, tail: b == BEATS_PER_LINE - 1,
                          payload: data[b*PAYLOAD_W+:PAYLOAD_W]});
      end
    end
  endfunction

  function automatic cz_hdr_t agent_hdr(input int a, input cz_msg_e msg, input int l,
                                        input logic [5:0] trk);
    cz_hdr_t h;
    h = '0;
    h.src = agent_node(a);
    h.dst = home_node;
    h.msg = msg;
    h.dunit = UNIT_SOCK_HOME;
    h.runit = UNIT_AGENT;
    h.line = line_addr(l);
    h.trk = trk;
    return h;
  endfunction

  // Agents: a new request
  function automatic void issue(input int a);
    int        l;
    cz_msg_e   msg;
    l = $urandom_range(num_lines - 1);
    if (l2_state[a][l] == L2_WB) return;
    if (amo_pct != 0 && l2_state[a][l] == L2_I && $urandom_range(99) < amo_pct) begin
      issue_amo(a, l);
      return;
    end
    if (l2_state[a][l] inside {L2_E, L2_M}) begin
      if ($urandom_range(99) >= put_pct) return;
      msg = l2_state[a][l] == L2_M ? MSG_PUTM : MSG_PUTE;
      l2_state[a][l] = L2_WB;
      puts++;
    end else if (l2_state[a][l] == L2_S) begin
      msg = $urandom_range(99) < 70 ? MSG_UPGRADE : MSG_GETM;
    end else begin
      msg = $urandom_range(1) == 0 ? MSG_GETS : MSG_GETM;
    end
    issue_op(a, l, msg);
  endfunction

  function automatic void issue_op(input int a, input int l, input cz_msg_e msg);
    cz_hdr_t h;
    h = agent_hdr(a, msg, l, '0);
    h.txn = txn_next[a];
    push_packet(q_queue, h, msg == MSG_PUTM, l2_data[a][l]);
    clear_pending(a);
    pend[a].valid = 1'b1;
    pend[a].line = l;
    pend[a].msg = msg;
    pend[a].txn = txn_next[a];
    pend[a].since = cycle;
    txn_next[a] = txn_next[a] + 1'b1;
    ops_issued++;
    if (trace) $display("%0d: agent %0d %s line %0d", cycle, a, msg.name(), l);
  endfunction

  // Agents: an AMO of a random operation, size and place
  function automatic void issue_amo(input int a, input int l);
    cz_amo_e op;
    logic    dw;
    op = cz_amo_e'($urandom_range(8));
    dw = $urandom_range(1);
    issue_amo_at(a, l, op, dw,
                 dw ? {3'($urandom_range(7)), 3'b000} : {4'($urandom_range(15)), 2'b00});
  endfunction

  function automatic void issue_amo_at(input int a, input int l, input cz_amo_e op,
                                       input logic dw, input logic [5:0] offset);
    cz_hdr_t h;
    h = agent_hdr(a, MSG_AMO, l, '0);
    h.txn = txn_next[a];
    h.amo_op = op;
    h.amo_dw = dw;
    h.offset = offset;
    clear_pending(a);
    pend[a].operand = {$urandom(), $urandom()};
    q_queue.push_back('{head: 1'b1, tail: 1'b0, payload: cz_payload_t'(h)});
    q_queue.push_back('{head: 1'b0, tail: 1'b1, payload: cz_payload_t'(pend[a].operand)});
    pend[a].valid = 1'b1;
    pend[a].line = l;
    pend[a].msg = MSG_AMO;
    pend[a].txn = txn_next[a];
    pend[a].since = cycle;
    pend[a].amo_op = h.amo_op;
    pend[a].amo_dw = h.amo_dw;
    pend[a].amo_offset = h.offset;
    kind_seen[kind_of(MSG_AMO)][entry_of(l)]++;
    txn_next[a] = txn_next[a] + 1'b1;
    ops_issued++;
    if (trace) $display("%0d: agent %0d AMO %0d dw %0d offset %0d line %0d", cycle, a, h.amo_op,
                        h.amo_dw, h.offset, l);
  endfunction

  // I/O port: a ReadOnce, a WriteLine or a WritePartial
  function automatic void iop_issue(input int l, input cz_msg_e msg);
    cz_hdr_t h;
    h = '0;
    h.src = iop_node();
    h.dst = home_node;
    h.msg = msg;
    h.dunit = UNIT_SOCK_HOME;
    h.runit = UNIT_IOP;
    h.line = line_addr(l);
    h.txn = iop_txn;
    h.partial = msg == MSG_WRITEPARTIAL;
    iop.valid = 1'b1;
    iop.line = l;
    iop.msg = msg;
    iop.txn = iop_txn;
    iop.data = random_line();
    iop.mask = {$urandom(), $urandom()} | 64'h1;
    iop.far_done = 1'b0;
    iop.since = cycle;
    q_queue.push_back('{head: 1'b1, tail: msg == MSG_READONCE, payload: cz_payload_t'(h)});
    if (msg == MSG_WRITEPARTIAL) begin
      q_queue.push_back('{head: 1'b0, tail: 1'b0, payload: cz_payload_t'(iop.mask)});
    end
    if (msg != MSG_READONCE) begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        q_queue.push_back('{head: 1'b0, tail: b == BEATS_PER_LINE - 1,
                            payload: iop.data[b*PAYLOAD_W+:PAYLOAD_W]});
      end
    end
    kind_seen[kind_of(msg)][entry_of(l)]++;
    iop_txn = iop_txn + 1'b1;
    ops_issued++;
    if (trace) $display("%0d: I/O port %s line %0d", cycle, msg.name(), l);
  endfunction

  function automatic void iop_issue_random();
    unique case ($urandom_range(2))
      0: iop_issue($urandom_range(num_lines - 1), MSG_READONCE);
      1: iop_issue($urandom_range(num_lines - 1), MSG_WRITELINE);
      default: iop_issue($urandom_range(num_lines - 1), MSG_WRITEPARTIAL);
    endcase
  endfunction

  // An error completion is right only around a link down
  function automatic logic err_allowed(input longint since);
    return expect_err || (down_seen && (!link_up || since < up_time));
  endfunction

  // I/O port: Data or WriteDone, from the proxy home or a local owner
  function automatic void iop_take(input cz_hdr_t h, input line_data_t data);
    int l;
    l = line_index(h.line);
    if (!iop.valid || iop.line != l || h.txn != iop.txn || h.dst != iop_node()) begin
      fail($sformatf("I/O port: unexpected %s for line %0d", h.msg.name(), l));
      return;
    end
    if (h.msg != (iop.msg == MSG_READONCE ? MSG_DATA : MSG_WRITEDONE)) begin
      fail($sformatf("I/O port: %s answered with %s", iop.msg.name(), h.msg.name()));
    end
    if (h.err) begin
      err_fills++;
      kind_errs[kind_of(iop.msg)]++;
      if (!err_allowed(iop.since)) fail($sformatf("I/O port: error answer for line %0d", l));
    end else begin
      if (expect_err) fail($sformatf("I/O port: answer for line %0d with the link down", l));
      if (iop.msg == MSG_READONCE && data !== golden[l]) begin
        fail($sformatf("I/O port: ReadOnce of line %0d differs from the reference", l));
      end
      if (iop.msg != MSG_READONCE && !iop.far_done) begin
        fail($sformatf("I/O port: WriteDone for line %0d before the write", l));
      end
    end
    if (iop.msg == MSG_READONCE) begin
      cz_hdr_t u;
      u = agent_hdr(0, MSG_UNBLOCK, l, h.trk);
      u.runit = UNIT_IOP;
      push_packet(rin_queue, u, 1'b0, '0);
    end
    if (trace) $display("%0d: I/O port done %s line %0d err %0d", cycle, iop.msg.name(), l, h.err);
    iop.valid = 1'b0;
    inflight--;
    ops_done++;
  endfunction

  // Agents: an answer with or without data for the pending request
  function automatic void take_answer(input int a, input int l, input logic with_data,
                                      input line_data_t data, input cz_grant_e grant,
                                      input int acks, input logic [5:0] trk, input logic is_err);
    if (!pend[a].valid || pend[a].line != l || pend[a].got_resp) begin
      fail($sformatf("agent %0d: unexpected answer for line %0d", a, l));
      return;
    end
    pend[a].got_resp = 1'b1;
    pend[a].got_data = with_data;
    pend[a].data = data;
    pend[a].grant = grant;
    pend[a].acks_need = acks;
    pend[a].trk = trk;
    pend[a].err = is_err;
  endfunction

  // Agents: a request is complete once its answer and every InvAck are in
  function automatic void complete(input int a);
    int         l;
    logic       put;
    line_data_t value;
    l = pend[a].line;
    put = pend[a].msg inside {MSG_PUTE, MSG_PUTM};
    if (put) begin
      // The writeback buffer empties with PutAck
      if (pend[a].err) fail($sformatf("agent %0d: PutAck with an error", a));
      l2_state[a][l] = L2_I;
      l2_err[a][l] = 1'b0;
    end else if (pend[a].reject) begin
      if (pend[a].err) err_fills++;
      else fail($sformatf("agent %0d: AmoResult without err for refused line %0d", a, l));
    end else if (pend[a].err && !(pend[a].msg != MSG_AMO && far_err[l])) begin
      err_fills++;
      if (pend[a].msg == MSG_AMO) kind_errs[kind_of(MSG_AMO)]++;
      if (!err_allowed(pend[a].since)) begin
        fail($sformatf("agent %0d: error fill for line %0d", a, l));
      end
      // The L2 installs an error fill as it would any other, GetS in S and
      // GetM or Upgrade in M, with data that is not defined
      if (pend[a].msg != MSG_AMO) begin
        if (pend[a].grant != (pend[a].msg == MSG_GETS ? GRANT_S : GRANT_M)) begin
          fail($sformatf("agent %0d: error fill of a %s with grant %s", a, pend[a].msg.name(),
                         pend[a].grant.name()));
        end
        // Copies of the old session may still be there until the flush,
        // but the copy of an earlier error fill must be gone
        for (int o = 0; o < AGENTS; o++) begin
          if (o != a && l2_err[o][l] && l2_state[o][l] != L2_I) begin
            fail($sformatf("agent %0d: error fill of line %0d while agent %0d holds one", a, l, o));
          end
        end
        l2_state[a][l] = pend[a].msg == MSG_GETS ? L2_S : L2_M;
        l2_data[a][l] = pend[a].data;
        l2_err[a][l] = 1'b1;
        err_copies++;
        settled_pipe_cover(a, 1'b1);
      end
    end else if (pend[a].msg == MSG_AMO) begin
      if (expect_err) fail($sformatf("agent %0d: AmoResult for line %0d with the link down", a, l));
      if (!pend[a].far_done) begin
        fail($sformatf("agent %0d: AmoResult for line %0d before the far home did it", a, l));
      end else if (pend[a].data[63:0] !== pend[a].amo_old) begin
        fail($sformatf("agent %0d: AmoResult %h for line %0d, the reference has %h", a,
                       pend[a].data[63:0], l, pend[a].amo_old));
      end
    end else begin
      if (expect_err) fail($sformatf("agent %0d: fill for line %0d with the link down", a, l));
      // A grant whose data the far home marked bad is installed as usual,
      // and its data becomes the line's reference
      if (pend[a].err) begin
        err_fills++;
        err_grants++;
        far_err[l] = 1'b0;
        golden[l] = pend[a].data;
      end
      if (pend[a].got_data) begin
        value = pend[a].data;
      end else begin
        if (l2_state[a][l] != L2_S) begin
          fail($sformatf("agent %0d: Grant for line %0d without an S copy", a, l));
        end
        value = l2_data[a][l];
      end
      if (value !== golden[l]) begin
        fail($sformatf("agent %0d: line %0d data differs from the reference", a, l));
      end
      if (pend[a].msg == MSG_GETS && pend[a].grant == GRANT_M) begin
        fail($sformatf("agent %0d: GetS granted M", a));
      end
      if (pend[a].msg != MSG_GETS && pend[a].grant != GRANT_M) begin
        fail($sformatf("agent %0d: %s granted %s", a, pend[a].msg.name(), pend[a].grant.name()));
      end
      l2_data[a][l] = value;
      l2_err[a][l] = 1'b0;
      settled_pipe_cover(a, 1'b0);
      unique case (pend[a].grant)
        GRANT_S: l2_state[a][l] = L2_S;
        GRANT_E: l2_state[a][l] = $urandom_range(1) ? L2_M : L2_E;
        default: l2_state[a][l] = L2_M;
      endcase
      if (l2_state[a][l] == L2_M) begin
        golden[l] = random_line();
        l2_data[a][l] = golden[l];
        far_written[l] = 1'b1;
      end
      check_line(l);
    end
    if (!put && pend[a].msg != MSG_AMO) begin
      push_packet(rin_queue, agent_hdr(a, MSG_UNBLOCK, l, pend[a].trk), 1'b0, '0);
    end
    if (trace) $display("%0d: agent %0d done line %0d grant %0d err %0d", cycle, a, l,
                        pend[a].grant, pend[a].err);
    pend[a].valid = 1'b0;
    inflight--;
    ops_done++;
    // The L2 evicts an M line from an error fill at once, so that its PutM
    // crosses the Recall of that copy
    if (err_put && l2_err[a][l] && l2_state[a][l] == L2_M) begin
      num_ops++;
      l2_state[a][l] = L2_WB;
      puts++;
      issue_op(a, l, MSG_PUTM);
    end
  endfunction

  // Single writer across the socket's agents
  function automatic void check_line(input int l);
    int owners;
    int sharers;
    owners  = 0;
    sharers = 0;
    for (int a = 0; a < AGENTS; a++) begin
      if (l2_state[a][l] inside {L2_E, L2_M}) owners++;
      if (l2_state[a][l] == L2_S) sharers++;
    end
    if (owners > 1 || (owners == 1 && sharers > 0)) begin
      fail($sformatf("line %0d: %0d owners and %0d sharers", l, owners, sharers));
    end
  endfunction

  // Agents: a forward or an Inv from the proxy home
  function automatic void take_forward(input cz_hdr_t h);
    int a;
    int r;
    int l;
    a = agent_of(h.dst);
    r = agent_of(h.req);
    l = line_index(h.line);
    if (a < 0 || l < 0 || h.dunit != UNIT_AGENT) begin
      fail($sformatf("F message %s to node %0d for an unknown line or unit", h.msg.name(), h.dst));
      return;
    end
    if (trace) $display("%0d: %s to agent %0d line %0d req %0d acks %0d", cycle, h.msg.name(), a,
                        l, r, h.acks);
    unique case (h.msg)
      MSG_FWDGETS, MSG_FWDGETM: begin
        local_fwds++;
        if (!(l2_state[a][l] inside {L2_E, L2_M, L2_WB}) || (r < 0 && h.req != home_node)) begin
          fail($sformatf("%s to agent %0d, which does not own line %0d", h.msg.name(), a, l));
          return;
        end
        if (h.msg == MSG_FWDGETS) begin
          cz_hdr_t cb;
          cb = agent_hdr(a, MSG_COPYBACK, l, h.trk);
          cb.dirty = l2_state[a][l] inside {L2_M, L2_WB};
          push_packet(rin_queue, cb, 1'b1, l2_data[a][l]);
          if (r < 0) begin
            push_packet(rin_queue, owner_data(a, l, h.trk), 1'b1, l2_data[a][l]);
          end else begin
            take_answer(r, l, 1'b1, l2_data[a][l], GRANT_S, 0, h.trk, 1'b0);
          end
          if (l2_state[a][l] != L2_WB) l2_state[a][l] = L2_S;
        end else begin
          take_answer(r, l, 1'b1, l2_data[a][l], GRANT_M, int'(h.acks), h.trk, 1'b0);
          if (l2_state[a][l] != L2_WB) l2_state[a][l] = L2_I;
          l2_err[a][l] = 1'b0;
        end
      end
      MSG_FWDREADONCE: begin
        // The owner keeps its state and sends the line to the I/O port, or
        // for a snoop to the proxy home
        if (h.runit == UNIT_IOP) begin
          cz_hdr_t d;
          local_fwds++;
          if (!(l2_state[a][l] inside {L2_E, L2_M, L2_WB}) || h.req != iop_node()) begin
            fail($sformatf("FwdReadOnce to agent %0d for the I/O port, line %0d", a, l));
            return;
          end
          d = agent_hdr(a, MSG_DATA, l, h.trk);
          d.dst = h.req;
          d.txn = h.txn;
          iop_take(d, l2_data[a][l]);
          return;
        end
        if (!(l2_state[a][l] inside {L2_E, L2_M, L2_WB}) || h.req != home_node) begin
          fail($sformatf("FwdReadOnce to agent %0d, which does not own line %0d", a, l));
          return;
        end
        push_packet(rin_queue, owner_data(a, l, h.trk), 1'b1, l2_data[a][l]);
      end
      MSG_INV: begin
        if (l2_state[a][l] inside {L2_E, L2_M}) fail($sformatf("Inv to owner %0d", a));
        l2_state[a][l] = L2_I;
        l2_err[a][l] = 1'b0;
        if (r < 0 || !pend[r].valid || pend[r].line != l) begin
          fail($sformatf("Inv for line %0d names no waiting requester", l));
        end else begin
          pend[r].acks_got++;
        end
      end
      MSG_RECALL: begin
        int unsigned hold;
        // An agent's own hold goes before the test's
        hold = hold_for[a] != 0 ? hold_for[a] : recall_hold;
        if (hold != 0 && l2_err[a][l] && l2_state[a][l] != L2_I) begin
          held_recalls.push_back('{due: cycle + longint'(hold), hdr: h});
          return;
        end
        answer_recall(h);
      end
      default: fail($sformatf("unexpected F message %s", h.msg.name()));
    endcase
  endfunction

  // Agents: the answer to a Recall
  function automatic void answer_recall(input cz_hdr_t h);
    int      a;
    int      l;
    cz_hdr_t ra;
    a = agent_of(h.dst);
    l = line_index(h.line);
    recalls++;
    // An agent reports an owned line that a plain Recall meets
    if (!h.owner && l2_state[a][l] inside {L2_E, L2_M}) begin
      fail($sformatf("Recall without owner to agent %0d, which holds line %0d in %s", a, l,
                     l2_state[a][l].name()));
    end
    // The copy of an error fill goes by a plain Recall from S and an owner
    // Recall from M, the writeback buffer included
    if (l2_err[a][l] && l2_state[a][l] != L2_I) begin
      err_recalls++;
      if (err_open[a][l]) err_answered[a][l] = 1'b1;
      if (l2_state[a][l] == L2_WB) err_wb_recalls++;
      if (h.owner != (l2_state[a][l] != L2_S)) begin
        fail($sformatf("Recall with owner %0d of line %0d, which agent %0d holds in %s from an error fill",
                       h.owner, l, a, l2_state[a][l].name()));
      end
    end else if (!snp_out[l] && !(pend[a].valid && pend[a].line == l && pend[a].msg == MSG_PUTE))
    begin
      // No snoop and no PutE of this agent explains it, so a directory
      // victim does
      victim_recalls++;
    end
    l2_err[a][l] = 1'b0;
    // An owner Recall takes the line, from the writeback buffer too
    if (h.owner && l2_state[a][l] inside {L2_E, L2_M, L2_WB}) begin
      ra = agent_hdr(a, MSG_RECALLDATA, l, h.trk);
      ra.dirty = l2_state[a][l] == L2_M || (l2_state[a][l] == L2_WB && pend[a].msg == MSG_PUTM);
      push_packet(rin_queue, ra, 1'b1, l2_data[a][l]);
    end else begin
      push_packet(rin_queue, agent_hdr(a, MSG_RECALLACK, l, h.trk), 1'b0, '0);
    end
    if (l2_state[a][l] != L2_WB) l2_state[a][l] = L2_I;
  endfunction

  // Agents: the owner's Data for a snoop of the proxy home
  function automatic cz_hdr_t owner_data(input int a, input int l, input logic [5:0] trk);
    cz_hdr_t d;
    d = agent_hdr(a, MSG_DATA, l, trk);
    d.grant = GRANT_S;
    return d;
  endfunction

  // Agents: Data or Grant from the proxy home
  function automatic void take_response(input cz_hdr_t h, input line_data_t data);
    int a;
    int l;
    if (h.dunit == UNIT_IOP) begin
      iop_take(h, data);
      return;
    end
    a = agent_of(h.dst);
    l = line_index(h.line);
    if (a < 0 || l < 0 || h.dunit != UNIT_AGENT) begin
      fail($sformatf("R message %s to node %0d for an unknown line or unit", h.msg.name(), h.dst));
      return;
    end
    if (pend[a].valid && h.txn != pend[a].txn) begin
      fail($sformatf("agent %0d: answer for txn %0d, waiting on %0d", a, h.txn, pend[a].txn));
    end
    if (trace) $display("%0d: %s to agent %0d line %0d grant %0d acks %0d err %0d", cycle,
                        h.msg.name(), a, l, h.grant, h.acks, h.err);
    unique case (h.msg)
      MSG_DATA: take_answer(a, l, 1'b1, data, h.grant, int'(h.acks), h.trk, h.err);
      MSG_GRANT: take_answer(a, l, 1'b0, '0, h.grant, int'(h.acks), h.trk, h.err);
      MSG_PUTACK: take_answer(a, l, 1'b0, '0, GRANT_S, 0, h.trk, h.err);
      MSG_AMORESULT: begin
        if (pend[a].msg != MSG_AMO) fail($sformatf("agent %0d: AmoResult for a %s", a,
                                                   pend[a].msg.name()));
        take_answer(a, l, 1'b1, data, GRANT_S, 0, h.trk, h.err);
      end
      default: fail($sformatf("unexpected R message %s", h.msg.name()));
    endcase
  endfunction

  // Far global home: a REQ from the proxy home
  // Lowest free far tracker, taken for line l; -1 when none is free
  function automatic int far_take_id(input int l);
    int id;
    id = -1;
    for (int i = 0; i < FAR_IDS; i++) begin
      if (id < 0 && !far_id_used[i]) id = i;
    end
    if (id < 0) begin
      fail("far home out of trackers");
      return -1;
    end
    far_id_used[id] = 1'b1;
    far_id_line[id] = l;
    far_busy[l] = 1'b1;
    return id;
  endfunction

  function automatic void take_req(input cz_sock_hdr_t h, input int data_flits,
                                   input line_data_t req_data, input logic [63:0] side);
    int           l;
    int           id;
    far_rsp_t     rsp;
    cz_sock_hdr_t a;
    logic         data;
    l = line_index(h.line);
    if (!link_up) fail("REQ sent while the link is not up");
    if (l < 0) begin
      fail("REQ for an unknown line");
      return;
    end
    for (int r = 0; r < AGENTS; r++) begin
      if (pend[r].valid && pend[r].reject && pend[r].line == l) begin
        fail($sformatf("REQ kind %0d for line %0d, whose AMO home must refuse", h.kind, l));
      end
    end
    // The global home keeps the line busy until RemoteUnblock, and RSP and
    // REQ are not ordered on the link
    if (far_busy[l] || snp_out[l]) begin
      deferred.push_back('{hdr: h, flits: 3'(data_flits), data: req_data, side: side});
      return;
    end
    // An AMO or a DMA write recalls every copy of the socket first
    if (h.kind inside {REQ_AMO, REQ_WRITELINE, REQ_WRITEPARTIAL} && perm[l] != PERM_NONE) begin
      if (!forced_snoop && snp_credits != 0 && !line_deferred(l)) far_recall(l);
      deferred.push_back('{hdr: h, flits: 3'(data_flits), data: req_data, side: side});
      return;
    end
    if (data_flits != int'(cz_sock_data_flits(SCLASS_REQ, h.kind, h.dirty))) begin
      fail($sformatf("REQ kind %0d with %0d data flits", h.kind, data_flits));
    end
    if (far_giveup[l]) fail($sformatf("REQ for line %0d ahead of its give-up's RemoteAck", l));
    if (h.kind inside {REQ_PUTE, REQ_PUTM, REQ_DOWNGRADE}) begin
      take_giveup(h, l, data_flits, req_data);
      return;
    end
    if (h.kind inside {REQ_READONCE, REQ_AMO, REQ_WRITELINE, REQ_WRITEPARTIAL}) begin
      take_other(h, l, req_data, side);
      return;
    end
    remote_reqs++;
    id = far_take_id(l);
    if (id < 0) return;
    a = '0;
    a.line = h.line;
    a.home_trk = h.home_trk;
    a.agent_trk = SOCK_TRK_W'(id);
    data = 1'b1;
    unique case (h.kind)
      REQ_GETS: begin
        if (perm[l] == PERM_EM) fail($sformatf("RemoteGetS for line %0d held in E or M", l));
        a.grant = perm[l] == PERM_NONE && $urandom_range(1) ? GRANT_E : GRANT_S;
        perm[l] = a.grant == GRANT_E ? PERM_EM : PERM_S;
      end
      REQ_GETM: begin
        if (perm[l] == PERM_EM) fail($sformatf("RemoteGetM for line %0d held in E or M", l));
        a.grant = GRANT_M;
        perm[l] = PERM_EM;
      end
      REQ_UPGRADE: begin
        if (perm[l] == PERM_EM) fail($sformatf("RemoteUpgrade for line %0d held in E or M", l));
        a.grant = GRANT_M;
        data = perm[l] != PERM_S || $urandom_range(99) < data_grant_pct;
        perm[l] = PERM_EM;
      end
      default: fail($sformatf("unexpected REQ kind %0d", h.kind));
    endcase
    // A fresh grant starts from the far home's copy. A line that a tile
    // wrote after a link down and then lost in the flush is clean again.
    far_written[l] = 1'b0;
    a.kind = data ? RSP_DATA : RSP_GRANT;
    // A memory error behind the far home marks the data of a grant
    if (data && data_err_pct != 0 && $urandom_range(99) < data_err_pct) begin
      a.err = 1'b1;
      far_err[l] = 1'b1;
    end
    far_snooped[l] = 1'b0;
    rsp = '0;
    rsp.due = 64'(cycle) + 64'($urandom_range(delay_max, delay_min));
    rsp.flits = data ? 3'd5 : 3'd1;
    rsp.flit[0] = '{head: 1'b1, tail: !data, payload: cz_payload_t'(a)};
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      rsp.flit[b+1] = '{head: 1'b0, tail: b == BEATS_PER_LINE - 1,
                        payload: golden[l][b*PAYLOAD_W+:PAYLOAD_W]};
    end
    far_list.push_back(rsp);
    if (trace) $display("%0d: far home kind %0d line %0d trk %0d grant %0d data %0d", cycle,
                        h.kind, l, h.home_trk, a.grant, data);
  endfunction

  // Far global home: a REQ of this line waits already
  function automatic logic line_deferred(input int l);
    for (int i = 0; i < deferred.size(); i++) begin
      if (line_index(deferred[i].hdr.line) == l) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Far global home: the Recall of an AMO or a DMA write
  function automatic void far_recall(input int l);
    cz_sock_hdr_t s;
    s = '0;
    s.kind = SNP_RECALL;
    s.line = line_addr(l);
    s.slot = SLOT_W'(l);
    s.owner = perm[l] == PERM_EM;
    snp_msg[l] = MSG_RECALL;
    snp_owner[l] = s.owner;
    snp_out[l] = 1'b1;
    snp_credits--;
    snoops++;
    forced_snoop = 1'b1;
    forced_flit = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(s)};
    if (trace) $display("%0d: far recall line %0d owner %0d", cycle, l, s.owner);
  endfunction

  // Far global home: a ReadOnce, an AMO or a DMA write, done at once and
  // answered after a delay
  function automatic void take_other(input cz_sock_hdr_t h, input int l, input line_data_t req_data,
                                     input logic [63:0] side);
    far_rsp_t     rsp;
    cz_sock_hdr_t a;
    int           id;
    int           who;
    a = '0;
    a.line = h.line;
    a.home_trk = h.home_trk;
    rsp = '0;
    rsp.due = 64'(cycle) + 64'($urandom_range(delay_max, delay_min));
    unique case (h.kind)
      REQ_READONCE: begin
        if (!iop.valid || iop.msg != MSG_READONCE || iop.line != l) begin
          fail($sformatf("RemoteReadOnce of line %0d, which the I/O port does not read", l));
        end
        if (perm[l] == PERM_EM) fail($sformatf("RemoteReadOnce for line %0d held in E or M", l));
        remote_reqs++;
        id = far_take_id(l);
        if (id < 0) return;
        a.kind = RSP_DATA;
        a.agent_trk = SOCK_TRK_W'(id);
        a.grant = GRANT_S;
        rsp.flits = 3'd5;
        for (int b = 0; b < BEATS_PER_LINE; b++) begin
          rsp.flit[b+1] = '{head: 1'b0, tail: b == BEATS_PER_LINE - 1,
                            payload: golden[l][b*PAYLOAD_W+:PAYLOAD_W]};
        end
      end
      REQ_AMO: begin
        who = -1;
        for (int r = 0; r < AGENTS; r++) begin
          if (who < 0 && pend[r].valid && pend[r].msg == MSG_AMO && pend[r].line == l
              && !pend[r].far_done && pend[r].amo_op == h.amo_op && pend[r].amo_dw == h.amo_dw
              && pend[r].amo_offset == h.offset && pend[r].operand == side) begin
            who = r;
          end
        end
        if (who < 0) begin
          fail($sformatf("RemoteAMO of line %0d matches no open AMO", l));
          return;
        end
        pend[who].amo_old = amo_apply(golden[l], h.amo_op, h.amo_dw, h.offset, side);
        pend[who].far_done = 1'b1;
        data_reqs++;
        a.kind = RSP_AMORESULT;
        rsp.flits = 3'd2;
        rsp.flit[1] = '{head: 1'b0, tail: 1'b1, payload: cz_payload_t'(pend[who].amo_old)};
      end
      default: begin
        if (!iop.valid || iop.line != l || iop.msg != (h.kind == REQ_WRITELINE ? MSG_WRITELINE
            : MSG_WRITEPARTIAL)) begin
          fail($sformatf("DMA write kind %0d of line %0d, which the I/O port does not write",
                         h.kind, l));
        end else if (req_data !== iop.data) begin
          fail($sformatf("DMA write of line %0d with other data than the I/O port's", l));
        end else if (h.kind == REQ_WRITEPARTIAL && side !== iop.mask) begin
          fail($sformatf("WritePartial of line %0d with mask %h, the I/O port sent %h", l, side,
                         iop.mask));
        end else begin
          for (int b = 0; b < LINE_BITS / 8; b++) begin
            if (h.kind == REQ_WRITELINE || iop.mask[b]) golden[l][b*8+:8] = req_data[b*8+:8];
          end
          iop.far_done = 1'b1;
        end
        data_reqs++;
        a.kind = RSP_WRITEDONE;
        rsp.flits = 3'd1;
      end
    endcase
    rsp.flit[0] = '{head: 1'b1, tail: rsp.flits == 3'd1, payload: cz_payload_t'(a)};
    far_list.push_back(rsp);
    if (trace) $display("%0d: far home kind %0d line %0d trk %0d", cycle, h.kind, l, h.home_trk);
  endfunction

  // Far global home: a give-up, acknowledged after a delay
  function automatic void take_giveup(input cz_sock_hdr_t h, input int l, input int data_flits,
                                      input line_data_t req_data);
    far_rsp_t     rsp;
    cz_sock_hdr_t a;
    giveups++;
    if (data_flits != 0) giveup_lines++;
    // A snoop may have taken the permission since the grant, and the
    // give-up that crossed it is then stale
    if (perm[l] != PERM_EM && !far_snooped[l]) begin
      fail($sformatf("give-up kind %0d of line %0d not held in E or M", h.kind, l));
    end
    if (perm[l] == PERM_EM) begin
      if (data_flits != 0 && req_data !== golden[l]) begin
        fail($sformatf("give-up kind %0d of line %0d with stale data", h.kind, l));
      end
      if (data_flits == 0 && far_written[l]) begin
        fail($sformatf("give-up kind %0d of line %0d drops written data", h.kind, l));
      end
      perm[l] = h.kind == REQ_DOWNGRADE ? PERM_S : PERM_NONE;
      if (data_flits != 0) far_written[l] = 1'b0;
    end
    far_giveup[l] = 1'b1;
    a = '0;
    a.kind = RSP_ACK;
    a.line = h.line;
    a.home_trk = h.home_trk;
    rsp = '0;
    rsp.due = 64'(cycle) + 64'($urandom_range(delay_max, delay_min));
    rsp.flits = 3'd1;
    rsp.flit[0] = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(a)};
    rsp.ack_line = 32'(l + 1);
    far_list.push_back(rsp);
    if (trace) $display("%0d: far home give-up kind %0d line %0d trk %0d", cycle, h.kind, l,
                        h.home_trk);
  endfunction

  // Far global home: a snoop
  function automatic void send_snoop(input int l);
    cz_sock_hdr_t s;
    logic         pending;
    pending = far_busy[l] || snp_out[l] || far_giveup[l];
    for (int i = 0; i < deferred.size(); i++) begin
      if (line_index(deferred[i].hdr.line) == l) pending = 1'b1;
    end
    if (pending || perm[l] == PERM_NONE) return;
    s = '0;
    s.line = line_addr(l);
    s.slot = SLOT_W'(l);
    if (perm[l] == PERM_EM) begin
      unique case ($urandom_range(3))
        0: begin
          s.kind = SNP_FWDGETS;
          snp_msg[l] = MSG_FWDGETS;
        end
        1: begin
          s.kind = SNP_FWDGETM;
          snp_msg[l] = MSG_FWDGETM;
        end
        2: begin
          s.kind = SNP_FWDREADONCE;
          snp_msg[l] = MSG_FWDREADONCE;
        end
        default: begin
          s.kind = SNP_RECALL;
          s.owner = 1'b1;
          snp_msg[l] = MSG_RECALL;
        end
      endcase
    end else if ($urandom_range(1) == 0) begin
      s.kind = SNP_INV;
      snp_msg[l] = MSG_INV;
    end else begin
      s.kind = SNP_RECALL;
      snp_msg[l] = MSG_RECALL;
    end
    snp_owner[l] = s.owner;
    snp_out[l] = 1'b1;
    snp_credits--;
    snoops++;
    snp_send = 1'b1;
    snp_send_flit = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(s)};
    if (trace) $display("%0d: far snoop %s line %0d", cycle, snp_msg[l].name(), l);
  endfunction

  // Far global home: the answer of a snoop
  function automatic void take_answer_snoop(input cz_sock_hdr_t h, input int data_flits,
                                            input line_data_t d);
    int           l;
    cz_sock_rsp_e want;
    l = int'(h.slot);
    snoop_answers++;
    if (l >= int'(num_lines) || !snp_out[l] || line_addr(l) != h.line) begin
      fail($sformatf("snoop answer kind %0d for slot %0d, which waits for none", h.kind, h.slot));
      return;
    end
    unique case (snp_msg[l])
      MSG_FWDGETS: want = RSP_COPYBACK;
      MSG_FWDGETM, MSG_FWDREADONCE: want = RSP_FWDDATA;
      MSG_INV: want = RSP_INVACK;
      default: want = snp_owner[l] ? RSP_RECALLDATA : RSP_RECALLACK;
    endcase
    // A snoop of a line the socket does not hold finds no copy
    if (snp_nocopy[l] && snp_msg[l] != MSG_RECALL) want = RSP_NOCOPY;
    if (h.kind != want) begin
      fail($sformatf("%s of line %0d answered with kind %0d", snp_msg[l].name(), l, h.kind));
    end
    if (data_flits != int'(cz_sock_data_flits(SCLASS_RSP, h.kind, h.dirty))) begin
      fail($sformatf("snoop answer kind %0d with %0d data flits", h.kind, data_flits));
    end
    if (data_flits != 0 && d !== golden[l]) begin
      fail($sformatf("%s of line %0d answered with stale data", snp_msg[l].name(), l));
    end
    unique case (snp_msg[l])
      MSG_FWDGETS: begin
        perm[l] = PERM_S;
        far_written[l] = 1'b0;
      end
      MSG_FWDREADONCE: ;
      default: begin
        perm[l] = PERM_NONE;
        far_written[l] = 1'b0;
      end
    endcase
    far_snooped[l] = 1'b1;
    snp_out[l] = 1'b0;
    snp_nocopy[l] = 1'b0;
    if (trace) $display("%0d: far snoop answer kind %0d line %0d", cycle, h.kind, l);
  endfunction

  // Far global home: a link down forgets the socket
  function automatic void link_down();
    down_seen = 1'b1;
    down_start = cycle;
    up_time = 64'h7fff_ffff_ffff_ffff;
    closes++;
    far_list.delete();
    deferred.delete();
    rsp_queue.delete();
    for (int l = 0; l < MAX_LINES; l++) begin
      perm[l] = PERM_NONE;
      far_busy[l] = 1'b0;
      far_giveup[l] = 1'b0;
      far_err[l] = 1'b0;
      far_written[l] = 1'b0;
      far_snooped[l] = 1'b0;
      snp_out[l] = 1'b0;
    end
    for (int i = 0; i < FAR_IDS; i++) begin
      far_id_used[i] = 1'b0;
    end
    // Snoops in flight are forgotten, and their credits come back with the
    // link's reset of its counters
    snp_ignore = SNP_CREDITS - snp_credits;
    snp_credits = SNP_CREDITS;
    if (trace) $display("%0d: link down", cycle);
  endfunction

  // Every local copy is gone once the proxy home has closed
  function automatic void check_flushed();
    for (int a = 0; a < AGENTS; a++) begin
      for (int l = 0; l < int'(num_lines); l++) begin
        if (l2_state[a][l] inside {L2_S, L2_E, L2_M}) begin
          fail($sformatf("agent %0d still holds line %0d after the close", a, l));
        end
      end
    end
    if (trace) $display("%0d: closed", cycle);
  endfunction

  // Far global home: RemoteUnblock
  function automatic void take_unblock(input cz_sock_hdr_t h);
    int id;
    id = int'(h.agent_trk);
    remote_unblocks++;
    if (h.kind != RSP_UNBLOCK) begin
      fail($sformatf("unexpected RSP kind %0d from the proxy home", h.kind));
      return;
    end
    if (id >= FAR_IDS || !far_id_used[id] || line_addr(far_id_line[id]) != h.line) begin
      fail($sformatf("RemoteUnblock for far tracker %0d, which waits for none", id));
      return;
    end
    far_busy[far_id_line[id]] = 1'b0;
    far_id_used[id] = 1'b0;
  endfunction

  // Cover counts
  function automatic void cover_hit(input string name);
    if (cover_count.exists(name)) begin
      cover_count[name]++;
    end else begin
      cover_count[name] = 1;
    end
  endfunction

  function automatic int unsigned cover_of(input string name);
    return cover_count.exists(name) ? cover_count[name] : 0;
  endfunction

  function automatic void cover_print();
    foreach (cover_count[name]) $display("COVER %s %0d", name, cover_count[name]);
  endfunction

  // Settled: a fill head offered on R. An error fill of a GetS, GetM or
  // Upgrade opens a copy.
  function automatic void settled_fill(input cz_hdr_t h, input logic taken);
    int a;
    int l;
    if (h.dunit != UNIT_AGENT || !h.err || !(h.msg inside {MSG_DATA, MSG_GRANT})) return;
    a = agent_of(h.dst);
    l = line_index(h.line);
    if (a < 0 || l < 0) return;
    if (err_open[a][l]) begin
      if (taken && link_up && cycle - err_since[a][l] >= 500) cover_hit("settled_fill_held");
      return;
    end
    if (!pend[a].valid || pend[a].got_resp || far_err[l]
        || !(pend[a].msg inside {MSG_GETS, MSG_GETM, MSG_UPGRADE})) begin
      return;
    end
    err_open[a][l] = 1'b1;
    err_since[a][l] = cycle;
    err_open_count++;
    // The fill was decided while the link was not up, so the proxy home
    // cannot have read settled with the link up since
    if (settled_ups != ups_at_down) begin
      fail($sformatf("settled with the link up while the error fill of agent %0d line %0d was due",
                     a, l));
    end
    // A request from before the link down that is answered after the close
    if (!closing && !link_up && down_seen && pend[a].since < down_start) begin
      err_sleeper[a][l] = 1'b1;
      cover_hit("settled_sleeper_down");
    end
  endfunction

  // Settled: a flit into the proxy home on Rin. The head of the Recall
  // answer closes the copy, because the proxy home drops its data.
  function automatic void settled_answer(input cz_flit_t flit);
    int      a;
    int      l;
    cz_hdr_t h;
    if (!flit.head) return;
    h = cz_hdr_t'(flit.payload);
    if (!(h.msg inside {MSG_RECALLACK, MSG_RECALLDATA})) return;
    a = agent_of(h.src);
    l = line_index(h.line);
    if (a < 0 || l < 0 || !err_answered[a][l]) return;
    if (trace) $display("%0d: Recall answer of agent %0d line %0d taken", cycle, a, l);
    err_open[a][l] = 1'b0;
    err_answered[a][l] = 1'b0;
    err_sleeper[a][l] = 1'b0;
    err_open_count--;
    last_answer = cycle;
  endfunction

  // Settled: a request head taken on Q
  function automatic void settled_accept(input cz_hdr_t h);
    int a;
    if (h.runit != UNIT_AGENT) return;
    a = agent_of(h.src);
    if (a < 0) return;
    accepted_at[a] = cycle;
    accepted_down[a] = !link_up;
  endfunction

  // Settled: a request that the proxy home took while the link was not up
  // and that was still in its pipeline when the link came up
  function automatic void settled_pipe_cover(input int a, input logic is_err);
    longint lead;
    if (!accepted_down[a] || !link_up || up_time < accepted_at[a]) return;
    lead = up_time - accepted_at[a];
    if (lead > 10) return;
    $display("%0d: agent %0d %s taken %0d cycles before the link came up, %s", cycle, a,
             pend[a].msg.name(), lead, is_err ? "error fill" : "served over the link");
    if (lead == 1) cover_hit("settled_pipe_last_cycle");
    if (lead >= 1 && lead <= 8) cover_hit(is_err ? "settled_pipe_err" : "settled_pipe_served");
  endfunction

  // Settled: the checks of one cycle, on the values before the edge
  function automatic void settled_step();
    logic risky;
    if (trace && settled != settled_prev) $display("%0d: settled %0d", cycle, settled);
    if (link_up && settled) settled_ups++;
    if (!link_up) ups_at_down = settled_ups;
    if (r_valid && r_flit.head) settled_fill(cz_hdr_t'(r_flit.payload), r_ready);

    // Never settled with a copy open, and never falling while the link
    // stays up
    if (settled && err_open_count != 0 && !open_flagged) begin
      fail($sformatf("settled with %0d copies of error fills open", err_open_count));
      open_flagged = 1'b1;
    end
    if (err_open_count == 0) open_flagged = 1'b0;
    if (link_up_prev && link_up && settled_prev && !settled) begin
      fail("settled fell while the link stayed up");
    end

    // Settled soon once nothing is open and no request that may still
    // get an error fill is waiting
    risky = err_open_count != 0 || !sweep_done || closing
        || (iop.valid && !(link_up && iop.since >= up_time));
    for (int a = 0; a < AGENTS; a++) begin
      if (pend[a].valid && !(link_up && pend[a].since >= up_time)) risky = 1'b1;
    end
    if (risky) quiet_since = cycle;
    if (settled && !settled_prev) begin
      settled_rose = cycle;
      if (!risky && cycle - quiet_since > lag_max) lag_max = cycle - quiet_since;
      if (link_up && link_up_prev) cover_hit("settled_rose_link_up");
      if (open_max > 1) cover_hit("settled_rose_after_several");
    end
    if (settled) begin
      open_max = 0;
      late_flagged = 1'b0;
    end else if (link_up && err_open_count > open_max) begin
      open_max = err_open_count;
    end
    if (!settled && cycle - quiet_since > SETTLE_LAG && !late_flagged) begin
      fail($sformatf("settled still low %0d cycles after the last error completion",
                     cycle - quiet_since));
      late_flagged = 1'b1;
    end

    // The link comes up
    if (link_up && !link_up_prev && down_seen) begin
      if (settled && cycle - quiet_since > SETTLE_LAG) cover_hit("settled_up_at_once");
      if (!settled) cover_hit("settled_up_held");
      for (int a = 0; a < AGENTS; a++) begin
        for (int l = 0; l < int'(num_lines); l++) begin
          if (err_sleeper[a][l]) cover_hit("settled_sleeper_up");
        end
      end
    end
    settled_prev = settled;
    link_up_prev = link_up;
  endfunction

  // Stream state
  cz_hdr_t    f_hdr;
  cz_hdr_t    r_hdr;
  line_data_t r_data;
  int         r_beat;
  logic       r_in_packet;
  logic       f_in_packet;

  function automatic logic model_idle();
    logic idle;
    idle = q_queue.size() == 0 && rin_queue.size() == 0 && rsp_queue.size() == 0
        && far_list.size() == 0 && deferred.size() == 0;
    for (int a = 0; a < AGENTS; a++) begin
      if (pend[a].valid) idle = 1'b0;
    end
    if (iop.valid || forced_snoop || held_recalls.size() != 0) idle = 1'b0;
    for (int l = 0; l < MAX_LINES; l++) begin
      if (far_busy[l] || far_giveup[l] || snp_out[l]) idle = 1'b0;
    end
    return idle;
  endfunction

  // One cycle of the model, on the values before the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
      rin_valid <= 1'b0;
      rsp_rx_valid <= 1'b0;
      snp_valid <= 1'b0;
      f_ready <= 1'b0;
      r_ready <= 1'b0;
      req_ready <= 1'b0;
      rsph_ready <= 1'b0;
      r_in_packet = 1'b0;
      f_in_packet = 1'b0;
      r_beat = 0;
    end else begin
      settled_step();

      // Flits that moved at this edge
      if (q_valid && q_ready) begin
        // Requests the proxy home has taken and not yet completed, each on
        // a tracker of its own
        if (q_flit.head) begin
          inflight++;
          if (inflight > inflight_max) inflight_max = inflight;
          settled_accept(cz_hdr_t'(q_flit.payload));
        end
        void'(q_queue.pop_front());
      end
      if (rin_valid && rin_ready) begin
        settled_answer(rin_flit);
        void'(rin_queue.pop_front());
      end
      if (rsp_rx_valid && rsp_rx_ready) void'(rsp_queue.pop_front());

      if (f_valid && f_ready) begin
        if (f_flit.head) begin
          f_hdr = cz_hdr_t'(f_flit.payload);
          if (!f_flit.tail) fail("F message with data flits");
          take_forward(f_hdr);
        end
      end

      if (r_valid && r_ready) begin
        if (r_flit.head) begin
          r_hdr = cz_hdr_t'(r_flit.payload);
          r_beat = 0;
          r_in_packet = !r_flit.tail;
          if (r_flit.tail) take_response(r_hdr, '0);
        end else begin
          r_data[r_beat*PAYLOAD_W+:PAYLOAD_W] = r_flit.payload;
          r_beat++;
          if (r_flit.tail) begin
            r_in_packet = 1'b0;
            if (r_beat != int'(cz_msg_data_flits(r_hdr.msg, r_hdr.partial))) begin
              fail($sformatf("R message %s with %0d data flits", r_hdr.msg.name(), r_beat));
            end
            take_response(r_hdr, r_data);
          end
        end
      end

      // The link drops what was in flight when it went down
      if (req_valid && req_ready && link_up) begin
        if (req_flit.head != (req_packet.size() == 0)) fail("REQ flit out of its packet");
        req_packet.push_back(req_flit);
        if (req_flit.tail) begin
          line_data_t   d;
          cz_sock_hdr_t h;
          logic [63:0]  side;
          int           first;
          // The mask of a partial write and the operand of an AMO come
          // ahead of the line
          h = cz_sock_hdr_t'(req_packet[0].payload);
          first = h.kind == REQ_WRITEPARTIAL ? 2 : 1;
          side = '0;
          if (h.kind inside {REQ_AMO, REQ_WRITEPARTIAL} && req_packet.size() > 1) begin
            side = req_packet[1].payload[63:0];
          end
          d = '0;
          for (int b = first; b < req_packet.size() && b < first + BEATS_PER_LINE; b++) begin
            d[(b-first)*PAYLOAD_W+:PAYLOAD_W] = req_packet[b].payload;
          end
          take_req(h, req_packet.size() - 1, d, side);
          req_packet.delete();
        end
      end

      if (line_credit) line_credits++;
      if (lost_inc) lost_lines++;
      if (err_compl_inc) err_compls++;
      if (no_loss && lost_inc) fail("a line was counted as lost");

      // Held Recall answers that are due
      for (int i = 0; i < held_recalls.size(); i++) begin
        if (held_recalls[i].due <= cycle) begin
          cz_hdr_t h;
          h = held_recalls[i].hdr;
          held_recalls.delete(i);
          answer_recall(h);
          break;
        end
      end

      // The link goes down, closes, stays down a while and comes back
      if (down_at >= 0 && cycle == down_at) begin
        link_up <= 1'b0;
        closing <= 1'b1;
        link_down();
      end
      if (closing && closed) begin
        closing <= 1'b0;
        check_flushed();
        if (up_after >= 0) up_at = cycle + up_after;
      end
      if (!link_up && !closing && down_seen
          && cycle >= (up_at >= 0 ? up_at : down_start + down_cycles)) begin
        link_up <= 1'b1;
        up_time = cycle;
        up_at = -1;
        if (closes < downs) down_at = cycle + longint'(down_gap);
        // Packets cut off by the link down are dropped
        req_packet.delete();
        rsp_packet.delete();
      end

      // An RSP flit at the edge of the link down goes with the link, since
      // the far home has already forgotten the snoop that it answers
      if (rsph_valid && rsph_ready && link_up && cycle != down_at) begin
        if (rsph_flit.head != (rsp_packet.size() == 0)) fail("RSP flit out of its packet");
        rsp_packet.push_back(rsph_flit);
        if (rsph_flit.tail) begin
          line_data_t   d;
          cz_sock_hdr_t h;
          h = cz_sock_hdr_t'(rsp_packet[0].payload);
          d = '0;
          for (int b = 1; b < rsp_packet.size() && b <= BEATS_PER_LINE; b++) begin
            d[(b-1)*PAYLOAD_W+:PAYLOAD_W] = rsp_packet[b].payload;
          end
          if (h.kind == RSP_UNBLOCK) begin
            if (rsp_packet.size() != 1) fail("RemoteUnblock with data flits");
            take_unblock(h);
          end else begin
            take_answer_snoop(h, rsp_packet.size() - 1, d);
          end
          rsp_packet.delete();
        end
      end

      if (snp_credit_ret && snp_ignore != 0) begin
        snp_ignore--;
      end else if (snp_credit_ret) begin
        snp_credits++;
        if (snp_credits > SNP_CREDITS) fail("more SNP credits returned than sent");
      end

      // Far snoops, against SNP credits, on lines that the socket holds and
      // the global home is not busy with
      snp_send = 1'b0;
      if (link_up && snoop_pct != 0 && snp_credits != 0 && ops_issued < num_ops && !forced_snoop
          && $urandom_range(99) < snoop_pct) begin
        send_snoop($urandom_range(num_lines - 1));
      end
      if (forced_snoop) begin
        snp_send = 1'b1;
        snp_send_flit = forced_flit;
        forced_snoop = 1'b0;
      end
      snp_valid <= snp_send;
      snp_flit <= snp_send_flit;

      for (int i = 0; i < deferred.size(); i++) begin
        if (!far_busy[line_index(deferred[i].hdr.line)]
            && !snp_out[line_index(deferred[i].hdr.line)]) begin
          deferred_t d;
          d = deferred[i];
          deferred.delete(i);
          take_req(d.hdr, int'(d.flits), d.data, d.side);
          break;
        end
      end

      if (err_valid) begin
        errors_logged++;
        if (err_want.size() != 0 && err == err_want[0]) begin
          void'(err_want.pop_front());
        end else if (no_loss || (!expect_err && !(err.code == ERR_LINE_LOST && !link_up))) begin
          fail($sformatf("error logged: code %0d msg %0d line %h", err.code, err.msg, err.line));
        end
      end

      // Completions
      for (int a = 0; a < AGENTS; a++) begin
        if (pend[a].valid && pend[a].got_resp && pend[a].acks_got == pend[a].acks_need) begin
          complete(a);
        end
      end

      // A request lined up with a given cycle
      if (sched_at == cycle) begin
        issue_op(sched_agent, sched_line, sched_msg);
        sched_at = -1;
      end

      // New requests, once the sweep is over
      if (sweep_done) begin
        for (int a = 0; a < AGENTS; a++) begin
          if (!pend[a].valid && ops_issued < num_ops && $urandom_range(99) < issue_pct) begin
            issue(a);
          end
        end
        if (dma_pct != 0 && !iop.valid && ops_issued < num_ops && $urandom_range(99) < dma_pct)
        begin
          iop_issue_random();
        end
      end

      // Far answers that are due go to the RSP buffer whole
      for (int i = 0; i < far_list.size(); i++) begin
        if (far_list[i].due <= 64'(cycle)) begin
          for (int f = 0; f < int'(far_list[i].flits); f++) begin
            rsp_queue.push_back(far_list[i].flit[f]);
          end
          if (far_list[i].ack_line != 0) far_giveup[far_list[i].ack_line-1] = 1'b0;
          far_list.delete(i);
          break;
        end
      end

      // Drive the next flits. A flit that is offered stays until it moves.
      q_valid <= q_queue.size() > 0;
      if (q_queue.size() > 0) q_flit <= q_queue[0];
      rin_valid <= rin_queue.size() > 0;
      if (rin_queue.size() > 0) rin_flit <= rin_queue[0];
      rsp_rx_valid <= rsp_queue.size() > 0 && link_up;
      if (rsp_queue.size() > 0) rsp_rx_flit <= rsp_queue[0];
      f_ready <= $urandom_range(99) < ready_pct;
      r_ready <= $urandom_range(99) < ready_pct && cycle >= r_hold_until;
      req_ready <= $urandom_range(99) < link_ready_pct && link_up;
      rsph_ready <= $urandom_range(99) < link_ready_pct && link_up;
    end
  end

  // Latency at zero load, from the head at the input to the first flit of
  // the first message out, with every output ready
  longint lat_start;
  longint lat_cycles;
  logic   lat_armed;
  int     lat_from;

  localparam int LAT_Q = 0;
  localparam int LAT_RSP = 1;
  localparam int LAT_SNP = 2;

  always @(posedge clk) begin
    if (rst_n && lat_armed && lat_start < 0) begin
      if ((lat_from == LAT_Q && q_valid && q_flit.head)
          || (lat_from == LAT_RSP && rsp_rx_valid && rsp_rx_flit.head)
          || (lat_from == LAT_SNP && snp_valid)) begin
        lat_start = cycle;
      end
    end
    if (rst_n && lat_armed && lat_start >= 0 && (f_valid || r_valid || req_valid || rsph_valid))
    begin
      lat_cycles = cycle - lat_start;
      lat_armed  = 1'b0;
    end
  end

  // A give-up may start some cycles after the model has gone quiet, so
  // quiet is checked twice
  task automatic wait_quiet();
    while (!model_idle()) @(posedge clk);
    repeat (80) @(posedge clk);
    while (!model_idle()) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic measure(input int a, input int l, input cz_msg_e msg, input int from,
                         input string what, input int budget);
    wait_quiet();
    lat_start = -1;
    lat_from  = from;
    lat_armed = 1'b1;
    num_ops++;
    issue_op(a, l, msg);
    if (from == LAT_RSP) begin
      // The remote request goes out first, the second pass is timed
      while (!req_valid) @(posedge clk);
      lat_start = -1;
    end
    while (lat_armed) @(posedge clk);
    $display("latency %s: %0d cycles", what, lat_cycles);
    if (lat_cycles > budget) fail($sformatf("%s took %0d cycles, more than %0d", what, lat_cycles,
                                            budget));
  endtask

  task automatic measure_snoop(input int l, input cz_sock_snp_e kind, input string what,
                               input int budget);
    cz_sock_hdr_t s;
    wait_quiet();
    lat_start = -1;
    lat_from  = LAT_SNP;
    lat_armed = 1'b1;
    s = '0;
    s.kind = kind;
    s.line = line_addr(l);
    s.slot = SLOT_W'(l);
    snp_msg[l] = kind == SNP_FWDGETS ? MSG_FWDGETS : MSG_RECALL;
    snp_owner[l] = 1'b0;
    snp_nocopy[l] = 1'b1;
    snp_out[l] = 1'b1;
    snp_credits--;
    snoops++;
    forced_snoop = 1'b1;
    forced_flit = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(s)};
    while (lat_armed) @(posedge clk);
    $display("latency %s: %0d cycles", what, lat_cycles);
    if (lat_cycles > budget) fail($sformatf("%s took %0d cycles, more than %0d", what, lat_cycles,
                                            budget));
  endtask

  // The pipeline budgets: the first message in its output register in
  // cycle 6, which is 5 cycles after the head at the input, and the second
  // pass 6 cycles later than a request
  task automatic run_latency();
    ready_pct = 100;
    link_ready_pct = 100;
    delay_min = 30;
    delay_max = 30;
    measure(0, 0, MSG_GETM, LAT_Q, "first pass on a miss, REQ", 5);
    measure(1, 0, MSG_GETS, LAT_Q, "hit GetS on a local owner, FwdGetS", 5);
    measure(2, 0, MSG_GETM, LAT_Q, "first pass on a shared entry, REQ", 5);
    measure(0, 1, MSG_GETS, LAT_RSP, "second pass of RemoteData, Data", 11);
    measure_snoop(5, SNP_RECALL, "Recall that finds no local copy, RecallAck", 6);
    measure_snoop(4, SNP_FWDGETS, "FwdGetS that finds no local copy, NoCopy", 6);
  endtask

  // Close of the link at zero load, from the first cycle of CLOSING to the
  // first cycle of closed. The walk takes one set a cycle, so an empty
  // directory closes in DIR_SETS + FLUSH_EXTRA cycles. A held line may add
  // up to FLUSH_LINE: its pass, its Recall and the five flits of its
  // RecallData.
  localparam int FLUSH_EXTRA = 6;
  localparam int FLUSH_LINE = 8;

  task automatic measure_close(input string what, input int budget);
    longint start;
    wait_quiet();
    down_at = cycle + 1;
    while (!closing) @(posedge clk);
    start = cycle;
    while (!(closing && closed)) @(posedge clk);
    $display("close %s: %0d cycles at %0d sets", what, cycle - start, DIR_SETS);
    if (cycle - start > budget) begin
      fail($sformatf("close %s took %0d cycles, more than %0d", what, cycle - start, budget));
    end
    while (!link_up) @(posedge clk);
  endtask

  // An empty directory, then one loaded with LINES lines over the first
  // SETS sets by GetS and GetM from every agent in turn
  task automatic run_flush();
    ready_pct = 100;
    link_ready_pct = 100;
    want_closes = 2;
    measure_close("of an empty directory", int'(DIR_SETS) + FLUSH_EXTRA);
    for (int l = 0; l < int'(num_lines); l++) begin
      int a;
      a = l % int'(AGENTS);
      while (pend[a].valid) @(posedge clk);
      num_ops++;
      issue_op(a, l, l % 3 == 0 ? MSG_GETM : MSG_GETS);
      @(posedge clk);
    end
    measure_close("of a loaded directory", int'(DIR_SETS) + FLUSH_EXTRA + FLUSH_LINE * int'(num_lines));
  endtask

  // One request of the other kinds: 0 ReadOnce, 1 AMO (from agent 0), 2
  // WriteLine, 3 WritePartial
  function automatic void issue_kind(input int k, input int l);
    num_ops++;
    unique case (k)
      0: iop_issue(l, MSG_READONCE);
      1: issue_amo(0, l);
      2: iop_issue(l, MSG_WRITELINE);
      default: iop_issue(l, MSG_WRITEPARTIAL);
    endcase
  endfunction

  // Puts line l in the entry state e: no copy, shared by agents 1 and 2, or
  // owned by agent 1
  task automatic prepare_entry(input int l, input int e);
    wait_quiet();
    if (e == KIND_SHARED) begin
      num_ops += 2;
      issue_op(1, l, MSG_GETS);
      wait_quiet();
      issue_op(2, l, MSG_GETS);
    end else if (e == KIND_OWNED) begin
      num_ops++;
      issue_op(1, l, MSG_GETM);
    end
    wait_quiet();
  endtask

  // Each kind on a line with no copy, a shared line and an owned line
  task automatic run_kinds();
    int l;
    l = 0;
    for (int k = 0; k < KINDS; k++) begin
      for (int e = 0; e < 3; e++) begin
        prepare_entry(l, e);
        issue_kind(k, l);
        l = (l + 1) % int'(num_lines);
      end
    end
  endtask

  // Each kind open at the far home when the link goes down, on a shared
  // line, so that its answer is the close's error completion
  task automatic run_kinds_down();
    int l;
    int errs;
    want_closes = KINDS;
    l = 0;
    for (int k = 0; k < KINDS; k++) begin
      prepare_entry(l, k == 0 ? KIND_SHARED : KIND_MISS);
      delay_min = 5000;
      delay_max = 5000;
      errs = int'(kind_errs[k]);
      issue_kind(k, l);
      while (far_list.size() == 0) @(posedge clk);
      down_at = cycle + 2;
      while (!(closes == k + 1 && link_up)) @(posedge clk);
      delay_min = 4;
      delay_max = 40;
      wait_quiet();
      if (int'(kind_errs[k]) != errs + 1) begin
        fail($sformatf("kind %0d open at the link down got no error completion", k));
      end
      l = (l + 1) % int'(num_lines);
    end
  endtask

  // One AMO that home must refuse, and the record it must report
  task automatic refuse_amo(input int l, input cz_amo_e op, input logic dw,
                            input logic [5:0] offset);
    cz_err_rec_t want;
    wait_quiet();
    want = '{code: ERR_UNEXPECTED, msg: MSG_AMO, line: line_addr(l)};
    err_want.push_back(want);
    num_ops++;
    issue_amo_at(0, l, op, dw, offset);
    pend[0].reject = 1'b1;
    wait_quiet();
    if (err_want.size() != 0) begin
      fail($sformatf("no UNEXPECTED record for the refused AMO of line %0d", l));
      err_want.delete();
    end
  endtask

  // A doubleword AMOADD at offset 4 and an AMO with operation 13, each on a
  // line with no local copy. An aligned AMO and a GetS then show that both
  // lines are free again.
  task automatic run_amo_reject();
    refuse_amo(0, AMO_ADD, 1'b1, 6'd4);
    refuse_amo(1, cz_amo_e'(4'd13), 1'b0, 6'd0);
    num_ops += 2;
    issue_amo_at(0, 0, AMO_ADD, 1'b1, 6'd8);
    wait_quiet();
    issue_op(1, 1, MSG_GETS);
  endtask

  // The link goes down at once, and the task returns when it is up again
  // and the model is quiet. Requests still open at the far home get the
  // close's error completion.
  task automatic link_cycle();
    int unsigned want;
    want = closes + 1;
    down_at = cycle + 2;
    while (!(closes == want && link_up)) @(posedge clk);
    delay_min = 4;
    delay_max = 40;
    wait_quiet();
  endtask

  task automatic wait_far(input int n);
    while (far_list.size() < n) @(posedge clk);
  endtask

  // Copies that error completions give, and their recall before the close
  // ends. Every answer is dropped, so nothing is logged or counted.
  task automatic run_err_copies();
    longint start;
    want_closes = 4;
    no_loss = 1'b1;

    // A GetS and a GetM open at the far home when the link goes down. The
    // agents hold their Recall answers, and the close must wait for them.
    // While the link is down, a GetM and then a GetS of another line get
    // error completions, and the GetS may be served only once the GetM's
    // copy is gone. Once the link is up, GetMs of the first two lines find
    // no other copy.
    wait_quiet();
    delay_min = 5000;
    delay_max = 5000;
    num_ops += 2;
    issue_op(0, 0, MSG_GETS);
    issue_op(1, 1, MSG_GETM);
    wait_far(2);
    recall_hold = 300;
    down_at = cycle + 2;
    while (!closing) @(posedge clk);
    start = cycle;
    while (closing) @(posedge clk);
    $display("close with held Recall answers: %0d cycles", cycle - start);
    if (cycle - start < 300) fail("the close ended before the held Recall answers");
    recall_hold = 0;
    num_ops += 2;
    issue_op(1, 5, MSG_GETM);
    issue_op(2, 5, MSG_GETS);
    while (!(closes == 1 && link_up)) @(posedge clk);
    delay_min = 4;
    delay_max = 40;
    wait_quiet();
    num_ops += 2;
    issue_op(2, 0, MSG_GETM);
    wait_quiet();
    issue_op(2, 1, MSG_GETM);
    wait_quiet();
    for (int l = 0; l < 2; l++) begin
      num_ops++;
      l2_state[2][l] = L2_WB;
      puts++;
      issue_op(2, l, MSG_PUTM);
      wait_quiet();
    end

    // Two sharers, and an Upgrade of one of them open at the far home
    num_ops += 2;
    issue_op(1, 2, MSG_GETS);
    wait_quiet();
    issue_op(2, 2, MSG_GETS);
    wait_quiet();
    delay_min = 5000;
    delay_max = 5000;
    num_ops++;
    issue_op(1, 2, MSG_UPGRADE);
    wait_far(1);
    link_cycle();

    // A PutM of the M copy crosses its Recall
    err_put = 1'b1;
    delay_min = 5000;
    delay_max = 5000;
    num_ops++;
    issue_op(1, 3, MSG_GETM);
    wait_far(1);
    link_cycle();
    err_put = 1'b0;

    // An Upgrade of a named sharer that arrives while the link closes. Its
    // Recall answer is held, and the walk must not meet the M copy first.
    num_ops += 2;
    issue_op(0, 4, MSG_GETS);
    wait_quiet();
    issue_op(1, 4, MSG_GETS);
    wait_quiet();
    recall_hold = 300;
    down_at = cycle + 2;
    while (!closing) @(posedge clk);
    num_ops++;
    issue_op(0, 4, MSG_UPGRADE);
    while (closing) @(posedge clk);
    recall_hold = 0;
    while (!(closes == 4 && link_up)) @(posedge clk);
    wait_quiet();

    if (err_copies != 7 || err_wb_recalls != 1) begin
      fail($sformatf("%0d copies from error fills and %0d Recalls that met a PutM, not 7 and 1",
                     err_copies, err_wb_recalls));
    end
  endtask

  // The link goes down at once, and the task returns when the close has
  // ended. The link stays down until up_at.
  task automatic close_link();
    down_cycles = 64'h7fff_ffff;
    down_at = cycle + 2;
    while (!closing) @(posedge clk);
    while (closing) @(posedge clk);
  endtask

  task automatic clear_holds();
    for (int a = 0; a < AGENTS; a++) hold_for[a] = 0;
  endtask

  // Error completions open when the link comes up, and during a close
  task automatic run_settled_open();
    want_closes = 2;
    no_loss = 1'b1;

    // Three first passes while the link is down, their Recall answers held
    // 150, 300 and 450 cycles, and the link up after 40
    close_link();
    hold_for[0] = 150;
    hold_for[1] = 300;
    hold_for[2] = 450;
    num_ops += 3;
    issue_op(0, 0, MSG_GETM);
    issue_op(1, 1, MSG_GETS);
    issue_op(2, 2, MSG_GETM);
    up_at = cycle + 40;
    while (!link_up) @(posedge clk);
    wait_quiet();
    clear_holds();
    $display("settled rose %0d cycles after the last Recall answer", settled_rose - last_answer);
    if (settled_rose <= last_answer) fail("settled rose before the last Recall answer");
    if (cover_of("settled_rose_after_several") == 0) begin
      fail("settled never waited for several copies");
    end

    // A GetS and a GetM open at the far home get the close's error fills,
    // and a GetM during the close gets one at its first pass. The answers
    // are held, and the link comes up 30 cycles after the close.
    delay_min = 5000;
    delay_max = 5000;
    num_ops += 2;
    issue_op(0, 3, MSG_GETS);
    issue_op(1, 4, MSG_GETM);
    wait_far(2);
    hold_for[0] = 200;
    hold_for[1] = 100;
    hold_for[2] = 250;
    down_cycles = 64'h7fff_ffff;
    down_at = cycle + 2;
    while (!closing) @(posedge clk);
    num_ops++;
    issue_op(2, 5, MSG_GETM);
    while (closing) @(posedge clk);
    up_at = cycle + 30;
    while (!link_up) @(posedge clk);
    delay_min = 4;
    delay_max = 40;
    wait_quiet();
    clear_holds();
    if (err_copies != 6) fail($sformatf("%0d copies from error fills, not 6", err_copies));
  endtask

  // One request while the link is down, taken 0 to 10 cycles before the
  // link comes up. The request is issued from the model's own cycle so
  // that the distance is exact.
  localparam int PIPE_OFFSETS = 11;

  // A request served over the link leaves an owned copy, which the next
  // close counts as lost.
  task automatic run_settled_pipe();
    want_closes = PIPE_OFFSETS;
    for (int d = 0; d < PIPE_OFFSETS; d++) begin
      close_link();
      wait_quiet();
      for (int a = 0; a < AGENTS; a++) hold_for[a] = 100;
      num_ops++;
      sched_agent = d % int'(AGENTS);
      sched_line = d % int'(num_lines);
      sched_msg = d % 2 == 0 ? MSG_GETM : MSG_GETS;
      sched_at = cycle + 3;
      up_at = sched_at + 1 + longint'(d);
      while (!link_up) @(posedge clk);
      wait_quiet();
      clear_holds();
    end
    if (cover_of("settled_pipe_err") == 0 || cover_of("settled_pipe_served") == 0) begin
      fail("no request in the pipeline at the link up got an error fill, or none was served");
    end
    if (cover_of("settled_pipe_last_cycle") == 0) begin
      fail("no request was taken in the last cycle before the link came up");
    end
  endtask

  // The first GetM of a line is open at the far home when the link goes
  // down and gets the close's error fill, and the others sleep behind it.
  // Its Recall answer is held past the walk, so the first sleeper is
  // answered after the close has ended.
  task automatic sleeper_round(input int sleepers, input int up_after);
    int unsigned seen;
    wait_quiet();
    seen = cover_of("settled_sleeper_down");
    delay_min = 5000;
    delay_max = 5000;
    num_ops += sleepers + 1;
    issue_op(0, 6, MSG_GETM);
    wait_far(1);
    for (int a = 1; a <= sleepers; a++) issue_op(a, 6, MSG_GETM);
    repeat (20) @(posedge clk);
    hold_for[0] = DIR_SETS + 100;
    for (int a = 1; a <= sleepers; a++) hold_for[a] = 400;
    close_link();
    up_at = cycle + longint'(up_after);
    while (!link_up) @(posedge clk);
    delay_min = 4;
    delay_max = 40;
    wait_quiet();
    clear_holds();
    if (cover_of("settled_sleeper_down") == seen) begin
      fail("no sleeper got its error fill after the close");
    end
  endtask

  // With the link down past the sleeper's answer, then up 20 cycles after
  // the close with two sleepers
  task automatic run_settled_sleeper();
    want_closes = 2;
    no_loss = 1'b1;
    sleeper_round(1, 1500);
    sleeper_round(2, 20);
    if (cover_of("settled_sleeper_up") == 0) begin
      fail("the link never came up with a sleeper's copy open");
    end
  endtask

  // Fills that the agents' port holds for hundreds of cycles
  task automatic run_settled_hold();
    longint hold_end;
    want_closes = 2;
    no_loss = 1'b1;

    // An error fill held 600 cycles, with the link up after 50
    close_link();
    hold_end = cycle + 600;
    r_hold_until = hold_end;
    num_ops++;
    issue_op(0, 0, MSG_GETM);
    up_at = cycle + 50;
    while (!link_up) @(posedge clk);
    wait_quiet();
    if (cover_of("settled_fill_held") == 0) begin
      fail("the held error fill was not taken with the link up");
    end
    if (settled_rose <= hold_end) fail("settled rose while the error fill was held");

    // A GetS whose fill is held 800 cycles and a GetM of its line asleep
    // behind it, when the link goes down and comes back as soon as the
    // close has ended
    delay_min = 40;
    delay_max = 40;
    num_ops++;
    issue_op(0, 1, MSG_GETS);
    wait_far(1);
    r_hold_until = cycle + 800;
    while (!(far_list.size() == 0 && rsp_queue.size() == 0)) @(posedge clk);
    repeat (20) @(posedge clk);
    num_ops++;
    issue_op(1, 1, MSG_GETM);
    repeat (20) @(posedge clk);
    down_cycles = 1;
    down_at = cycle + 2;
    while (!closing) @(posedge clk);
    while (!link_up) @(posedge clk);
    delay_min = 4;
    delay_max = 40;
    wait_quiet();
  endtask

  // End of test
  initial begin
    while (rst_n !== 1'b1) @(posedge clk);
    while (sweep_done !== 1'b1) @(posedge clk);
    if (cycle > longint'(DIR_SETS / 2 + 4)) fail($sformatf("sweep took %0d cycles", cycle));
    if (test_name == "latency") begin
      run_latency();
    end else if (test_name == "kinds") begin
      run_kinds();
    end else if (test_name == "kinds_down") begin
      run_kinds_down();
    end else if (test_name == "amo_reject") begin
      run_amo_reject();
    end else if (test_name == "err_copies") begin
      run_err_copies();
    end else if (test_name == "settled_open") begin
      run_settled_open();
    end else if (test_name == "settled_pipe") begin
      run_settled_pipe();
    end else if (test_name == "settled_sleeper") begin
      run_settled_sleeper();
    end else if (test_name == "settled_hold") begin
      run_settled_hold();
    end
    if (test_name == "flush") begin
      run_flush();
    end
    while (!(ops_done == num_ops && model_idle())) @(posedge clk);
    repeat (50) @(posedge clk);
    if (!model_idle()) fail("traffic after the last request");
    if (f_valid || r_valid || req_valid || rsph_valid) fail("output still valid at the end");
    for (int l = 0; l < int'(num_lines); l++) begin
      check_line(l);
      for (int a = 0; a < AGENTS; a++) begin
        if (l2_err[a][l] && l2_state[a][l] != L2_I) begin
          fail($sformatf("agent %0d still holds line %0d from an error fill", a, l));
        end
      end
    end
    if (err_recalls != err_copies) begin
      fail($sformatf("%0d Recalls for %0d copies from error fills", err_recalls, err_copies));
    end
    if (err_put && err_wb_recalls == 0) fail("no PutM crossed the Recall of an error fill's copy");
    if (data_err_pct != 0 && err_grants == 0) fail("no grant came with err set");
    if (expect_err && err_fills != num_ops) begin
      fail($sformatf("%0d of %0d requests got an error fill", err_fills, num_ops));
    end
    if (!expect_err && remote_reqs == 0) fail("no remote request was made");
    if (snp_credits != SNP_CREDITS) begin
      fail($sformatf("%0d of %0d SNP credits back at the end", snp_credits, SNP_CREDITS));
    end
    if (down_at >= 0) begin
      if (closes != want_closes || !link_up) fail("the link did not close and come back up");
      $display("lost lines %0d, error completions %0d", lost_lines, err_compls);
    end
    if (down_at < 0 && line_credits != giveup_lines + data_reqs) begin
      fail($sformatf("%0d line credits for %0d give-ups with data and %0d AMOs and DMA writes",
                     line_credits, giveup_lines, data_reqs));
    end
    if (down_at < 0 && remote_unblocks != remote_reqs) begin
      fail($sformatf("%0d RemoteUnblocks for %0d REQs", remote_unblocks, remote_reqs));
    end
    $display("ops %0d done %0d, puts %0d, remote %0d, give-ups %0d (%0d with data), local forwards %0d",
             ops_issued, ops_done, puts, remote_reqs, giveups, giveup_lines, local_fwds);
    $display("recalls %0d, of them for victims %0d, at most %0d requests in the proxy home",
             recalls, victim_recalls, inflight_max);
    if (inflight_max < min_inflight) begin
      fail($sformatf("at most %0d requests in the proxy home, not %0d", inflight_max, min_inflight));
    end
    if (expect_victims && victim_recalls == 0) fail("no directory victim was recalled");
    for (int k = 0; k < KINDS; k++) begin
      $display("kind %0d: %0d on no copy, %0d shared, %0d owned, %0d error answers", k,
               kind_seen[k][KIND_MISS], kind_seen[k][KIND_SHARED], kind_seen[k][KIND_OWNED],
               kind_errs[k]);
      for (int e = 0; e < 3; e++) begin
        if (kind_cover && kind_seen[k][e] == 0) fail($sformatf("kind %0d never met entry %0d", k, e));
      end
    end
    $display("snoops %0d answered %0d, error fills %0d, errors logged %0d, cycles %0d", snoops,
             snoop_answers, err_fills, errors_logged, cycle);
    $display("copies from error fills %0d, their Recalls %0d (%0d met a PutM), grants with err %0d",
             err_copies, err_recalls, err_wb_recalls, err_grants);
    $display("settled: %0d cycles up and settled, rose at most %0d cycles after the last error completion",
             settled_ups, lag_max);
    if (!settled) fail("not settled at the end");
    cover_print();
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
