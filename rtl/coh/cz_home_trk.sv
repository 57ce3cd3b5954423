// Tracker file of the home slice: 32 trackers that each hold one request or
// one directory victim from intake to retirement. Trackers of one line form
// a chain (each sleeps behind the next older one, the youngest is the tail),
// so a line has one transaction at a time. A tracker that retires wakes the
// one behind it, which replays through the pipeline; trackers that wait for
// a resource wake when one is released. Messages that could not leave in
// cycle 5 stay pending here and go out through round-robin choosers. At
// most one tracker holds an F message to the other socket, from cycle 5
// until the answer reaches home.
module cz_home_trk
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    parameter int unsigned K = 8,
    // The slice's own size hides the package's default on purpose.
    // verilator lint_off VARHIDDEN
    parameter int unsigned DIR_SETS = 512,
    // verilator lint_on VARHIDDEN
    parameter bit PROXY = 1'b0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  cz_node_t                          i_node,
    // Intake (cycle 1)
    input  logic                              i_new_valid,
    input  pipe_req_t                         i_new_req,
    output trk_idx_t                          o_new_idx,
    output logic                              o_new_sleep,
    output logic                              o_intake_ok,
    // Replays (cycle 1)
    input  logic                              i_s2_valid,
    input  logic       [$clog2(DIR_SETS)-1:0] i_s2_set,
    input  logic                              i_wr_valid,
    input  logic                              i_wr_bank,
    input  logic                              i_fix_block,
    input  logic       [$clog2(DIR_SETS)-1:0] i_fix_set,
    output logic                              o_wake_valid,
    output pipe_req_t                         o_wake_req,
    input  logic                              i_wake_take,
    // Busy ways (cycle 3) and victim trackers (cycle 4)
    input  logic       [$clog2(DIR_SETS)-1:0] i_s3_set,
    output way_mask_t                         o_s3_busy,
    output logic                              o_victim_avail,
    output logic                              o_remote_busy,
    input  logic                              i_s4_reserve,
    output trk_idx_t                          o_victim_idx,
    // Result (cycle 5)
    input  logic                              i_s5_valid,
    // Cycle 5 fields that the tracker already holds are not read again.
    // verilator lint_off UNUSEDSIGNAL
    input  pipe_req_t                         i_s5_req,
    input  act_t                              i_s5_act,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [           ACK_W-1:0] i_s5_acks,
    input  logic       [           ACK_W-1:0] i_s5_recalls,
    input  logic                              i_s5_behind,
    input  trk_idx_t                          i_s5_pred,
    input  logic                              i_s5_f_taken,
    input  logic                              i_s5_r_taken,
    input  buf_idx_t                          i_s5_buf,
    input  logic                              i_victim_tail,
    // Responses
    input  trk_idx_t                          i_view_idx,
    output trk_t                              o_view,
    input  resp_upd_t                         i_resp,
    // Pending messages
    output logic                              o_pf_valid,
    output cz_hdr_t                           o_pf_hdr,
    input  logic                              i_pf_taken,
    output logic                              o_pr_valid,
    output cz_hdr_t                           o_pr_hdr,
    input  logic                              i_pr_taken,
    output logic                              o_mw_valid,
    output cz_hdr_t                           o_mw_hdr,
    output buf_idx_t                          o_mw_buf,
    input  logic                              i_mw_taken,
    output rdata_e                            o_pr_src,
    output buf_idx_t                          o_pr_buf,
    output logic                              o_seq_start,
    output trk_idx_t                          o_seq_trk,
    output trk_t                              o_seq_view,
    input  logic                              i_seq_idle,
    input  logic                              i_seq_done,
    input  trk_idx_t                          i_seq_done_trk,
    // AMO unit
    output logic                              o_amo_valid,
    output pipe_req_t                         o_amo_req,
    input  logic                              i_amo_take,
    input  logic                              i_amo_done,
    input  trk_idx_t                          i_amo_done_trk,
    // Line buffers
    input  buf_mask_t                         i_buf_full,
    input  buf_mask_t                         i_buf_loaded,
    input  buf_mask_t                         i_buf_busy,
    output buf_mask_t                         o_buf_release,
    // Proxy home: answers of remote requests, link REQ and RemoteUnblock
    input  logic                              i_s5_req_taken,
    input  logic                              i_rresp_valid,
    input  trk_idx_t                          i_rresp_trk,
    input  remote_t                           i_rresp,
    output trk_mask_t                         o_wait_remote,
    output link_kind_t                        o_wait_kind       [       TRK_MAX],
    // Proxy home: snoops, their trackers and answers
    input  logic                              i_snp_new_valid,
    input  pipe_req_t                         i_snp_new_req,
    output trk_idx_t                          o_snp_idx,
    output logic                              o_snp_avail,
    input  cz_line_t                          i_s4_line,
    input  trk_idx_t                          i_s4_trk,
    output logic                              o_s4_running,
    output logic                              o_s4_snoop_running,
    output logic                              o_lans_valid,
    output trk_idx_t                          o_lans_idx,
    output trk_t                              o_lans_view,
    input  logic                              i_lans_taken,
    output logic       [                 2:0] o_snp_retired,
    input  logic                              i_closing,
    output logic                              o_close_wake,
    output logic                              o_snoop_busy,
    output logic                              o_pass2_open,
    output logic                              o_victim_busy,
    output logic                              o_revoke_busy,
    input  logic                              i_s5_ans_taken,
    output buf_mask_t                         o_giveup_start,
    output giveup_t                           o_giveup          [HOME_LINE_BUFS],
    input  buf_mask_t                         i_giveup_release,
    // Only read by the assertions on held requests
    // verilator lint_off UNUSEDSIGNAL
    input  buf_mask_t                         i_giveup_pending,
    input  cz_line_t                          i_giveup_line     [HOME_LINE_BUFS],
    // verilator lint_on UNUSEDSIGNAL
    output logic                              o_lreq_valid,
    output trk_idx_t                          o_lreq_idx,
    output trk_t                              o_lreq_view,
    input  logic                              i_lreq_taken,
    output logic                              o_lunb_valid,
    output trk_idx_t                          o_lunb_idx,
    output trk_t                              o_lunb_view,
    input  logic                              i_lunb_taken,
    // Status
    output logic       [         TRK_IDX_W:0] o_free_count,
    output trk_mask_t                         o_active
);

  localparam int unsigned SET_W = $clog2(DIR_SETS);
  localparam int unsigned CNT_W = TRK_IDX_W + 1;
  // A slice uses the first 32 of the trackers, a proxy home all 56, of
  // which the last 4 take snoops
  localparam int unsigned NUM_TRK = PROXY ? TRK_MAX : HOME_TRACKERS;
  localparam trk_mask_t EXISTS = {TRK_MAX{1'b1}} >> (TRK_MAX - NUM_TRK);
  localparam link_kind_t KIND_PUTE = 4'd7;
  localparam link_kind_t KIND_PUTM = 4'd8;
  localparam int unsigned SOCK_SNOOP_TRACKERS = 4;
  localparam link_kind_t ANS_INVACK = 4'd5;
  localparam link_kind_t ANS_NOCOPY = 4'd10;
  // A proxy home keeps its last trackers for snoops, one per SNP credit

  localparam trk_mask_t SNOOP_MASK = PROXY ? {4'hf, (TRK_MAX - 4)'(0)} : '0;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [CNT_W-1:0] cnt_t;

  // Lowest and highest set bit of a tracker mask, one-hot, and the index of
  // a one-hot mask
  function automatic trk_mask_t lowest(input trk_mask_t value);
    return trk_mask_t'(cz_lowest(WIDE_MASK_W'(value)));
  endfunction

  function automatic trk_mask_t highest(input trk_mask_t value);
    return trk_mask_t'(cz_highest(WIDE_MASK_W'(value)));
  endfunction

  function automatic trk_idx_t index_of(input trk_mask_t onehot);
    return trk_idx_t'(cz_index(WIDE_MASK_W'(onehot)));
  endfunction

  trk_t      trk_r            [TRK_MAX];
  trk_t      trk_nxt          [NUM_TRK];
  cnt_t      resv_r;
  cnt_t      resv_nxt;

  // Summary masks
  trk_mask_t free;
  trk_mask_t ready;
  trk_mask_t retire;
  trk_mask_t cam_hit;
  trk_mask_t sleep_victim;
  cnt_t      free_count;
  cnt_t      avail;
  logic      any_victim_wait;
  logic      way_release;
  logic      buf_release_any;
  trk_mask_t remote_open;
  trk_mask_t remote_drop;
  logic      remote_any_r;
  logic      remote_released;
  logic      giveup_release_r;
  cnt_t      req_free_count;

  always_comb begin
    free_count = '0;
    req_free_count = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      free[i] = trk_r[i].state == TRK_FREE && EXISTS[i];
      free_count += cnt_t'(free[i]);
      req_free_count += cnt_t'(free[i] && !SNOOP_MASK[i]);
      o_active[i] = trk_r[i].state != TRK_FREE;
      sleep_victim[i] = trk_r[i].state == TRK_SLEEP && trk_r[i].wait_on == WAIT_VICTIM;
      remote_open[i] = trk_r[i].remote_open;
      cam_hit[i] = !free[i] && trk_r[i].tail && trk_r[i].req.line == i_new_req.line;
    end
  end

  assign o_free_count = free_count;
  assign avail = req_free_count - resv_r;
  assign any_victim_wait = |sleep_victim;

  // Free tracker choice: intake takes the lowest, a victim the highest.
  // The choices are found with prefix ORs and kept one-hot for the updates
  // below, because a scan over all trackers was too slow for intake.
  trk_mask_t req_free;
  trk_mask_t low_free_oh;
  trk_mask_t high_free_oh;
  trk_mask_t victim_waiter_oh;
  trk_idx_t  low_free;
  trk_idx_t  high_free;
  trk_idx_t  cam_idx;

  assign req_free = free & ~SNOOP_MASK;
  assign low_free_oh = lowest(req_free);
  assign high_free_oh = highest(req_free);
  assign victim_waiter_oh = lowest(sleep_victim);
  assign low_free = index_of(low_free_oh);
  assign high_free = index_of(high_free_oh);
  // At most one tail matches a new request
  assign cam_idx = index_of(cam_hit);

  // Tracker claims in one cycle, in priority order: a waiting victim, the
  // intake, then a new victim in cycle 4. Intake leaves one free.
  logic wake_victim;
  logic victim_new_avail;

  assign wake_victim = any_victim_wait && avail >= cnt_t'(1);
  assign o_intake_ok = avail >= cnt_t'(2) + cnt_t'(wake_victim);
  // The intake is settled late, so it only picks one of two compares
  assign victim_new_avail = i_new_valid ? avail >= cnt_t'(2) + cnt_t'(wake_victim)
      : avail >= cnt_t'(1) + cnt_t'(wake_victim);
  assign o_victim_avail = victim_new_avail;
  assign o_victim_idx = high_free;
  assign o_new_idx = low_free;

  // A victim tracker allocated this cycle is not yet in the match above
  logic s5_victim;
  logic new_behind_victim;

  assign s5_victim = i_s5_valid && i_s5_act.kind == ACT_DO && i_s5_act.victim;
  assign new_behind_victim = s5_victim && i_s5_act.victim_line == i_new_req.line && !(|cam_hit);
  assign o_new_sleep = |cam_hit || new_behind_victim;

  // Replay choice
  trk_mask_t wake_ok;
  trk_mask_t wake_grant;
  trk_idx_t  wake_idx;
  logic      wake_any;

  always_comb begin
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      set_t s;
      s = trk_r[i].req.line[SET_W-1:0];
      ready[i] = trk_r[i].state == TRK_READY;
      wake_ok[i] = ready[i] && !(i_wr_valid && s[0] == i_wr_bank) && !(i_s2_valid && s == i_s2_set)
          && !(i_fix_block && s == i_fix_set);
    end
  end

  cz_rr_arb #(
      .N(TRK_MAX)
  ) u_wake_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (wake_ok),
      .i_advance  (i_wake_take),
      .o_grant    (wake_grant),
      .o_grant_idx(wake_idx),
      .o_valid    (wake_any)
  );

  always_comb begin
    o_wake_valid = wake_any;
    // Read through the one-hot grant, which is ready before its index
    o_wake_req   = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (wake_grant[i]) begin
        o_wake_req = o_wake_req | trk_r[i].req;
      end
    end
    o_wake_req.trk = wake_idx;
  end

  // Busy ways of the set in cycle 3
  always_comb begin
    o_s3_busy = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (!free[i] && trk_r[i].has_way && trk_r[i].req.line[SET_W-1:0] == i_s3_set) begin
        o_s3_busy[trk_r[i].way] = 1'b1;
      end
    end
  end

  // Retirement
  always_comb begin
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      // Only the fields that decide retirement are read here.
      // verilator lint_off UNUSEDSIGNAL
      trk_t t;
      // verilator lint_on UNUSEDSIGNAL
      t = trk_r[i];
      retire[i] = t.state == TRK_BUSY && !t.wait_unblock && !t.wait_copyback && !t.wait_memack
          && t.recalls == '0 && !t.send_f && !t.send_r && !t.send_seq && !t.send_mw
          && (!t.req.has_buf || !t.filling || i_buf_full[t.req.buf_idx]) && !t.wait_data
          && !t.do_amo && !t.amo_busy && (!t.q_data || i_buf_loaded[t.req.buf_idx])
          && !(t.req.has_buf && i_buf_busy[t.req.buf_idx]) && !t.wait_remote && !t.send_req
          && !t.send_unblock && !t.send_ans;
    end
  end

  // Give-up of each retiring tracker
  localparam int unsigned PICK_N = 1 << $clog2(TRK_MAX);

  logic    [TRK_MAX-1:0] gu_retire;
  giveup_t               gu_info   [TRK_MAX];
  logic    [ PICK_N-1:0] pick_hit;
  giveup_t               pick_info [ PICK_N];

  always_comb begin
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      gu_retire[i] = retire[i] && trk_r[i].req.has_buf && PROXY && trk_r[i].giveup;
      gu_info[i] = '0;
      gu_info[i].kind = trk_r[i].victim && !trk_r[i].giveup_dirty ? KIND_PUTE : trk_r[i].giveup_kind;
      gu_info[i].dirty = trk_r[i].giveup_dirty;
      gu_info[i].line = trk_r[i].req.line;
    end
  end

  // The highest retiring tracker on a buffer gives its record, as a loop
  // over the trackers would, but through a tree of TRK_IDX_W levels. A
  // chain of 56 selects was the slowest path of tile K-1.
  always_comb begin
    for (int unsigned b = 0; b < HOME_LINE_BUFS; b++) begin
      pick_hit = '0;
      for (int unsigned i = 0; i < PICK_N; i++) begin
        pick_info[i] = '0;
      end
      for (int unsigned i = 0; i < TRK_MAX; i++) begin
        pick_hit[i] = gu_retire[i] && trk_r[i].req.buf_idx == buf_idx_t'(b);
        if (pick_hit[i]) begin
          pick_info[i] = gu_info[i];
        end
      end
      for (int unsigned step = 1; step < PICK_N; step *= 2) begin
        for (int unsigned i = 0; i + step < PICK_N; i += 2 * step) begin
          if (pick_hit[i+step]) begin
            pick_info[i] = pick_info[i+step];
          end
          pick_hit[i] = pick_hit[i] || pick_hit[i+step];
        end
      end
      o_giveup[b] = pick_info[0];
    end
  end

  always_comb begin
    o_buf_release = '0;
    way_release = 1'b0;
    o_giveup_start = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      // A proxy home's give-up keeps the buffer after its tracker retires
      if (gu_retire[i]) begin
        o_giveup_start[trk_r[i].req.buf_idx] = 1'b1;
      end else if (retire[i] && trk_r[i].req.has_buf) begin
        o_buf_release[trk_r[i].req.buf_idx] = 1'b1;
      end
      if (retire[i] && trk_r[i].has_way) begin
        way_release = 1'b1;
      end
    end
    if (i_s5_valid && i_s5_act.kind != ACT_FIX && !i_s5_req.remote.flush && trk_r[i_s5_req.trk].has_way
        && !i_s5_act.hold_way) begin
      way_release = 1'b1;
    end
  end

  assign buf_release_any = |o_buf_release || (PROXY && |i_giveup_release);
  assign o_remote_busy   = |remote_open;

  // The open F message to the other socket is answered by the CopyBack or
  // NoCopy of a FwdGetS, by the requester's Unblock after a FwdGetM,
  // FwdReadOnce or Inv, and by the last recall answer, and at the latest
  // when its tracker retires
  always_comb begin
    remote_drop = '0;
    for (int unsigned i = 0; i < HOME_TRACKERS; i++) begin
      logic answer;
      answer = i_resp.valid && i_resp.trk == trk_idx_t'(i) && (i_resp.clear_copyback
          || i_resp.nocopy || (i_resp.clear_unblock && !trk_r[i].wait_copyback)
          || (i_resp.recall_done && trk_r[i].recalls == ACK_W'(1)));
      remote_drop[i] = remote_open[i] && (retire[i] || answer);
    end
  end

  // At most one flag is set, only when none is, and cleared only by its
  // answer or its tracker's retirement. So a flag that was set a cycle ago
  // and is gone now was released in that cycle, and the late answer stays
  // off the sleepers' wake.
  assign remote_released = remote_any_r && remote_open == '0;

  // Pending message choosers
  trk_mask_t pf_req;
  trk_mask_t pr_req;
  trk_mask_t mw_req;
  trk_mask_t seq_req;
  trk_mask_t amo_req;
  rdata_e    r_src     [TRK_MAX];
  trk_mask_t pf_grant;
  trk_mask_t pr_grant;
  trk_mask_t mw_grant;
  trk_mask_t amo_grant;
  trk_idx_t  pf_idx;
  trk_idx_t  pr_idx;
  trk_idx_t  mw_idx;
  trk_idx_t  seq_idx;
  trk_idx_t  amo_idx;
  logic      seq_any;

  always_comb begin
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      pf_req[i] = trk_r[i].state == TRK_BUSY && trk_r[i].send_f;
      // Data flits of the answer: the line, the AMO's old value, or zeros
      if (PROXY && trk_r[i].r_fill) begin
        r_src[i] = RDATA_FILL;
      end else if (trk_r[i].r_msg == MSG_DATA && trk_r[i].req.has_buf) begin
        r_src[i] = RDATA_LINE;
      end else if (trk_r[i].r_msg == MSG_AMORESULT && !trk_r[i].r_err) begin
        r_src[i] = RDATA_SIDE;
      end else begin
        r_src[i] = RDATA_ZERO;
      end
      // An AMO or DMA answer leaves only after every copy is gone, and a
      // WriteDone only after memory has answered.
      pr_req[i] = trk_r[i].state == TRK_BUSY && trk_r[i].send_r && trk_r[i].recalls == '0
          && !trk_r[i].send_seq && (r_src[i] != RDATA_LINE || i_buf_full[trk_r[i].req.buf_idx])
          && !(trk_r[i].r_msg == MSG_WRITEDONE && (trk_r[i].wait_memack || trk_r[i].send_mw));
      mw_req[i] = trk_r[i].state == TRK_BUSY && trk_r[i].send_mw
          && i_buf_full[trk_r[i].req.buf_idx];
      // A recall waits until the request's own flits are in its buffer
      seq_req[i] = trk_r[i].state == TRK_BUSY && trk_r[i].send_seq
          && (!trk_r[i].recall || i_buf_loaded[trk_r[i].req.buf_idx]
          || (PROXY && !trk_r[i].q_data));
      amo_req[i] = trk_r[i].state == TRK_BUSY && trk_r[i].do_amo && !trk_r[i].amo_busy
          && !trk_r[i].wait_data && !trk_r[i].wait_owner && i_buf_full[trk_r[i].req.buf_idx]
          && i_buf_loaded[trk_r[i].req.buf_idx];
    end
  end

  // The grants mark the trackers whose message leaves, and the indexes
  // read them
  cz_rr_arb #(
      .N(TRK_MAX)
  ) u_pf_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pf_req),
      .i_advance  (i_pf_taken),
      .o_grant    (pf_grant),
      .o_grant_idx(pf_idx),
      .o_valid    (o_pf_valid)
  );

  cz_rr_arb #(
      .N(TRK_MAX)
  ) u_pr_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (pr_req),
      .i_advance  (i_pr_taken),
      .o_grant    (pr_grant),
      .o_grant_idx(pr_idx),
      .o_valid    (o_pr_valid)
  );

  cz_rr_arb #(
      .N(TRK_MAX)
  ) u_mw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (mw_req),
      .i_advance  (i_mw_taken),
      .o_grant    (mw_grant),
      .o_grant_idx(mw_idx),
      .o_valid    (o_mw_valid)
  );

  // The sequencer reports its tracker back, so this grant is left open.
  // verilator lint_off PINCONNECTEMPTY
  cz_rr_arb #(
      .N(TRK_MAX)
  ) u_seq_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (seq_req),
      .i_advance  (o_seq_start),
      .o_grant    (),
      .o_grant_idx(seq_idx),
      .o_valid    (seq_any)
  );
  // verilator lint_on PINCONNECTEMPTY

  cz_rr_arb #(
      .N(TRK_MAX)
  ) u_amo_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (amo_req),
      .i_advance  (i_amo_take),
      .o_grant    (amo_grant),
      .o_grant_idx(amo_idx),
      .o_valid    (o_amo_valid)
  );

  // Proxy home: snoop trackers, the transaction a snoop in cycle 4 must
  // wait for, and the snoops' answers
  trk_mask_t snp_cam;
  trk_mask_t running;
  trk_mask_t ans_req;
  trk_mask_t lans_grant;
  trk_mask_t lreq_grant;
  trk_mask_t lunb_grant;
  trk_idx_t  run_idx;
  logic      run_valid_r;
  trk_idx_t  run_idx_r;

  always_comb begin
    o_snp_retired = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      snp_cam[i] = PROXY && !free[i] && trk_r[i].tail && trk_r[i].req.line == i_snp_new_req.line;
      running[i] = PROXY && trk_idx_t'(i) != i_s4_trk && !free[i]
          && trk_r[i].req.line == i_s4_line && ((trk_r[i].state == TRK_BUSY
          && !trk_r[i].wait_remote) || (trk_r[i].state inside {TRK_READY, TRK_PIPE}
          && trk_r[i].req.remote.pass2));
      ans_req[i] = PROXY && trk_r[i].state == TRK_BUSY && trk_r[i].snoop && trk_r[i].send_ans
          && trk_r[i].recalls == '0 && !trk_r[i].send_seq && !trk_r[i].wait_owner
          && !trk_r[i].wait_copyback && !trk_r[i].wait_data && !trk_r[i].send_f
          && (!trk_r[i].ans_data || trk_r[i].ans_giveup || i_buf_full[trk_r[i].req.buf_idx]);
      o_snp_retired += 3'(retire[i] && trk_r[i].snoop);
    end
  end

  trk_mask_t snp_free_oh;

  assign snp_free_oh = lowest(free & SNOOP_MASK);
  assign o_snp_idx = index_of(snp_free_oh);
  assign run_idx = index_of(lowest(running));

  assign o_snp_avail = |(free & SNOOP_MASK);
  assign o_snoop_busy = |(~free & SNOOP_MASK);

  // Remote requests that a close of the link completes
  trk_mask_t close_req;
  trk_mask_t close_oh;

  always_comb begin
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      close_req[i] = PROXY && i_closing && trk_r[i].state == TRK_BUSY && trk_r[i].wait_remote;
    end
  end

  assign close_oh = lowest(close_req);
  assign o_close_wake = |close_req;

  // Second passes with an answer's grant that have yet to write their
  // entry, victims whose copies are not yet all gone, and the link's error
  // completions until they retire
  always_comb begin
    o_pass2_open  = 1'b0;
    o_victim_busy = 1'b0;
    o_revoke_busy = 1'b0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (PROXY && trk_r[i].state inside {TRK_READY, TRK_PIPE, TRK_SLEEP}
          && trk_r[i].req.remote.pass2 && !trk_r[i].req.remote.nolink) begin
        o_pass2_open = 1'b1;
      end
      if (PROXY && !free[i] && trk_r[i].victim) begin
        o_victim_busy = 1'b1;
      end
      if (PROXY && !free[i] && trk_r[i].req.remote.nolink) begin
        o_revoke_busy = 1'b1;
      end
    end
  end

  assign o_s4_running = |running;

  always_comb begin
    o_s4_snoop_running = 1'b0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (running[i] && trk_r[i].snoop) begin
        o_s4_snoop_running = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
      run_idx_r   <= '0;
    end else begin
      run_valid_r <= o_s4_running;
      run_idx_r   <= run_idx;
    end
  end

  cz_rr_arb #(
      .N(TRK_MAX)
  ) u_ans_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ans_req),
      .i_advance  (i_lans_taken),
      .o_grant    (lans_grant),
      .o_grant_idx(o_lans_idx),
      .o_valid    (o_lans_valid)
  );

  assign o_lans_view = trk_r[o_lans_idx];

  // Proxy home: pending link REQ headers and RemoteUnblocks
  if (PROXY) begin : g_proxy
    trk_mask_t lreq_req;
    trk_mask_t lunb_req;

    always_comb begin
      for (int unsigned i = 0; i < TRK_MAX; i++) begin
        // A request with data goes once all its flits are in its buffer
        lreq_req[i] = trk_r[i].state == TRK_BUSY && trk_r[i].send_req
            && (!trk_r[i].q_data || i_buf_loaded[trk_r[i].req.buf_idx]);
        o_wait_kind[i] = trk_r[i].req_kind;
        lunb_req[i] = trk_r[i].state == TRK_BUSY && trk_r[i].send_unblock;
        o_wait_remote[i] = trk_r[i].state == TRK_BUSY && trk_r[i].wait_remote && !trk_r[i].send_req;
      end
    end

    cz_rr_arb #(
        .N(TRK_MAX)
    ) u_lreq_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (lreq_req),
        .i_advance  (i_lreq_taken),
        .o_grant    (lreq_grant),
        .o_grant_idx(o_lreq_idx),
        .o_valid    (o_lreq_valid)
    );

    cz_rr_arb #(
        .N(TRK_MAX)
    ) u_lunb_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (lunb_req),
        .i_advance  (i_lunb_taken),
        .o_grant    (lunb_grant),
        .o_grant_idx(o_lunb_idx),
        .o_valid    (o_lunb_valid)
    );

    assign o_lreq_view = trk_r[o_lreq_idx];
    assign o_lunb_view = trk_r[o_lunb_idx];
  end else begin : g_slice
    // Nothing is remote at a slice.
    logic unused_proxy;

    assign unused_proxy = i_s5_req_taken || i_rresp_valid || (|i_rresp_trk) || (|i_rresp) || i_lreq_taken || i_lunb_taken;
    assign o_wait_remote = '0;
    for (genvar i = 0; i < TRK_MAX; i++) begin : g_no_kind
      assign o_wait_kind[i] = '0;
    end
    assign o_lreq_valid = 1'b0;
    assign o_lreq_idx   = '0;
    assign o_lreq_view  = '0;
    assign o_lunb_valid = 1'b0;
    assign o_lunb_idx   = '0;
    assign o_lunb_view  = '0;
    assign lreq_grant   = '0;
    assign lunb_grant   = '0;
  end

  always_comb begin
    o_amo_req = trk_r[amo_idx].req;
    o_amo_req.trk = amo_idx;
  end

  assign o_seq_start = seq_any && i_seq_idle;
  assign o_seq_trk = seq_idx;
  assign o_seq_view = trk_r[seq_idx];
  assign o_view = trk_r[i_view_idx];

  always_comb begin
    // A header takes some of the tracker's fields.
    // verilator lint_off UNUSEDSIGNAL
    trk_t t;
    // verilator lint_on UNUSEDSIGNAL
    t = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (pf_grant[i]) begin
        t = t | trk_r[i];
      end
    end
    o_pf_hdr = '0;
    o_pf_hdr.dst = t.f_dst;
    o_pf_hdr.msg = t.f_msg;
    if (t.home_read) begin
      o_pf_hdr.dunit = UNIT_HOME;
    end else if (t.f_remote) begin
      o_pf_hdr.dunit = UNIT_SOCK_AGENT;
    end else if (t.f_msg == MSG_MEMREAD) begin
      o_pf_hdr.dunit = cz_req_unit(t.req.from_sock, t.req.msg);
    end else begin
      o_pf_hdr.dunit = UNIT_AGENT;
    end
    if (t.f_msg != MSG_MEMREAD) begin
      o_pf_hdr.runit = cz_fwd_unit(t.req.remote.snoop, t.req.from_sock, t.req.msg);
    end
    o_pf_hdr.txn  = t.req.txn;
    o_pf_hdr.trk  = TRK_W'(pf_idx);
    o_pf_hdr.line = t.req.line;
    o_pf_hdr.req  = t.home_read ? i_node : t.req.req;
    if (!t.home_read) begin
      o_pf_hdr.grant = t.grant;
      o_pf_hdr.acks  = t.acks;
    end
  end

  always_comb begin
    // A header takes some of the tracker's fields.
    // verilator lint_off UNUSEDSIGNAL
    trk_t t;
    // verilator lint_on UNUSEDSIGNAL
    t = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (pr_grant[i]) begin
        t = t | trk_r[i];
      end
    end
    o_pr_hdr = '0;
    o_pr_hdr.dst = t.req.req;
    o_pr_hdr.msg = t.r_msg;
    o_pr_hdr.dunit = cz_req_unit(t.req.from_sock, t.req.msg);
    o_pr_hdr.txn = t.req.txn;
    o_pr_hdr.trk = TRK_W'(pr_idx);
    o_pr_hdr.line = t.req.line;
    o_pr_hdr.req = t.req.req;
    if (t.r_msg == MSG_GRANT || (t.r_msg == MSG_DATA && !cz_iop_msg(t.req.msg))) begin
      o_pr_hdr.grant = t.grant;
      o_pr_hdr.acks  = t.acks;
    end
    o_pr_hdr.err = t.r_err;
    o_pr_src = r_src[pr_idx];
    o_pr_buf = t.req.buf_idx;
  end

  always_comb begin
    // A header takes some of the tracker's fields.
    // verilator lint_off UNUSEDSIGNAL
    trk_t t;
    // verilator lint_on UNUSEDSIGNAL
    t = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (mw_grant[i]) begin
        t = t | trk_r[i];
      end
    end
    o_mw_hdr = '0;
    o_mw_hdr.dst = cz_bridge_node(K, cz_fold2(t.req.line));
    o_mw_hdr.msg = MSG_MEMWRITE;
    o_mw_hdr.dunit = UNIT_MEM;
    o_mw_hdr.trk = TRK_W'(mw_idx);
    o_mw_hdr.line = t.req.line;
    o_mw_hdr.partial = t.req.msg == MSG_WRITEPARTIAL && !t.merged;
    o_mw_buf = t.req.buf_idx;
  end

  // Tracker updates
  logic s5_do;
  logic s5_snoop_behind;
  logic s5_sleep;

  assign s5_do = i_s5_valid && i_s5_act.kind == ACT_DO;
  assign s5_snoop_behind = PROXY && i_s5_valid && i_s5_act.kind == ACT_SLEEP
      && i_s5_req.remote.snoop && !i_s5_behind && i_s5_act.wait_on == WAIT_LINE && run_valid_r
      && !retire[run_idx_r]
      && !free[run_idx_r];
  assign s5_sleep = i_s5_valid && i_s5_act.kind == ACT_SLEEP;

  // A new request as it enters its tracker. It may sleep behind a line
  // whose transaction retires in this very cycle, and a snoop may take the
  // place ahead of it, as for every sleeper. The line ahead is read through
  // the one-hot match, and a request that sleeps only behind a new victim
  // waits on a free tracker, which does not retire.
  trk_t      new_trk;
  trk_mask_t ahead_retire;
  logic      ahead_wake;
  logic      ahead_way;
  way_t      ahead_way_idx;

  always_comb begin
    ahead_way = 1'b0;
    ahead_way_idx = '0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      ahead_retire[i] = cam_hit[i] && retire[i];
      if (ahead_retire[i]) begin
        ahead_way = ahead_way | (trk_r[i].has_way && !trk_r[i].victim);
        ahead_way_idx = ahead_way_idx | trk_r[i].way;
      end
    end
  end

  assign ahead_wake = |ahead_retire;

  always_comb begin
    new_trk = '0;
    new_trk.state = o_new_sleep ? TRK_SLEEP : TRK_PIPE;
    new_trk.wait_on = WAIT_LINE;
    new_trk.pred = |cam_hit ? cam_idx : high_free;
    new_trk.tail = 1'b1;
    new_trk.req = i_new_req;
    new_trk.q_data = i_new_req.has_buf && !(PROXY && i_new_req.msg == MSG_PUTE);
    new_trk.filling = i_new_req.has_buf && i_new_req.msg != MSG_AMO
        && !(PROXY && i_new_req.msg == MSG_PUTE);
    if (ahead_wake) begin
      new_trk.state = TRK_READY;
      new_trk.has_way = ahead_way;
      new_trk.way = ahead_way_idx;
    end
    if (PROXY && s5_snoop_behind && new_trk.state == TRK_SLEEP && new_trk.pred == run_idx_r) begin
      new_trk.pred = i_s5_req.trk;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      trk_t t;
      t = trk_r[i];

      if (i_new_valid && cam_hit[i]) begin
        t.tail = 1'b0;
      end

      // Wakes: the line ahead retired, or a resource came free
      if (t.state == TRK_SLEEP) begin
        if (t.wait_on == WAIT_LINE && retire[t.pred]) begin
          t.state = TRK_READY;
          t.has_way = trk_r[t.pred].has_way && !trk_r[t.pred].victim;
          t.way = trk_r[t.pred].way;
        end
        if ((t.wait_on == WAIT_WAY && way_release) || (t.wait_on == WAIT_BUF && buf_release_any)
            || (t.wait_on == WAIT_REMOTE && remote_released)) begin
          t.state = TRK_READY;
        end
        if (t.wait_on == WAIT_VICTIM && wake_victim && victim_waiter_oh[i]) begin
          t.state = TRK_READY;
          t.req.resv = 1'b1;
        end
      end

      // Trackers asleep behind the transaction that a snoop now waits for
      // go behind the snoop
      if (PROXY && s5_snoop_behind && t.state == TRK_SLEEP && t.wait_on == WAIT_LINE
          && t.pred == run_idx_r && trk_idx_t'(i) != i_s5_req.trk) begin
        t.pred = i_s5_req.trk;
      end
      if (PROXY && s5_snoop_behind && trk_idx_t'(i) == run_idx_r
          && !(i_new_valid && cam_hit[run_idx_r])) begin
        t.tail = 1'b0;
      end

      // Result of cycle 5
      if (i_s5_valid && i_s5_req.trk == trk_idx_t'(i) && i_s5_act.kind != ACT_FIX
          && !i_s5_req.remote.flush) begin
        t.req.resv = 1'b0;
        t.has_way = i_s5_act.hold_way;
        t.way = i_s5_act.way;
        t.held = PROXY && i_s5_act.held;
        if (s5_sleep) begin
          t.state = TRK_SLEEP;
          t.wait_on = i_s5_behind ? WAIT_LINE : i_s5_act.wait_on;
          t.pred = i_s5_pred;
          // A snoop sleeps right behind the transaction that runs on its
          // line, or replays when that one has just retired
          if (PROXY && !i_s5_behind && i_s5_act.wait_on == WAIT_LINE) begin
            t.pred = run_idx_r;
            if (!run_valid_r || retire[run_idx_r] || free[run_idx_r]) begin
              t.state = TRK_READY;
            end
            // The snoop takes over as the line's tail from the transaction
            // it waits for, unless a request joined that one this cycle
            if (i_s5_req.remote.snoop && s5_snoop_behind && trk_r[run_idx_r].tail
                && !(i_new_valid && cam_hit[run_idx_r])) begin
              t.tail = 1'b1;
            end
          end
          // The holder of the open F message may have retired since cycle 4
          // looked, and then the tracker replays at once. A release in this
          // very cycle wakes it in the next, as it wakes every sleeper.
          if ((!i_s5_behind && i_s5_act.wait_on == WAIT_REMOTE && remote_open == '0)
              || (PROXY && t.wait_on == WAIT_BUF && (|i_giveup_release || giveup_release_r))) begin
            t.state = TRK_READY;
          end
        end else begin
          t.state = TRK_BUSY;
          t.wait_unblock = i_s5_act.wait_unblock;
          t.wait_copyback = i_s5_act.wait_copyback;
          t.wait_memack = i_s5_act.wait_memack;
          t.send_mw = i_s5_act.wait_memack;
          t.send_f = i_s5_act.send_f && !i_s5_f_taken;
          t.f_msg = i_s5_act.f_msg;
          t.f_dst = i_s5_act.f_dst;
          t.f_remote = i_s5_act.f_remote;
          t.fwd_open = i_s5_act.f_remote;
          t.remote_open = i_s5_act.remote_claim && !i_s5_act.victim;
          t.grant = i_s5_act.grant;
          t.acks = i_s5_acks;
          t.send_r = (i_s5_act.send_r && !i_s5_r_taken) || i_s5_act.pend_r;
          t.r_msg = i_s5_act.r_msg;
          t.r_err = i_s5_act.r_err;
          t.send_seq = (i_s5_act.send_inv || i_s5_act.recall) && i_s5_acks != '0;
          t.seq_rec = i_s5_act.inv_rec;
          t.seq_remote = i_s5_act.inv_remote;
          t.recall = i_s5_act.recall;
          t.recalls = i_s5_act.recall ? i_s5_acks : '0;
          t.wait_owner = i_s5_act.wait_owner;
          t.wait_remote = PROXY && i_s5_act.send_req;
          t.send_req = PROXY && i_s5_act.send_req && !i_s5_req_taken;
          t.req_kind = i_s5_act.req_kind;
          t.r_fill = PROXY && i_s5_act.r_fill;
          t.giveup = PROXY && i_s5_act.giveup;
          t.giveup_kind = i_s5_act.giveup_kind;
          // A first pass that the link completes with an error is marked
          // as the close marks the requests it completes
          if (PROXY && i_s5_act.link_err) begin
            t.req.remote.nolink = 1'b1;
            t.req.remote.err = 1'b1;
          end
          t.snoop = PROXY && i_s5_req.remote.snoop;
          t.send_ans = PROXY && i_s5_act.send_ans && !i_s5_ans_taken;
          t.ans_kind = i_s5_act.ans_kind;
          t.ans_data = i_s5_act.ans_data;
          t.ans_dirty = i_s5_act.ans_dirty;
          t.ans_giveup = i_s5_act.ans_giveup;
          t.ans_buf = i_s5_act.ans_giveup ? i_s5_act.ans_buf : i_s5_buf;
          t.home_read = i_s5_act.home_read;
          t.wait_data = i_s5_act.wait_data;
          t.do_amo = i_s5_act.do_amo;
          // An owner that is not live has no copy to send, so the request
          // goes on as if the owner had answered without data.
          if (i_s5_act.wait_owner && i_s5_acks == '0) begin
            t.wait_owner = 1'b0;
            if (t.do_amo) begin
              t.send_f    = 1'b1;
              t.wait_data = 1'b1;
            end else if (!PROXY) begin
              t.send_mw     = 1'b1;
              t.wait_memack = 1'b1;
            end
            if (PROXY && t.snoop) begin
              t.ans_data = 1'b0;
              t.ans_kind = t.req.msg == MSG_INV ? ANS_INVACK : ANS_NOCOPY;
            end
          end
          if (i_s5_act.bind_buf) begin
            t.req.has_buf = 1'b1;
            t.req.buf_idx = i_s5_buf;
          end
        end
      end

      // Victim tracker
      if (s5_do && i_s5_act.victim && high_free_oh[i]) begin
        t = '0;
        t.state = TRK_BUSY;
        t.victim = 1'b1;
        t.tail = i_victim_tail && !(i_new_valid && new_behind_victim);
        t.req.trk = trk_idx_t'(i);
        t.req.msg = MSG_RECALL;
        t.req.line = i_s5_act.victim_line;
        t.req.has_buf = i_s5_act.victim_rec.state == DIR_O;
        t.req.buf_idx = i_s5_buf;
        t.recalls = i_s5_recalls;
        t.send_seq = i_s5_recalls != '0;
        t.seq_rec = i_s5_act.victim_rec;
        t.seq_remote = i_s5_act.victim_remote;
        t.remote_open = i_s5_act.victim_remote;
        t.giveup = PROXY && i_s5_act.victim_rec.state == DIR_O;
        t.giveup_kind = KIND_PUTM;
      end

      // Responses
      if (i_resp.valid && i_resp.trk == trk_idx_t'(i)) begin
        if (i_resp.clear_unblock) begin
          t.wait_unblock = 1'b0;
          // The far proxy agent holds its tracker until RemoteUnblock
          t.send_unblock = PROXY && t.req.remote.pass2 && !t.req.remote.nolink;
          // An error completion of the link replays to recall the copy
          // that the requester has now installed
          if (PROXY && t.req.remote.nolink && t.req.remote.err
              && t.req.msg inside {MSG_GETS, MSG_GETM, MSG_UPGRADE}) begin
            t.state = TRK_READY;
            t.req.remote.pass2 = 1'b1;
            t.req.remote.err = 1'b0;
          end
        end
        if (i_resp.clear_copyback) begin
          t.wait_copyback = 1'b0;
          t.fwd_open = 1'b0;
        end
        // The other socket has no copy to forward: memory sends the line
        // to the requester, with no CopyBack to wait for
        if (i_resp.nocopy && !t.victim && !t.recall) begin
          t.fwd_open = 1'b0;
          t.wait_copyback = 1'b0;
          t.send_f = 1'b1;
          t.grant = t.f_msg == MSG_FWDGETM ? GRANT_M : GRANT_S;
          t.f_msg = MSG_MEMREAD;
          t.f_dst = cz_bridge_node(K, cz_fold2(t.req.line));
          t.f_remote = 1'b0;
          t.acks = '0;
        end
        if (i_resp.clear_memack) begin
          t.wait_memack = 1'b0;
        end
        if (i_resp.recall_done) begin
          t.recalls = t.recalls - 1'b1;
        end
        if (i_resp.fill) begin
          t.filling = 1'b1;
        end
        // A proxy home has no memory behind it. Dirty data goes back to
        // the global home with the give-up.
        if (i_resp.write_back && PROXY) begin
          t.giveup_dirty = 1'b1;
        end
        if (i_resp.write_back && !PROXY) begin
          t.send_mw = 1'b1;
          t.wait_memack = 1'b1;
        end
        if (i_resp.clear_data) begin
          t.wait_data = 1'b0;
          t.r_err = t.r_err || i_resp.err;
          if (i_resp.err) begin
            t.do_amo = 1'b0;
          end
          if (!t.do_amo && !t.snoop) begin
            t.send_r = 1'b1;
          end
        end
        // The owner of an AMO's line had no data: read memory instead. A
        // partial write goes to memory with its byte mask unless the owner's
        // dirty data was merged.
        if (i_resp.owner_ack || i_resp.owner_data) begin
          t.wait_owner = 1'b0;
          // An owner without data leaves the snoop nothing to send
          if (PROXY && t.snoop && i_resp.owner_ack) begin
            t.ans_data = 1'b0;
            t.ans_kind = t.req.msg == MSG_INV ? ANS_INVACK : ANS_NOCOPY;
          end
          if (t.do_amo && i_resp.owner_ack) begin
            t.send_f    = 1'b1;
            t.wait_data = 1'b1;
          end
          if (t.req.msg == MSG_WRITEPARTIAL) begin
            t.send_mw     = 1'b1;
            t.wait_memack = 1'b1;
            t.merged      = i_resp.merge;
          end
        end
        if (i_resp.clear_memack && i_resp.err && cz_iop_msg(t.req.msg)) begin
          t.r_err = 1'b1;
        end
      end

      // A close of the link completes each remote request with an error,
      // one a cycle
      if (PROXY && close_oh[i]) begin
        t.wait_remote = 1'b0;
        t.send_req = 1'b0;
        t.state = TRK_READY;
        t.req.remote.pass2 = 1'b1;
        t.req.remote.err = 1'b1;
        t.req.remote.nolink = 1'b1;
        t.req.remote.way = t.way;
      end

      // Answer of a remote request: the second pass replays
      if (PROXY && i_rresp_valid && i_rresp_trk == trk_idx_t'(i)) begin
        t.wait_remote = 1'b0;
        t.state = TRK_READY;
        t.req.remote = i_rresp;
        t.req.remote.pass2 = 1'b1;
        t.req.remote.way = t.way;
      end
      if (PROXY && i_lans_taken && lans_grant[i]) begin
        t.send_ans = 1'b0;
      end
      if (PROXY && i_lreq_taken && lreq_grant[i]) begin
        t.send_req = 1'b0;
      end
      if (PROXY && i_lunb_taken && lunb_grant[i]) begin
        t.send_unblock = 1'b0;
      end

      // AMO issued and written back
      if (i_amo_take && amo_grant[i]) begin
        t.amo_busy = 1'b1;
      end
      if (i_amo_done && i_amo_done_trk == trk_idx_t'(i)) begin
        t.amo_busy    = 1'b0;
        t.do_amo      = 1'b0;
        t.send_mw     = 1'b1;
        t.wait_memack = 1'b1;
        t.send_r      = 1'b1;
      end

      // Messages sent
      if (i_pf_taken && pf_grant[i]) begin
        t.send_f = 1'b0;
      end
      if (i_pr_taken && pr_grant[i]) begin
        t.send_r = 1'b0;
      end
      if (i_mw_taken && mw_grant[i]) begin
        t.send_mw = 1'b0;
      end
      if (i_seq_done && i_seq_done_trk == trk_idx_t'(i)) begin
        t.send_seq = 1'b0;
      end

      if (remote_drop[i]) begin
        t.remote_open = 1'b0;
      end

      if (retire[i]) begin
        t = '0;
      end

      // Intake and replay choices come last, because they are settled late
      // in the cycle. Intake takes a free tracker and a replay a ready one,
      // and nothing above changes either.
      if (i_wake_take && wake_grant[i]) begin
        t.state = TRK_PIPE;
      end
      if (i_new_valid && low_free_oh[i]) begin
        t = new_trk;
        t.req.trk = trk_idx_t'(i);
      end
      // A snoop joins the line's chain only as its first tracker, and
      // otherwise finds its place in cycle 4
      if (PROXY && i_snp_new_valid && snp_free_oh[i]) begin
        t = '0;
        t.state = TRK_PIPE;
        t.tail = !(|snp_cam);
        t.req = i_snp_new_req;
        t.req.trk = trk_idx_t'(i);
      end

      trk_nxt[i] = t;
    end
  end

  // Releases of the cycle before
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      giveup_release_r <= 1'b0;
      remote_any_r <= 1'b0;
    end else begin
      giveup_release_r <= PROXY && |i_giveup_release;
      remote_any_r <= remote_open != '0;
    end
  end

  // Victim reservations: taken in cycle 4 or by a woken waiter, used or
  // given back in cycle 5
  always_comb begin
    resv_nxt = resv_r + cnt_t'(i_s4_reserve) + cnt_t'(wake_victim);
    if (i_s5_valid && i_s5_act.kind != ACT_FIX && (i_s5_req.resv || (s5_do && i_s5_act.victim)))
    begin
      resv_nxt = resv_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_r <= '0;
    end else begin
      resv_r <= resv_nxt;
    end
  end

  // Only the trackers in use are built. The rest read as free and empty,
  // so the masks and indexes keep the proxy home's width.
  for (genvar i = 0; i < TRK_MAX; i++) begin : g_trk
    if (i < NUM_TRK) begin : g_used
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          trk_r[i] <= '0;
        end else begin
          trk_r[i] <= trk_nxt[i];
        end
      end
    end else begin : g_absent
      assign trk_r[i] = '0;
    end
  end

  // Tracker rules
  logic line_clash;

  always_comb begin
    line_clash = 1'b0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      for (int unsigned j = i + 1; j < TRK_MAX; j++) begin
        if (trk_r[i].state == TRK_BUSY && trk_r[j].state == TRK_BUSY
            && !(PROXY && (trk_r[i].wait_remote || trk_r[j].wait_remote))
            && trk_r[i].req.line == trk_r[j].req.line) begin
          line_clash = 1'b1;
        end
      end
    end
  end

  a_one_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !line_clash);
  a_intake_two_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_new_valid |-> free_count - resv_r >= cnt_t'(2));
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> $onehot0(cam_hit));
  a_new_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> free[low_free]);
  a_victim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_victim |-> free[high_free] && !(i_new_valid && low_free == high_free));
  a_resv_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resv_r <= free_count);
  a_s5_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_s5_valid && !i_s5_req.remote.flush |-> trk_r[i_s5_req.trk].state == TRK_PIPE);
  a_wake_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_take |-> wake_any && ready[wake_idx]);
  a_amo_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_amo_done |-> trk_r[i_amo_done_trk].state == TRK_BUSY && trk_r[i_amo_done_trk].amo_busy);
  a_recall_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seq_start && o_seq_view.recall |-> (o_seq_view.req.has_buf && o_seq_view.q_data) || PROXY);
  a_remote_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> remote_released == $past(
      remote_drop != '0
  ));
  a_one_remote_f :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(remote_open));
  a_remote_claim_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s5_do && i_s5_act.remote_claim |-> remote_open == '0);
  a_nocopy_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp.valid && i_resp.nocopy && !trk_r[i_resp.trk].victim && !trk_r[i_resp.trk].recall
      |-> trk_r[i_resp.trk].f_remote && trk_r[i_resp.trk].f_msg inside {
      MSG_FWDGETS, MSG_FWDGETM, MSG_FWDREADONCE});
  a_nocopy_owner_recall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp.valid && i_resp.nocopy && (trk_r[i_resp.trk].victim || trk_r[i_resp.trk].recall)
      |-> trk_r[i_resp.trk].seq_remote && trk_r[i_resp.trk].seq_rec.state == DIR_O);
  // Snoop trackers and held requests
  logic snoop_outside;
  logic pool_other;
  logic held_alone;

  always_comb begin
    snoop_outside = 1'b0;
    pool_other = 1'b0;
    held_alone = 1'b0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      logic behind;
      behind = 1'b0;
      for (int unsigned b = 0; b < HOME_LINE_BUFS; b++) begin
        if (i_giveup_pending[b] && i_giveup_line[b] == trk_r[i].req.line) begin
          behind = 1'b1;
        end
      end
      if (!free[i] && trk_r[i].snoop && !SNOOP_MASK[i]) begin
        snoop_outside = 1'b1;
      end
      if (!free[i] && SNOOP_MASK[i] && !trk_r[i].req.remote.snoop) begin
        pool_other = 1'b1;
      end
      if (trk_r[i].state == TRK_SLEEP && trk_r[i].held && !behind) begin
        held_alone = 1'b1;
      end
    end
  end

  a_snoop_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !snoop_outside && !pool_other);
  a_snoop_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      ~free & SNOOP_MASK
  ) <= SOCK_SNOOP_TRACKERS);
  a_held_behind_giveup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_alone);
  a_rresp_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rresp_valid |-> PROXY && trk_r[i_rresp_trk].state == TRK_BUSY
          && trk_r[i_rresp_trk].wait_remote && !trk_r[i_rresp_trk].send_req);

  // A remote request with data keeps the buffer that its REQ reads
  logic data_req_unbound;

  always_comb begin
    data_req_unbound = 1'b0;
    for (int unsigned i = 0; i < TRK_MAX; i++) begin
      if (trk_r[i].wait_remote && trk_r[i].req.msg inside {MSG_AMO, MSG_WRITELINE, MSG_WRITEPARTIAL}
          && !(trk_r[i].req.has_buf && trk_r[i].q_data)) begin
        data_req_unbound = 1'b1;
      end
    end
  end

  a_data_req_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !data_req_unbound);
  a_resp_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp.valid |-> trk_r[i_resp.trk].state == TRK_BUSY);

endmodule
