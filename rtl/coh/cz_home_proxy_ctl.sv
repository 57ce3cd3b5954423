// Control of a proxy home beside its pipeline: the snoop queue and its
// issue, the directory flush walk of a link close, and the SNP credit and
// error completion counts. The snoop queue has one entry per SNP credit, so
// the push stream always finds room. The walk issues one set a cycle, and
// sets that keep a valid way after their pass go round again through a
// small queue ahead of it.
module cz_home_proxy_ctl
  import cz_pkg::*;
  import cz_home_pkg::*;
  import cz_sock_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned DIR_SETS = 512
    // verilator lint_on VARHIDDEN
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  cz_node_t                         i_node,
    // Only the link state and the SNP stream are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  link_in_t                         i_link,
    // verilator lint_on UNUSEDSIGNAL
    // Issue rules of cycle 1
    input  logic                             i_pipe_ready,
    input  logic                             i_pipe_own,
    input  logic                             i_wake_valid,
    input  logic                             i_wr_valid,
    input  logic                             i_wr_bank,
    input  logic                             i_s2_valid,
    input  logic      [$clog2(DIR_SETS)-1:0] i_s2_set,
    input  logic                             i_fix_block,
    input  logic      [$clog2(DIR_SETS)-1:0] i_fix_set,
    input  logic                             i_q_wait,
    input  logic                             i_pass2_open,
    input  logic                             i_victim_busy,
    input  logic                             i_revoke_busy,
    input  trk_idx_t                         i_snp_idx,
    input  logic                             i_snp_avail,
    output logic                             o_snp_take,
    output pipe_req_t                        o_snp_req,
    output logic                             o_flush_take,
    output pipe_req_t                        o_flush_req,
    // Result of cycle 5 and the trackers
    input  logic                             i_s5_valid,
    // Only the flush and error fields of cycle 5 are read here.
    // verilator lint_off UNUSEDSIGNAL
    input  pipe_req_t                        i_s5_req,
    input  act_t                             i_s5_act,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             i_s4_valid,
    input  logic      [                 2:0] i_snp_retired,
    input  logic                             i_close_wake,
    input  logic                             i_snoop_busy,
    input  buf_mask_t                        i_giveup_pending,
    output logic                             o_snp_credit_ret,
    output logic                             o_err_compl_inc,
    output logic                             o_closed,
    output logic                             o_settled
);

  localparam int unsigned SET_W = $clog2(DIR_SETS);

  // Snoop queue: one entry per SNP credit, so it always has room
  localparam int unsigned SNP_DEPTH = 4;

  // The snoop fields of an SNP header are read, the rest is zero.
  // verilator lint_off UNUSEDSIGNAL
  cz_sock_hdr_t             snp_hdr;
  // verilator lint_on UNUSEDSIGNAL
  pipe_req_t                snp_q_r      [SNP_DEPTH];
  logic         [      1:0] snp_wr_r;
  logic         [      1:0] snp_rd_r;
  logic         [      2:0] snp_count_r;
  logic         [      2:0] ret_owed_r;
  logic                     ret_r;
  pipe_req_t                snp_in;
  logic                     snp_conflict;
  logic         [SET_W-1:0] snp_set;

  assign snp_hdr = cz_sock_hdr_t'(i_link.snp_flit.payload);

  always_comb begin
    snp_in = '0;
    unique case (snp_hdr.kind)
      SNP_FWDGETS:     snp_in.msg = MSG_FWDGETS;
      SNP_FWDGETM:     snp_in.msg = MSG_FWDGETM;
      SNP_FWDREADONCE: snp_in.msg = MSG_FWDREADONCE;
      SNP_INV:         snp_in.msg = MSG_INV;
      default:         snp_in.msg = MSG_RECALL;
    endcase
    snp_in.line = snp_hdr.line;
    snp_in.req = i_node;
    snp_in.txn = TXN_W'(snp_hdr.slot);
    snp_in.remote.snoop = 1'b1;
    snp_in.remote.owner = snp_hdr.owner;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_wr_r    <= '0;
      snp_rd_r    <= '0;
      snp_count_r <= '0;
    end else begin
      if (i_link.snp_valid) begin
        snp_wr_r <= snp_wr_r + 1'b1;
      end
      if (o_snp_take) begin
        snp_rd_r <= snp_rd_r + 1'b1;
      end
      snp_count_r <= snp_count_r + 3'(i_link.snp_valid) - 3'(o_snp_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_link.snp_valid) begin
      snp_q_r[snp_wr_r] <= snp_in;
    end
  end

  // Issued under the rules of a replay, after a woken tracker
  always_comb begin
    o_snp_req = snp_q_r[snp_rd_r];
    o_snp_req.trk = i_snp_idx;
  end
  assign snp_set = o_snp_req.line[SET_W-1:0];
  assign snp_conflict = (i_wr_valid && snp_set[0] == i_wr_bank) || (i_s2_valid && snp_set == i_s2_set)
      || (i_fix_block && snp_set == i_fix_set);
  assign o_snp_take = snp_count_r != '0 && i_pipe_ready && !i_pipe_own && !i_wake_valid && !snp_conflict
      && i_snp_avail && !o_flush_take;

  // Directory flush of a close
  // The walk issues one set a cycle. A set whose pass leaves a valid way
  // behind (a second flushable way, a busy way, or no victim tracker or
  // buffer free) comes back from cycle 5 into the again queue, which goes
  // ahead of the walk. The walk stops while the queue could not take the
  // passes in flight.
  localparam int unsigned AGAIN_DEPTH = 8;
  localparam int unsigned AGAIN_W = $clog2(AGAIN_DEPTH);

  typedef enum logic [2:0] {
    FLUSH_IDLE  = 3'd0,
    FLUSH_WAIT  = 3'd1,
    FLUSH_WALK  = 3'd2,
    FLUSH_DRAIN = 3'd3,
    FLUSH_DONE  = 3'd4
  } flush_state_e;

  flush_state_e               flush_state_r;
  logic         [  SET_W-1:0] walk_set_r;
  logic         [  SET_W-1:0] again_q_r      [AGAIN_DEPTH];
  logic         [AGAIN_W-1:0] again_wr_r;
  logic         [AGAIN_W-1:0] again_rd_r;
  logic         [  AGAIN_W:0] again_count_r;
  logic         [  AGAIN_W:0] flush_pend_r;
  logic                       yield_r;
  logic         [  SET_W-1:0] again_set;
  logic                       again_conflict;
  logic                       walk_conflict;
  logic                       again_room;
  logic                       again_ok;
  logic                       walk_ok;
  logic                       flush_want;
  logic                       again_take;
  logic                       walk_take;
  logic                       flush_result;
  logic                       again_push;
  logic                       flush_done;

  // Same rules as a request: the row write of cycle 6, the set one cycle
  // ahead, and a row being corrected
  assign again_set = again_q_r[again_rd_r];
  assign again_conflict = (i_wr_valid && again_set[0] == i_wr_bank)
      || (i_s2_valid && again_set == i_s2_set) || (i_fix_block && again_set == i_fix_set);
  assign walk_conflict = (i_wr_valid && walk_set_r[0] == i_wr_bank)
      || (i_s2_valid && walk_set_r == i_s2_set) || (i_fix_block && walk_set_r == i_fix_set);
  assign again_room = 32'(again_count_r) + 32'(flush_pend_r) < AGAIN_DEPTH;
  assign again_ok = again_count_r != '0 && !again_conflict;
  assign walk_ok = flush_state_r == FLUSH_WALK && again_room && !walk_conflict;
  assign flush_want = (again_ok || walk_ok) && i_pipe_ready && !i_pipe_own && !i_wake_valid;

  // A snoop or request that the walk kept out gets the next slot
  assign o_flush_take = flush_want && !yield_r;
  assign again_take = o_flush_take && again_ok;
  assign walk_take = o_flush_take && !again_ok;

  assign flush_result = i_s5_valid && i_s5_req.remote.flush && i_s5_act.kind != ACT_FIX;
  assign again_push = flush_result && i_s5_act.flush_again;
  assign flush_done = flush_state_r == FLUSH_DONE;

  always_comb begin
    o_flush_req = '0;
    o_flush_req.msg = MSG_RECALL;
    o_flush_req.line = LINE_W'(again_ok ? again_set : walk_set_r);
    o_flush_req.remote.flush = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_state_r <= FLUSH_IDLE;
      walk_set_r    <= '0;
      again_wr_r    <= '0;
      again_rd_r    <= '0;
      again_count_r <= '0;
      flush_pend_r  <= '0;
      yield_r       <= 1'b0;
    end else begin
      yield_r <= o_flush_take && ((snp_count_r != '0 && i_snp_avail) || i_q_wait);
      flush_pend_r <= flush_pend_r + (AGAIN_W + 1)'(o_flush_take) - (AGAIN_W + 1)'(flush_result);
      again_count_r <= again_count_r + (AGAIN_W + 1)'(again_push) - (AGAIN_W + 1)'(again_take);
      if (again_push) begin
        again_wr_r <= again_wr_r + 1'b1;
      end
      if (again_take) begin
        again_rd_r <= again_rd_r + 1'b1;
      end
      if (walk_take) begin
        walk_set_r <= walk_set_r + 1'b1;
      end

      unique case (flush_state_r)
        // A second pass with the answer's grant writes an entry, so the walk
        // starts only once every such pass has run
        FLUSH_IDLE: begin
          walk_set_r <= '0;
          if (i_link.closing) begin
            flush_state_r <= i_pass2_open ? FLUSH_WAIT : FLUSH_WALK;
          end
        end
        FLUSH_WAIT: begin
          if (!i_pass2_open) begin
            flush_state_r <= FLUSH_WALK;
          end
        end
        FLUSH_WALK: begin
          if (walk_take && walk_set_r == SET_W'(DIR_SETS - 1)) begin
            flush_state_r <= FLUSH_DRAIN;
          end
        end
        FLUSH_DRAIN: begin
          if (again_count_r == '0 && flush_pend_r == '0) begin
            flush_state_r <= FLUSH_DONE;
          end
        end
        default: begin
          if (i_link.up) begin
            flush_state_r <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (again_push) begin
      again_q_r[again_wr_r] <= i_s5_req.line[SET_W-1:0];
    end
  end

  // SNP credits, one a cycle for each retired snoop tracker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_owed_r <= '0;
      ret_r <= 1'b0;
    end else begin
      ret_owed_r <= ret_owed_r + i_snp_retired - 3'(ret_owed_r != '0);
      ret_r <= ret_owed_r != '0;
    end
  end

  assign o_snp_credit_ret = ret_r;

  // Snoops of the closed link finish here, so no answer of theirs can
  // reach the link once it is up again. The flush's victims must have
  // recalled every copy and started their give-ups, and every error
  // completion of the close must have recalled the copy it gave.
  assign o_closed = i_link.closing && flush_done && i_giveup_pending == '0 && !i_close_wake
      && !i_snoop_busy && !i_victim_busy && !i_revoke_busy && snp_count_r == '0;

  // Settled: no error completion of the link is open or being decided.
  // LINK_STATUS shows UP only once the link is up and this is set, so no
  // copy that an error completion gave is left when software may use
  // remote lines again. The register lags by a cycle, so a request in
  // cycle 4 while the link is not up counts as one. While the link is up
  // none starts, so the flag only rises.
  logic settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= !i_revoke_busy && !i_close_wake && !(i_s5_valid && i_s5_act.link_err)
          && !(i_s4_valid && !i_link.up);
    end
  end

  assign o_settled = settled_r;

  // Error completions: a close wakes one remote request a cycle, and a
  // first pass while the link is down answers at once
  logic [1:0] compl_owed_r;
  logic       compl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compl_owed_r <= '0;
      compl_r <= 1'b0;
    end else begin
      compl_owed_r <= compl_owed_r + 2'(i_close_wake) + 2'(i_s5_valid && i_s5_act.kind == ACT_DO
          && i_s5_act.link_err) - 2'(compl_owed_r != '0);
      compl_r <= compl_owed_r != '0;
    end
  end

  assign o_err_compl_inc = compl_r;

  // Snoop queue rules
  a_snoop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_link.snp_valid |-> i_link.snp_flit.head && i_link.snp_flit.tail
          && 32'(snp_count_r) < SNP_DEPTH);
  a_snoop_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snp_count_r != '0 |-> i_snp_avail);

  // Flush walk rules
  a_again_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(again_count_r) + 32'(flush_pend_r) <= AGAIN_DEPTH);
  a_flush_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_result |-> flush_pend_r != '0);
  a_again_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      again_push |-> i_s5_req.line[LINE_W-1:SET_W] == '0);
  a_flush_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush_take |-> i_link.closing);

  // Settled rules
  a_settled_holds_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && settled_r && i_link.up |=> settled_r);
  a_settled_nothing_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) settled_r |-> !i_revoke_busy);

endmodule
