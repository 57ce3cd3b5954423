// Snoop queue of the proxy agent. Every F message that a home of this
// socket sends to the other socket lands in the entry of its home node, and
// a queue of node numbers keeps their arrival order for the SNP sender. An
// answer from the link is taken whole into a capture buffer, then the entry
// is read and the answer goes out on class R as the home and the requester
// expect it. While the link is not UP the same engine answers every open
// entry itself, as a socket that holds nothing would, except that a line a
// tracker hands back is served from that tracker's data as from an agent's
// writeback buffer.
module cz_sock_snoop
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import cz_sock_agent_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_link_up,
    // Class F from the homes
    input  logic                                   i_f_valid,
    output logic                                   o_f_ready,
    input  cz_flit_t                               i_f_flit,
    // Snoop answers from the link, RSP kinds 5 to 10
    input  logic                                   i_answer_valid,
    output logic                                   o_answer_ready,
    input  cz_flit_t                               i_answer_flit,
    // SNP to the link
    output logic                                   o_snp_valid,
    input  logic                                   i_snp_ready,
    output cz_flit_t                               o_snp_flit,
    // Answers on class R
    output logic                                   o_r_valid,
    input  logic                                   i_r_ready,
    output cz_flit_t                               o_r_flit,
    output logic                                   o_open,
    // Lines that trackers hand back, and their data in the data RAM
    input  logic         [SOCK_AGENT_TRACKERS-1:0] i_keep,
    input  logic         [SOCK_AGENT_TRACKERS-1:0] i_keep_dirty,
    input  cz_line_t                               i_keep_line    [SOCK_AGENT_TRACKERS],
    output logic                                   o_keep_clear,
    output sa_trk_t                                o_keep_clear_id,
    input  logic                                   i_ram_hold,
    output logic                                   o_ram_re,
    output sa_ram_addr_t                           o_ram_raddr,
    input  cz_payload_t                            i_ram_rdata,
    // Unexpected F message and unexpected answer
    output logic         [                    1:0] o_err_valid,
    output cz_err_rec_t                            o_err          [                  2]
);

  localparam int unsigned ENTRIES = SOCK_SNOOP_ENTRIES;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_ENTRY = 2'd1,
    ENGINE_SEND  = 2'd2,
    ENGINE_FETCH = 2'd3
  } engine_state_e;

  // Entry state: open from the F message to its answer, left once the node
  // has left the arrival queue
  logic          [            ENTRIES-1:0] open_r;
  logic          [            ENTRIES-1:0] left_r;

  // F intake
  logic                                    f_valid_r;
  cz_flit_t                                f_flit_r;
  // Only the fields of a snoop are read
  // verilator lint_off UNUSEDSIGNAL
  cz_hdr_t                                 f_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    f_head;
  logic                                    f_ok;
  logic                                    f_bad;
  sa_snoop_t                               f_entry;

  // Entry RAM and arrival queue
  logic                                    ram_re;
  cz_node_t                                ram_raddr;
  sa_snoop_t                               ram_rdata;
  logic                                    order_ready;
  logic                                    order_valid;
  cz_node_t                                order_head;
  logic                                    order_pop;
  logic          [            COUNT_W-1:0] order_count;

  // SNP sender
  logic                                    sender_read;
  logic                                    sender_read_r;
  cz_node_t                                sender_node_r;
  logic                                    snp_valid_r;
  cz_flit_t                                snp_flit_r;
  cz_sock_hdr_t                            snp_hdr;

  // Answer capture
  logic                                    capture_open_r;
  logic                                    capture_full_r;
  // Only the fields of a snoop answer are read
  // verilator lint_off UNUSEDSIGNAL
  cz_sock_hdr_t                            capture_hdr_r;
  // verilator lint_on UNUSEDSIGNAL
  sa_line_data_t                           capture_data_r;
  logic          [          SA_BEAT_W-1:0] capture_beat_r;
  logic                                    capture_take;
  cz_sock_hdr_t                            answer_hdr;

  // Answer engine
  engine_state_e                           engine_state_r;
  logic                                    engine_relay_r;
  cz_node_t                                engine_node_r;
  // Kind and owner are only needed for the plan
  // verilator lint_off UNUSEDSIGNAL
  sa_snoop_t                               engine_entry_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    engine_two_r;
  logic                                    engine_second_r;
  logic          [                    2:0] engine_beat_r;
  cz_msg_e                                 engine_msg_r;
  logic                                    engine_to_req_r;
  cz_grant_e                               engine_grant_r;
  logic                                    engine_dirty_r;
  logic                                    relay_go;
  logic                                    relay_bad;
  logic                                    local_go;
  logic                                    sweep_go;
  logic          [            ENTRIES-1:0] sweep_want;
  cz_node_t                                sweep_node;
  logic                                    engine_read;
  cz_node_t                                engine_read_node;
  logic                                    plan_ok;
  cz_msg_e                                 plan_msg;
  logic                                    plan_to_req;
  logic                                    plan_two;
  cz_grant_e                               plan_grant;
  cz_hdr_t                                 engine_hdr;

  // Answers from a handed-back line
  logic          [SOCK_AGENT_TRACKERS-1:0] keep_match;
  logic                                    keep_hit;
  sa_trk_t                                 keep_id;
  logic                                    keep_data;
  sa_trk_t                                 fetch_id_r;
  logic          [                    2:0] fetch_asked_r;
  logic          [          SA_BEAT_W-1:0] fetch_got_r;
  logic                                    fetch_read;
  logic                                    fetch_back_r;
  logic          [                    2:0] engine_flits;
  logic                                    engine_take;
  logic                                    engine_last;
  logic                                    engine_done;

  // Error report

  // F intake. Only single-flit snoops are taken, so a data flit is never
  // read as a header.
  assign o_f_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
    end else begin
      f_valid_r <= i_f_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_f_valid) begin
      f_flit_r <= i_f_flit;
    end
  end

  assign f_hdr  = cz_hdr_t'(f_flit_r.payload);
  assign f_head = f_valid_r && f_flit_r.head;
  assign f_ok   = f_head && f_flit_r.tail && sa_snoop_msg(f_hdr.msg) && !open_r[f_hdr.src];
  assign f_bad  = f_head && !f_ok;

  always_comb begin
    f_entry = '{
        kind: sa_snoop_kind(f_hdr.msg),
        line: f_hdr.line,
        req: f_hdr.req,
        runit: f_hdr.runit,
        txn: f_hdr.txn,
        trk: f_hdr.trk,
        owner: f_hdr.owner
    };
  end

  // Entry RAM and arrival queue
  cz_ram_1r1w #(
      .WIDTH(SNOOP_ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_entries (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (f_ok),
      .i_waddr(f_hdr.src),
      .i_wdata(f_entry)
  );

  cz_fifo #(
      .WIDTH(NODE_W),
      .DEPTH(ENTRIES)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(f_ok),
      .o_ready(order_ready),
      .i_data (f_hdr.src),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_head),
      .o_count(order_count)
  );

  // One RAM read a cycle, and its reader takes the data in the next cycle.
  // The engine reads first.
  assign ram_re = engine_read || sender_read;
  assign ram_raddr = engine_read ? engine_read_node : order_head;
  assign order_pop = sender_read || (engine_read && local_go);

  // SNP sender
  assign sender_read = i_link_up && order_valid && !snp_valid_r && !sender_read_r && !engine_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sender_read_r <= 1'b0;
      snp_valid_r   <= 1'b0;
    end else begin
      sender_read_r <= sender_read;
      if (!i_link_up) begin
        snp_valid_r <= 1'b0;
      end else if (sender_read_r) begin
        snp_valid_r <= 1'b1;
      end else if (i_snp_ready) begin
        snp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sender_read) begin
      sender_node_r <= order_head;
    end
  end

  always_comb begin
    snp_hdr = '0;
    snp_hdr.kind = SKIND_W'(ram_rdata.kind);
    snp_hdr.line = ram_rdata.line;
    snp_hdr.slot = sender_node_r;
    snp_hdr.owner = ram_rdata.kind == SNP_KIND_W'(SNP_RECALL) && ram_rdata.owner;
  end

  always_ff @(posedge i_clk) begin
    if (sender_read_r) begin
      snp_flit_r <= '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(snp_hdr)};
    end
  end

  assign o_snp_valid = snp_valid_r && i_link_up;
  assign o_snp_flit = snp_flit_r;

  // Answer capture. While the link is not UP anything it still delivers is
  // dropped, and a part-taken answer with it.
  assign answer_hdr = cz_sock_hdr_t'(i_answer_flit.payload);
  assign o_answer_ready = i_rst_n && (!capture_full_r || !i_link_up);
  assign capture_take = i_answer_valid && o_answer_ready && i_link_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_open_r <= 1'b0;
      capture_full_r <= 1'b0;
      capture_beat_r <= '0;
    end else begin
      if (!i_link_up) begin
        capture_open_r <= 1'b0;
      end else if (capture_take) begin
        capture_open_r <= !i_answer_flit.tail;
        capture_full_r <= i_answer_flit.tail;
        capture_beat_r <= i_answer_flit.head ? '0 : capture_beat_r + 1'b1;
      end
      if ((engine_done && engine_relay_r) || relay_bad) begin
        capture_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture_take) begin
      if (i_answer_flit.head) begin
        capture_hdr_r <= answer_hdr;
      end else begin
        capture_data_r[capture_beat_r] <= i_answer_flit.payload;
      end
    end else if (fetch_back_r) begin
      capture_data_r[fetch_got_r] <= i_ram_rdata;
    end
  end

  // Answer engine jobs: a captured answer first, then while the link is
  // not UP the arrival queue and the entries that had left it
  assign relay_go = engine_state_r == ENGINE_IDLE && capture_full_r && capture_hdr_r.kind >= RSP_INVACK
      && capture_hdr_r.kind <= RSP_NOCOPY && open_r[capture_hdr_r.slot] && left_r[capture_hdr_r.slot];
  assign local_go = engine_state_r == ENGINE_IDLE && !capture_full_r && !i_link_up && order_valid
      && !sender_read_r;
  assign sweep_want = open_r & left_r;

  always_comb begin
    sweep_node = '0;
    for (int unsigned i = ENTRIES; i > 0; i--) begin
      if (sweep_want[i-1]) begin
        sweep_node = cz_node_t'(i - 1);
      end
    end
  end

  assign sweep_go = engine_state_r == ENGINE_IDLE && !capture_full_r && !i_link_up && !local_go
      && |sweep_want;
  assign engine_read = relay_go || local_go || sweep_go;

  always_comb begin
    if (relay_go) begin
      engine_read_node = capture_hdr_r.slot;
    end else if (local_go) begin
      engine_read_node = order_head;
    end else begin
      engine_read_node = sweep_node;
    end
  end

  // Messages for the entry: the answer from the link, or the answer of a
  // socket that holds nothing
  always_comb begin
    plan_ok = 1'b1;
    plan_msg = MSG_NOCOPY;
    plan_to_req = 1'b0;
    plan_two = 1'b0;
    plan_grant = GRANT_S;
    if (!engine_relay_r && keep_data) begin
      plan_to_req = 1'b1;
      plan_msg = MSG_DATA;
      unique case (ram_rdata.kind)
        SNP_KIND_W'(SNP_FWDGETS): plan_two = 1'b1;
        SNP_KIND_W'(SNP_FWDGETM): plan_grant = GRANT_M;
        SNP_KIND_W'(SNP_FWDREADONCE): ;
        default: begin
          plan_to_req = 1'b0;
          plan_msg = MSG_RECALLDATA;
        end
      endcase
    end else if (!engine_relay_r) begin
      if (ram_rdata.kind == SNP_KIND_W'(SNP_INV)) begin
        plan_msg = MSG_INVACK;
        plan_to_req = 1'b1;
      end else if (ram_rdata.kind == SNP_KIND_W'(SNP_RECALL) && !ram_rdata.owner) begin
        plan_msg = MSG_RECALLACK;
      end
    end else begin
      unique case (capture_hdr_r.kind)
        RSP_INVACK: begin
          plan_ok = ram_rdata.kind == SNP_KIND_W'(SNP_INV);
          plan_msg = MSG_INVACK;
          plan_to_req = 1'b1;
        end
        RSP_RECALLACK: begin
          plan_ok  = ram_rdata.kind == SNP_KIND_W'(SNP_RECALL);
          plan_msg = MSG_RECALLACK;
        end
        RSP_RECALLDATA: begin
          plan_ok  = ram_rdata.kind == SNP_KIND_W'(SNP_RECALL);
          plan_msg = MSG_RECALLDATA;
        end
        RSP_COPYBACK: begin
          plan_ok = ram_rdata.kind == SNP_KIND_W'(SNP_FWDGETS);
          plan_msg = MSG_DATA;
          plan_to_req = 1'b1;
          plan_two = 1'b1;
        end
        RSP_FWDDATA: begin
          plan_ok = ram_rdata.kind == SNP_KIND_W'(SNP_FWDGETM)
              || ram_rdata.kind == SNP_KIND_W'(SNP_FWDREADONCE);
          plan_msg = MSG_DATA;
          plan_to_req = 1'b1;
          plan_grant = ram_rdata.kind == SNP_KIND_W'(SNP_FWDGETM) ? GRANT_M : GRANT_S;
        end
        default: begin
          plan_ok = ram_rdata.kind <= SNP_KIND_W'(SNP_FWDREADONCE)
              || (ram_rdata.kind == SNP_KIND_W'(SNP_RECALL) && ram_rdata.owner);
          plan_msg = MSG_NOCOPY;
        end
      endcase
    end
  end

  // A forward or owner Recall that meets a handed-back line gets the line
  // from the tracker's data, which goes through the capture buffer. The
  // capture buffer is empty then, because a local answer starts only when
  // it is. A forward that takes the copy away ends the tracker's claim, and
  // its PutE or PutM then reaches the home as a stale give-up.
  always_comb begin
    keep_id = '0;
    for (int unsigned i = 0; i < SOCK_AGENT_TRACKERS; i++) begin
      keep_match[i] = i_keep[i] && i_keep_line[i] == ram_rdata.line;
    end
    for (int unsigned i = SOCK_AGENT_TRACKERS; i > 0; i--) begin
      if (keep_match[i-1]) begin
        keep_id = sa_trk_t'(i - 1);
      end
    end
  end

  assign keep_hit = |keep_match;
  assign keep_data = engine_state_r == ENGINE_ENTRY && !engine_relay_r && !i_link_up && keep_hit
      && (ram_rdata.kind <= SNP_KIND_W'(SNP_FWDREADONCE)
      || (ram_rdata.kind == SNP_KIND_W'(SNP_RECALL) && ram_rdata.owner));
  assign o_keep_clear = keep_data && ram_rdata.kind != SNP_KIND_W'(SNP_FWDREADONCE);
  assign o_keep_clear_id = keep_id;

  assign fetch_read = engine_state_r == ENGINE_FETCH && fetch_asked_r != 3'(BEATS_PER_LINE)
      && !i_ram_hold;
  assign o_ram_re = fetch_read;
  assign o_ram_raddr = sa_ram_addr(fetch_id_r, sa_beat_t'(fetch_asked_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_back_r <= 1'b0;
    end else begin
      fetch_back_r <= fetch_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (keep_data) begin
      fetch_id_r    <= keep_id;
      fetch_asked_r <= '0;
      fetch_got_r   <= '0;
    end else begin
      if (fetch_read) begin
        fetch_asked_r <= fetch_asked_r + 3'd1;
      end
      if (fetch_back_r) begin
        fetch_got_r <= fetch_got_r + 1'b1;
      end
    end
  end

  assign relay_bad = (engine_state_r == ENGINE_IDLE && capture_full_r && !relay_go)
      || (engine_state_r == ENGINE_ENTRY && !plan_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_state_r <= ENGINE_IDLE;
    end else begin
      unique case (engine_state_r)
        ENGINE_IDLE: begin
          if (engine_read) begin
            engine_state_r <= ENGINE_ENTRY;
          end
        end
        ENGINE_ENTRY: begin
          if (!plan_ok) begin
            engine_state_r <= ENGINE_IDLE;
          end else begin
            engine_state_r <= keep_data ? ENGINE_FETCH : ENGINE_SEND;
          end
        end
        ENGINE_FETCH: begin
          if (fetch_back_r && fetch_got_r == SA_BEAT_W'(BEATS_PER_LINE - 1)) begin
            engine_state_r <= ENGINE_SEND;
          end
        end
        default: begin
          if (engine_done) begin
            engine_state_r <= ENGINE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (engine_state_r == ENGINE_IDLE && engine_read) begin
      engine_relay_r <= relay_go;
      engine_node_r  <= engine_read_node;
    end
    if (engine_state_r == ENGINE_ENTRY) begin
      engine_entry_r  <= ram_rdata;
      engine_msg_r    <= plan_msg;
      engine_to_req_r <= plan_to_req;
      engine_two_r    <= plan_two;
      engine_grant_r  <= plan_grant;
      engine_dirty_r  <= engine_relay_r ? capture_hdr_r.dirty : keep_data && i_keep_dirty[keep_id];
      engine_second_r <= 1'b0;
      engine_beat_r   <= '0;
    end else if (engine_take) begin
      // CopyBack goes to the home after the Data to the requester, from the
      // same captured line
      if (engine_last) begin
        engine_second_r <= 1'b1;
        engine_msg_r    <= MSG_COPYBACK;
        engine_to_req_r <= 1'b0;
        engine_beat_r   <= '0;
      end else begin
        engine_beat_r <= engine_beat_r + 3'd1;
      end
    end
  end

  always_comb begin
    engine_hdr = '0;
    engine_hdr.msg = engine_msg_r;
    engine_hdr.line = engine_entry_r.line;
    engine_hdr.txn = engine_entry_r.txn;
    engine_hdr.trk = engine_entry_r.trk;
    if (engine_to_req_r) begin
      engine_hdr.dst   = engine_entry_r.req;
      engine_hdr.dunit = engine_entry_r.runit;
      engine_hdr.req   = engine_entry_r.req;
      engine_hdr.grant = engine_grant_r;
    end else begin
      engine_hdr.dst = engine_node_r;
      engine_hdr.dunit = UNIT_HOME;
      engine_hdr.dirty = engine_dirty_r && (engine_msg_r == MSG_RECALLDATA || engine_msg_r == MSG_COPYBACK);
    end
  end

  assign engine_flits = cz_msg_data_flits(engine_msg_r, 1'b0);
  assign engine_last = engine_beat_r == engine_flits;
  assign engine_take = engine_state_r == ENGINE_SEND && i_r_ready;
  assign engine_done = engine_take && engine_last && (!engine_two_r || engine_second_r);

  assign o_r_valid = engine_state_r == ENGINE_SEND;

  always_comb begin
    if (engine_beat_r == '0) begin
      o_r_flit = '{head: 1'b1, tail: engine_last, payload: cz_payload_t'(engine_hdr)};
    end else begin
      o_r_flit = '{
          head: 1'b0,
          tail: engine_last,
          payload: capture_data_r[sa_beat_t'(engine_beat_r-3'd1)]
      };
    end
  end

  // Entry state. A new F message of a home sets its entry after the
  // answer of the old one has cleared it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      left_r <= '0;
    end else begin
      if (engine_done) begin
        open_r[engine_node_r] <= 1'b0;
        left_r[engine_node_r] <= 1'b0;
      end
      if (order_pop) begin
        left_r[order_head] <= 1'b1;
      end
      if (f_ok) begin
        open_r[f_hdr.src] <= 1'b1;
        left_r[f_hdr.src] <= 1'b0;
      end
    end
  end

  assign o_open = |open_r || capture_open_r || capture_full_r;

  // Error report
  assign o_err_valid[0] = f_bad;
  assign o_err[0] = '{code: ERR_UNEXPECTED, msg: f_hdr.msg, line: f_hdr.line};
  assign o_err_valid[1] = relay_bad;
  assign o_err[1] = '{
          code: ERR_UNEXPECTED,
          msg: sa_answer_msg(capture_hdr_r.kind),
          line: capture_hdr_r.line
      };

  // Checks
  // Never full: one entry per home, and the queue holds exactly the open
  // entries that have not left it
  a_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_ok |-> order_ready);
  // A second F message of a home whose entry is open breaks the protocol,
  // but it can arrive, so it is reported and dropped rather than asserted
  a_second_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_head && open_r[f_hdr.src] |-> !f_ok && o_err_valid[0]);
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) == $countones(
      open_r & ~left_r
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(engine_read && sender_read));
  a_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_state_r != ENGINE_IDLE |-> open_r[engine_node_r] && left_r[engine_node_r]);
  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_snp_valid && !i_snp_ready ##1 i_link_up |-> o_snp_valid && $stable(
      o_snp_flit
  ));
  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_r_valid && !i_r_ready |=> o_r_valid && $stable(
      o_r_flit
  ));
  a_fetch_idle_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      engine_state_r == ENGINE_FETCH |-> !capture_full_r && !capture_open_r && !i_link_up);
  a_capture_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_take |-> i_answer_flit.head == !capture_open_r);

endmodule
