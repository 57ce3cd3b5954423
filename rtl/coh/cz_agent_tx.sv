// Packet multiplexer of one outgoing message class. Sources present whole
// packets flit by flit and are granted round robin at packet boundaries. The
// flits pass through a two-entry FIFO, so the stream's valid never depends on
// the NI's ready and the stream still moves one flit a cycle.
module cz_agent_tx
  import cz_pkg::*;
#(
    parameter int unsigned SOURCES = 2
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic     [SOURCES-1:0] i_valid,
    output logic     [SOURCES-1:0] o_ready,
    input  cz_flit_t [SOURCES-1:0] i_flit,
    output logic                   o_valid,
    input  logic                   i_ready,
    output cz_flit_t               o_flit
);

  localparam int unsigned SRC_W = $clog2(SOURCES > 1 ? SOURCES : 2);
  localparam int unsigned FIFO_DEPTH = 2;

  logic                                locked_r;
  logic     [               SRC_W-1:0] owner_r;
  logic     [             SOURCES-1:0] head_req;
  logic     [             SOURCES-1:0] grant;
  logic     [               SRC_W-1:0] grant_idx;
  logic                                grant_valid;
  logic     [               SRC_W-1:0] sel;
  logic                                sel_valid;
  cz_flit_t                            sel_flit;
  logic                                fifo_ready;
  logic                                push;
  logic     [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  // Head arbitration
  assign head_req = locked_r ? '0 : i_valid;

  cz_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (head_req),
      .i_advance  (push),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (grant_valid)
  );

  assign sel = locked_r ? owner_r : grant_idx;
  assign sel_valid = locked_r ? i_valid[owner_r] : grant_valid;
  assign sel_flit = i_flit[sel];
  assign push = sel_valid && fifo_ready;

  always_comb begin
    o_ready = '0;
    o_ready[sel] = push;
  end

  // Packet lock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r <= 1'b0;
      owner_r  <= '0;
    end else if (push) begin
      locked_r <= !sel_flit.tail;
      owner_r  <= sel;
    end
  end

  // Output FIFO
  cz_fifo #(
      .WIDTH(FLIT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (sel_flit),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_flit),
      .o_count(fifo_count)
  );

  // Source streams: heads only between packets, held until taken
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> sel_flit.head == !locked_r);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));
  a_fifo_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) <= FIFO_DEPTH);
  for (genvar s = 0; s < SOURCES; s++) begin : g_src_hold
    a_src_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && i_valid[s] && !o_ready[s] |=> i_valid[s] && $stable(
        i_flit[s]
    ));
  end

endmodule
