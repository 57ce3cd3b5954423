// Home slice: directory pipeline, tracker file, line buffers, AMO unit and
// the two outgoing streams. A request head is taken from the NI only when it can be
// issued into the pipeline this cycle (or sleeps behind its line at once),
// at least two trackers are free, and a data-carrying request has bound its
// line buffer. Responses are always taken: each one lands in the tracker
// and line buffer that were reserved before the message that caused it.
// With two sockets the proxy agent's requests stand for the other socket,
// which the directory records in the tag bit at SOCK_BIT.
module cz_home
  import cz_pkg::*;
  import cz_home_pkg::*;
  import cz_sock_pkg::*;
#(
    parameter int unsigned K = 8,
    // The slice's own size hides the package's default on purpose.
    // verilator lint_off VARHIDDEN
    parameter int unsigned DIR_SETS = 512,
    // verilator lint_on VARHIDDEN
    // Directory cleared after reset, off only in proofs that choose its
    // starting contents
    parameter bit INIT_SWEEP = 1'b1,
    // Proxy home of the multi-socket bridge, with the link streams below
    parameter bit PROXY = 1'b0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  cz_node_t          i_node,
    input  node_mask_t        i_live,
    input  logic              i_two_sockets,
    input  logic        [5:0] i_sock_bit,
    input  logic              i_socket,
    input  logic              i_rxq_valid,
    output logic              o_rxq_ready,
    input  cz_flit_t          i_rxq_flit,
    input  logic              i_rxr_valid,
    output logic              o_rxr_ready,
    input  cz_flit_t          i_rxr_flit,
    output logic              o_txf_valid,
    input  logic              i_txf_ready,
    output cz_flit_t          o_txf_flit,
    output logic              o_txr_valid,
    input  logic              i_txr_ready,
    output cz_flit_t          o_txr_flit,
    output logic              o_err_valid,
    output cz_err_rec_t       o_err,
    output logic              o_sbe,
    // Link of a proxy home, tied off at a slice
    input  link_in_t          i_link,
    output link_out_t         o_link
);

  localparam int unsigned SET_W = $clog2(DIR_SETS);
  localparam int unsigned NUM_TRK = PROXY ? TRK_MAX : HOME_TRACKERS;

  typedef logic [SET_W-1:0] set_t;

  typedef enum logic [1:0] {
    RX_HEAD = 2'd0,
    RX_DATA = 2'd1,
    RX_DROP = 2'd2
  } rx_state_e;

  // Pipeline
  logic                      pipe_ready;
  logic                      issue_valid;
  pipe_req_t                 issue_req;
  logic                      pipe_own;
  logic                      s2_valid;
  set_t                      s2_set;
  logic                      wr_valid;
  logic                      wr_bank;
  logic                      fix_block;
  set_t                      fix_set;
  set_t                      s3_set;
  way_mask_t                 s3_busy;
  logic                      victim_avail;
  logic                      buf_avail;
  trk_idx_t                  victim_idx;
  logic                      s4_reserve;
  logic                      victim_seen;
  logic                      remote_busy;
  logic                      s5_valid;
  pipe_req_t                 s5_req;
  act_t                      s5_act;
  logic        [  ACK_W-1:0] s5_acks;
  logic        [  ACK_W-1:0] s5_recalls;
  logic                      s5_behind;
  trk_idx_t                  s5_pred;
  logic                      sbe;
  logic                      dbe;
  cz_line_t                  dbe_line;

  // Trackers
  logic                      new_valid;
  pipe_req_t                 new_req;
  trk_idx_t                  new_idx;
  logic                      new_sleep;
  logic                      intake_ok;
  logic                      wake_valid;
  pipe_req_t                 wake_req;
  logic                      wake_take;
  logic                      s5_f_taken;
  logic                      s5_r_taken;
  // Each user reads only some fields of a tracker.
  // verilator lint_off UNUSEDSIGNAL
  trk_t                      view;
  trk_t                      seq_view;
  // verilator lint_on UNUSEDSIGNAL
  resp_upd_t                 resp;
  logic                      pf_valid;
  cz_hdr_t                   pf_hdr;
  logic                      pf_taken;
  logic                      pr_valid;
  cz_hdr_t                   pr_hdr;
  logic                      pr_taken;
  logic                      mw_valid;
  cz_hdr_t                   mw_hdr;
  buf_idx_t                  mw_buf;
  logic                      mw_taken;
  rdata_e                    pr_src;
  buf_idx_t                  pr_buf;
  logic                      seq_start;
  trk_idx_t                  seq_trk;
  logic                      seq_idle;
  logic                      seq_done;
  trk_idx_t                  seq_done_trk;
  logic                      seq_valid;
  cz_hdr_t                   seq_hdr;
  logic                      seq_taken;
  logic        [TRK_IDX_W:0] trk_free_count;
  trk_mask_t                 trk_active;

  // Line buffers
  logic                      q_avail;
  buf_idx_t                  q_idx;
  logic                      q_bind;
  logic                      p_avail;
  buf_idx_t                  p_idx;
  logic                      p_bind;
  buf_mask_t                 buf_release;
  logic        [BUF_IDX_W:0] buf_free_count;
  logic                      qwr_valid;
  logic                      rwr_valid;
  logic                      rwr_start;
  buf_idx_t                  rd_buf;
  logic        [ BEAT_W-1:0] rd_beat;
  cz_payload_t               rd_data;
  logic        [ SIDE_W-1:0] rd_side;
  buf_idx_t                  rrd_buf;
  logic        [ BEAT_W-1:0] rrd_beat;
  cz_payload_t               rrd_data;
  logic        [ SIDE_W-1:0] rrd_side;
  buf_mask_t                 buf_full;
  buf_mask_t                 buf_loaded;
  buf_mask_t                 buf_busy;

  // AMO unit
  logic                      amo_valid;
  pipe_req_t                 amo_req;
  logic                      amo_take;
  buf_idx_t                  amo_rd_buf;
  logic        [ BEAT_W-1:0] amo_rd_beat;
  cz_payload_t               amo_rd_data;
  logic        [ SIDE_W-1:0] amo_rd_side;
  logic                      amo_wr_valid;
  buf_idx_t                  amo_wr_buf;
  logic        [ BEAT_W-1:0] amo_wr_beat;
  cz_payload_t               amo_wr_data;
  logic        [ SIDE_W-1:0] amo_wr_side;
  trk_idx_t                  amo_done_trk;

  // Fast path headers
  logic                      fast_f_valid;
  cz_hdr_t                   fast_f_hdr;
  logic                      fast_r_valid;
  cz_hdr_t                   fast_r_hdr;

  // Proxy home
  logic                      s5_req_taken;
  logic                      fast_req_valid;
  logic                      rresp_valid;
  trk_idx_t                  rresp_trk;
  remote_t                   rresp;
  trk_mask_t                 wait_remote;
  // Read only in proxy mode
  // verilator lint_off UNUSEDSIGNAL
  link_kind_t                wait_kind        [       TRK_MAX];
  // verilator lint_on UNUSEDSIGNAL
  logic                      lreq_valid;
  trk_idx_t                  lreq_idx;
  logic                      lreq_taken;
  logic                      lunb_valid;
  // A RemoteUnblock names the far tracker, not this one.
  // verilator lint_off UNUSEDSIGNAL
  trk_idx_t                  lunb_idx;
  // verilator lint_on UNUSEDSIGNAL
  logic                      lunb_taken;
  // Only the link fields of these views are read.
  // verilator lint_off UNUSEDSIGNAL
  trk_t                      lreq_view;
  trk_t                      lunb_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                      fill_re;
  trk_idx_t                  fill_trk;
  logic        [ BEAT_W-1:0] fill_beat;
  cz_payload_t               fill_data;
  logic                      proxy_err;
  cz_line_t                  proxy_err_line;
  buf_mask_t                 giveup_start;
  // Read only in proxy mode
  // verilator lint_off UNUSEDSIGNAL
  giveup_t                   giveup_info      [HOME_LINE_BUFS];
  // verilator lint_on UNUSEDSIGNAL
  buf_mask_t                 giveup_pending;
  buf_mask_t                 giveup_release;
  cz_line_t                  buf_line         [HOME_LINE_BUFS];
  buf_idx_t                  lrd_buf;
  logic        [ BEAT_W-1:0] lrd_beat;
  cz_payload_t               lrd_data;
  logic        [ SIDE_W-1:0] lrd_side;
  buf_idx_t                  srd_buf;
  logic        [ BEAT_W-1:0] srd_beat;
  cz_payload_t               srd_data;
  logic                      q_bind_only;
  logic                      snoop_buf_avail;
  logic                      snp_take;
  pipe_req_t                 snp_req;
  trk_idx_t                  snp_idx;
  logic                      snp_avail;
  logic                      s4_running;
  logic                      s4_snoop_running;
  logic                      close_wake;
  logic                      snoop_busy;
  logic                      s5_ans_taken;
  logic                      fast_ans_valid;
  logic                      flush_take;
  pipe_req_t                 flush_req;
  logic                      q_wait;
  logic                      pass2_open;
  logic                      victim_busy;
  logic                      revoke_busy;
  logic                      lost_err;
  cz_line_t                  lost_line;
  logic                      s4_valid;
  cz_line_t                  s4_line;
  trk_idx_t                  s4_trk;
  logic                      lans_valid;
  trk_idx_t                  lans_idx;
  // Only the answer fields of this view are read.
  // verilator lint_off UNUSEDSIGNAL
  trk_t                      lans_view;
  // verilator lint_on UNUSEDSIGNAL
  logic                      lans_taken;
  logic        [        2:0] snp_retired;
  buf_mask_t                 giveup_data;
  buf_mask_t                 link_busy;

  // Error port
  logic                      err_valid_r;
  cz_err_rec_t               err_r;
  logic                      sbe_r;
  logic                      q_err;
  logic                      r_err;
  logic                      pipe_err;
  logic                      pipe_unexpected;
  logic                      pipe_lost;
  logic                      r_lost;
  logic                      r_log;

  // Request intake
  // Only the source, type, transaction, line and AMO fields of a request are read.
  // verilator lint_off UNUSEDSIGNAL
  cz_hdr_t                   q_hdr;
  // verilator lint_on UNUSEDSIGNAL
  rx_state_e                 q_state_r;
  buf_idx_t                  q_buf_r;
  logic                      q_side_r;
  logic                      q_known;
  logic                      q_data;
  logic                      q_head;
  logic                      q_conflict;
  logic                      q_take;
  logic                      q_remote;
  set_t                      q_set;
  logic                      two_sockets_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      two_sockets_r <= 1'b0;
    end else begin
      two_sockets_r <= i_two_sockets;
    end
  end

  assign q_hdr = cz_hdr_t'(i_rxq_flit.payload);
  assign q_head = q_state_r == RX_HEAD;
  assign q_set = q_hdr.line[SET_W-1:0];
  assign q_remote = two_sockets_r && q_hdr.runit == UNIT_SOCK_AGENT;
  // AMO and DMA requests are strays in a build without their unit, and a
  // Downgrade from anyone but the proxy agent is a stray
  assign q_known = q_hdr.msg inside {MSG_GETS, MSG_GETM, MSG_UPGRADE, MSG_PUTE, MSG_PUTM}
      || (HAS_AMO && q_hdr.msg == MSG_AMO)
      || (HAS_IOP && q_hdr.msg inside {MSG_READONCE, MSG_WRITELINE, MSG_WRITEPARTIAL})
      || (q_remote && q_hdr.msg == MSG_DOWNGRADE);
  assign q_data = q_hdr.msg inside {MSG_PUTM, MSG_AMO, MSG_WRITELINE, MSG_WRITEPARTIAL}
      || (q_hdr.msg == MSG_DOWNGRADE && q_hdr.partial);

  // Same rules as a replay: the row write of cycle 6, the request one cycle
  // ahead in the same set, and a set whose row is being corrected
  assign q_conflict = (wr_valid && q_set[0] == wr_bank) || (s2_valid && q_set == s2_set)
      || (fix_block && q_set == fix_set);

  assign wake_take = wake_valid && !pipe_own;
  assign q_take = q_head && i_rxq_valid && q_known && pipe_ready && !pipe_own && !wake_valid
      && intake_ok && !q_conflict && (!(q_data || q_bind_only) || q_avail) && !snp_take
      && !flush_take;
  // A request that only an issue slot keeps out, for the flush walk's turns
  assign q_wait = q_head && i_rxq_valid && q_known && intake_ok
      && (!(q_data || q_bind_only) || q_avail);
  assign q_err = q_head && i_rxq_valid && !q_known && pipe_ready && !pipe_err && !r_log;

  always_comb begin
    unique case (q_state_r)
      RX_HEAD: o_rxq_ready = i_rst_n && (q_take || q_err);
      default: o_rxq_ready = i_rst_n;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_state_r <= RX_HEAD;
      q_buf_r   <= '0;
      q_side_r  <= 1'b0;
    end else if (i_rxq_valid && o_rxq_ready) begin
      unique case (q_state_r)
        RX_HEAD: begin
          if (q_take && q_data) begin
            q_state_r <= RX_DATA;
            q_buf_r   <= q_idx;
            q_side_r  <= q_hdr.msg inside {MSG_AMO, MSG_WRITEPARTIAL};
          end else if (q_err && !i_rxq_flit.tail) begin
            q_state_r <= RX_DROP;
          end
        end
        default: begin
          q_side_r <= 1'b0;
          if (i_rxq_flit.tail) begin
            q_state_r <= RX_HEAD;
          end
        end
      endcase
    end
  end

  assign new_valid = q_take;
  // A proxy home's PutE binds a buffer for the owner's recalled line
  assign q_bind_only = PROXY && q_hdr.msg == MSG_PUTE;
  assign q_bind = q_take && (q_data || q_bind_only);
  assign qwr_valid = i_rxq_valid && q_state_r == RX_DATA;

  always_comb begin
    new_req = '0;
    new_req.trk = new_idx;
    new_req.msg = q_hdr.msg;
    new_req.line = q_hdr.line;
    new_req.req = q_hdr.src;
    new_req.txn = q_hdr.txn;
    new_req.from_sock = q_remote;
    if (HAS_AMO) begin
      new_req.amo_op = q_hdr.amo_op;
      new_req.amo_dw = q_hdr.amo_dw;
      new_req.offset = q_hdr.offset;
    end
    new_req.has_buf = q_data || q_bind_only;
    new_req.buf_idx = q_idx;
  end

  // Issue: a fix replay, else a woken tracker, else a snoop, else the new
  // request
  assign issue_valid = wake_take || flush_take || snp_take || (q_take && !new_sleep);
  assign issue_req   = wake_take ? wake_req : flush_take ? flush_req : snp_take ? snp_req : new_req;

  // Response intake
  rx_state_e r_state_r;
  buf_idx_t  r_buf_r;
  logic      r_write_r;
  logic      r_merge_r;
  logic      r_head;
  logic      r_data_in;
  logic      r_expected;
  logic      r_take_data;
  logic      r_hold;
  cz_hdr_t   r_hdr;

  assign r_hdr = cz_hdr_t'(i_rxr_flit.payload);
  assign r_head = r_state_r == RX_HEAD;
  assign r_data_in = cz_msg_data_flits(r_hdr.msg, r_hdr.partial) != '0;
  // A NoCopy is logged, so it waits like a stray for an error of cycle 5
  assign r_hold = r_hdr.msg == MSG_NOCOPY && pipe_err;

  cz_home_resp #(
      .K    (K),
      .PROXY(PROXY)
  ) u_resp (
      .i_valid   (i_rxr_valid && r_head && !r_hold),
      .i_hdr     (r_hdr),
      .i_trk     (view),
      .o_expected(r_expected),
      .o_data    (r_take_data),
      .o_upd     (resp)
  );

  assign r_err = r_head && i_rxr_valid && !r_expected && !pipe_err;
  assign r_lost = r_head && i_rxr_valid && r_expected && r_hdr.msg == MSG_NOCOPY && !pipe_err;
  // Either one logs, and a NoCopy always logs something
  assign r_log = r_head && i_rxr_valid && !pipe_err && (!r_expected || r_hdr.msg == MSG_NOCOPY);
  assign o_rxr_ready = i_rst_n && (!r_head || (r_expected && !r_hold) || r_err);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_state_r <= RX_HEAD;
      r_buf_r   <= '0;
      r_write_r <= 1'b0;
      r_merge_r <= 1'b0;
    end else if (i_rxr_valid && o_rxr_ready) begin
      unique case (r_state_r)
        RX_HEAD: begin
          if (r_data_in && !i_rxr_flit.tail) begin
            r_state_r <= RX_DATA;
            r_buf_r   <= view.req.buf_idx;
            r_write_r <= r_expected && r_take_data;
            r_merge_r <= resp.merge;
          end
        end
        default: begin
          if (i_rxr_flit.tail) begin
            r_state_r <= RX_HEAD;
          end
        end
      endcase
    end
  end

  assign rwr_valid = i_rxr_valid && r_state_r == RX_DATA && r_write_r;
  assign rwr_start = i_rxr_valid && r_head && resp.valid && resp.merge;

  // Pipeline
  cz_home_pipe #(
      .K         (K),
      .DIR_SETS  (DIR_SETS),
      .INIT_SWEEP(INIT_SWEEP),
      .PROXY     (PROXY)
  ) u_pipe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_live            (i_live),
      .i_two_sockets     (i_two_sockets),
      .i_sock_bit        (i_sock_bit),
      .i_socket          (i_socket),
      .i_link_up         (i_link.up),
      .i_buf_line        (buf_line),
      .i_giveup          (giveup_pending),
      .i_giveup_data     (giveup_data),
      .i_snoop_buf_avail (snoop_buf_avail),
      .o_s4_valid        (s4_valid),
      .o_s4_line         (s4_line),
      .o_s4_trk          (s4_trk),
      .i_s4_running      (s4_running),
      .i_s4_snoop_running(s4_snoop_running),
      .o_ready           (pipe_ready),
      .i_issue_valid     (issue_valid),
      .i_issue_req       (issue_req),
      .o_issue_own       (pipe_own),
      .o_s2_valid        (s2_valid),
      .o_s2_set          (s2_set),
      .o_wr_valid        (wr_valid),
      .o_wr_bank         (wr_bank),
      .o_fix_block       (fix_block),
      .o_fix_set         (fix_set),
      .o_s3_set          (s3_set),
      .i_s3_busy         (s3_busy),
      .i_victim_avail    (victim_avail),
      .i_buf_avail       (buf_avail),
      .i_victim_idx      (victim_idx),
      .i_remote_busy     (remote_busy),
      .o_s4_reserve      (s4_reserve),
      .o_victim_seen     (victim_seen),
      .o_s5_valid        (s5_valid),
      .o_s5_req          (s5_req),
      .o_s5_act          (s5_act),
      .o_s5_acks         (s5_acks),
      .o_s5_recalls      (s5_recalls),
      .o_s5_behind_victim(s5_behind),
      .o_s5_victim_pred  (s5_pred),
      .o_sbe             (sbe),
      .o_dbe             (dbe),
      .o_err_line        (dbe_line)
  );

  // Trackers
  cz_home_trk #(
      .K       (K),
      .DIR_SETS(DIR_SETS),
      .PROXY   (PROXY)
  ) u_trk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_node        (i_node),
      .i_new_valid   (new_valid),
      .i_new_req     (new_req),
      .o_new_idx     (new_idx),
      .o_new_sleep   (new_sleep),
      .o_intake_ok   (intake_ok),
      .i_s2_valid    (s2_valid),
      .i_s2_set      (s2_set),
      .i_wr_valid    (wr_valid),
      .i_wr_bank     (wr_bank),
      .i_fix_block   (fix_block),
      .i_fix_set     (fix_set),
      .o_wake_valid  (wake_valid),
      .o_wake_req    (wake_req),
      .i_wake_take   (wake_take),
      .i_s3_set      (s3_set),
      .o_s3_busy     (s3_busy),
      .o_victim_avail(victim_avail),
      .o_remote_busy (remote_busy),
      .i_s4_reserve  (s4_reserve),
      .o_victim_idx  (victim_idx),
      .i_s5_valid    (s5_valid),
      .i_s5_req      (s5_req),
      .i_s5_act      (s5_act),
      .i_s5_acks     (s5_acks),
      .i_s5_recalls  (s5_recalls),
      .i_s5_behind   (s5_behind),
      .i_s5_pred     (s5_pred),
      .i_s5_f_taken  (s5_f_taken),
      .i_s5_r_taken  (s5_r_taken),
      .i_s5_buf      (p_idx),
      .i_victim_tail (!victim_seen),
      .i_view_idx    (trk_idx_t'(r_hdr.trk)),
      .o_view        (view),
      .i_resp        (resp),
      .o_pf_valid    (pf_valid),
      .o_pf_hdr      (pf_hdr),
      .i_pf_taken    (pf_taken),
      .o_pr_valid    (pr_valid),
      .o_pr_hdr      (pr_hdr),
      .i_pr_taken    (pr_taken),
      .o_mw_valid    (mw_valid),
      .o_mw_hdr      (mw_hdr),
      .o_mw_buf      (mw_buf),
      .i_mw_taken    (mw_taken),
      .o_pr_src      (pr_src),
      .o_pr_buf      (pr_buf),
      .o_seq_start   (seq_start),
      .o_seq_trk     (seq_trk),
      .o_seq_view    (seq_view),
      .i_seq_idle    (seq_idle),
      .i_seq_done    (seq_done),
      .i_seq_done_trk(seq_done_trk),
      .o_amo_valid   (amo_valid),
      .o_amo_req     (amo_req),
      .i_amo_take    (amo_take),
      .i_amo_done    (amo_wr_valid),
      .i_amo_done_trk(amo_done_trk),
      .i_buf_full    (buf_full),
      .i_buf_loaded  (buf_loaded),
      .i_buf_busy    (buf_busy | link_busy),
      .o_buf_release (buf_release),

      .i_s5_req_taken    (s5_req_taken),
      .i_rresp_valid     (rresp_valid),
      .i_rresp_trk       (rresp_trk),
      .i_rresp           (rresp),
      .o_wait_remote     (wait_remote),
      .o_wait_kind       (wait_kind),
      .i_snp_new_valid   (snp_take),
      .i_snp_new_req     (snp_req),
      .o_snp_idx         (snp_idx),
      .o_snp_avail       (snp_avail),
      .i_s4_line         (s4_line),
      .i_s4_trk          (s4_trk),
      .o_s4_running      (s4_running),
      .o_s4_snoop_running(s4_snoop_running),
      .o_lans_valid      (lans_valid),
      .o_lans_idx        (lans_idx),
      .o_lans_view       (lans_view),
      .i_lans_taken      (lans_taken),
      .o_snp_retired     (snp_retired),
      .i_closing         (PROXY && i_link.closing),
      .o_close_wake      (close_wake),
      .o_snoop_busy      (snoop_busy),
      .o_pass2_open      (pass2_open),
      .o_victim_busy     (victim_busy),
      .o_revoke_busy     (revoke_busy),
      .i_s5_ans_taken    (s5_ans_taken),
      .o_giveup_start    (giveup_start),
      .o_giveup          (giveup_info),
      .i_giveup_release  (giveup_release),
      .i_giveup_pending  (giveup_pending),
      .i_giveup_line     (buf_line),
      .o_lreq_valid      (lreq_valid),
      .o_lreq_idx        (lreq_idx),
      .o_lreq_view       (lreq_view),
      .i_lreq_taken      (lreq_taken),
      .o_lunb_valid      (lunb_valid),
      .o_lunb_idx        (lunb_idx),
      .o_lunb_view       (lunb_view),
      .i_lunb_taken      (lunb_taken),

      .o_free_count(trk_free_count),
      .o_active    (trk_active)
  );

  // Line buffers
  // A buffer promised in cycle 4 must still be free after the binds of
  // this cycle
  assign p_bind = s5_valid && s5_act.kind == ACT_DO && (s5_act.bind_buf || (s5_act.victim
      && s5_act.victim_rec.state == DIR_O));
  // A proxy home leaves one more for snoops, which may take the last
  assign snoop_buf_avail = buf_free_count > (BUF_IDX_W + 1)'(p_bind) + (BUF_IDX_W + 1)'(q_bind);

  // A proxy home leaves one more for snoops
  assign buf_avail = buf_free_count > (BUF_IDX_W + 1)'(p_bind) + (BUF_IDX_W + 1)'(q_bind)
      + (BUF_IDX_W + 1)'(PROXY);

  cz_home_lbuf #(
      .PROXY(PROXY)
  ) u_lbuf (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_q_avail      (q_avail),
      .o_q_idx        (q_idx),
      .i_q_bind       (q_bind),
      .o_p_avail      (p_avail),
      .o_p_idx        (p_idx),
      .i_p_bind       (p_bind),
      .i_release      (buf_release | giveup_release),
      .o_free_count   (buf_free_count),
      .i_qwr_valid    (qwr_valid),
      .i_qwr_side     (q_side_r),
      .i_qwr_last     (i_rxq_flit.tail),
      .i_qwr_buf      (q_buf_r),
      .i_qwr_data     (i_rxq_flit.payload),
      .i_rwr_start    (rwr_start),
      .i_rwr_start_buf(view.req.buf_idx),
      .i_rwr_valid    (rwr_valid),
      .i_rwr_merge    (r_merge_r),
      .i_rwr_buf      (r_buf_r),
      .i_rwr_data     (i_rxr_flit.payload),
      .i_amo_rd_buf   (amo_rd_buf),
      .i_amo_rd_beat  (amo_rd_beat),
      .o_amo_rd_data  (amo_rd_data),
      .o_amo_rd_side  (amo_rd_side),
      .i_amo_wr_valid (amo_wr_valid),
      .i_amo_wr_buf   (amo_wr_buf),
      .i_amo_wr_beat  (amo_wr_beat),
      .i_amo_wr_data  (amo_wr_data),
      .i_amo_wr_side  (amo_wr_side),
      .i_rd_buf       (rd_buf),
      .i_rd_beat      (rd_beat),
      .o_rd_data      (rd_data),
      .o_side_data    (rd_side),
      .i_rrd_buf      (rrd_buf),
      .i_rrd_beat     (rrd_beat),
      .o_rrd_data     (rrd_data),
      .o_rrd_side     (rrd_side),
      .i_lrd_buf      (lrd_buf),
      .i_lrd_beat     (lrd_beat),
      .o_lrd_data     (lrd_data),
      .o_lrd_side     (lrd_side),
      .i_srd_buf      (srd_buf),
      .i_srd_beat     (srd_beat),
      .o_srd_data     (srd_data),
      .o_full         (buf_full),
      .o_loaded       (buf_loaded)
  );

  // AMO execution, left out of a build without AMOs
`ifndef CZ_NO_AMO
  cz_home_amo u_amo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (amo_valid),
      .i_req     (amo_req),
      .o_take    (amo_take),
      .o_rd_buf  (amo_rd_buf),
      .o_rd_beat (amo_rd_beat),
      .i_rd_data (amo_rd_data),
      .i_rd_side (amo_rd_side),
      .o_wr_valid(amo_wr_valid),
      .o_wr_buf  (amo_wr_buf),
      .o_wr_beat (amo_wr_beat),
      .o_wr_data (amo_wr_data),
      .o_wr_side (amo_wr_side),
      .o_done_trk(amo_done_trk)
  );
`else
  // No tracker ever offers an AMO in this build.
  logic unused_amo;
  assign unused_amo = amo_valid || (|amo_req) || (|amo_rd_data) || (|amo_rd_side);
  assign amo_take = 1'b0;
  assign amo_rd_buf = '0;
  assign amo_rd_beat = '0;
  assign amo_wr_valid = 1'b0;
  assign amo_wr_buf = '0;
  assign amo_wr_beat = '0;
  assign amo_wr_data = '0;
  assign amo_wr_side = '0;
  assign amo_done_trk = '0;
`endif

  // Invalidation and recall sequencer
  cz_home_seq #(
      .K(K)
  ) u_seq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_live      (i_live),
      .i_start     (seq_start),
      .i_trk       (seq_trk),
      .i_recall    (seq_view.victim || seq_view.recall),
      .i_rec       (seq_view.seq_rec),
      .i_remote    (seq_view.seq_remote),
      .i_line      (seq_view.req.line),
      .i_req       (seq_view.req.req),
      .i_req_remote(seq_view.req.from_sock),
      .i_req_unit  (cz_req_unit(seq_view.req.from_sock, seq_view.req.msg)),
      .i_txn       (seq_view.req.txn),
      .o_idle      (seq_idle),
      .o_done      (seq_done),
      .o_done_trk  (seq_done_trk),
      .o_valid     (seq_valid),
      .i_ready     (seq_taken),
      .o_hdr       (seq_hdr)
  );

  // Cycle 5 headers
  always_comb begin
    fast_f_valid = s5_valid && s5_act.kind == ACT_DO && s5_act.send_f;
    fast_f_hdr = '0;
    fast_f_hdr.dst = s5_act.f_dst;
    fast_f_hdr.msg = s5_act.f_msg;
    if (s5_act.home_read) begin
      fast_f_hdr.dunit = UNIT_HOME;
    end else if (s5_act.f_remote) begin
      fast_f_hdr.dunit = UNIT_SOCK_AGENT;
    end else if (s5_act.f_msg == MSG_MEMREAD) begin
      fast_f_hdr.dunit = cz_req_unit(s5_req.from_sock, s5_req.msg);
    end else begin
      fast_f_hdr.dunit = UNIT_AGENT;
    end
    // The owner answers a forward to the requester's own unit
    if (s5_act.f_msg != MSG_MEMREAD) begin
      fast_f_hdr.runit = cz_fwd_unit(s5_req.remote.snoop, s5_req.from_sock, s5_req.msg);
    end
    fast_f_hdr.txn = s5_req.txn;
    fast_f_hdr.trk = TRK_W'(s5_req.trk);
    fast_f_hdr.line = s5_req.line;
    fast_f_hdr.req = s5_act.home_read ? i_node : s5_req.req;
    // A read for home, and answers other than Grant or an agent's Data,
    // send their unused grant and count as zero
    fast_f_hdr.grant = s5_act.home_read ? GRANT_S : s5_act.grant;
    fast_f_hdr.acks = s5_act.home_read ? '0 : s5_acks;

    // Data from a fill line leaves through the pending path, which reads
    // the fill RAM
    fast_r_valid = s5_valid && s5_act.kind == ACT_DO && s5_act.send_r && !s5_act.r_fill;
    fast_r_hdr = '0;
    fast_r_hdr.dst = s5_req.req;
    fast_r_hdr.msg = s5_act.r_msg;
    fast_r_hdr.dunit = cz_req_unit(s5_req.from_sock, s5_req.msg);
    fast_r_hdr.txn = s5_req.txn;
    fast_r_hdr.trk = TRK_W'(s5_req.trk);
    fast_r_hdr.line = s5_req.line;
    fast_r_hdr.req = s5_req.req;
    if (s5_act.r_msg == MSG_GRANT || (s5_act.r_msg == MSG_DATA && !cz_iop_msg(s5_req.msg))) begin
      fast_r_hdr.grant = s5_act.grant;
      fast_r_hdr.acks  = s5_acks;
    end
    fast_r_hdr.err = s5_act.r_err;
  end

  // Outgoing streams
  cz_home_tx #(
      .PROXY(PROXY)
  ) u_tx (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_fast_f_valid(fast_f_valid),
      .i_fast_f_hdr  (fast_f_hdr),
      .o_fast_f_taken(s5_f_taken),
      .i_mw_valid    (mw_valid),
      .i_mw_hdr      (mw_hdr),
      .i_mw_buf      (mw_buf),
      .o_mw_taken    (mw_taken),
      .i_pf_valid    (pf_valid),
      .i_pf_hdr      (pf_hdr),
      .o_pf_taken    (pf_taken),
      .i_seq_valid   (seq_valid),
      .i_seq_hdr     (seq_hdr),
      .o_seq_taken   (seq_taken),
      .o_rd_buf      (rd_buf),
      .o_rd_beat     (rd_beat),
      .i_rd_data     (rd_data),
      .i_rd_side     (rd_side),
      .o_rrd_buf     (rrd_buf),
      .o_rrd_beat    (rrd_beat),
      .i_rrd_data    (rrd_data),
      .i_rrd_side    (rrd_side),
      .i_fast_r_valid(fast_r_valid),
      .i_fast_r_hdr  (fast_r_hdr),
      .o_fast_r_taken(s5_r_taken),
      .i_pr_valid    (pr_valid),
      .i_pr_hdr      (pr_hdr),
      .i_pr_src      (pr_src),
      .i_pr_buf      (pr_buf),
      .o_pr_taken    (pr_taken),
      .o_txf_valid   (o_txf_valid),
      .i_txf_ready   (i_txf_ready),
      .o_txf_flit    (o_txf_flit),
      .o_txr_valid   (o_txr_valid),
      .i_txr_ready   (i_txr_ready),
      .o_txr_flit    (o_txr_flit),
      .o_fill_re     (fill_re),
      .o_fill_trk    (fill_trk),
      .o_fill_beat   (fill_beat),
      .i_fill_data   (fill_data),
      .o_buf_busy    (buf_busy)
  );

  // Link side of the proxy home
  if (PROXY) begin : g_proxy
    logic     ack_valid;
    buf_idx_t ack_buf;
    cz_line_t ack_line;
    logic     ack_expected;
    logic     gu_valid;
    buf_idx_t gu_buf;
    giveup_t  gu_info;
    logic     gu_taken;
    logic     gu_line;
    logic     rx_line_credit;

    cz_home_proxy_link u_link (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_up             (i_link.up),
        .i_closing        (i_link.closing),
        .i_rsp_rx_valid   (i_link.rsp_rx_valid),
        .o_rsp_rx_ready   (o_link.rsp_rx_ready),
        .i_rsp_rx_flit    (i_link.rsp_rx_flit),
        .i_wait_remote    (wait_remote),
        .i_wait_kind      (wait_kind),
        .o_rresp_valid    (rresp_valid),
        .o_rresp_trk      (rresp_trk),
        .o_rresp          (rresp),
        .o_ack_valid      (ack_valid),
        .o_ack_buf        (ack_buf),
        .o_ack_line       (ack_line),
        .i_ack_expected   (ack_expected),
        .o_err_valid      (proxy_err),
        .o_err_line       (proxy_err_line),
        .o_line_credit    (rx_line_credit),
        .i_fill_re        (fill_re),
        .i_fill_trk       (fill_trk),
        .i_fill_beat      (fill_beat),
        .o_fill_data      (fill_data),
        .i_fast_req_valid (fast_req_valid),
        .i_fast_req_trk   (s5_req.trk),
        .i_fast_req_kind  (s5_act.req_kind),
        .i_fast_req_line  (s5_req.line),
        .i_fast_req_buf   (s5_req.buf_idx),
        .i_fast_req_amo_op(s5_req.amo_op),
        .i_fast_req_amo_dw(s5_req.amo_dw),
        .i_fast_req_offset(s5_req.offset),
        .o_fast_req_taken (s5_req_taken),
        .i_lreq_valid     (lreq_valid),
        .i_lreq_idx       (lreq_idx),
        .i_lreq_kind      (lreq_view.req_kind),
        .i_lreq_line      (lreq_view.req.line),
        .i_lreq_buf       (lreq_view.req.buf_idx),
        .i_lreq_amo_op    (lreq_view.req.amo_op),
        .i_lreq_amo_dw    (lreq_view.req.amo_dw),
        .i_lreq_offset    (lreq_view.req.offset),
        .o_lreq_taken     (lreq_taken),
        .i_lunb_valid     (lunb_valid),
        .i_lunb_agent_trk (lunb_view.req.remote.agent_trk),
        .i_lunb_line      (lunb_view.req.line),
        .o_lunb_taken     (lunb_taken),
        .i_gu_valid       (gu_valid),
        .i_gu_buf         (gu_buf),
        .i_gu_info        (gu_info),
        .o_gu_taken       (gu_taken),
        .i_fast_ans_valid (fast_ans_valid),
        .i_fast_ans_kind  (s5_act.ans_kind),
        .i_fast_ans_line  (s5_req.line),
        .i_fast_ans_slot  (NODE_W'(s5_req.txn)),
        .i_fast_ans_dirty (s5_act.ans_dirty),
        .i_fast_ans_data  (s5_act.ans_data),
        .i_fast_ans_buf   (s5_act.ans_buf),
        .o_fast_ans_taken (s5_ans_taken),
        .i_ans_valid      (lans_valid),
        .i_ans_kind       (lans_view.ans_kind),
        .i_ans_line       (lans_view.req.line),
        .i_ans_slot       (NODE_W'(lans_view.req.txn)),
        .i_ans_dirty      (lans_view.ans_giveup ? lans_view.ans_dirty : lans_view.giveup_dirty),
        .i_ans_data       (lans_view.ans_data),
        .i_ans_buf        (lans_view.ans_buf),
        .o_ans_taken      (lans_taken),
        .o_srd_buf        (srd_buf),
        .o_srd_beat       (srd_beat),
        .i_srd_data       (srd_data),
        .o_link_busy      (link_busy),
        .o_lrd_buf        (lrd_buf),
        .o_lrd_beat       (lrd_beat),
        .i_lrd_data       (lrd_data),
        .i_lrd_side       (lrd_side),
        .o_req_valid      (o_link.req_valid),
        .i_req_ready      (i_link.req_ready),
        .o_req_flit       (o_link.req_flit),
        .o_rsp_valid      (o_link.rsp_valid),
        .i_rsp_ready      (i_link.rsp_ready),
        .o_rsp_flit       (o_link.rsp_flit)
    );

    cz_home_proxy_giveup u_giveup (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_q_bind      (q_bind),
        .i_q_idx       (q_idx),
        .i_q_line      (q_hdr.line),
        .i_p_bind      (p_bind),
        .i_p_idx       (p_idx),
        .i_p_line      (s5_act.victim ? s5_act.victim_line : s5_req.line),
        .o_buf_line    (buf_line),
        .i_start       (giveup_start),
        .i_start_info  (giveup_info),
        .o_pending     (giveup_pending),
        .o_data        (giveup_data),
        .o_send_valid  (gu_valid),
        .o_send_buf    (gu_buf),
        .o_send_info   (gu_info),
        .i_send_taken  (gu_taken),
        .i_ack_valid   (ack_valid),
        .i_ack_buf     (ack_buf),
        .i_ack_line    (ack_line),
        .o_ack_expected(ack_expected),
        .i_drop        (!i_link.up),
        .o_release     (giveup_release),
        .o_release_line(gu_line),
        .o_drop_line   (lost_line)
    );

    // A line credit comes back with the RemoteAck of a give-up with data,
    // and a give-up dropped while the link is not up loses its data
    assign o_link.line_credit = (gu_line || rx_line_credit) && i_link.up;
    assign o_link.lost_inc = gu_line && !i_link.up;
    assign lost_err = gu_line && !i_link.up;
    cz_home_proxy_ctl #(
        .DIR_SETS(DIR_SETS)
    ) u_ctl (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_node          (i_node),
        .i_link          (i_link),
        .i_pipe_ready    (pipe_ready),
        .i_pipe_own      (pipe_own),
        .i_wake_valid    (wake_valid),
        .i_wr_valid      (wr_valid),
        .i_wr_bank       (wr_bank),
        .i_s2_valid      (s2_valid),
        .i_s2_set        (s2_set),
        .i_fix_block     (fix_block),
        .i_fix_set       (fix_set),
        .i_q_wait        (q_wait),
        .i_pass2_open    (pass2_open),
        .i_victim_busy   (victim_busy),
        .i_revoke_busy   (revoke_busy),
        .i_snp_idx       (snp_idx),
        .i_snp_avail     (snp_avail),
        .o_snp_take      (snp_take),
        .o_snp_req       (snp_req),
        .o_flush_take    (flush_take),
        .o_flush_req     (flush_req),
        .i_s5_valid      (s5_valid),
        .i_s5_req        (s5_req),
        .i_s5_act        (s5_act),
        .i_s4_valid      (s4_valid),
        .i_snp_retired   (snp_retired),
        .i_close_wake    (close_wake),
        .i_snoop_busy    (snoop_busy),
        .i_giveup_pending(giveup_pending),
        .o_snp_credit_ret(o_link.snp_credit_ret),
        .o_err_compl_inc (o_link.err_compl_inc),
        .o_closed        (o_link.closed),
        .o_settled       (o_link.settled)
    );

    // The choosers' indices are read inside the tracker file.
    // verilator lint_off UNUSEDSIGNAL
    logic unused_proxy;
    // verilator lint_on UNUSEDSIGNAL

    assign unused_proxy = |lans_idx;

    a_one_line_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(gu_line && rx_line_credit));
  end else begin : g_slice
    // A slice has no link.
    logic unused_link;

    assign unused_link = (|i_link) || fill_re || (|fill_trk) || (|fill_beat) || (|wait_remote)
        || lreq_valid || (|lreq_idx) || (|lreq_view) || lunb_valid || (|lunb_idx)
        || (|lunb_view) || fast_req_valid || (|lrd_buf) || (|lrd_beat) || (|lrd_data)
        || (|lrd_side)
        || (|srd_data) || (|giveup_start) || (|snp_idx) || snp_avail || lans_valid
        || (|lans_idx) || (|lans_view) || (|snp_retired) || close_wake || snoop_busy
        || fast_ans_valid || q_wait || pass2_open || victim_busy || revoke_busy || s4_valid;
    assign o_link = '0;
    assign snp_take = 1'b0;
    assign snp_req = '0;
    assign flush_take = 1'b0;
    assign flush_req = '0;
    assign lans_taken = 1'b0;
    assign s5_ans_taken = 1'b0;
    assign srd_buf = '0;
    assign srd_beat = '0;
    assign link_busy = '0;
    assign giveup_data = '0;
    assign lost_err = 1'b0;
    assign lost_line = '0;
    assign rresp_valid = 1'b0;
    assign rresp_trk = '0;
    assign rresp = '0;
    assign fill_data = '0;
    assign s5_req_taken = 1'b0;
    assign lreq_taken = 1'b0;
    assign lunb_taken = 1'b0;
    assign proxy_err = 1'b0;
    assign proxy_err_line = '0;
    assign giveup_pending = '0;
    assign giveup_release = '0;
    assign lrd_buf = '0;
    assign lrd_beat = '0;
    for (genvar b = 0; b < HOME_LINE_BUFS; b++) begin : g_no_line
      assign buf_line[b] = '0;
    end
  end

  // A request with data waits in its tracker until all its flits are in
  assign fast_req_valid = s5_valid && s5_act.kind == ACT_DO && s5_act.send_req
      && (!(s5_req.msg inside {MSG_AMO, MSG_WRITELINE, MSG_WRITEPARTIAL})
      || buf_loaded[s5_req.buf_idx]);

  // A snoop answered from the entry or a give-up leaves from cycle 5
  assign fast_ans_valid = s5_valid && s5_act.kind == ACT_DO && s5_act.send_ans && !s5_act.recall
      && !s5_act.send_f && !s5_act.bind_buf;

  // Error reports
  // An error found in cycle 5 cannot wait, so stray messages hold their
  // stream for that cycle, and a stray response goes before a stray request.
  assign pipe_unexpected = s5_valid && s5_act.kind == ACT_DO && s5_act.unexpected;
  assign pipe_lost = s5_valid && s5_act.kind == ACT_DO && s5_act.lost;
  assign pipe_err = dbe || pipe_unexpected || pipe_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      sbe_r <= 1'b0;
    end else begin
      err_valid_r <= pipe_err || (r_err && i_rxr_valid) || r_lost || (q_err && i_rxq_valid)
          || proxy_err || lost_err;
      sbe_r <= sbe;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dbe) begin
      err_r <= '{code: ERR_DIR_DBE, msg: s5_req.msg, line: dbe_line};
    end else if (pipe_unexpected) begin
      err_r <= '{code: ERR_UNEXPECTED, msg: s5_req.msg, line: s5_req.line};
    end else if (pipe_lost) begin
      err_r <= '{code: ERR_LINE_LOST, msg: s5_req.msg, line: s5_req.line};
    end else if (r_err) begin
      err_r <= '{code: ERR_UNEXPECTED, msg: r_hdr.msg, line: r_hdr.line};
    end else if (r_lost) begin
      err_r <= '{code: ERR_LINE_LOST, msg: MSG_NOCOPY, line: r_hdr.line};
    end else if (q_err) begin
      err_r <= '{code: ERR_UNEXPECTED, msg: q_hdr.msg, line: q_hdr.line};
    end else if (proxy_err) begin
      err_r <= '{code: ERR_UNEXPECTED, msg: MSG_DATA, line: proxy_err_line};
    end else if (lost_err) begin
      err_r <= '{code: ERR_LINE_LOST, msg: MSG_PUTM, line: lost_line};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;
  assign o_sbe = sbe_r;

  // Interface rules
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rxq_ready && !o_rxr_ready && !o_txf_valid
      && !o_txr_valid);
  a_init_no_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pipe_ready |-> !q_take);
  a_trk_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(trk_free_count) <= NUM_TRK && $countones(
      trk_active
  ) + 32'(trk_free_count) == NUM_TRK);
  a_buf_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(buf_free_count) <= HOME_LINE_BUFS);
  a_p_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PROXY && p_bind && !s5_req.remote.snoop |-> buf_free_count >= (BUF_IDX_W + 1)'(2));
  a_one_bind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_bind |-> p_avail);
  a_q_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rxq_valid |-> i_rxq_flit.head == (q_state_r == RX_HEAD));
  a_one_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pipe_err, r_err && i_rxr_valid, r_lost, q_err && i_rxq_valid}
  ));
  a_r_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rxr_valid |-> i_rxr_flit.head == (r_state_r == RX_HEAD));

endmodule
