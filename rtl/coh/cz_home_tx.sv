// Outgoing class F and class R streams of the home slice. Each stream has
// one output register. A header from cycle 5 of the pipeline goes straight
// into it when the register is free and no packet is half sent; otherwise
// the tracker keeps the message pending and it comes back through the
// round-robin sources. Data flits follow their header without a gap in
// the sender's order: a MemWrite's from its line buffer (a partial one with
// the byte mask first), a Data or AmoResult's from the line or the side
// field, and zeros for an error answer, whose data is not defined.
module cz_home_tx
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    // Proxy home: Data from the fill RAM
    parameter bit PROXY = 1'b0
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Class F sources
    input  logic                     i_fast_f_valid,
    input  cz_hdr_t                  i_fast_f_hdr,
    output logic                     o_fast_f_taken,
    input  logic                     i_mw_valid,
    input  cz_hdr_t                  i_mw_hdr,
    input  buf_idx_t                 i_mw_buf,
    output logic                     o_mw_taken,
    input  logic                     i_pf_valid,
    input  cz_hdr_t                  i_pf_hdr,
    output logic                     o_pf_taken,
    input  logic                     i_seq_valid,
    input  cz_hdr_t                  i_seq_hdr,
    output logic                     o_seq_taken,
    // Line buffer reads for data flits
    output buf_idx_t                 o_rd_buf,
    output logic        [BEAT_W-1:0] o_rd_beat,
    input  cz_payload_t              i_rd_data,
    input  logic        [SIDE_W-1:0] i_rd_side,
    output buf_idx_t                 o_rrd_buf,
    output logic        [BEAT_W-1:0] o_rrd_beat,
    input  cz_payload_t              i_rrd_data,
    input  logic        [SIDE_W-1:0] i_rrd_side,
    // Class R sources
    input  logic                     i_fast_r_valid,
    input  cz_hdr_t                  i_fast_r_hdr,
    output logic                     o_fast_r_taken,
    input  logic                     i_pr_valid,
    input  cz_hdr_t                  i_pr_hdr,
    input  rdata_e                   i_pr_src,
    input  buf_idx_t                 i_pr_buf,
    output logic                     o_pr_taken,
    // Streams
    output logic                     o_txf_valid,
    input  logic                     i_txf_ready,
    output cz_flit_t                 o_txf_flit,
    output logic                     o_txr_valid,
    input  logic                     i_txr_ready,
    output cz_flit_t                 o_txr_flit,
    // Proxy home fill RAM, read a cycle ahead of its flit
    output logic                     o_fill_re,
    output trk_idx_t                 o_fill_trk,
    output logic        [BEAT_W-1:0] o_fill_beat,
    input  cz_payload_t              i_fill_data,
    // Buffers whose data flits are still to be read
    output buf_mask_t                o_buf_busy
);

  typedef logic [2:0] flits_t;

  // Class F
  logic                  f_valid_r;
  cz_flit_t              f_flit_r;
  flits_t                f_left_r;
  buf_idx_t              f_buf_r;
  logic     [BEAT_W-1:0] f_beat_r;
  logic                  f_mask_r;
  logic                  f_free;
  logic                  f_mid;
  logic     [       2:0] f_req;
  logic     [       2:0] f_grant;
  logic                  f_any;
  logic                  f_start;
  cz_hdr_t               f_hdr;
  flits_t                f_hdr_flits;

  assign f_free = !f_valid_r || i_txf_ready;
  assign f_mid = f_left_r != '0;
  assign o_fast_f_taken = i_fast_f_valid && f_free && !f_mid;
  assign f_req = {i_seq_valid, i_pf_valid, i_mw_valid};
  assign f_start = f_free && !f_mid && !i_fast_f_valid && f_any;

  // The one-hot grant steers the header choice, so the index is left open.
  // verilator lint_off PINCONNECTEMPTY
  cz_rr_arb #(
      .N(3)
  ) u_f_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (f_req),
      .i_advance  (f_start),
      .o_grant    (f_grant),
      .o_grant_idx(),
      .o_valid    (f_any)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_mw_taken  = f_start && f_grant[0];
  assign o_pf_taken  = f_start && f_grant[1];
  assign o_seq_taken = f_start && f_grant[2];

  always_comb begin
    f_hdr = i_fast_f_hdr;
    if (!i_fast_f_valid) begin
      unique case (1'b1)
        f_grant[0]: f_hdr = i_mw_hdr;
        f_grant[1]: f_hdr = i_pf_hdr;
        default: f_hdr = i_seq_hdr;
      endcase
    end
  end

  // Only a MemWrite carries data on class F, so the flit count comes from
  // the grant and the partial bit instead of decoding the chosen header.
  assign f_hdr_flits = (!i_fast_f_valid && f_grant[0])
      ? (i_mw_hdr.partial ? flits_t'(5) : flits_t'(4)) : '0;
  assign o_rd_buf = f_buf_r;
  assign o_rd_beat = f_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
      f_left_r  <= '0;
      f_beat_r  <= '0;
      f_buf_r   <= '0;
      f_mask_r  <= 1'b0;
    end else if (f_free) begin
      if (f_mid) begin
        f_valid_r <= 1'b1;
        f_left_r  <= f_left_r - 1'b1;
        f_mask_r  <= 1'b0;
        if (!f_mask_r) begin
          f_beat_r <= f_beat_r + 1'b1;
        end
      end else if (o_fast_f_taken || f_start) begin
        f_valid_r <= 1'b1;
        f_left_r  <= f_hdr_flits;
        f_beat_r  <= '0;
        f_buf_r   <= i_mw_buf;
        f_mask_r  <= f_hdr.partial;
      end else begin
        f_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (f_free) begin
      if (f_mid) begin
        f_flit_r <= '{
            head: 1'b0,
            tail: f_left_r == flits_t'(1),
            payload: f_mask_r ? cz_payload_t'(i_rd_side) : i_rd_data
        };
      end else begin
        f_flit_r <= '{head: 1'b1, tail: f_hdr_flits == '0, payload: cz_payload_t'(f_hdr)};
      end
    end
  end

  assign o_txf_valid = i_rst_n && f_valid_r;
  assign o_txf_flit  = f_flit_r;

  // Class R
  logic                     r_valid_r;
  cz_flit_t                 r_flit_r;
  flits_t                   r_left_r;
  rdata_e                   r_src_r;
  buf_idx_t                 r_buf_r;
  logic        [BEAT_W-1:0] r_beat_r;
  cz_payload_t              r_data;
  logic                     r_free;
  logic                     r_mid;
  cz_hdr_t                  r_hdr;
  flits_t                   r_hdr_flits;

  assign r_free = !r_valid_r || i_txr_ready;
  assign r_mid = r_left_r != '0;
  assign o_fast_r_taken = i_fast_r_valid && r_free && !r_mid;
  assign o_pr_taken = i_pr_valid && r_free && !r_mid && !i_fast_r_valid;
  assign r_hdr = i_fast_r_valid ? i_fast_r_hdr : i_pr_hdr;
  assign r_hdr_flits = cz_msg_data_flits(r_hdr.msg, r_hdr.partial);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
      r_left_r  <= '0;
      r_src_r   <= RDATA_ZERO;
      r_buf_r   <= '0;
      r_beat_r  <= '0;
    end else if (r_free) begin
      if (r_mid) begin
        r_valid_r <= 1'b1;
        r_left_r  <= r_left_r - 1'b1;
        r_beat_r  <= r_beat_r + 1'b1;
      end else if (o_fast_r_taken || o_pr_taken) begin
        r_valid_r <= 1'b1;
        r_left_r  <= r_hdr_flits;
        r_src_r   <= i_fast_r_valid ? RDATA_ZERO : i_pr_src;
        r_buf_r   <= i_pr_buf;
        r_beat_r  <= '0;
      end else begin
        r_valid_r <= 1'b0;
      end
    end
  end

  assign o_rrd_buf  = r_buf_r;
  assign o_rrd_beat = r_beat_r;

  always_comb begin
    unique case (r_src_r)
      RDATA_LINE: r_data = i_rrd_data;
      RDATA_SIDE: r_data = cz_payload_t'(i_rrd_side);
      RDATA_FILL: r_data = PROXY ? i_fill_data : '0;
      default: r_data = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (r_free) begin
      if (r_mid) begin
        r_flit_r <= '{head: 1'b0, tail: r_left_r == flits_t'(1), payload: r_data};
      end else begin
        r_flit_r <= '{head: 1'b1, tail: r_hdr_flits == '0, payload: cz_payload_t'(r_hdr)};
      end
    end
  end

  // Fill reads: beat 0 with the header, each later beat as the one before
  // it moves into the register
  if (PROXY) begin : g_fill
    trk_idx_t r_trk_r;

    always_ff @(posedge i_clk) begin
      if (o_pr_taken) begin
        r_trk_r <= trk_idx_t'(i_pr_hdr.trk);
      end
    end

    assign o_fill_re = (o_pr_taken && i_pr_src == RDATA_FILL)
        || (r_free && r_mid && r_src_r == RDATA_FILL && r_left_r > flits_t'(1));
    assign o_fill_trk = o_pr_taken ? trk_idx_t'(i_pr_hdr.trk) : r_trk_r;
    assign o_fill_beat = o_pr_taken ? '0 : r_beat_r + 1'b1;
  end else begin : g_no_fill
    logic unused_fill;

    assign unused_fill = |i_fill_data;
    assign o_fill_re   = 1'b0;
    assign o_fill_trk  = '0;
    assign o_fill_beat = '0;
  end

  assign o_txr_valid = i_rst_n && r_valid_r;
  assign o_txr_flit  = r_flit_r;

  // A tracker can retire once its header has left, so its buffer stays
  // bound until the last data flit is read from it.
  always_comb begin
    o_buf_busy = '0;
    if (f_mid) begin
      o_buf_busy[f_buf_r] = 1'b1;
    end
    if (r_mid && r_src_r inside {RDATA_LINE, RDATA_SIDE}) begin
      o_buf_busy[r_buf_r] = 1'b1;
    end
  end

  // Stream rules
  // verilog_format: off
  property p_hold(valid, ready, flit);
    @(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && valid && !ready |=> valid && $stable(flit);
  endproperty
  // verilog_format: on

  a_f_hold :
  assert property (p_hold(o_txf_valid, i_txf_ready, o_txf_flit));
  a_r_hold :
  assert property (p_hold(o_txr_valid, i_txr_ready, o_txr_flit));
  a_f_data_mw_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fast_f_taken || f_start) |-> f_hdr_flits == cz_msg_data_flits(
      f_hdr.msg, f_hdr.partial
  ));
  a_f_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fast_f_taken, o_mw_taken, o_pf_taken, o_seq_taken}
  ));
  a_r_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({o_fast_r_taken, o_pr_taken}));
  a_f_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_txf_valid && i_txf_ready && !o_txf_flit.tail
          |=> o_txf_valid && !o_txf_flit.head);
  a_r_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_txr_valid && i_txr_ready && !o_txr_flit.tail
          |=> o_txr_valid && !o_txr_flit.head);

endmodule
