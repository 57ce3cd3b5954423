// Link side of the proxy home: the RSP answers of remote requests, which
// fill the tracker's own fill line and start its second pass, the fill RAM,
// and the link REQ and RSP output registers. RSP is always taken, so the
// link's RSP buffer never waits on the home.
module cz_home_proxy_link
  import cz_pkg::*;
  import cz_home_pkg::*;
  import cz_sock_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // RSP kinds 0 to 4 from the link
    input  logic                       i_up,
    input  logic                       i_closing,
    input  logic                       i_rsp_rx_valid,
    output logic                       o_rsp_rx_ready,
    input  cz_flit_t                   i_rsp_rx_flit,
    input  trk_mask_t                  i_wait_remote,
    input  link_kind_t                 i_wait_kind      [TRK_MAX],
    output logic                       o_rresp_valid,
    output trk_idx_t                   o_rresp_trk,
    output remote_t                    o_rresp,
    output logic                       o_ack_valid,
    output buf_idx_t                   o_ack_buf,
    output cz_line_t                   o_ack_line,
    input  logic                       i_ack_expected,
    output logic                       o_err_valid,
    output cz_line_t                   o_err_line,
    output logic                       o_line_credit,
    // Fill RAM reads for class R
    input  logic                       i_fill_re,
    input  trk_idx_t                   i_fill_trk,
    input  logic        [  BEAT_W-1:0] i_fill_beat,
    output cz_payload_t                o_fill_data,
    // Link REQ headers: cycle 5 of a first pass, or pending in a tracker
    input  logic                       i_fast_req_valid,
    input  trk_idx_t                   i_fast_req_trk,
    input  link_kind_t                 i_fast_req_kind,
    input  cz_line_t                   i_fast_req_line,
    input  buf_idx_t                   i_fast_req_buf,
    input  cz_amo_e                    i_fast_req_amo_op,
    input  logic                       i_fast_req_amo_dw,
    input  logic        [OFFSET_W-1:0] i_fast_req_offset,
    output logic                       o_fast_req_taken,
    input  logic                       i_lreq_valid,
    input  trk_idx_t                   i_lreq_idx,
    input  link_kind_t                 i_lreq_kind,
    input  cz_line_t                   i_lreq_line,
    input  buf_idx_t                   i_lreq_buf,
    input  cz_amo_e                    i_lreq_amo_op,
    input  logic                       i_lreq_amo_dw,
    input  logic        [OFFSET_W-1:0] i_lreq_offset,
    output logic                       o_lreq_taken,
    // RemoteUnblock headers
    input  logic                       i_lunb_valid,
    input  agent_trk_t                 i_lunb_agent_trk,
    input  cz_line_t                   i_lunb_line,
    output logic                       o_lunb_taken,
    // Snoop answers, with their data from a line buffer
    input  logic                       i_fast_ans_valid,
    input  link_kind_t                 i_fast_ans_kind,
    input  cz_line_t                   i_fast_ans_line,
    input  logic        [  NODE_W-1:0] i_fast_ans_slot,
    input  logic                       i_fast_ans_dirty,
    input  logic                       i_fast_ans_data,
    input  buf_idx_t                   i_fast_ans_buf,
    output logic                       o_fast_ans_taken,
    input  logic                       i_ans_valid,
    input  link_kind_t                 i_ans_kind,
    input  cz_line_t                   i_ans_line,
    input  logic        [  NODE_W-1:0] i_ans_slot,
    input  logic                       i_ans_dirty,
    input  logic                       i_ans_data,
    input  buf_idx_t                   i_ans_buf,
    output logic                       o_ans_taken,
    output buf_idx_t                   o_srd_buf,
    output logic        [  BEAT_W-1:0] o_srd_beat,
    input  cz_payload_t                i_srd_data,
    output buf_mask_t                  o_link_busy,
    // Give-ups, with their data from the line buffer
    input  logic                       i_gu_valid,
    input  buf_idx_t                   i_gu_buf,
    input  giveup_t                    i_gu_info,
    output logic                       o_gu_taken,
    output buf_idx_t                   o_lrd_buf,
    output logic        [  BEAT_W-1:0] o_lrd_beat,
    input  cz_payload_t                i_lrd_data,
    input  logic        [  SIDE_W-1:0] i_lrd_side,
    // Link streams
    output logic                       o_req_valid,
    input  logic                       i_req_ready,
    output cz_flit_t                   o_req_flit,
    output logic                       o_rsp_valid,
    input  logic                       i_rsp_ready,
    output cz_flit_t                   o_rsp_flit
);

  localparam int unsigned FILL_WORDS = SOCK_FILL_LINES * BEATS_PER_LINE;
  localparam int unsigned FILL_ADDR_W = $clog2(FILL_WORDS);

  typedef logic [2:0] flits_t;

  // RSP intake
  // The answer is handed to its tracker with the tail, so the whole line is
  // in the fill RAM before the second pass can read it.
  // An answer of a remote request leaves its snoop and AMO fields unread.
  // verilator lint_off UNUSEDSIGNAL
  cz_sock_hdr_t                   rx_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic                           rx_head_r;
  flits_t                         rx_left_r;
  logic                           rx_keep_r;
  trk_idx_t                       rx_trk_r;
  remote_t                        rx_info_r;
  logic         [     BEAT_W-1:0] rx_beat_r;
  logic                           rx_take;
  logic                           rx_expected;
  logic                           rx_ack;
  logic                           rx_kind_ok;
  link_kind_t                     rx_wait_kind;
  flits_t                         rx_flits;
  trk_idx_t                       rx_trk;
  remote_t                        rx_info;
  logic                           fill_we;
  logic                           fill_re;
  logic         [FILL_ADDR_W-1:0] fill_waddr;

  assign rx_hdr = cz_sock_hdr_t'(i_rsp_rx_flit.payload);
  // Answers still arriving while the link closes are dropped, since every
  // request that waited on them is completed with an error
  assign rx_take = i_rsp_rx_valid && o_rsp_rx_ready && !i_closing;
  assign rx_trk = trk_idx_t'(rx_hdr.home_trk);
  assign rx_flits = cz_sock_data_flits(SCLASS_RSP, rx_hdr.kind, rx_hdr.dirty);
  assign rx_ack = rx_hdr.kind == RSP_ACK && 32'(rx_hdr.home_trk) >= SOCK_HOME_TRACKERS;
  assign rx_wait_kind = i_wait_kind[rx_trk];
  assign rx_expected = rx_ack ? i_ack_expected : rx_kind_ok
      && 32'(rx_hdr.home_trk) < SOCK_HOME_TRACKERS && i_wait_remote[rx_trk];

  // Each answer kind fits the requests that can get it
  always_comb begin
    unique case (rx_hdr.kind)
      RSP_DATA: rx_kind_ok = rx_wait_kind inside {REQ_GETS, REQ_GETM, REQ_UPGRADE, REQ_READONCE};
      RSP_GRANT: rx_kind_ok = rx_wait_kind inside {REQ_GETS, REQ_GETM, REQ_UPGRADE};
      RSP_AMORESULT: rx_kind_ok = rx_wait_kind == REQ_AMO;
      RSP_WRITEDONE: rx_kind_ok = rx_wait_kind inside {REQ_WRITELINE, REQ_WRITEPARTIAL};
      default: rx_kind_ok = 1'b0;
    endcase
  end
  assign o_rsp_rx_ready = i_rst_n;

  always_comb begin
    rx_info = '0;
    rx_info.data = rx_hdr.kind == RSP_DATA;
    rx_info.grant = rx_hdr.grant;
    rx_info.err = rx_hdr.err;
    rx_info.agent_trk = rx_hdr.agent_trk;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_head_r <= 1'b1;
      rx_left_r <= '0;
      rx_keep_r <= 1'b0;
      rx_beat_r <= '0;
    end else if (i_closing) begin
      rx_head_r <= 1'b1;
      rx_left_r <= '0;
    end else if (rx_take) begin
      if (rx_head_r) begin
        rx_head_r <= i_rsp_rx_flit.tail;
        rx_left_r <= rx_flits;
        rx_keep_r <= rx_expected;
        rx_beat_r <= '0;
      end else begin
        rx_head_r <= i_rsp_rx_flit.tail;
        rx_left_r <= rx_left_r - 1'b1;
        rx_beat_r <= rx_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_take && rx_head_r) begin
      rx_trk_r  <= rx_trk;
      rx_info_r <= rx_info;
    end
  end

  // The fill RAM's enables are held off in reset, since the registers
  // behind them hold any value in the first reset cycle
  assign fill_we = i_rst_n && rx_take && !rx_head_r && rx_keep_r;
  assign fill_re = i_rst_n && i_fill_re;
  assign fill_waddr = FILL_ADDR_W'({rx_trk_r, rx_beat_r});

  always_comb begin
    o_rresp_valid = 1'b0;
    o_rresp = rx_info_r;
    o_rresp_trk = rx_trk_r;
    if (rx_take && rx_head_r && i_rsp_rx_flit.tail) begin
      o_rresp_valid = rx_expected && !rx_ack;
      o_rresp = rx_info;
      o_rresp_trk = rx_trk;
    end else if (rx_take && !rx_head_r && i_rsp_rx_flit.tail) begin
      o_rresp_valid = rx_keep_r;
    end
  end

  // A RemoteAck names the give-up's buffer after the trackers
  assign o_ack_valid = rx_take && rx_head_r && rx_ack;
  assign o_ack_buf = buf_idx_t'(32'(rx_hdr.home_trk) - SOCK_HOME_TRACKERS);
  assign o_ack_line = rx_hdr.line;
  assign o_err_valid = rx_take && rx_head_r && !rx_expected;
  // The far proxy agent has emptied the line buffer of a REQ with data once
  // its answer is sent
  assign o_line_credit = rx_take && rx_head_r && rx_expected && !rx_ack
      && rx_hdr.kind inside {RSP_AMORESULT, RSP_WRITEDONE};
  assign o_err_line = rx_hdr.line;

  // Fill RAM, one line of four beats per request tracker
  cz_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(FILL_WORDS)
  ) u_fill (
      .i_clk  (i_clk),
      .i_re   (fill_re),
      .i_raddr(FILL_ADDR_W'({i_fill_trk, i_fill_beat})),
      .o_rdata(o_fill_data),
      .i_we   (fill_we),
      .i_waddr(fill_waddr),
      .i_wdata(i_rsp_rx_flit.payload)
  );

  // Link REQ output register
  // A first pass from cycle 5 goes first, then a give-up, then a tracker's
  // pending REQ. Data flits of a give-up follow their header at once.
  logic                      req_valid_r;
  cz_flit_t                  req_flit_r;
  flits_t                    req_left_r;
  buf_idx_t                  req_buf_r;
  logic         [BEAT_W-1:0] req_beat_r;
  logic                      req_side_r;
  logic                      req_free;
  logic                      req_mid;
  logic                      req_start;
  flits_t                    req_flits;
  buf_idx_t                  req_buf;
  cz_sock_hdr_t              req_hdr;

  // While the link is not up the registers drain without sending
  assign req_free = !req_valid_r || i_req_ready || !i_up;
  assign req_mid = req_left_r != '0;
  assign o_fast_req_taken = i_fast_req_valid && req_free && !req_mid;
  assign o_gu_taken = i_gu_valid && req_free && !req_mid && !i_fast_req_valid;
  assign o_lreq_taken = i_lreq_valid && req_free && !req_mid && !i_fast_req_valid && !i_gu_valid;
  assign req_start = o_fast_req_taken || o_gu_taken || o_lreq_taken;

  always_comb begin
    req_hdr = '0;
    if (i_fast_req_valid) begin
      req_hdr.kind = i_fast_req_kind;
      req_hdr.line = i_fast_req_line;
      req_hdr.home_trk = SOCK_TRK_W'(i_fast_req_trk);
      if (i_fast_req_kind == REQ_AMO) begin
        req_hdr.amo_op = i_fast_req_amo_op;
        req_hdr.amo_dw = i_fast_req_amo_dw;
        req_hdr.offset = i_fast_req_offset;
      end
    end else if (i_gu_valid) begin
      req_hdr.kind = i_gu_info.kind;
      req_hdr.line = i_gu_info.line;
      req_hdr.home_trk = SOCK_TRK_W'(SOCK_HOME_TRACKERS + 32'(i_gu_buf));
      req_hdr.dirty = i_gu_info.kind == REQ_DOWNGRADE && i_gu_info.dirty;
    end else begin
      req_hdr.kind = i_lreq_kind;
      req_hdr.line = i_lreq_line;
      req_hdr.home_trk = SOCK_TRK_W'(i_lreq_idx);
      if (i_lreq_kind == REQ_AMO) begin
        req_hdr.amo_op = i_lreq_amo_op;
        req_hdr.amo_dw = i_lreq_amo_dw;
        req_hdr.offset = i_lreq_offset;
      end
    end
  end

  assign req_flits = cz_sock_data_flits(SCLASS_REQ, req_hdr.kind, req_hdr.dirty);
  assign req_buf = i_fast_req_valid ? i_fast_req_buf : i_gu_valid ? i_gu_buf : i_lreq_buf;
  assign o_lrd_buf = req_buf_r;
  assign o_lrd_beat = req_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_left_r  <= '0;
      req_buf_r   <= '0;
      req_beat_r  <= '0;
      req_side_r  <= 1'b0;
    end else if (req_free) begin
      if (req_mid) begin
        req_valid_r <= i_up;
        req_left_r  <= i_up ? req_left_r - 1'b1 : '0;
        req_beat_r  <= req_beat_r + BEAT_W'(!req_side_r);
        req_side_r  <= 1'b0;
      end else begin
        req_valid_r <= req_start && i_up;
        req_left_r  <= req_start ? req_flits : '0;
        req_buf_r   <= req_buf;
        req_beat_r  <= '0;
        req_side_r  <= req_start && req_hdr.kind inside {REQ_AMO, REQ_WRITEPARTIAL};
      end
    end
  end

  // The mask of a partial write or the operand of an AMO is the first data
  // flit, in its low doubleword
  always_ff @(posedge i_clk) begin
    if (req_free) begin
      if (req_mid) begin
        req_flit_r <= '{
            head: 1'b0,
            tail: req_left_r == flits_t'(1),
            payload: req_side_r ? cz_payload_t'(i_lrd_side) : i_lrd_data
        };
      end else begin
        req_flit_r <= '{head: 1'b1, tail: req_flits == '0, payload: cz_payload_t'(req_hdr)};
      end
    end
  end

  assign o_req_valid = i_rst_n && req_valid_r;
  assign o_req_flit  = req_flit_r;

  // Link RSP output register
  // A snoop answer goes ahead of a RemoteUnblock, since the global home
  // waits on it. Its data flits come from a line buffer.
  logic                      rsp_valid_r;
  cz_flit_t                  rsp_flit_r;
  flits_t                    rsp_left_r;
  buf_idx_t                  rsp_buf_r;
  logic         [BEAT_W-1:0] rsp_beat_r;
  logic                      rsp_free;
  logic                      rsp_mid;
  logic                      rsp_start;
  flits_t                    rsp_flits;
  cz_sock_hdr_t              rsp_hdr;

  assign rsp_free = !rsp_valid_r || i_rsp_ready || !i_up;
  assign rsp_mid = rsp_left_r != '0;
  assign o_fast_ans_taken = i_fast_ans_valid && rsp_free && !rsp_mid;
  assign o_ans_taken = i_ans_valid && rsp_free && !rsp_mid && !i_fast_ans_valid;
  assign o_lunb_taken = i_lunb_valid && rsp_free && !rsp_mid && !i_ans_valid && !i_fast_ans_valid;
  assign rsp_start = o_fast_ans_taken || o_ans_taken || o_lunb_taken;

  always_comb begin
    rsp_hdr = '0;
    if (i_fast_ans_valid) begin
      rsp_hdr.kind  = i_fast_ans_kind;
      rsp_hdr.line  = i_fast_ans_line;
      rsp_hdr.slot  = i_fast_ans_slot;
      rsp_hdr.dirty = i_fast_ans_dirty;
    end else if (i_ans_valid) begin
      rsp_hdr.kind  = i_ans_kind;
      rsp_hdr.line  = i_ans_line;
      rsp_hdr.slot  = i_ans_slot;
      rsp_hdr.dirty = i_ans_dirty;
    end else begin
      rsp_hdr.kind = RSP_UNBLOCK;
      rsp_hdr.line = i_lunb_line;
      rsp_hdr.agent_trk = i_lunb_agent_trk;
    end
  end

  assign rsp_flits = (i_fast_ans_valid ? i_fast_ans_data : i_ans_valid && i_ans_data)
      ? flits_t'(BEATS_PER_LINE) : '0;
  assign o_srd_buf = rsp_buf_r;
  assign o_srd_beat = rsp_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      rsp_left_r  <= '0;
      rsp_buf_r   <= '0;
      rsp_beat_r  <= '0;
    end else if (rsp_free) begin
      if (rsp_mid) begin
        rsp_valid_r <= i_up;
        rsp_left_r  <= i_up ? rsp_left_r - 1'b1 : '0;
        rsp_beat_r  <= rsp_beat_r + 1'b1;
      end else begin
        rsp_valid_r <= rsp_start && i_up;
        rsp_left_r  <= rsp_start ? rsp_flits : '0;
        rsp_buf_r   <= i_fast_ans_valid ? i_fast_ans_buf : i_ans_buf;
        rsp_beat_r  <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_free) begin
      if (rsp_mid) begin
        rsp_flit_r <= '{head: 1'b0, tail: rsp_left_r == flits_t'(1), payload: i_srd_data};
      end else begin
        rsp_flit_r <= '{head: 1'b1, tail: rsp_flits == '0, payload: cz_payload_t'(rsp_hdr)};
      end
    end
  end

  assign o_rsp_valid = i_rst_n && rsp_valid_r;
  assign o_rsp_flit  = rsp_flit_r;

  // Buffers still being read onto the link
  always_comb begin
    o_link_busy = '0;
    if (rsp_mid) begin
      o_link_busy[rsp_buf_r] = 1'b1;
    end
    if (req_mid) begin
      o_link_busy[req_buf_r] = 1'b1;
    end
  end

  // Link rules
  // verilog_format: off
  property p_hold(valid, ready, flit);
    @(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_up && valid && !ready |=> !i_up || (valid && $stable(flit));
  endproperty
  // verilog_format: on

  a_req_hold :
  assert property (p_hold(o_req_valid, i_req_ready, o_req_flit));
  a_rsp_hold :
  assert property (p_hold(o_rsp_valid, i_rsp_ready, o_rsp_flit));
  a_rx_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_rx_valid && !i_closing |-> i_rsp_rx_flit.head == rx_head_r);
  a_rx_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_take && !rx_head_r |-> rx_left_r != '0 && i_rsp_rx_flit.tail == (rx_left_r == flits_t'(1)));
  a_rsp_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_up && o_rsp_valid && i_rsp_ready && !o_rsp_flit.tail |=> !i_up
          || (o_rsp_valid && !o_rsp_flit.head));
  a_req_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_up && o_req_valid && i_req_ready && !o_req_flit.tail |=> !i_up
          || (o_req_valid && !o_req_flit.head));
  a_req_data_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_start && req_flits != '0 |-> o_gu_taken
          || req_hdr.kind inside {REQ_AMO, REQ_WRITELINE, REQ_WRITEPARTIAL});
  a_req_side_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_side_r |-> req_mid && req_beat_r == '0);
  a_line_credit_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line_credit |-> rx_wait_kind inside {REQ_AMO, REQ_WRITELINE, REQ_WRITEPARTIAL});
  a_rx_home_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_take && rx_head_r |-> rx_hdr.kind <= RSP_LAST_HOME_KIND);
  a_fill_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_we |-> i_wait_remote[rx_trk_r]);
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_we |-> 32'(rx_trk_r) < SOCK_FILL_LINES);

endmodule
