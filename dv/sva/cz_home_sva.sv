// Home checker, bound into every cz_home. It follows the headers at the
// slice's ports: one writer per line, acknowledgement counts equal to the
// Invs sent, and commands only to live tiles. A copy holder is a unit at a
// node, since tile K-1's agent and the other socket's proxy share a node.
module cz_home_sva (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input cz_home_pkg::node_mask_t    i_live,
    input logic                       i_rxq_valid,
    input logic                       o_rxq_ready,
    input cz_pkg::cz_flit_t           i_rxq_flit,
    input logic                       i_rxr_valid,
    input logic                       o_rxr_ready,
    input cz_pkg::cz_flit_t           i_rxr_flit,
    input logic                       o_txf_valid,
    input logic                       i_txf_ready,
    input cz_pkg::cz_flit_t           o_txf_flit,
    input logic                       o_txr_valid,
    input logic                       i_txr_ready,
    input cz_pkg::cz_flit_t           o_txr_flit
);

  import cz_pkg::*;

  cz_hdr_t q_hdr;
  cz_hdr_t r_hdr;
  cz_hdr_t f_hdr;
  cz_hdr_t t_hdr;
  logic    q_take;
  logic    r_take;
  logic    f_take;
  logic    t_take;

  assign q_hdr  = cz_hdr_t'(i_rxq_flit.payload);
  assign r_hdr  = cz_hdr_t'(i_rxr_flit.payload);
  assign f_hdr  = cz_hdr_t'(o_txf_flit.payload);
  assign t_hdr  = cz_hdr_t'(o_txr_flit.payload);
  assign q_take = i_rxq_valid && o_rxq_ready && i_rxq_flit.head;
  assign r_take = i_rxr_valid && o_rxr_ready && i_rxr_flit.head;
  assign f_take = o_txf_valid && i_txf_ready && o_txf_flit.head;
  assign t_take = o_txr_valid && i_txr_ready && o_txr_flit.head;

  typedef logic [$bits(cz_unit_e)+$bits(cz_node_t)-1:0] holder_t;

  // Writer of each line, as granted by this home
  holder_t  writer[cz_line_t];
  int unsigned invs[cz_line_t];
  int unsigned acks[cz_line_t];

  logic     f_clears;
  logic     f_grants;
  logic     t_grants;
  logic     q_put;
  logic     writer_ok;
  logic     acks_ok;
  logic     unblock_ok;
  holder_t  f_to;
  holder_t  f_for;
  holder_t  t_to;
  holder_t  q_from;
  cz_unit_e q_unit;

  assign f_clears = f_take && f_hdr.msg inside {MSG_FWDGETS, MSG_FWDGETM, MSG_INV, MSG_RECALL};
  assign f_grants = f_take && (f_hdr.msg == MSG_FWDGETM || f_hdr.msg == MSG_MEMREAD
      && f_hdr.dunit inside {UNIT_AGENT, UNIT_SOCK_AGENT} && f_hdr.grant != GRANT_S);
  assign t_grants = t_take && (t_hdr.msg == MSG_GRANT
      || t_hdr.msg == MSG_DATA && !t_hdr.err && t_hdr.grant != GRANT_S);
  assign q_put = q_take && q_hdr.msg inside {MSG_PUTE, MSG_PUTM, MSG_DOWNGRADE};
  assign q_unit = q_hdr.runit == UNIT_SOCK_AGENT ? UNIT_SOCK_AGENT : UNIT_AGENT;
  assign f_to = {f_hdr.dunit, f_hdr.dst};
  assign f_for = f_hdr.msg == MSG_MEMREAD ? {f_hdr.dunit, f_hdr.req} : {f_hdr.runit, f_hdr.req};
  assign t_to = {t_hdr.dunit, t_hdr.dst};
  assign q_from = {q_unit, q_hdr.src};

  // A new writer only where no other tile keeps write permission after the
  // commands of this same cycle
  always_comb begin
    writer_ok = 1'b1;
    if (f_grants && writer.exists(f_hdr.line) && writer[f_hdr.line] != f_for
        && !(f_clears && f_to == writer[f_hdr.line])) begin
      writer_ok = 1'b0;
    end
    if (t_grants && writer.exists(t_hdr.line) && writer[t_hdr.line] != t_to
        && !(f_clears && f_hdr.line == t_hdr.line && f_to == writer[t_hdr.line])
        && !(q_put && q_hdr.line == t_hdr.line && q_from == writer[t_hdr.line])) begin
      writer_ok = 1'b0;
    end
  end

  // Acknowledgements promised for a line never fall short of the Invs sent
  // for it, and match them when the requester unblocks
  always_comb begin
    acks_ok = 1'b1;
    if (f_take && f_hdr.msg == MSG_INV && acks.exists(f_hdr.line)
        && invs.exists(f_hdr.line) && invs[f_hdr.line] >= acks[f_hdr.line]) begin
      acks_ok = 1'b0;
    end
    unblock_ok = 1'b1;
    if (r_take && r_hdr.msg == MSG_UNBLOCK) begin
      if ((invs.exists(r_hdr.line) ? invs[r_hdr.line] : 0)
          != (acks.exists(r_hdr.line) ? acks[r_hdr.line] : 0)) begin
        unblock_ok = 1'b0;
      end
    end
  end

  // Associative arrays are updated with blocking assignments, so this is a
  // plain always block.
  // verilator lint_off BLKSEQ
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      writer.delete();
      invs.delete();
      acks.delete();
    end else begin
      if (q_put && writer.exists(q_hdr.line) && writer[q_hdr.line] == q_from) begin
        writer.delete(q_hdr.line);
      end
      if (f_clears && writer.exists(f_hdr.line) && writer[f_hdr.line] == f_to) begin
        writer.delete(f_hdr.line);
      end
      if (f_grants) writer[f_hdr.line] = f_for;
      if (t_grants) writer[t_hdr.line] = t_to;

      if (f_take && f_hdr.msg == MSG_INV) begin
        invs[f_hdr.line] = invs.exists(f_hdr.line) ? invs[f_hdr.line] + 1 : 1;
      end
      if (f_take && f_hdr.msg == MSG_MEMREAD && f_hdr.dunit inside {UNIT_AGENT, UNIT_SOCK_AGENT}
          && f_hdr.grant == GRANT_M) begin
        acks[f_hdr.line] = 32'(f_hdr.acks);
      end
      if (t_take && t_hdr.msg == MSG_GRANT) acks[t_hdr.line] = 32'(t_hdr.acks);
      if (r_take && r_hdr.msg == MSG_UNBLOCK) begin
        invs.delete(r_hdr.line);
        acks.delete(r_hdr.line);
      end
    end
  end
  // verilator lint_on BLKSEQ

  a_single_writer :
  assert property (@(posedge i_clk) i_rst_n |-> writer_ok);
  a_acks_cover_invs :
  assert property (@(posedge i_clk) i_rst_n |-> acks_ok);
  a_acks_exact :
  assert property (@(posedge i_clk) i_rst_n |-> unblock_ok);
  a_live_target :
  assert property (@(posedge i_clk) i_rst_n && f_clears |-> i_live[f_hdr.dst]);
  a_not_to_requester :
  assert property (@(posedge i_clk)
      i_rst_n && f_take && f_hdr.msg inside {MSG_FWDGETS, MSG_FWDGETM, MSG_INV}
      |-> f_to != f_for);

endmodule

bind cz_home cz_home_sva u_sva (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_live     (i_live),
    .i_rxq_valid(i_rxq_valid),
    .o_rxq_ready(o_rxq_ready),
    .i_rxq_flit (i_rxq_flit),
    .i_rxr_valid(i_rxr_valid),
    .o_rxr_ready(o_rxr_ready),
    .i_rxr_flit (i_rxr_flit),
    .o_txf_valid(o_txf_valid),
    .i_txf_ready(i_txf_ready),
    .o_txf_flit (o_txf_flit),
    .o_txr_valid(o_txr_valid),
    .i_txr_ready(i_txr_ready),
    .o_txr_flit (o_txr_flit)
);
