// Proxy agent of the multi-socket bridge. It is the requester in this
// socket for every REQ that the other socket's proxy home sends, and it
// returns one combined answer per request over RSP. It also carries this
// socket's snoops to the other socket through the snoop queue and passes
// their answers on. When the link leaves UP it closes everything it holds
// in this socket and raises o_closed once nothing is left.
module cz_sock_agent
  import cz_pkg::*;
  import cz_sock_pkg::*;
  import cz_sock_agent_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // The NI fills src, so the node is not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  cz_node_t                         i_node,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [MAX_NODES-1:0][5:0] i_remap,
    input  logic                             i_link_up,
    input  logic                             i_closing,
    output logic                             o_closed,
    // Link
    input  logic                             i_req_rx_valid,
    input  cz_flit_t                         i_req_rx_flit,
    output logic                             o_req_credit_ret,
    output logic                             o_rspa_valid,
    input  logic                             i_rspa_ready,
    output cz_flit_t                         o_rspa_flit,
    output logic                             o_snp_valid,
    input  logic                             i_snp_ready,
    output cz_flit_t                         o_snp_flit,
    input  logic                             i_rspa_rx_valid,
    output logic                             o_rspa_rx_ready,
    input  cz_flit_t                         i_rspa_rx_flit,
    // Network interface of node K-1
    output logic                             o_q_valid,
    input  logic                             i_q_ready,
    output cz_flit_t                         o_q_flit,
    output logic                             o_r_valid,
    input  logic                             i_r_ready,
    output cz_flit_t                         o_r_flit,
    input  logic                             i_f_valid,
    output logic                             o_f_ready,
    input  cz_flit_t                         i_f_flit,
    input  logic                             i_r_valid_in,
    output logic                             o_r_ready_in,
    input  cz_flit_t                         i_r_flit_in,
    output logic                             o_err_valid,
    output cz_err_rec_t                      o_err
);

  localparam int unsigned N = SOCK_AGENT_TRACKERS;
  localparam int unsigned BUFS = SOCK_AGENT_LINE_BUFS;
  localparam int unsigned OWED_W = $clog2(N + 1);
  localparam int unsigned ERR_SOURCES = 4;
  localparam int unsigned ERR_SOURCE_W = $clog2(ERR_SOURCES);
  localparam int unsigned ERR_OWED_W = 16;

  // REQ intake
  cz_sock_hdr_t                     new_hdr;
  logic                             new_valid;
  logic                             req_data;
  logic          [             2:0] new_flits;
  logic                             new_has_data;
  cz_node_t                         new_home;
  logic                             new_any;
  sa_trk_t                          new_id;
  logic                             new_bypass;
  logic                             in_packet_r;
  sa_trk_t                          req_id_r;
  sa_buf_t                          req_buf_r;
  logic          [     SKIND_W-1:0] req_kind_r;
  logic          [             2:0] req_beat_r;
  logic          [             2:0] req_flits_r;
  logic                             fill_done;

  // Line buffers
  logic          [        BUFS-1:0] buf_busy_r;
  sa_line_data_t                    buf_data_r       [       BUFS];
  logic          [      SIDE_W-1:0] buf_side_r       [       BUFS];
  sa_amo_t                          buf_amo_r        [       BUFS];
  logic                             buf_any;
  sa_buf_t                          buf_new;
  logic                             buf_sent;
  sa_buf_t                          buf_sent_id;
  logic                             buf_dropped;
  sa_buf_t                          buf_dropped_id;

  // Class R intake
  logic                             resp_valid_r;
  cz_flit_t                         resp_flit_r;
  cz_hdr_t                          resp_head;
  // Only txn of the held header is read
  // verilator lint_off UNUSEDSIGNAL
  cz_hdr_t                          resp_hdr_r;
  // verilator lint_on UNUSEDSIGNAL
  logic                             resp_keep_r;
  logic          [             2:0] resp_beat_r;
  logic                             resp_in_packet_r;
  logic                             keep_data;
  logic                             ram_we;
  logic                             ram_read;
  sa_ram_addr_t                     ram_waddr;
  logic                             ram_re;
  sa_ram_addr_t                     ram_raddr;
  cz_payload_t                      ram_rdata;
  logic                             tx_ram_re;
  sa_ram_addr_t                     tx_ram_raddr;
  logic                             tx_ram_hold;
  logic                             snoop_ram_re;
  sa_ram_addr_t                     snoop_ram_raddr;

  // RSP from the link
  cz_sock_hdr_t                     link_rsp_hdr;
  logic                             link_unblock;
  logic                             answer_valid;
  logic                             answer_ready;

  // Tracker interface
  logic          [           N-1:0] send_want;
  logic                             send_take;
  sa_trk_t                          send_id;
  logic          [           N-1:0] answer_want;
  logic                             answer_done;
  sa_trk_t                          answer_id;
  logic          [           N-1:0] unblock_want;
  logic                             unblock_done;
  sa_trk_t                          unblock_id;
  logic          [     SKIND_W-1:0] trk_kind         [          N];
  cz_line_t                         trk_line         [          N];
  cz_node_t                         trk_home         [          N];
  logic          [  SOCK_TRK_W-1:0] trk_home_trk     [          N];
  logic          [       TRK_W-1:0] trk_trk          [          N];
  cz_grant_e                        trk_grant        [          N];
  logic          [           N-1:0] trk_err_bit;
  logic          [           N-1:0] trk_granted;
  sa_buf_t                          trk_buf          [          N];
  logic          [           N-1:0] trk_has_buf;
  logic          [           N-1:0] trk_give;
  logic          [           N-1:0] trk_keep;
  logic          [           N-1:0] trk_keep_dirty;
  logic                             keep_clear;
  sa_trk_t                          keep_clear_id;
  logic          [             1:0] freed;
  logic          [           N-1:0] busy;
  logic          [             1:0] trk_err_valid;
  cz_err_rec_t                      trk_err          [          2];

  // Class R sources: Unblock, then snoop answers
  logic                             unblock_valid;
  logic                             unblock_ready;
  cz_flit_t                         unblock_flit;
  logic                             snoop_r_valid;
  logic                             snoop_r_ready;
  cz_flit_t                         snoop_r_flit;
  logic                             snoop_open;
  logic          [             1:0] snoop_err_valid;
  cz_err_rec_t                      snoop_err        [          2];

  // Error reports, a held record and a count of owed reports per source
  logic          [ ERR_SOURCES-1:0] err_event;
  cz_err_rec_t                      err_event_rec    [ERR_SOURCES];
  logic          [ ERR_SOURCES-1:0] err_event_r;
  cz_err_rec_t                      err_event_rec_r  [ERR_SOURCES];
  logic          [  ERR_OWED_W-1:0] err_owed_r       [ERR_SOURCES];
  cz_err_rec_t                      err_held_r       [ERR_SOURCES];
  logic          [ ERR_SOURCES-1:0] err_waiting;
  logic          [ ERR_SOURCES-1:0] err_sent;
  logic          [ ERR_SOURCES-1:0] err_load;
  // Only the index is used
  // verilator lint_off UNUSEDSIGNAL
  logic          [ ERR_SOURCES-1:0] err_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic                             err_any;
  logic          [ERR_SOURCE_W-1:0] err_pick;
  logic                             err_valid_r;
  cz_err_rec_t                      err_rec_r;

  // Credits and closing
  logic          [      OWED_W-1:0] owed_r;
  logic                             credit_pulse;
  logic                             closed_r;

  // REQ intake. A head takes its tracker and, with data, its line buffer in
  // the cycle it arrives.
  assign new_hdr = cz_sock_hdr_t'(i_req_rx_flit.payload);
  assign new_valid = i_link_up && i_req_rx_valid && i_req_rx_flit.head;
  assign req_data = i_link_up && i_req_rx_valid && !i_req_rx_flit.head && in_packet_r;
  assign new_flits = cz_sock_data_flits(SCLASS_REQ, new_hdr.kind, new_hdr.dirty);
  assign new_has_data = new_flits != 3'd0;
  assign new_home = cz_node_t'(i_remap[cz_fold6(new_hdr.line)]);
  assign fill_done = req_data && req_beat_r + 3'd1 == req_flits_r;

  always_comb begin
    buf_any = 1'b0;
    buf_new = '0;
    for (int unsigned b = BUFS; b > 0; b--) begin
      if (!buf_busy_r[b-1]) begin
        buf_any = 1'b1;
        buf_new = sa_buf_t'(b - 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r <= 1'b0;
      req_beat_r  <= '0;
      buf_busy_r  <= '0;
    end else begin
      if (!i_link_up) begin
        in_packet_r <= 1'b0;
      end else if (new_valid) begin
        in_packet_r <= new_has_data;
        req_beat_r  <= '0;
      end else if (req_data) begin
        in_packet_r <= !fill_done;
        req_beat_r  <= req_beat_r + 3'd1;
      end
      if (buf_sent) begin
        buf_busy_r[buf_sent_id] <= 1'b0;
      end
      if (buf_dropped) begin
        buf_busy_r[buf_dropped_id] <= 1'b0;
      end
      if (new_valid && new_has_data) begin
        buf_busy_r[buf_new] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_valid) begin
      req_id_r    <= new_id;
      req_buf_r   <= buf_new;
      req_kind_r  <= new_hdr.kind;
      req_flits_r <= new_flits;
    end
  end

  // Line buffers: an AMO operand or a byte mask goes to the side field
  always_ff @(posedge i_clk) begin
    if (new_valid && new_hdr.kind == REQ_AMO) begin
      buf_amo_r[buf_new] <= '{op: new_hdr.amo_op, dw: new_hdr.amo_dw, offset: new_hdr.offset};
    end
    if (req_data) begin
      if (req_kind_r == REQ_AMO || (req_kind_r == REQ_WRITEPARTIAL && req_beat_r == '0)) begin
        buf_side_r[req_buf_r] <= i_req_rx_flit.payload[SIDE_W-1:0];
      end else if (req_kind_r == REQ_WRITEPARTIAL) begin
        buf_data_r[req_buf_r][sa_beat_t'(req_beat_r-3'd1)] <= i_req_rx_flit.payload;
      end else begin
        buf_data_r[req_buf_r][sa_beat_t'(req_beat_r)] <= i_req_rx_flit.payload;
      end
    end
  end

  // Class R intake: every flit is registered, the header is decoded in the
  // next cycle and data flits go straight into the tracker's RAM line
  assign o_r_ready_in = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_valid_r <= 1'b0;
    end else begin
      resp_valid_r <= i_r_valid_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_r_valid_in) begin
      resp_flit_r <= i_r_flit_in;
    end
  end

  assign resp_head = cz_hdr_t'(resp_flit_r.payload);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_in_packet_r <= 1'b0;
      resp_keep_r      <= 1'b0;
      resp_beat_r      <= '0;
    end else if (resp_valid_r) begin
      resp_in_packet_r <= !resp_flit_r.tail;
      if (resp_flit_r.head) begin
        resp_keep_r <= keep_data;
        resp_beat_r <= '0;
      end else begin
        resp_beat_r <= resp_beat_r + 3'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (resp_valid_r && resp_flit_r.head) begin
      resp_hdr_r <= resp_head;
    end
  end

  // The RAM enables are held off in reset, since the registers behind them
  // hold any value in the first reset cycle
  assign ram_we = i_rst_n && resp_valid_r && !resp_flit_r.head && resp_keep_r;
  assign ram_waddr = sa_ram_addr(sa_trk_t'(resp_hdr_r.txn), sa_beat_t'(resp_beat_r));
  assign ram_read = i_rst_n && ram_re;

  // The snoop queue reads the data RAM only while the link is down and the
  // request sender leaves the port free
  assign ram_re = tx_ram_re || snoop_ram_re;
  assign ram_raddr = snoop_ram_re ? snoop_ram_raddr : tx_ram_raddr;

  cz_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(SA_RAM_DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_re   (ram_read),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(resp_flit_r.payload)
  );

  // RSP from the link: RemoteUnblock to the trackers, the rest to the
  // snoop queue. Nothing is delivered while the link is not UP.
  assign link_rsp_hdr = cz_sock_hdr_t'(i_rspa_rx_flit.payload);
  assign link_unblock = i_rspa_rx_flit.head && link_rsp_hdr.kind == RSP_UNBLOCK;
  assign answer_valid = i_rspa_rx_valid && !link_unblock;
  assign o_rspa_rx_ready = i_rst_n && (link_unblock || answer_ready || !i_link_up);

  // Trackers
  cz_sock_agent_trk u_trk (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_link_up             (i_link_up),
      .i_new_valid           (new_valid),
      .i_new_hdr             (new_hdr),
      .i_new_home            (new_home),
      .i_new_has_data        (new_has_data),
      .i_new_buf             (buf_new),
      .i_new_bypass          (new_bypass),
      .o_new_any             (new_any),
      .o_new_id              (new_id),
      .i_fill_done           (fill_done),
      .i_fill_id             (req_id_r),
      .o_send_want           (send_want),
      .i_send_take           (send_take),
      .i_send_id             (send_id),
      .i_rsp_head_valid      (resp_valid_r && resp_flit_r.head),
      .i_rsp_head            (resp_head),
      .o_rsp_keep_data       (keep_data),
      .i_rsp_tail_valid      (resp_valid_r && resp_flit_r.tail),
      .i_remote_unblock_valid(i_link_up && i_rspa_rx_valid && link_unblock),
      .i_remote_unblock_hdr  (link_rsp_hdr),
      .o_answer_want         (answer_want),
      .i_answer_done         (answer_done),
      .i_answer_id           (answer_id),
      .o_unblock_want        (unblock_want),
      .i_unblock_done        (unblock_done),
      .i_unblock_id          (unblock_id),
      .o_kind                (trk_kind),
      .o_line                (trk_line),
      .o_home                (trk_home),
      .o_home_trk            (trk_home_trk),
      .o_trk                 (trk_trk),
      .o_grant               (trk_grant),
      .o_err_bit             (trk_err_bit),
      .o_granted             (trk_granted),
      .o_buf                 (trk_buf),
      .o_has_buf             (trk_has_buf),
      .o_buf_release         (buf_dropped),
      .o_buf_release_id      (buf_dropped_id),
      .o_give                (trk_give),
      .o_keep                (trk_keep),
      .o_keep_dirty          (trk_keep_dirty),
      .i_keep_clear          (keep_clear),
      .i_keep_clear_id       (keep_clear_id),
      .o_freed               (freed),
      .o_busy                (busy),
      .o_err_valid           (trk_err_valid),
      .o_err                 (trk_err)
  );

  // Senders
  cz_sock_agent_tx u_tx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_new_valid    (new_valid),
      .i_new_has_data (new_has_data),
      .i_new_hdr      (new_hdr),
      .i_new_home     (new_home),
      .i_new_id       (new_id),
      .o_new_bypass   (new_bypass),
      .i_send_want    (send_want),
      .i_give         (trk_give),
      .o_send_take    (send_take),
      .o_send_id      (send_id),
      .i_answer_want  (answer_want),
      .o_answer_done  (answer_done),
      .o_answer_id    (answer_id),
      .i_unblock_want (unblock_want),
      .o_unblock_done (unblock_done),
      .o_unblock_id   (unblock_id),
      .i_kind         (trk_kind),
      .i_line         (trk_line),
      .i_home         (trk_home),
      .i_home_trk     (trk_home_trk),
      .i_trk          (trk_trk),
      .i_grant        (trk_grant),
      .i_err_bit      (trk_err_bit),
      .i_granted      (trk_granted),
      .i_buf          (trk_buf),
      .i_has_buf      (trk_has_buf),
      .i_buf_data     (buf_data_r),
      .i_buf_side     (buf_side_r),
      .i_buf_amo      (buf_amo_r),
      .o_buf_free     (buf_sent),
      .o_buf_free_id  (buf_sent_id),
      .o_ram_re       (tx_ram_re),
      .o_ram_raddr    (tx_ram_raddr),
      .i_ram_rdata    (ram_rdata),
      .o_ram_hold     (tx_ram_hold),
      .o_q_valid      (o_q_valid),
      .i_q_ready      (i_q_ready),
      .o_q_flit       (o_q_flit),
      .o_rspa_valid   (o_rspa_valid),
      .i_rspa_ready   (i_rspa_ready),
      .o_rspa_flit    (o_rspa_flit),
      .o_unblock_valid(unblock_valid),
      .i_unblock_ready(unblock_ready),
      .o_unblock_flit (unblock_flit)
  );

  // Snoop queue
  cz_sock_snoop u_snoop (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_up      (i_link_up),
      .i_f_valid      (i_f_valid),
      .o_f_ready      (o_f_ready),
      .i_f_flit       (i_f_flit),
      .i_answer_valid (answer_valid),
      .o_answer_ready (answer_ready),
      .i_answer_flit  (i_rspa_rx_flit),
      .o_snp_valid    (o_snp_valid),
      .i_snp_ready    (i_snp_ready),
      .o_snp_flit     (o_snp_flit),
      .o_r_valid      (snoop_r_valid),
      .i_r_ready      (snoop_r_ready),
      .o_r_flit       (snoop_r_flit),
      .o_open         (snoop_open),
      .i_keep         (trk_keep),
      .i_keep_dirty   (trk_keep_dirty),
      .i_keep_line    (trk_line),
      .o_keep_clear   (keep_clear),
      .o_keep_clear_id(keep_clear_id),
      .i_ram_hold     (tx_ram_hold),
      .o_ram_re       (snoop_ram_re),
      .o_ram_raddr    (snoop_ram_raddr),
      .i_ram_rdata    (ram_rdata),
      .o_err_valid    (snoop_err_valid),
      .o_err          (snoop_err)
  );

  // Class R: Unblocks and snoop answers share the stream at packet bounds
  cz_agent_tx #(
      .SOURCES(2)
  ) u_r_mux (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({snoop_r_valid, unblock_valid}),
      .o_ready({snoop_r_ready, unblock_ready}),
      .i_flit ({snoop_r_flit, unblock_flit}),
      .o_valid(o_r_valid),
      .i_ready(i_r_ready),
      .o_flit (o_r_flit)
  );

  // REQ credits: one per freed tracker, one a cycle
  assign credit_pulse = owed_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + OWED_W'(freed) - OWED_W'(credit_pulse);
    end
  end

  assign o_req_credit_ret = credit_pulse;

  // Closed once no tracker, snoop entry or REQ packet is left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= 1'b1;
    end else begin
      closed_r <= busy == '0 && !snoop_open && !in_packet_r;
    end
  end

  assign o_closed = closed_r;

  // Errors. Every report goes to the error log as one report of its own,
  // since the log counts every error. A source counts its owed reports and
  // keeps the record of the first one of a run, and the sources take turns
  // on o_err. The later reports of a run go out with that record, which the
  // log then counts without keeping it, as it keeps only its first record.
  assign err_event = {snoop_err_valid, trk_err_valid};
  assign err_event_rec[0] = trk_err[0];
  assign err_event_rec[1] = trk_err[1];
  assign err_event_rec[2] = snoop_err[0];
  assign err_event_rec[3] = snoop_err[1];

  // Reports are registered first, because the class R decode that raises
  // one comes late in the cycle and the count after it is 16 bits wide
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_event_r <= '0;
    end else begin
      err_event_r <= err_event;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < ERR_SOURCES; e++) begin
      if (err_event[e]) begin
        err_event_rec_r[e] <= err_event_rec[e];
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ERR_SOURCES; e++) begin
      err_waiting[e] = err_owed_r[e] != '0;
      err_sent[e] = err_any && err_pick == ERR_SOURCE_W'(e);
      err_load[e] = err_event_r[e]
          && (err_owed_r[e] == '0 || (err_owed_r[e] == ERR_OWED_W'(1) && err_sent[e]));
    end
  end

  cz_rr_arb #(
      .N(ERR_SOURCES)
  ) u_err_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (err_waiting),
      .i_advance  (err_any),
      .o_grant    (err_grant),
      .o_grant_idx(err_pick),
      .o_valid    (err_any)
  );

  // The count saturates, as the log's own count does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      for (int unsigned e = 0; e < ERR_SOURCES; e++) begin
        err_owed_r[e] <= '0;
      end
    end else begin
      err_valid_r <= err_any;
      for (int unsigned e = 0; e < ERR_SOURCES; e++) begin
        if (err_event_r[e] && !err_sent[e] && err_owed_r[e] != '1) begin
          err_owed_r[e] <= err_owed_r[e] + ERR_OWED_W'(1);
        end else if (!err_event_r[e] && err_sent[e]) begin
          err_owed_r[e] <= err_owed_r[e] - ERR_OWED_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < ERR_SOURCES; e++) begin
      if (err_load[e]) begin
        err_held_r[e] <= err_event_rec_r[e];
      end
    end
    if (err_any) begin
      err_rec_r <= err_held_r[err_pick];
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_rec_r;

  // Checks
  a_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_link_up && i_closing));
  a_tracker_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_valid |-> new_any);
  a_buffer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_valid && new_has_data |-> buf_any);
  a_head_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_up && i_req_rx_valid |-> i_req_rx_flit.head == !in_packet_r);
  a_req_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_valid |-> cz_sock_kind_known(
      SCLASS_REQ, new_hdr.kind
  ));
  a_req_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link_up && i_req_rx_valid |-> i_req_rx_flit.tail == (i_req_rx_flit.head ? !new_has_data
      : fill_done));
  // Every tracker is busy or its credit is owed or back at the far side
  a_credit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy) + 32'(owed_r) <= N);
  a_buffer_owners :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      buf_busy_r
  ) <= $countones(
      busy
  ));
  a_err_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_any |-> err_owed_r[err_pick] != '0);
  a_r_framing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_valid_r |-> resp_flit_r.head == !resp_in_packet_r);
  a_r_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resp_valid_r && resp_flit_r.head |-> resp_flit_r.tail == (cz_msg_data_flits(
      resp_head.msg, resp_head.partial
  ) == 3'd0));

endmodule
