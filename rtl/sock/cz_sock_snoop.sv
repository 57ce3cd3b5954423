// Snoop queue of the proxy agent. Every F message that a home of this
// socket sends to the other socket lands in the entry of its home node, and
// a queue of node numbers keeps their arrival order for the SNP sender. An
// answer from the link is taken whole into a capture buffer, then the entry
// is read and the answer goes out on class R as the home and the requester
// expect it. While the link is not UP the same engine answers every open
// entry itself, as a socket that holds nothing would.
module cz_sock_snoop
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import cz_sock_agent_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_link_up,
    // Class F from the homes
    input  logic        i_f_valid,
    output logic        o_f_ready,
    input  cz_flit_t    i_f_flit,
    // Snoop answers from the link, RSP kinds 5 to 10
    input  logic        i_ans_valid,
    output logic        o_ans_ready,
    input  cz_flit_t    i_ans_flit,
    // SNP to the link
    output logic        o_snp_valid,
    input  logic        i_snp_ready,
    output cz_flit_t    o_snp_flit,
    // Answers on class R
    output logic        o_r_valid,
    input  logic        i_r_ready,
    output cz_flit_t    o_r_flit,
    output logic        o_open,
    output logic        o_err_valid,
    output cz_err_rec_t o_err
);

  localparam int unsigned ENTRIES = SOCK_SNOOP_ENTRIES;
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  typedef enum logic [1:0] {
    ENG_IDLE  = 2'd0,
    ENG_ENTRY = 2'd1,
    ENG_SEND  = 2'd2
  } eng_state_e;

  // Entry state: open from the F message to its answer, left once the node
  // has left the arrival queue
  logic          [  ENTRIES-1:0] open_r;
  logic          [  ENTRIES-1:0] left_r;

  // F intake
  logic                          f_valid_r;
  cz_flit_t                      f_flit_r;
  // Only the fields of a snoop are read
  // verilator lint_off UNUSEDSIGNAL
  cz_hdr_t                       f_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                          f_head;
  logic                          f_ok;
  logic                          f_bad;
  sa_snoop_t                     f_entry;

  // Entry RAM and arrival queue
  logic                          ram_re;
  cz_node_t                      ram_raddr;
  sa_snoop_t                     ram_rdata;
  logic                          order_ready;
  logic                          order_valid;
  cz_node_t                      order_head;
  logic                          order_pop;
  logic          [  COUNT_W-1:0] order_count;

  // SNP sender
  logic                          snd_read;
  logic                          snd_read_r;
  cz_node_t                      snd_node_r;
  logic                          snp_valid_r;
  cz_flit_t                      snp_flit_r;
  cz_sock_hdr_t                  snp_hdr;

  // Answer capture
  logic                          cap_open_r;
  logic                          cap_full_r;
  // Only the fields of a snoop answer are read
  // verilator lint_off UNUSEDSIGNAL
  cz_sock_hdr_t                  cap_hdr_r;
  // verilator lint_on UNUSEDSIGNAL
  sa_line_data_t                 cap_data_r;
  logic          [SA_BEAT_W-1:0] cap_beat_r;
  logic                          cap_take;
  cz_sock_hdr_t                  ans_hdr;

  // Answer engine
  eng_state_e                    eng_state_r;
  logic                          eng_relay_r;
  cz_node_t                      eng_node_r;
  // Kind and owner are only needed for the plan
  // verilator lint_off UNUSEDSIGNAL
  sa_snoop_t                     eng_entry_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                          eng_two_r;
  logic                          eng_second_r;
  logic          [          2:0] eng_beat_r;
  cz_msg_e                       eng_msg_r;
  logic                          eng_to_req_r;
  cz_grant_e                     eng_grant_r;
  logic                          eng_dirty_r;
  logic                          relay_go;
  logic                          relay_bad;
  logic                          local_go;
  logic                          sweep_go;
  logic          [  ENTRIES-1:0] sweep_want;
  cz_node_t                      sweep_node;
  logic                          eng_read;
  cz_node_t                      eng_read_node;
  logic                          plan_ok;
  cz_msg_e                       plan_msg;
  logic                          plan_to_req;
  logic                          plan_two;
  cz_grant_e                     plan_grant;
  cz_hdr_t                       eng_hdr;
  logic          [          2:0] eng_flits;
  logic                          eng_take;
  logic                          eng_last;
  logic                          eng_done;

  // Error report
  logic                          err_valid_r;
  cz_err_rec_t                   err_rec_r;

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
  assign ram_re = eng_read || snd_read;
  assign ram_raddr = eng_read ? eng_read_node : order_head;
  assign order_pop = snd_read || (eng_read && local_go);

  // SNP sender
  assign snd_read = i_link_up && order_valid && !snp_valid_r && !snd_read_r && !eng_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snd_read_r  <= 1'b0;
      snp_valid_r <= 1'b0;
    end else begin
      snd_read_r <= snd_read;
      if (!i_link_up) begin
        snp_valid_r <= 1'b0;
      end else if (snd_read_r) begin
        snp_valid_r <= 1'b1;
      end else if (i_snp_ready) begin
        snp_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (snd_read) begin
      snd_node_r <= order_head;
    end
  end

  always_comb begin
    snp_hdr = '0;
    snp_hdr.kind = SKIND_W'(ram_rdata.kind);
    snp_hdr.line = ram_rdata.line;
    snp_hdr.slot = snd_node_r;
    snp_hdr.owner = ram_rdata.kind == SNP_KIND_W'(SNP_RECALL) && ram_rdata.owner;
  end

  always_ff @(posedge i_clk) begin
    if (snd_read_r) begin
      snp_flit_r <= '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(snp_hdr)};
    end
  end

  assign o_snp_valid = snp_valid_r && i_link_up;
  assign o_snp_flit = snp_flit_r;

  // Answer capture. While the link is not UP anything it still delivers is
  // dropped, and a part-taken answer with it.
  assign ans_hdr = cz_sock_hdr_t'(i_ans_flit.payload);
  assign o_ans_ready = i_rst_n && (!cap_full_r || !i_link_up);
  assign cap_take = i_ans_valid && o_ans_ready && i_link_up;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_open_r <= 1'b0;
      cap_full_r <= 1'b0;
      cap_beat_r <= '0;
    end else begin
      if (!i_link_up) begin
        cap_open_r <= 1'b0;
      end else if (cap_take) begin
        cap_open_r <= !i_ans_flit.tail;
        cap_full_r <= i_ans_flit.tail;
        cap_beat_r <= i_ans_flit.head ? '0 : cap_beat_r + 1'b1;
      end
      if ((eng_done && eng_relay_r) || relay_bad) begin
        cap_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cap_take) begin
      if (i_ans_flit.head) begin
        cap_hdr_r <= ans_hdr;
      end else begin
        cap_data_r[cap_beat_r] <= i_ans_flit.payload;
      end
    end
  end

  // Answer engine jobs: a captured answer first, then while the link is
  // not UP the arrival queue and the entries that had left it
  assign relay_go = eng_state_r == ENG_IDLE && cap_full_r && cap_hdr_r.kind >= RSP_INVACK
      && cap_hdr_r.kind <= RSP_NOCOPY && open_r[cap_hdr_r.slot] && left_r[cap_hdr_r.slot];
  assign local_go = eng_state_r == ENG_IDLE && !cap_full_r && !i_link_up && order_valid
      && !snd_read_r;
  assign sweep_want = open_r & left_r;

  always_comb begin
    sweep_node = '0;
    for (int unsigned i = ENTRIES; i > 0; i--) begin
      if (sweep_want[i-1]) begin
        sweep_node = cz_node_t'(i - 1);
      end
    end
  end

  assign sweep_go = eng_state_r == ENG_IDLE && !cap_full_r && !i_link_up && !local_go
      && |sweep_want;
  assign eng_read = relay_go || local_go || sweep_go;

  always_comb begin
    if (relay_go) begin
      eng_read_node = cap_hdr_r.slot;
    end else if (local_go) begin
      eng_read_node = order_head;
    end else begin
      eng_read_node = sweep_node;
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
    if (!eng_relay_r) begin
      if (ram_rdata.kind == SNP_KIND_W'(SNP_INV)) begin
        plan_msg = MSG_INVACK;
        plan_to_req = 1'b1;
      end else if (ram_rdata.kind == SNP_KIND_W'(SNP_RECALL) && !ram_rdata.owner) begin
        plan_msg = MSG_RECALLACK;
      end
    end else begin
      unique case (cap_hdr_r.kind)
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

  assign relay_bad = (eng_state_r == ENG_IDLE && cap_full_r && !relay_go)
      || (eng_state_r == ENG_ENTRY && !plan_ok);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_state_r <= ENG_IDLE;
    end else begin
      unique case (eng_state_r)
        ENG_IDLE: begin
          if (eng_read) begin
            eng_state_r <= ENG_ENTRY;
          end
        end
        ENG_ENTRY: begin
          eng_state_r <= plan_ok ? ENG_SEND : ENG_IDLE;
        end
        default: begin
          if (eng_done) begin
            eng_state_r <= ENG_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (eng_state_r == ENG_IDLE && eng_read) begin
      eng_relay_r <= relay_go;
      eng_node_r  <= eng_read_node;
    end
    if (eng_state_r == ENG_ENTRY) begin
      eng_entry_r  <= ram_rdata;
      eng_msg_r    <= plan_msg;
      eng_to_req_r <= plan_to_req;
      eng_two_r    <= plan_two;
      eng_grant_r  <= plan_grant;
      eng_dirty_r  <= eng_relay_r && cap_hdr_r.dirty;
      eng_second_r <= 1'b0;
      eng_beat_r   <= '0;
    end else if (eng_take) begin
      // CopyBack goes to the home after the Data to the requester, from the
      // same captured line
      if (eng_last) begin
        eng_second_r <= 1'b1;
        eng_msg_r    <= MSG_COPYBACK;
        eng_to_req_r <= 1'b0;
        eng_beat_r   <= '0;
      end else begin
        eng_beat_r <= eng_beat_r + 3'd1;
      end
    end
  end

  always_comb begin
    eng_hdr = '0;
    eng_hdr.msg = eng_msg_r;
    eng_hdr.line = eng_entry_r.line;
    eng_hdr.txn = eng_entry_r.txn;
    eng_hdr.trk = eng_entry_r.trk;
    if (eng_to_req_r) begin
      eng_hdr.dst   = eng_entry_r.req;
      eng_hdr.dunit = eng_entry_r.runit;
      eng_hdr.req   = eng_entry_r.req;
      eng_hdr.grant = eng_grant_r;
    end else begin
      eng_hdr.dst   = eng_node_r;
      eng_hdr.dunit = UNIT_HOME;
      eng_hdr.dirty = eng_dirty_r && (eng_msg_r == MSG_RECALLDATA || eng_msg_r == MSG_COPYBACK);
    end
  end

  assign eng_flits = cz_msg_data_flits(eng_msg_r, 1'b0);
  assign eng_last  = eng_beat_r == eng_flits;
  assign eng_take  = eng_state_r == ENG_SEND && i_r_ready;
  assign eng_done  = eng_take && eng_last && (!eng_two_r || eng_second_r);

  assign o_r_valid = eng_state_r == ENG_SEND;

  always_comb begin
    if (eng_beat_r == '0) begin
      o_r_flit = '{head: 1'b1, tail: eng_last, payload: cz_payload_t'(eng_hdr)};
    end else begin
      o_r_flit = '{head: 1'b0, tail: eng_last, payload: cap_data_r[sa_beat_t'(eng_beat_r-3'd1)]};
    end
  end

  // Entry state. A new F message of a home sets its entry after the
  // answer of the old one has cleared it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      left_r <= '0;
    end else begin
      if (eng_done) begin
        open_r[eng_node_r] <= 1'b0;
        left_r[eng_node_r] <= 1'b0;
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

  assign o_open = |open_r || cap_open_r || cap_full_r;

  // Error report
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= f_bad || relay_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (f_bad) begin
      err_rec_r <= '{code: ERR_UNEXPECTED, msg: f_hdr.msg, line: f_hdr.line};
    end else if (relay_bad) begin
      err_rec_r <= '{
          code: ERR_UNEXPECTED,
          msg: sa_answer_msg(cap_hdr_r.kind),
          line: cap_hdr_r.line
      };
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_rec_r;

  // Checks
  // Never full: one entry per home, and the queue holds exactly the open
  // entries that have not left it
  a_never_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_ok |-> order_ready);
  a_one_per_home :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) f_head && sa_snoop_msg(
      f_hdr.msg
  ) |-> !open_r[f_hdr.src]);
  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(order_count) == $countones(
      open_r & ~left_r
  ));
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(eng_read && snd_read));
  a_answer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eng_state_r != ENG_IDLE |-> open_r[eng_node_r] && left_r[eng_node_r]);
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
  a_capture_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cap_take |-> i_ans_flit.head == !cap_open_r);

endmodule
