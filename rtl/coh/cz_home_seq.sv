// Invalidation and recall sequencer. It takes one tracker at a time, expands
// the sharer record that the tracker holds into a mask of live target nodes,
// and offers one Inv or Recall header per cycle to the class F output, lowest
// node first, until the mask is empty. The other socket, when the record
// names it, comes last, to the proxy agent at node K-1.
module cz_home_seq
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    parameter int unsigned K = 8
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  node_mask_t             i_live,
    // Tracker handed over
    input  logic                   i_start,
    input  trk_idx_t               i_trk,
    input  logic                   i_recall,
    input  dir_rec_t               i_rec,
    input  logic                   i_remote,
    input  cz_line_t               i_line,
    input  cz_node_t               i_req,
    input  logic                   i_req_remote,
    input  cz_unit_e               i_req_unit,
    input  logic       [TXN_W-1:0] i_txn,
    output logic                   o_idle,
    output logic                   o_done,
    output trk_idx_t               o_done_trk,
    // Header offered to the output
    output logic                   o_valid,
    input  logic                   i_ready,
    output cz_hdr_t                o_hdr
);

  logic                   busy_r;
  node_mask_t             mask_r;
  logic                   remote_r;
  cz_unit_e               unit_r;
  trk_idx_t               trk_r;
  logic                   recall_r;
  logic                   owner_r;
  cz_line_t               line_r;
  cz_node_t               req_r;
  logic       [TXN_W-1:0] txn_r;
  cz_node_t               target;
  node_mask_t             mask_start;
  node_mask_t             mask_next;
  logic                   last;
  logic                   send_remote;
  logic                   pending;

  // Targets: every live agent of the record, less the requester of an
  // invalidation, and then the other socket
  assign mask_start = cz_agent_nodes(
      i_rec.state, i_rec.sharers, i_remote
  ) & i_live & ~((i_recall || i_req_remote) ? '0 : node_mask_t'(1) << i_req);

  always_comb begin
    target = '0;
    for (int n = MAX_NODES - 1; n >= 0; n--) begin
      if (mask_r[n]) begin
        target = cz_node_t'(n);
      end
    end
  end

  assign mask_next = mask_r & ~(node_mask_t'(1) << target);
  assign send_remote = mask_r == '0 && remote_r;
  assign pending = mask_r != '0 || remote_r;
  assign last = send_remote || (mask_next == '0 && !remote_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      mask_r   <= '0;
      remote_r <= 1'b0;
    end else if (i_start) begin
      busy_r   <= 1'b1;
      mask_r   <= mask_start;
      remote_r <= i_remote;
    end else if (busy_r && (!pending || (i_ready && last))) begin
      busy_r   <= 1'b0;
      mask_r   <= '0;
      remote_r <= 1'b0;
    end else if (busy_r && i_ready) begin
      mask_r <= mask_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      trk_r <= i_trk;
      recall_r <= i_recall;
      owner_r <= i_recall && i_rec.state == DIR_O;
      line_r <= i_line;
      req_r <= i_req;
      unit_r <= i_req_unit;
      txn_r <= i_txn;
    end
  end

  assign o_idle = !busy_r;
  assign o_done = busy_r && (!pending || (i_ready && last));
  assign o_done_trk = trk_r;
  assign o_valid = busy_r && pending;

  always_comb begin
    o_hdr = '0;
    o_hdr.dst = send_remote ? cz_sock_node(K) : target;
    o_hdr.msg = recall_r ? MSG_RECALL : MSG_INV;
    o_hdr.dunit = send_remote ? UNIT_SOCK_AGENT : UNIT_AGENT;
    // A Recall uses none of the requester's fields
    o_hdr.runit = recall_r ? UNIT_AGENT : unit_r;
    o_hdr.txn = recall_r ? '0 : txn_r;
    o_hdr.trk = TRK_W'(trk_r);
    o_hdr.line = line_r;
    o_hdr.req = recall_r ? '0 : req_r;
    o_hdr.owner = owner_r;
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_hdr
  ));

endmodule
