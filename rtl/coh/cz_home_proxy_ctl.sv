// Control of a proxy home beside its pipeline: the snoop queue and its
// issue, the directory flush walk of a link close, and the SNP credit and
// error completion counts. The queue has one entry per SNP credit, so the
// push stream always finds room.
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
    input  logic      [                 2:0] i_snp_retired,
    input  logic                             i_close_wake,
    input  logic                             i_snoop_busy,
    input  buf_mask_t                        i_giveup_pending,
    output logic                             o_snp_credit_ret,
    output logic                             o_err_compl_inc,
    output logic                             o_closed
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

  // Directory flush of a close: one set at a time, each set again until
  // no valid way is left in it
  logic             flush_on_r;
  logic             flush_wait_r;
  logic             flush_done_r;
  logic [SET_W-1:0] flush_set_r;
  logic             flush_conflict;
  logic             flush_result;

  assign flush_conflict = (i_wr_valid && flush_set_r[0] == i_wr_bank)
      || (i_s2_valid && flush_set_r == i_s2_set) || (i_fix_block && flush_set_r == i_fix_set);
  assign o_flush_take = flush_on_r && !flush_wait_r && i_pipe_ready && !i_pipe_own && !i_wake_valid
      && !flush_conflict;
  assign flush_result = i_s5_valid && i_s5_req.remote.flush && i_s5_act.kind != ACT_FIX;

  always_comb begin
    o_flush_req = '0;
    o_flush_req.msg = MSG_RECALL;
    o_flush_req.line = cz_line_t'(flush_set_r);
    o_flush_req.remote.flush = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_on_r   <= 1'b0;
      flush_wait_r <= 1'b0;
      flush_done_r <= 1'b0;
      flush_set_r  <= '0;
    end else begin
      if (i_link.up) begin
        flush_done_r <= 1'b0;
      end
      if (i_link.closing && !flush_on_r && !flush_done_r) begin
        flush_on_r  <= 1'b1;
        flush_set_r <= '0;
      end
      if (o_flush_take) begin
        flush_wait_r <= 1'b1;
      end
      if (flush_result) begin
        flush_wait_r <= 1'b0;
        if (!i_s5_act.flush_again) begin
          flush_set_r <= flush_set_r + 1'b1;
          if (flush_set_r == SET_W'(DIR_SETS - 1)) begin
            flush_on_r   <= 1'b0;
            flush_done_r <= 1'b1;
          end
        end
      end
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
  // reach the link once it is up again
  assign o_closed = i_link.closing && flush_done_r && i_giveup_pending == '0 && !i_close_wake
      && !i_snoop_busy && snp_count_r == '0;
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

endmodule
