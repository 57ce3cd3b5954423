// Types and helpers private to the home slice and its directory.
package cz_home_pkg;

  import cz_pkg::*;

  localparam int unsigned WAY_W = $clog2(DIR_WAYS);
  // A proxy home has more trackers than a slice, so the index and masks
  // are as wide as its count
  localparam int unsigned TRK_MAX = cz_sock_pkg::SOCK_HOME_TRACKERS;
  localparam int unsigned TRK_IDX_W = $clog2(TRK_MAX);
  localparam int unsigned BUF_IDX_W = $clog2(HOME_LINE_BUFS);
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned SIDE_W = 64;
  localparam int unsigned COUNT_W = $clog2(MAX_NODES + 1);
  localparam int unsigned GROUP_SHIFT = $clog2(COARSE_GROUP);
  localparam int unsigned GROUP_W = NODE_W - GROUP_SHIFT;

  // Optional requests. A build without the unit never takes them, and the
  // logic behind these constants folds away.
`ifdef CZ_NO_AMO
  localparam bit HAS_AMO = 1'b0;
`else
  localparam bit HAS_AMO = 1'b1;
`endif
`ifdef CZ_NO_IOP
  localparam bit HAS_IOP = 1'b0;
`else
  localparam bit HAS_IOP = 1'b1;
`endif

  // Data bits of an entry beside the tag: state and sharer field
  localparam int unsigned ENTRY_BODY_W = $bits(cz_dir_state_e) + SHARER_W;

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [DIR_WAYS-1:0] way_mask_t;
  typedef logic [TRK_IDX_W-1:0] trk_idx_t;
  typedef logic [TRK_MAX-1:0] trk_mask_t;
  typedef logic [BUF_IDX_W-1:0] buf_idx_t;
  typedef logic [HOME_LINE_BUFS-1:0] buf_mask_t;
  typedef logic [MAX_NODES-1:0] node_mask_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Proxy home: link kinds of a remote request, and the answer that a
  // tracker carries into its second pass
  localparam int unsigned PROXY_KIND_W = 4;
  localparam int unsigned PROXY_AGENT_TRK_W = 6;

  typedef logic [PROXY_KIND_W-1:0] link_kind_t;
  typedef logic [PROXY_AGENT_TRK_W-1:0] agent_trk_t;

  // Link streams and state of a proxy home, zero at a slice
  typedef struct packed {
    logic     up;
    logic     closing;
    logic     req_ready;
    logic     rsp_ready;
    logic     rsp_rx_valid;
    cz_flit_t rsp_rx_flit;
    logic     snp_valid;
    cz_flit_t snp_flit;
  } link_in_t;

  typedef struct packed {
    logic     req_valid;
    cz_flit_t req_flit;
    logic     rsp_valid;
    cz_flit_t rsp_flit;
    logic     rsp_rx_ready;
    logic     line_credit;
    logic     snp_credit_ret;
    logic     closed;
    logic     settled;
    logic     lost_inc;
    logic     err_compl_inc;
  } link_out_t;

  // A give-up as its tracker hands the buffer over at retirement
  typedef struct packed {
    link_kind_t kind;
    logic       dirty;
    cz_line_t   line;
  } giveup_t;

  typedef struct packed {
    logic       pass2;
    logic       data;
    cz_grant_e  grant;
    logic       err;
    way_t       way;
    agent_trk_t agent_trk;
    logic       snoop;
    logic       owner;
    logic       nolink;
    logic       flush;
  } remote_t;

  // A request as it moves down the pipeline. Replays come from the
  // tracker file with the same fields.
  typedef struct packed {
    trk_idx_t            trk;
    cz_msg_e             msg;
    cz_line_t            line;
    cz_node_t            req;
    logic [TXN_W-1:0]    txn;
    cz_amo_e             amo_op;
    logic                amo_dw;
    logic [OFFSET_W-1:0] offset;
    logic                has_buf;
    buf_idx_t            buf_idx;
    logic                resv;
    // From the proxy agent, which stands for the other socket
    logic                from_sock;

    // Proxy home
    remote_t remote;
  } pipe_req_t;

  // What the pipeline does with a request, decided in cycle 4
  typedef enum logic [1:0] {
    ACT_DO    = 2'd0,
    ACT_SLEEP = 2'd1,
    ACT_FIX   = 2'd2
  } act_kind_e;

  typedef enum logic [2:0] {
    WAIT_LINE   = 3'd0,
    WAIT_VICTIM = 3'd1,
    WAIT_BUF    = 3'd2,
    WAIT_WAY    = 3'd3,
    WAIT_REMOTE = 3'd4
  } wait_e;

  // Directory entry without tag and check bits
  typedef struct packed {
    cz_dir_state_e       state;
    logic [SHARER_W-1:0] sharers;
  } dir_rec_t;

  typedef struct packed {
    act_kind_e kind;
    wait_e     wait_on;
    // Entry written, and the way the tracker holds afterwards
    logic      write;
    way_t      way;
    dir_rec_t  entry;
    logic      entry_remote;
    logic      hold_way;
    // Victim taken by this request
    logic      victim;
    cz_line_t  victim_line;
    dir_rec_t  victim_rec;
    logic      victim_remote;
    // Messages
    logic      send_f;
    cz_msg_e   f_msg;
    cz_node_t  f_dst;
    logic      f_remote;
    cz_grant_e grant;
    logic      send_r;
    cz_msg_e   r_msg;
    logic      r_err;
    logic      send_inv;
    dir_rec_t  inv_rec;
    logic      inv_remote;
    logic      unexpected;
    logic      lost;
    // The one open F message to the other socket is taken
    logic      remote_claim;
    // Recall of every copy by the request itself (AMO and DMA writes)
    logic      recall;
    logic      wait_owner;
    // Memory read answered to home, and the message that follows later
    logic      home_read;
    logic      wait_data;
    logic      pend_r;
    logic      do_amo;
    // Buffer and completion
    logic      bind_buf;
    logic      wait_unblock;
    logic      wait_copyback;
    logic      wait_memack;
    logic      drop_buf;
    logic      retire;

    // Proxy home: remote request of a first pass, Data from the fill line,
    // the give-up that the buffer turns into, and a request held for one
    logic       send_req;
    link_kind_t req_kind;
    logic       r_fill;
    logic       giveup;
    link_kind_t giveup_kind;
    logic       held;
    logic       link_err;
    logic       flush_again;
    // Snoop: sleep behind the running transaction, and the answer on RSP
    logic       send_ans;
    link_kind_t ans_kind;
    logic       ans_data;
    logic       ans_dirty;
    logic       ans_giveup;
    buf_idx_t   ans_buf;
  } act_t;

  // Tracker
  typedef enum logic [2:0] {
    TRK_FREE  = 3'd0,
    TRK_PIPE  = 3'd1,
    TRK_SLEEP = 3'd2,
    TRK_READY = 3'd3,
    TRK_BUSY  = 3'd4
  } trk_state_e;

  typedef struct packed {
    trk_state_e       state;
    wait_e            wait_on;
    trk_idx_t         pred;
    logic             tail;
    logic             victim;
    pipe_req_t        req;
    logic             has_way;
    way_t             way;
    logic             filling;
    // Transaction
    logic             wait_unblock;
    logic             wait_copyback;
    logic             wait_memack;
    logic [ACK_W-1:0] recalls;
    // AMO and DMA
    logic             q_data;
    logic             recall;
    logic             wait_owner;
    logic             home_read;
    logic             wait_data;
    logic             do_amo;
    logic             amo_busy;
    logic             merged;
    // Messages still to send
    logic             send_f;
    cz_msg_e          f_msg;
    cz_node_t         f_dst;
    logic             f_remote;
    cz_grant_e        grant;
    logic [ACK_W-1:0] acks;
    logic             send_r;
    cz_msg_e          r_msg;
    logic             r_err;
    logic             send_seq;
    dir_rec_t         seq_rec;
    logic             seq_remote;
    logic             send_mw;
    // Other socket: the open F message, and a forward it may answer with NoCopy
    logic             remote_open;
    logic             fwd_open;

    // Proxy home
    logic       wait_remote;
    logic       send_req;
    link_kind_t req_kind;
    logic       r_fill;
    logic       send_unblock;
    logic       giveup;
    link_kind_t giveup_kind;
    logic       giveup_dirty;
    logic       held;
    logic       snoop;
    logic       send_ans;
    link_kind_t ans_kind;
    logic       ans_data;
    logic       ans_dirty;
    logic       ans_giveup;
    buf_idx_t   ans_buf;
  } trk_t;

  // Update of one tracker by a response from the class R stream
  typedef struct packed {
    logic     valid;
    trk_idx_t trk;
    logic     clear_unblock;
    logic     clear_copyback;
    logic     clear_memack;
    logic     recall_done;
    logic     write_back;
    logic     fill;
    logic     clear_data;
    logic     owner_ack;
    logic     owner_data;
    logic     merge;
    logic     err;
    logic     nocopy;
  } resp_upd_t;

  // Source of the data flits of an outgoing class R message
  typedef enum logic [1:0] {
    RDATA_ZERO = 2'd0,
    RDATA_LINE = 2'd1,
    RDATA_SIDE = 2'd2,
    RDATA_FILL = 2'd3
  } rdata_e;

  // Requests of the I/O port, answered with dunit UNIT_IOP
  function automatic logic cz_iop_msg(input cz_msg_e msg);
    return msg inside {MSG_READONCE, MSG_WRITELINE, MSG_WRITEPARTIAL};
  endfunction

  // An AMO that home refuses: an operation outside the nine, or an offset
  // that is not a multiple of its size. A word needs offset[1:0] = 0 and a
  // doubleword offset[2:0] = 0.
  function automatic logic cz_amo_bad(input cz_amo_e op, input logic dw, input logic [2:0] offset);
    return op > AMO_MAXU || offset[1:0] != '0 || (dw && offset[2]);
  endfunction

  // Unit at the requester's node that takes home's answers
  function automatic cz_unit_e cz_req_unit(input logic remote, input cz_msg_e msg);
    if (remote) begin
      return UNIT_SOCK_AGENT;
    end
    return cz_iop_msg(msg) ? UNIT_IOP : UNIT_AGENT;
  endfunction

  // Unit that takes the answers of a forward. A proxy home forwards a snoop
  // to its local owner for itself, so the owner's Data comes back to it.
  function automatic cz_unit_e cz_fwd_unit(input logic snoop, input logic from_sock,
                                           input cz_msg_e msg);
    if (snoop) begin
      return UNIT_SOCK_HOME;
    end
    return cz_req_unit(from_sock, msg);
  endfunction

  // Hamming check bits needed for a data width, the overall parity bit
  // comes on top
  function automatic int unsigned cz_ham_bits(input int unsigned data_w);
    int unsigned bits;
    bits = 1;
    while ((1 << bits) < data_w + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // Codeword positions (1-based) of the data bits: the positions that are
  // not a power of two, in order
  localparam int unsigned ECC_DATA_MAX = 120;

  typedef logic [ECC_DATA_MAX-1:0][7:0] ecc_pos_table_t;

  function automatic ecc_pos_table_t cz_ham_positions();
    ecc_pos_table_t table_out;
    int unsigned pos;
    pos = 2;
    for (int unsigned i = 0; i < ECC_DATA_MAX; i++) begin
      pos++;
      if ((pos & (pos - 1)) == 0) begin
        pos++;
      end
      table_out[i] = 8'(pos);
    end
    return table_out;
  endfunction

  localparam ecc_pos_table_t ECC_POS = cz_ham_positions();

  // Sharer field as four pointers or a coarse vector
  function automatic cz_node_t cz_ptr(input logic [SHARER_W-1:0] sharers, input int unsigned i);
    return cz_node_t'(sharers[i*NODE_W+:NODE_W]);
  endfunction

  // Coarse group of a node: its number without the low bits, which only
  // place the node inside its group
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [GROUP_W-1:0] cz_group(input cz_node_t node);
    return node[NODE_W-1:GROUP_SHIFT];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Node of the bridge's proxy agent
  function automatic cz_node_t cz_sock_node(input int unsigned k);
    return cz_node_t'(k - 1);
  endfunction

  // Nodes named by an entry, as a mask by node number
  function automatic node_mask_t cz_entry_nodes(input cz_dir_state_e state,
                                                input logic [SHARER_W-1:0] sharers);
    node_mask_t  nodes;
    int unsigned used;
    nodes = '0;
    unique case (state)
      DIR_O:   used = 1;
      DIR_S1:  used = 1;
      DIR_S2:  used = 2;
      DIR_S3:  used = 3;
      DIR_S4:  used = 4;
      default: used = 0;
    endcase
    for (int unsigned p = 0; p < DIR_PTRS; p++) begin
      if (p < used) begin
        nodes[sharers[p*NODE_W+:NODE_W]] = 1'b1;
      end
    end
    if (state == DIR_C) begin
      for (int unsigned n = 0; n < MAX_NODES; n++) begin
        nodes[n] = sharers[n>>GROUP_SHIFT];
      end
    end
    return nodes;
  endfunction

  // Agents named by an entry. An O entry with the remote-socket bit names
  // the other socket alone, and its pointer is unused.
  function automatic node_mask_t cz_agent_nodes(
      input cz_dir_state_e state, input logic [SHARER_W-1:0] sharers, input logic remote);
    if (remote && state == DIR_O) begin
      return '0;
    end
    return cz_entry_nodes(state, sharers);
  endfunction

endpackage
