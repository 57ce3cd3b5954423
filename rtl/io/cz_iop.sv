// I/O port: an AXI4 slave for coherent DMA at node 0. Read and write bursts
// are split into line runs, each run takes an entry of its side, and the
// entries talk to the lines' homes with ReadOnce, WriteLine and WritePartial.
// Reads and writes have their own entries and channels, so neither side
// waits on the other; they share only the request stream and the receive
// stream, which is always sunk.
module cz_iop
  import cz_pkg::*;
  import cz_iop_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input cz_node_t                      i_node,
    input logic     [MAX_NODES-1:0][5:0] i_remap,
    input cz_line_t                      i_sock_mask,
    input logic                          i_socket,
    input cz_node_t                      i_sock_node,

    // AXI4 slave
    input  logic       i_aw_valid,
    output logic       o_aw_ready,
    input  cz_axi_ax_t i_aw,
    input  logic       i_w_valid,
    output logic       o_w_ready,
    input  cz_axi_w_t  i_w,
    output logic       o_b_valid,
    input  logic       i_b_ready,
    output cz_axi_b_t  o_b,
    input  logic       i_ar_valid,
    output logic       o_ar_ready,
    input  cz_axi_ax_t i_ar,
    output logic       o_r_valid,
    input  logic       i_r_ready,
    output cz_axi_r_t  o_r,

    // NI streams
    output logic     o_txq_valid,
    input  logic     i_txq_ready,
    output cz_flit_t o_txq_flit,
    output logic     o_txr_valid,
    input  logic     i_txr_ready,
    output cz_flit_t o_txr_flit,
    input  logic     i_rxr_valid,
    output logic     o_rxr_ready,
    input  cz_flit_t i_rxr_flit,

    // Errors
    output logic        o_err_valid,
    output cz_err_rec_t o_err
);

  // Line runs
  logic                         ar_desc_valid;
  logic                         ar_desc_ready;
  iop_desc_t                    ar_desc;
  logic                         aw_desc_valid;
  logic                         aw_desc_ready;
  iop_desc_t                    aw_desc;
  logic                         rd_desc_ready;
  logic                         wr_desc_ready;

  // Transmit
  logic                         rd_q_valid;
  logic                         rd_q_take;
  cz_hdr_t                      rd_q_hdr;
  logic                         wr_q_valid;
  logic                         wr_q_take;
  cz_hdr_t                      wr_q_hdr;
  iop_idx_t                     wr_q_idx;
  iop_idx_t                     wr_read_idx;
  chunk_t                       wr_read_chunk;
  cz_payload_t                  wr_read_data;
  logic        [          63:0] wr_read_mask;

  // Receive
  logic                         rx_take;
  logic                         rx_head;
  cz_hdr_t                      rx_hdr;
  logic                         rx_body_r;
  logic                         rx_keep_r;
  iop_idx_t                     rx_entry_r;
  chunk_t                       rx_beat_r;
  logic        [ IOP_READS-1:0] rd_wait;
  logic        [IOP_WRITES-1:0] wr_wait;
  logic                         rx_for_read;
  logic                         rx_for_write;
  logic                         rx_data_ok;
  logic                         rx_done_ok;
  iop_idx_t                     rx_idx;
  logic                         rx_data_head;
  logic                         rx_data_beat;
  logic                         rx_data_end;
  logic                         rx_done;

  // Errors
  logic                         rx_err;
  logic                         ar_err;
  logic                         aw_err;
  logic                         rx_err_r;
  cz_err_rec_t                  rx_rec_r;
  logic                         ar_pend_r;
  cz_err_rec_t                  ar_rec_r;
  logic                         aw_pend_r;
  cz_err_rec_t                  aw_rec_r;

  // Address channels
  cz_iop_split #(
      .MERGE_WRAP(1'b1),
      .CONT_ENTRY(1'b1)
  ) u_ar_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ax_valid  (i_ar_valid),
      .o_ax_ready  (o_ar_ready),
      .i_ax        (i_ar),
      .o_desc_valid(ar_desc_valid),
      .i_desc_ready(ar_desc_ready),
      .o_desc      (ar_desc)
  );

  cz_iop_split #(
      .MERGE_WRAP(1'b1)
  ) u_aw_split (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ax_valid  (i_aw_valid),
      .o_ax_ready  (o_aw_ready),
      .i_ax        (i_aw),
      .o_desc_valid(aw_desc_valid),
      .i_desc_ready(aw_desc_ready),
      .o_desc      (aw_desc)
  );

  // An unsupported burst is taken only while its side's error report is
  // free, so no report is lost and the receive stream is never held.
  assign ar_err = ar_desc_valid && ar_desc.bad && rd_desc_ready && !ar_pend_r;
  assign aw_err = aw_desc_valid && aw_desc.bad && wr_desc_ready && !aw_pend_r;
  assign ar_desc_ready = rd_desc_ready && (!ar_desc.bad || ar_err);
  assign aw_desc_ready = wr_desc_ready && (!aw_desc.bad || aw_err);

  // Read and write sides
  cz_iop_rd u_rd (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_node        (i_node),
      .i_remap       (i_remap),
      .i_sock_mask   (i_sock_mask),
      .i_socket      (i_socket),
      .i_sock_node   (i_sock_node),
      .i_desc_valid  (ar_desc_valid && ar_desc_ready),
      .o_desc_ready  (rd_desc_ready),
      .i_desc        (ar_desc),
      .o_q_valid     (rd_q_valid),
      .i_q_ready     (rd_q_take),
      .o_q_hdr       (rd_q_hdr),
      .o_wait_data   (rd_wait),
      .i_data_head   (rx_data_head),
      .i_data_entry  (rx_data_head ? rx_idx : rx_entry_r),
      .i_data_hdr    (rx_hdr),
      .i_data_beat   (rx_data_beat),
      .i_data_chunk  (rx_beat_r),
      .i_data_payload(i_rxr_flit.payload),
      .i_data_end    (rx_data_end),
      .o_txr_valid   (o_txr_valid),
      .i_txr_ready   (i_txr_ready),
      .o_txr_flit    (o_txr_flit),
      .o_r_valid     (o_r_valid),
      .i_r_ready     (i_r_ready),
      .o_r           (o_r)
  );

  cz_iop_wr u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_node      (i_node),
      .i_remap     (i_remap),
      .i_sock_mask (i_sock_mask),
      .i_socket    (i_socket),
      .i_sock_node (i_sock_node),
      .i_desc_valid(aw_desc_valid && aw_desc_ready),
      .o_desc_ready(wr_desc_ready),
      .i_desc      (aw_desc),
      .i_w_valid   (i_w_valid),
      .o_w_ready   (o_w_ready),
      .i_w         (i_w),
      .o_b_valid   (o_b_valid),
      .i_b_ready   (i_b_ready),
      .o_b         (o_b),
      .o_q_valid   (wr_q_valid),
      .i_q_take    (wr_q_take),
      .o_q_hdr     (wr_q_hdr),
      .o_q_idx     (wr_q_idx),
      .i_read_idx  (wr_read_idx),
      .i_read_chunk(wr_read_chunk),
      .o_read_data (wr_read_data),
      .o_read_mask (wr_read_mask),
      .o_wait_done (wr_wait),
      .i_done_valid(rx_done),
      .i_done_entry(rx_idx),
      .i_done_err  (rx_hdr.err)
  );

  cz_iop_tx u_tx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_read_valid (rd_q_valid),
      .o_read_take  (rd_q_take),
      .i_read_hdr   (rd_q_hdr),
      .i_write_valid(wr_q_valid),
      .o_write_take (wr_q_take),
      .i_write_hdr  (wr_q_hdr),
      .i_write_idx  (wr_q_idx),
      .o_data_idx   (wr_read_idx),
      .o_data_chunk (wr_read_chunk),
      .i_data       (wr_read_data),
      .i_mask       (wr_read_mask),
      .o_txq_valid  (o_txq_valid),
      .i_txq_ready  (i_txq_ready),
      .o_txq_flit   (o_txq_flit)
  );

  // Receive stream
  // Data and WriteDone always find the entry that sent the request, so the
  // stream is never held. A message that no entry waits for is dropped
  // with its data flits and logged.
  assign o_rxr_ready = i_rst_n;
  assign rx_take = i_rxr_valid && i_rst_n;
  assign rx_hdr = cz_hdr_t'(i_rxr_flit.payload);
  assign rx_head = rx_take && !rx_body_r;
  assign rx_idx = iop_idx_t'(rx_hdr.txn);
  assign rx_for_read = (rx_hdr.txn & ~TXN_W'(IOP_READS - 1)) == TXN_READ_BASE;
  assign rx_for_write = (rx_hdr.txn & ~TXN_W'(IOP_WRITES - 1)) == TXN_WRITE_BASE;
  assign rx_data_ok = rx_hdr.msg == MSG_DATA && rx_hdr.dunit == UNIT_IOP && rx_for_read
      && rd_wait[rx_idx] && !i_rxr_flit.tail;
  assign rx_done_ok = rx_hdr.msg == MSG_WRITEDONE && rx_hdr.dunit == UNIT_IOP && rx_for_write
      && wr_wait[rx_idx] && i_rxr_flit.tail;

  assign rx_data_head = rx_head && rx_data_ok;
  assign rx_done = rx_head && rx_done_ok;
  assign rx_data_beat = rx_take && rx_body_r && rx_keep_r;
  assign rx_data_end = rx_data_beat && i_rxr_flit.tail;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_body_r <= 1'b0;
      rx_keep_r <= 1'b0;
    end else if (rx_take) begin
      if (!rx_body_r) begin
        rx_body_r <= !i_rxr_flit.tail;
        rx_keep_r <= rx_data_ok;
      end else if (i_rxr_flit.tail) begin
        rx_body_r <= 1'b0;
        rx_keep_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_head) begin
      rx_entry_r <= rx_idx;
      rx_beat_r  <= '0;
    end else if (rx_data_beat) begin
      rx_beat_r <= rx_beat_r + 1'b1;
    end
  end

  // Error reports, one a cycle. A receive error is reported in the next
  // cycle, ahead of the others, and a splitter's report waits for a cycle
  // without one.
  assign rx_err = rx_head && (!(rx_data_ok || rx_done_ok) || rx_hdr.err);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_err_r  <= 1'b0;
      ar_pend_r <= 1'b0;
      aw_pend_r <= 1'b0;
    end else begin
      rx_err_r <= rx_err;
      if (ar_err) begin
        ar_pend_r <= 1'b1;
      end else if (!rx_err_r) begin
        ar_pend_r <= 1'b0;
      end
      if (aw_err) begin
        aw_pend_r <= 1'b1;
      end else if (!rx_err_r && !ar_pend_r) begin
        aw_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rx_err) begin
      rx_rec_r.code <= rx_data_ok || rx_done_ok ? ERR_DMA : ERR_UNEXPECTED;
      rx_rec_r.msg  <= rx_hdr.msg;
      rx_rec_r.line <= rx_hdr.line;
    end
    if (ar_err) begin
      ar_rec_r <= '{code: ERR_DMA, msg: MSG_READONCE, line: ar_desc.line};
    end
    if (aw_err) begin
      aw_rec_r <= '{code: ERR_DMA, msg: MSG_WRITEPARTIAL, line: aw_desc.line};
    end
  end

  assign o_err_valid = i_rst_n && (rx_err_r || ar_pend_r || aw_pend_r);
  assign o_err = rx_err_r ? rx_rec_r : (ar_pend_r ? ar_rec_r : aw_rec_r);

  // Assertions
  a_report_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n |-> !(ar_err && ar_pend_r) && !(aw_err && aw_pend_r));
  a_err_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_err_valid |-> o_err.code inside {ERR_DMA, ERR_UNEXPECTED});
  a_no_ready_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_rxr_ready && !o_txq_valid && !o_txr_valid && !o_err_valid);
  a_rx_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && rx_take |-> i_rxr_flit.head == !rx_body_r);
  a_rx_sunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> o_rxr_ready);

endmodule
