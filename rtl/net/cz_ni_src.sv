// Source selection of one injection class. Sources are granted round robin at
// packet boundaries and a granted source keeps the path until its tail moves.
// The head gets this node as its source and its Y-channel bit here. A head
// whose destination is unreachable is dropped together with its body, once
// the error report has been granted to this class. With SPLIT_CLIMB, heads
// for the proxy agent that climb their own column spread over both Y
// channels.
module cz_ni_src
  import cz_pkg::*;
#(
    parameter int unsigned SOURCES = 2,
    parameter bit SPLIT_CLIMB = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  cz_node_t                 i_node,
    input  logic                     i_inject_en,
    input  logic     [MAX_NODES-1:0] i_reach,
    input  logic     [  SOURCES-1:0] i_valid,
    output logic     [  SOURCES-1:0] o_ready,
    input  cz_flit_t                 i_flit      [SOURCES],
    output logic                     o_valid,
    input  logic                     i_ready,
    output cz_flit_t                 o_flit,
    output logic                     o_drop_req,
    input  logic                     i_drop_grant,
    output cz_hdr_t                  o_drop_hdr
);

  logic                   busy_r;
  logic                   busy_nxt;
  logic                   drop_r;
  logic                   drop_nxt;
  logic     [SOURCES-1:0] owner_r;
  logic     [SOURCES-1:0] owner_nxt;

  logic     [SOURCES-1:0] arb_grant;

  logic     [SOURCES-1:0] sel;
  logic                   sel_valid;
  cz_flit_t               sel_flit;
  cz_hdr_t                sel_hdr;
  cz_hdr_t                fill_hdr;
  logic                   unreachable;
  logic                   take;
  logic                   sel_ready;
  logic                   climb;
  logic                   climb_ybit;

  // Packet-boundary arbitration
  if (SOURCES > 1) begin : g_arb
    // The one-hot grant steers the muxes; the index and valid are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(SOURCES)-1:0] arb_idx;
    logic                       arb_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                       head_start;

    assign head_start = take && !busy_r;

    cz_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (i_valid),
        .i_advance  (head_start),
        .o_grant    (arb_grant),
        .o_grant_idx(arb_idx),
        .o_valid    (arb_valid)
    );
  end else begin : g_single
    assign arb_grant = i_valid;
  end

  // Selected source
  assign sel = busy_r ? owner_r : arb_grant;
  assign sel_valid = i_rst_n && (busy_r ? |(i_valid & owner_r) : arb_grant != '0 && i_inject_en);

  always_comb begin
    sel_flit = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (sel[s]) begin
        sel_flit = sel_flit | i_flit[s];
      end
    end
  end

  assign sel_hdr = cz_hdr_t'(sel_flit.payload);
  assign unreachable = !i_reach[sel_hdr.dst];

  // Y channel of a climb to the proxy agent
  // The Data for the proxy agent from the memory bridges in column K-1 would
  // otherwise all share the Y0 VC up that column, and one VC carries a stream
  // of five-flit packets at under 0.8 flits a cycle. A same-column packet may
  // take either Y channel, so the low bit of the proxy agent's tracker (txn)
  // picks it. The test is made per source, ahead of the source mux, to keep
  // it off the path from the arbiter through the reachability lookup.
  if (SPLIT_CLIMB) begin : g_climb
    logic [SOURCES-1:0] src_climb;

    for (genvar s = 0; s < SOURCES; s++) begin : g_src_climb
      // Only the destination and unit fields are read here.
      /* verilator lint_off UNUSEDSIGNAL */
      cz_hdr_t src_hdr;
      /* verilator lint_on UNUSEDSIGNAL */

      assign src_hdr = cz_hdr_t'(i_flit[s].payload);
      assign src_climb[s] = src_hdr.dunit == UNIT_SOCK_AGENT && src_hdr.dst.x == i_node.x
          && src_hdr.dst.y != i_node.y;
    end

    assign climb = |(sel & src_climb);
    assign climb_ybit = sel_hdr.txn[0];
  end else begin : g_no_climb
    assign climb = 1'b0;
    assign climb_ybit = 1'b0;
  end

  // Header fill
  always_comb begin
    fill_hdr = sel_hdr;
    fill_hdr.src = i_node;
    fill_hdr.ybit = climb ? climb_ybit : cz_ybit(i_node.x, sel_hdr.dst.x);
  end

  always_comb begin
    o_flit = sel_flit;
    if (sel_flit.head) begin
      o_flit.payload = cz_payload_t'(fill_hdr);
    end
  end

  // Forward or drop
  always_comb begin
    o_valid = 1'b0;
    o_drop_req = 1'b0;
    sel_ready = 1'b0;
    if (busy_r) begin
      o_valid   = sel_valid && !drop_r;
      sel_ready = drop_r || i_ready;
    end else if (sel_valid && unreachable) begin
      o_drop_req = 1'b1;
      sel_ready  = i_drop_grant;
    end else begin
      o_valid   = sel_valid;
      sel_ready = i_ready;
    end
  end

  assign o_drop_hdr = sel_hdr;
  assign take = sel_valid && sel_ready;

  assign o_ready = (sel_valid && sel_ready) ? sel : '0;

  // Packet state
  always_comb begin
    busy_nxt  = busy_r;
    drop_nxt  = drop_r;
    owner_nxt = owner_r;
    if (take) begin
      busy_nxt  = !sel_flit.tail;
      owner_nxt = sel;
      if (!busy_r) begin
        drop_nxt = unreachable;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      drop_r  <= 1'b0;
      owner_r <= '0;
    end else begin
      busy_r  <= busy_nxt;
      drop_r  <= drop_nxt;
      owner_r <= owner_nxt;
    end
  end

  // Assertions
  cz_flit_t [SOURCES-1:0] offered;

  // A unit is itself in reset while the NI is, so its offers there are not
  // checked. The reset term keeps attempts from starting in reset cycles.
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_checks
    assign offered[s] = i_flit[s];

    a_valid_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_valid[s] && !o_ready[s] |=> i_valid[s]);
    a_flit_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_valid[s] && !o_ready[s] |=> $stable(
        offered[s]
    ));
  end

  a_boundary_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r && sel_valid |-> sel_flit.head);
  a_body_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && sel_valid |-> !sel_flit.head);
  a_drop_grant_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drop_grant |-> o_drop_req);
  a_owner_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> $onehot(owner_r));
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_ready == '0);
  a_ybit_off_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_flit.head && fill_hdr.dst.x != i_node.x |->
      fill_hdr.ybit == cz_ybit(
      i_node.x, fill_hdr.dst.x
  ));

endmodule
