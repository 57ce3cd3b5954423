// Coherence agent of a tile. It owns the L2's misses, evictions and probes:
// requests take one of 16 miss trackers or, for evictions, one of 4
// writeback buffers, and class F messages are turned into L2 probes by the
// probe engine. Miss data waits in a 64 x 128 RAM until the last
// acknowledgement, and the agent sinks class R without ever holding it.
module cz_agent
  import cz_pkg::*;
  import cz_agent_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // The NI fills the source node of every outgoing header.
    // verilator lint_off UNUSEDSIGNAL
    input  cz_node_t                                  i_node,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         [        MAX_NODES-1:0][5:0] i_remap,
    // Home socket's address bit as a line mask, our socket and the node of
    // the proxy home, which serves every remote line
    input  cz_line_t                                  i_sock_mask,
    input  logic                                      i_socket,
    input  cz_node_t                                  i_sock_node,
    // L2 port
    input  logic                                      i_l2_req_valid,
    output logic                                      o_l2_req_ready,
    input  cz_l2_req_t                                i_l2_req,
    output logic                                      o_l2_fill_valid,
    input  logic                                      i_l2_fill_ready,
    output cz_l2_fill_t                               o_l2_fill,
    output logic                                      o_l2_probe_valid,
    input  logic                                      i_l2_probe_ready,
    output cz_l2_probe_t                              o_l2_probe,
    input  logic                                      i_l2_presp_valid,
    output logic                                      o_l2_presp_ready,
    input  cz_l2_presp_t                              i_l2_presp,
    // To the NI
    output logic                                      o_txq_valid,
    input  logic                                      i_txq_ready,
    output cz_flit_t                                  o_txq_flit,
    output logic                                      o_txr_valid,
    input  logic                                      i_txr_ready,
    output cz_flit_t                                  o_txr_flit,
    // From the NI
    input  logic                                      i_rxf_valid,
    output logic                                      o_rxf_ready,
    input  cz_flit_t                                  i_rxf_flit,
    input  logic                                      i_rxr_valid,
    output logic                                      o_rxr_ready,
    input  cz_flit_t                                  i_rxr_flit,
    // Unexpected messages, logged and dropped, one report per source
    output logic         [AGENT_ERR_SOURCES-1:0]      o_err_valid,
    output cz_err_rec_t  [AGENT_ERR_SOURCES-1:0]      o_err
);

  localparam int unsigned REQ_FIFO_DEPTH = 2;
  localparam int unsigned Q_SOURCES = 2;
  localparam int unsigned R_SOURCES = 2;
  localparam int unsigned Q_SRC_MSHR = 0;
  localparam int unsigned Q_SRC_WB = 1;
  localparam int unsigned R_SRC_PROBE = 0;
  localparam int unsigned R_SRC_MSHR = 1;

  // L2 request intake
  logic                                       req_fifo_ready;
  logic                                       req_valid;
  cz_l2_req_t                                 req;
  logic                                       req_pop;
  logic                                       req_is_put;
  cz_node_t                                   req_home;
  logic                                       req_remote;
  cz_unit_e                                   req_home_unit;
  logic        [$clog2(REQ_FIFO_DEPTH+1)-1:0] req_count;
  logic                                       alloc_valid;
  logic                                       alloc_ready;
  logic                                       put_valid;
  logic                                       put_ready;
  logic                                       wb_req_hit;
  logic                                       mshr_line_hit;
  logic                                       amo_busy;

  // Response intake
  logic                                       rsp_head_valid;
  cz_hdr_t                                    rsp_head;
  logic                                       rsp_keep;
  logic                                       rsp_tail_valid;
  cz_hdr_t                                    rsp_tail;
  logic                                       rsp_head_is_ack;
  logic                                       ack_ok;
  logic                                       mshr_keep;

  // Miss data RAM
  logic                                       ram_we;
  miss_addr_t                                 ram_waddr;
  cz_payload_t                                ram_wdata;
  logic                                       ram_re;
  miss_addr_t                                 ram_raddr;
  cz_payload_t                                ram_rdata;

  // Fills
  logic        [             AGENT_MSHRS-1:0] fill_ready;
  cz_fill_e                                   fill_kind        [AGENT_MSHRS];
  cz_line_t                                   fill_line        [AGENT_MSHRS];
  logic        [             AGENT_MSHRS-1:0] fill_err;
  logic                                       fill_start;
  mshr_id_t                                   fill_start_id;
  logic                                       fill_done;
  mshr_id_t                                   fill_done_id;

  // Probes
  logic                                       inv_valid;
  cz_line_t                                   inv_line;
  logic                                       probe_hold;
  cz_line_t                                   wb_probe_line;
  logic                                       wb_probe_hit;
  logic                                       wb_probe_filling;
  logic                                       wb_probe_dirty;
  line_data_t                                 wb_probe_data;

  // Outgoing classes
  logic        [               Q_SOURCES-1:0] q_valid;
  logic        [               Q_SOURCES-1:0] q_ready;
  cz_flit_t    [               Q_SOURCES-1:0] q_flit;
  logic        [               R_SOURCES-1:0] r_valid;
  logic        [               R_SOURCES-1:0] r_ready;
  cz_flit_t    [               R_SOURCES-1:0] r_flit;

  // Output valids before the reset gate
  logic                                       fill_valid;
  logic                                       probe_valid;
  logic                                       txq_valid;
  logic                                       txr_valid;

  // Occupancy and errors
  logic        [             AGENT_MSHRS-1:0] mshr_busy;
  logic        [               AGENT_WBS-1:0] wb_busy;
  logic                                       intake_err_valid;
  cz_err_rec_t                                intake_err;
  logic                                       reply_err_valid;
  cz_err_rec_t                                reply_err;
  logic                                       mshr_err_valid;
  cz_err_rec_t                                mshr_err;
  logic                                       ack_err_event;
  logic                                       err_valid_r;
  cz_err_rec_t                                err_r;

  // L2 request intake
  // Requests pass a two-entry FIFO, so the L2's ready is a flop and the
  // tracker and writeback lookups start from registered values.
  cz_fifo #(
      .WIDTH($bits(cz_l2_req_t)),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_l2_req_valid && i_rst_n),
      .o_ready(req_fifo_ready),
      .i_data (i_l2_req),
      .o_valid(req_valid),
      .i_ready(req_pop),
      .o_data (req),
      .o_count(req_count)
  );

  assign o_l2_req_ready = req_fifo_ready;
  assign req_is_put = req.op == L2_PUTE || req.op == L2_PUTM;
  assign req_remote = cz_sock_pkg::cz_sock_remote(req.line, i_sock_mask, i_socket);
  assign req_home = req_remote ? i_sock_node : cz_node_t'(i_remap[cz_fold6(req.line)]);
  assign req_home_unit = req_remote ? UNIT_SOCK_HOME : UNIT_HOME;

  // A miss for a line whose writeback is pending waits for the PutAck, any
  // request for a line whose tracker has not yet sent Unblock waits for it,
  // and an AMO waits while the previous AMO's operand has not left
  assign alloc_valid = req_valid && !req_is_put && !wb_req_hit && !mshr_line_hit
      && !(req.op == L2_AMO && amo_busy);
  assign put_valid = req_valid && req_is_put && !mshr_line_hit;
  assign req_pop = (alloc_valid && alloc_ready) || (put_valid && put_ready);

  // Miss trackers
  cz_agent_mshr u_mshr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc_valid   (alloc_valid),
      .o_alloc_ready   (alloc_ready),
      .o_amo_busy      (amo_busy),
      .i_alloc_req     (req),
      .i_alloc_home    (req_home),
      .i_alloc_unit    (req_home_unit),
      .o_line_hit      (mshr_line_hit),
      .i_rsp_head_valid(rsp_head_valid && !rsp_head_is_ack),
      .i_rsp_head      (rsp_head),
      .o_rsp_keep_data (mshr_keep),
      .i_rsp_tail_valid(rsp_tail_valid && rsp_tail.msg != MSG_PUTACK),
      .i_rsp_tail      (rsp_tail),
      .i_inv_valid     (inv_valid),
      .i_inv_line      (inv_line),
      .i_probe_line    (o_l2_probe.line),
      .o_probe_hold    (probe_hold),
      .o_fill_ready    (fill_ready),
      .o_fill_kind     (fill_kind),
      .o_fill_line     (fill_line),
      .o_fill_err      (fill_err),
      .i_fill_start    (fill_start),
      .i_fill_start_id (fill_start_id),
      .i_fill_done     (fill_done),
      .i_fill_done_id  (fill_done_id),
      .o_txq_valid     (q_valid[Q_SRC_MSHR]),
      .i_txq_ready     (q_ready[Q_SRC_MSHR]),
      .o_txq_flit      (q_flit[Q_SRC_MSHR]),
      .o_txr_valid     (r_valid[R_SRC_MSHR]),
      .i_txr_ready     (r_ready[R_SRC_MSHR]),
      .o_txr_flit      (r_flit[R_SRC_MSHR]),
      .o_busy          (mshr_busy),
      .o_err_valid     (mshr_err_valid),
      .o_err           (mshr_err)
  );

  // Writeback buffers
  cz_agent_wb u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_put_valid    (put_valid),
      .o_put_ready    (put_ready),
      .i_put          (req),
      .i_put_home     (req_home),
      .i_put_unit     (req_home_unit),
      .i_req_line     (req.line),
      .o_req_hit      (wb_req_hit),
      .i_probe_line   (wb_probe_line),
      .o_probe_hit    (wb_probe_hit),
      .o_probe_filling(wb_probe_filling),
      .o_probe_dirty  (wb_probe_dirty),
      .o_probe_data   (wb_probe_data),
      .i_ack_valid    (rsp_head_valid && rsp_head_is_ack),
      .i_ack_id       (wb_id_t'(rsp_head.txn)),
      .i_ack_line     (rsp_head.line),
      .o_ack_ok       (ack_ok),
      .o_tx_valid     (q_valid[Q_SRC_WB]),
      .i_tx_ready     (q_ready[Q_SRC_WB]),
      .o_tx_flit      (q_flit[Q_SRC_WB]),
      .o_busy         (wb_busy)
  );

  // Response intake
  cz_agent_rx u_rx (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rxr_valid     (i_rxr_valid),
      .o_rxr_ready     (o_rxr_ready),
      .i_rxr_flit      (i_rxr_flit),
      .o_head_valid    (rsp_head_valid),
      .o_head          (rsp_head),
      .i_head_keep_data(rsp_keep),
      .o_tail_valid    (rsp_tail_valid),
      .o_tail_hdr      (rsp_tail),
      .o_ram_we        (ram_we),
      .o_ram_waddr     (ram_waddr),
      .o_ram_wdata     (ram_wdata)
  );

  // PutAck names its buffer by a transaction number above the trackers
  assign rsp_head_is_ack = rsp_head.msg == MSG_PUTACK;
  assign rsp_keep = !rsp_head_is_ack && mshr_keep;
  assign ack_err_event = rsp_head_valid && rsp_head_is_ack
      && (rsp_head.txn < TXN_WB_BASE || rsp_head.txn >= TXN_WB_BASE + TXN_W'(AGENT_WBS) || !ack_ok);

  // Miss data RAM
  cz_ram_1r1w #(
      .WIDTH(PAYLOAD_W),
      .DEPTH(MISS_DEPTH)
  ) u_miss_ram (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata)
  );

  // Fills
  cz_agent_fill u_fill (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ready      (fill_ready),
      .i_kind       (fill_kind),
      .i_line       (fill_line),
      .i_err        (fill_err),
      .o_start      (fill_start),
      .o_start_id   (fill_start_id),
      .o_done       (fill_done),
      .o_done_id    (fill_done_id),
      .i_probe_valid(o_l2_probe_valid),
      .i_probe_line (o_l2_probe.line),
      .o_ram_re     (ram_re),
      .o_ram_raddr  (ram_raddr),
      .i_ram_rdata  (ram_rdata),
      .o_fill_valid (fill_valid),
      .i_fill_ready (i_l2_fill_ready),
      .o_fill       (o_l2_fill)
  );

  // Probe engine
  cz_agent_probe u_probe (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rxf_valid       (i_rxf_valid),
      .o_rxf_ready       (o_rxf_ready),
      .i_rxf_flit        (i_rxf_flit),
      .o_inv_valid       (inv_valid),
      .o_inv_line        (inv_line),
      .o_probe_valid     (probe_valid),
      .i_probe_ready     (i_l2_probe_ready),
      .i_probe_hold      (probe_hold),
      .o_probe           (o_l2_probe),
      .i_presp_valid     (i_l2_presp_valid),
      .o_presp_ready     (o_l2_presp_ready),
      .i_presp           (i_l2_presp),
      .o_wb_line         (wb_probe_line),
      .i_wb_hit          (wb_probe_hit),
      .i_wb_filling      (wb_probe_filling),
      .i_wb_dirty        (wb_probe_dirty),
      .i_wb_data         (wb_probe_data),
      .o_tx_valid        (r_valid[R_SRC_PROBE]),
      .i_tx_ready        (r_ready[R_SRC_PROBE]),
      .o_tx_flit         (r_flit[R_SRC_PROBE]),
      .o_intake_err_valid(intake_err_valid),
      .o_intake_err      (intake_err),
      .o_reply_err_valid (reply_err_valid),
      .o_reply_err       (reply_err),
      .i_sock_mask       (i_sock_mask),
      .i_socket          (i_socket)
  );

  // Outgoing classes
  cz_agent_tx #(
      .SOURCES(Q_SOURCES)
  ) u_txq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(q_valid),
      .o_ready(q_ready),
      .i_flit (q_flit),
      .o_valid(txq_valid),
      .i_ready(i_txq_ready),
      .o_flit (o_txq_flit)
  );

  cz_agent_tx #(
      .SOURCES(R_SOURCES)
  ) u_txr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(r_valid),
      .o_ready(r_ready),
      .i_flit (r_flit),
      .o_valid(txr_valid),
      .i_ready(i_txr_ready),
      .o_flit (o_txr_flit)
  );

  // Valids to the NI are low in reset, even in the first cycle, before their
  // flops are reset. The fabric gates the L2 port's valids at its pins.
  assign o_l2_fill_valid = fill_valid;
  assign o_l2_probe_valid = probe_valid;
  assign o_txq_valid = txq_valid && i_rst_n;
  assign o_txr_valid = txr_valid && i_rst_n;

  // Error reports
  // Every source reports in the cycle after its event, and each is its own
  // entry of the tile's error log so that reports of one cycle are all
  // counted.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= ack_err_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_err_event) begin
      err_r <= '{code: ERR_UNEXPECTED, msg: rsp_head.msg, line: rsp_head.line};
    end
  end

  assign o_err_valid[AGENT_ERR_INTAKE] = intake_err_valid && i_rst_n;
  assign o_err[AGENT_ERR_INTAKE] = intake_err;
  assign o_err_valid[AGENT_ERR_REPLY] = reply_err_valid && i_rst_n;
  assign o_err[AGENT_ERR_REPLY] = reply_err;
  assign o_err_valid[AGENT_ERR_TRACKER] = mshr_err_valid && i_rst_n;
  assign o_err[AGENT_ERR_TRACKER] = mshr_err;
  assign o_err_valid[AGENT_ERR_PUTACK] = err_valid_r && i_rst_n;
  assign o_err[AGENT_ERR_PUTACK] = err_r;

  // Reset quiet
  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_txq_valid && !o_txr_valid && !o_rxf_ready && !o_rxr_ready);

  // verilog_format: off
  property p_hold(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  // Outgoing handshakes
  a_fill_hold :
  assert property (p_hold(o_l2_fill_valid, i_l2_fill_ready, o_l2_fill));
  a_probe_hold :
  assert property (p_hold(o_l2_probe_valid, i_l2_probe_ready, o_l2_probe));
  a_txq_hold :
  assert property (p_hold(o_txq_valid, i_txq_ready, o_txq_flit));
  a_txr_hold :
  assert property (p_hold(o_txr_valid, i_txr_ready, o_txr_flit));

  // Incoming handshakes, which the L2 and the NI must keep
  a_l2_req_hold :
  assert property (p_hold(i_l2_req_valid, o_l2_req_ready, i_l2_req));
  a_l2_presp_hold :
  assert property (p_hold(i_l2_presp_valid, o_l2_presp_ready, i_l2_presp));
  a_rxf_hold :
  assert property (p_hold(i_rxf_valid, o_rxf_ready, i_rxf_flit));

  // A probe never meets a fill of its own line
  a_probe_fill_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2_probe_valid && o_l2_fill_valid |-> o_l2_probe.line != o_l2_fill.line);

  // Resource counts
  a_req_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(req_count) <= REQ_FIFO_DEPTH);
  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_l2_req_ready,
        o_l2_fill_valid,
        o_l2_probe_valid,
        o_l2_presp_ready,
        o_txq_valid,
        o_txr_valid,
        o_rxf_ready,
        o_rxr_ready,
        o_err_valid
      }
  ));
  a_wb_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(wb_busy) <= AGENT_WBS);
  a_mshr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(mshr_busy) <= AGENT_MSHRS);

  // Error reports
  for (genvar s = 0; s < AGENT_ERR_SOURCES; s++) begin : g_err
    a_err_code :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_err_valid[s] |-> o_err[s].code == ERR_UNEXPECTED);
  end

endmodule
