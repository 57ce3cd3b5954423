// Memory bridge between the class F messages of the response network and an
// AXI4 128-bit master. Flits enter through a register and are decoded there,
// MemReads go to the read path and MemWrites with their beats to the write
// path. The output stage interleaves the read path's Data packets with
// MemWriteAcks made from B responses, a packet at a time.
module cz_mem
  import cz_pkg::*;
  import cz_mem_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    // Unused: the NI fills the source node of every outgoing header.
    // verilator lint_off UNUSEDSIGNAL
    input  cz_node_t    i_node,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        i_f_valid,
    output logic        o_f_ready,
    input  cz_flit_t    i_f_flit,
    output logic        o_r_valid,
    input  logic        i_r_ready,
    output cz_flit_t    o_r_flit,
    output logic        o_aw_valid,
    input  logic        i_aw_ready,
    output cz_axi_ax_t  o_aw,
    output logic        o_w_valid,
    input  logic        i_w_ready,
    output cz_axi_w_t   o_w,
    input  logic        i_b_valid,
    output logic        o_b_ready,
    input  cz_axi_b_t   i_b,
    output logic        o_ar_valid,
    input  logic        i_ar_ready,
    output cz_axi_ax_t  o_ar,
    input  logic        i_axr_valid,
    output logic        o_axr_ready,
    input  cz_axi_r_t   i_axr,
    output logic        o_err_valid,
    output cz_err_rec_t o_err
);

  typedef enum logic [1:0] {
    IN_HEAD = 2'd0,
    IN_MASK = 2'd1,
    IN_DATA = 2'd2,
    IN_DROP = 2'd3
  } in_state_e;

  typedef enum logic [1:0] {
    OUT_HEAD = 2'd0,
    OUT_BEAT = 2'd1,
    OUT_ACK  = 2'd2
  } out_kind_e;

  // Input register
  logic                         f_valid_r;
  cz_flit_t                     f_flit_r;

  // Input decode
  // Only the fields that a MemRead or MemWrite carries are read.
  // verilator lint_off UNUSEDSIGNAL
  cz_hdr_t                      in_hdr;
  // verilator lint_on UNUSEDSIGNAL
  in_state_e                    in_state_r;
  in_state_e                    in_state_nxt;
  beat_t                        in_beat_r;
  logic                         in_partial_r;
  logic        [LINE_BYTES-1:0] in_mask_r;
  logic                         in_is_read;
  logic                         in_is_write;
  logic                         in_is_other;
  logic                         in_ready;
  logic                         in_take;

  // Read path
  logic                         rd_alloc;
  rd_meta_t                     rd_meta_wdata;
  rd_meta_t                     rd_meta_rdata;
  logic                         rd_ready;
  logic                         done_valid;
  logic                         done_err;
  logic                         pkt_active;
  logic                         beat_issue;
  logic                         pkt_done;
  logic        [ PAYLOAD_W-1:0] buf_rdata;

  // Write path
  logic                         wr_alloc;
  wr_meta_t                     wr_meta_wdata;
  logic                         wr_ready;
  cz_axi_w_t                    w_in;
  logic                         w_push;
  logic                         beat_ready;
  logic                         ack_valid;
  logic                         ack_err;
  wr_meta_t                     ack_meta;

  // Output choice and stage
  logic                         out_valid_r;
  out_kind_e                    out_kind_r;
  logic                         out_last_r;
  logic                         out_err_r;
  wr_meta_t                     out_ack_r;
  logic                         out_free;
  logic                         out_take;
  logic        [           1:0] kind_grant;
  logic                         start_data;
  logic                         start_ack;
  cz_hdr_t                      out_hdr;

  // Error report
  logic                         err_out_event;
  logic                         err_in_event;
  logic                         err_valid_r;
  cz_err_rec_t                  err_rec_r;

  // Input side
  // The register takes a flit whenever it is empty or its flit is taken in
  // the same cycle, so the input still moves a flit a cycle.
  assign o_f_ready = i_rst_n && (!f_valid_r || in_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f_valid_r <= 1'b0;
    end else if (i_f_valid && o_f_ready) begin
      f_valid_r <= 1'b1;
    end else if (in_take) begin
      f_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_f_valid && o_f_ready) begin
      f_flit_r <= i_f_flit;
    end
  end

  assign in_hdr = cz_hdr_t'(f_flit_r.payload);
  assign in_is_read = in_state_r == IN_HEAD && in_hdr.msg == MSG_MEMREAD;
  assign in_is_write = in_state_r == IN_HEAD && in_hdr.msg == MSG_MEMWRITE;
  assign in_is_other = in_state_r == IN_HEAD && !in_is_read && !in_is_write;

  // A stray message waits while an errored header is about to be reported,
  // so that the two never need the error port in one cycle.
  always_comb begin
    unique case (in_state_r)
      IN_HEAD: begin
        if (in_is_read) begin
          in_ready = rd_ready;
        end else if (in_is_write) begin
          in_ready = wr_ready;
        end else begin
          in_ready = !(out_valid_r && out_kind_r != OUT_BEAT && out_err_r);
        end
      end
      IN_DATA: in_ready = beat_ready;
      default: in_ready = 1'b1;
    endcase
  end

  // The W push is decoded from the data state alone, which is the same as
  // in_take there. Through in_take, synthesis timed the same-line search
  // into the W queue's enable.
  assign in_take  = f_valid_r && in_ready;
  assign rd_alloc = in_take && in_is_read;
  assign wr_alloc = in_take && in_is_write;
  assign w_push   = f_valid_r && in_state_r == IN_DATA && beat_ready;

  always_comb begin
    in_state_nxt = in_state_r;
    if (in_take) begin
      unique case (in_state_r)
        IN_HEAD: begin
          if (in_is_write) begin
            in_state_nxt = in_hdr.partial ? IN_MASK : IN_DATA;
          end else if (in_is_other && !f_flit_r.tail) begin
            in_state_nxt = IN_DROP;
          end
        end
        IN_MASK: in_state_nxt = IN_DATA;
        IN_DATA: begin
          if (in_beat_r == BEAT_LAST) begin
            in_state_nxt = IN_HEAD;
          end
        end
        IN_DROP: begin
          if (f_flit_r.tail) begin
            in_state_nxt = IN_HEAD;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_state_r <= IN_HEAD;
      in_beat_r <= '0;
      in_partial_r <= 1'b0;
    end else begin
      in_state_r <= in_state_nxt;
      if (wr_alloc) begin
        in_beat_r <= '0;
        in_partial_r <= in_hdr.partial;
      end else if (w_push) begin
        in_beat_r <= in_beat_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_take && in_state_r == IN_MASK) begin
      in_mask_r <= f_flit_r.payload[LINE_BYTES-1:0];
    end
  end

  // Read path
  always_comb begin
    rd_meta_wdata = '{
        line: in_hdr.line,
        req: in_hdr.req,
        dunit: in_hdr.dunit,
        txn: in_hdr.txn,
        trk: in_hdr.trk,
        grant: in_hdr.grant,
        acks: in_hdr.acks
    };
  end

  cz_mem_rd u_rd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (rd_alloc),
      .i_meta      (rd_meta_wdata),
      .o_ready     (rd_ready),
      .o_ar_valid  (o_ar_valid),
      .i_ar_ready  (i_ar_ready),
      .o_ar        (o_ar),
      .i_axr_valid (i_axr_valid),
      .o_axr_ready (o_axr_ready),
      .i_axr       (i_axr),
      .o_done_valid(done_valid),
      .o_done_err  (done_err),
      .i_out_free  (out_free),
      .i_start     (start_data),
      .o_active    (pkt_active),
      .o_beat      (beat_issue),
      .o_last      (pkt_done),
      .o_meta      (rd_meta_rdata),
      .o_data      (buf_rdata)
  );

  // Write path
  assign wr_meta_wdata = '{line: in_hdr.line, src: in_hdr.src, trk: in_hdr.trk};

  always_comb begin
    w_in.data = f_flit_r.payload;
    w_in.strb = in_partial_r ? in_mask_r[in_beat_r*AXI_STRB_W+:AXI_STRB_W] : '1;
    w_in.last = in_beat_r == BEAT_LAST;
  end

  cz_mem_wr u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_alloc     (wr_alloc),
      .i_meta      (wr_meta_wdata),
      .o_ready     (wr_ready),
      .i_beat_valid(w_push),
      .o_beat_ready(beat_ready),
      .i_beat      (w_in),
      .o_aw_valid  (o_aw_valid),
      .i_aw_ready  (i_aw_ready),
      .o_aw        (o_aw),
      .o_w_valid   (o_w_valid),
      .i_w_ready   (i_w_ready),
      .o_w         (o_w),
      .i_b_valid   (i_b_valid),
      .o_b_ready   (o_b_ready),
      .i_b         (i_b),
      .o_ack_valid (ack_valid),
      .i_ack_start (start_ack),
      .o_ack_err   (ack_err),
      .o_ack_meta  (ack_meta)
  );

  // Output packet choice
  // Data and MemWriteAck packets take turns at packet boundaries. The
  // arbiter's index and valid are not needed.
  // verilator lint_off PINCONNECTEMPTY
  cz_rr_arb #(
      .N(2)
  ) u_kind_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      ({ack_valid, done_valid}),
      .i_advance  (start_data || start_ack),
      .o_grant    (kind_grant),
      .o_grant_idx(),
      .o_valid    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_free   = !out_valid_r || i_r_ready;
  assign start_data = out_free && !pkt_active && kind_grant[0];
  assign start_ack  = out_free && !pkt_active && kind_grant[1];

  // Output stage
  // The stage holds the kind of flit and a MemWriteAck's fields. A Data
  // header's fields and a beat sit in the read path's RAM output registers,
  // which are read only when the stage advances.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_kind_r  <= OUT_HEAD;
      out_last_r  <= 1'b0;
      out_err_r   <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= start_data || start_ack || beat_issue;
      out_last_r  <= start_ack || pkt_done;
      if (start_ack) begin
        out_kind_r <= OUT_ACK;
        out_err_r  <= ack_err;
      end else if (start_data) begin
        out_kind_r <= OUT_HEAD;
        out_err_r  <= done_err;
      end else begin
        out_kind_r <= OUT_BEAT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_ack) begin
      out_ack_r <= ack_meta;
    end
  end

  always_comb begin
    out_hdr = '0;
    out_hdr.err = out_err_r;
    if (out_kind_r == OUT_ACK) begin
      out_hdr.dst   = out_ack_r.src;
      out_hdr.msg   = MSG_MEMWRITEACK;
      out_hdr.dunit = UNIT_HOME;
      out_hdr.trk   = out_ack_r.trk;
      out_hdr.line  = out_ack_r.line;
    end else begin
      out_hdr.dst   = rd_meta_rdata.req;
      out_hdr.msg   = MSG_DATA;
      out_hdr.dunit = rd_meta_rdata.dunit;
      out_hdr.txn   = rd_meta_rdata.txn;
      out_hdr.trk   = rd_meta_rdata.trk;
      out_hdr.line  = rd_meta_rdata.line;
      out_hdr.grant = rd_meta_rdata.grant;
      out_hdr.acks  = rd_meta_rdata.acks;
    end
  end

  assign o_r_valid = i_rst_n && out_valid_r;
  assign o_r_flit.head = out_kind_r != OUT_BEAT;
  assign o_r_flit.tail = out_last_r;
  assign o_r_flit.payload = out_kind_r == OUT_BEAT ? buf_rdata : cz_payload_t'(out_hdr);
  assign out_take = o_r_valid && i_r_ready;

  // Error report
  assign err_out_event = out_take && o_r_flit.head && out_err_r;
  assign err_in_event = in_take && in_is_other;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= err_out_event || err_in_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_out_event) begin
      err_rec_r <= '{
          code: ERR_AXI,
          msg: out_kind_r == OUT_ACK ? MSG_MEMWRITE : MSG_MEMREAD,
          line: out_hdr.line
      };
    end else if (err_in_event) begin
      err_rec_r <= '{code: ERR_UNEXPECTED, msg: in_hdr.msg, line: in_hdr.line};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_rec_r;

  // Reset quiet
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_f_ready && !o_r_valid);
  // verilog_format: off
  a_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({o_f_ready, o_r_valid, o_aw_valid, o_w_valid, o_b_ready, o_ar_valid,
          o_err_valid}));
  // verilog_format: on

  // Valid held until ready, payload stable
  // verilog_format: off
  property p_hold(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_r_hold :
  assert property (p_hold(o_r_valid, i_r_ready, o_r_flit));

  // Input packet framing
  a_in_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_valid_r |-> f_flit_r.head == (in_state_r == IN_HEAD));
  a_in_read_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_valid_r && in_is_read |-> f_flit_r.tail);
  a_in_write_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      f_valid_r && in_state_r != IN_HEAD && in_state_r != IN_DROP
          |-> f_flit_r.tail == (in_state_r == IN_DATA && in_beat_r == BEAT_LAST));

  // Output framing
  a_head_then_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && out_take && out_kind_r == OUT_HEAD |=> out_valid_r && out_kind_r == OUT_BEAT);
  a_beat_then_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && out_take && out_kind_r == OUT_BEAT && !out_last_r
          |=> out_valid_r && out_kind_r == OUT_BEAT);
  a_out_one_pkt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(start_data && start_ack) && !(beat_issue && (start_data || start_ack)));

endmodule
