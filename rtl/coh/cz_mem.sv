// Memory bridge between the class F messages of the response network and an
// AXI4 128-bit master. Each MemRead takes one of 32 read IDs and a four-beat
// slot of the line buffer, and the line goes out as a Data packet once all
// of its beats, which may interleave with other IDs, have arrived. Each
// MemWrite takes one of 16 write IDs and streams its data flits onto W, and
// its B becomes a MemWriteAck. A MemWrite to a line with a write still
// outstanding is held at the input until that write's B, so writes to one
// line reach memory in order. Class F flits enter through a register, so
// the NI's ready never waits on the line search.
module cz_mem
  import cz_pkg::*;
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

  localparam int unsigned RD_SLOTS = 32;
  localparam int unsigned WR_SLOTS = 16;
  localparam int unsigned RD_ID_W = $clog2(RD_SLOTS);
  localparam int unsigned WR_ID_W = $clog2(WR_SLOTS);
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned BUF_DEPTH = RD_SLOTS * BEATS_PER_LINE;
  // Queue depths by the rate each channel needs. W carries a beat a cycle,
  // which a two-entry queue sustains. AR, AW and B carry one entry per
  // line of four beats, so one entry, which moves every other cycle, is
  // enough for them.
  localparam int unsigned BEAT_Q_DEPTH = 2;
  localparam int unsigned LINE_Q_DEPTH = 1;

  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(BEATS_PER_LINE - 1);

  // Burst attributes: one line of four 16-byte beats, normal non-cacheable
  // and non-bufferable, so a B means the write reached memory
  localparam logic [7:0] AXI_LEN_LINE = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(AXI_STRB_W));
  localparam logic [3:0] AXI_CACHE_MEM = 4'b0010;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  typedef logic [RD_ID_W-1:0] rd_id_t;
  typedef logic [WR_ID_W-1:0] wr_id_t;
  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct packed {
    cz_line_t         line;
    cz_node_t         req;
    cz_unit_e         dunit;
    logic [TXN_W-1:0] txn;
    logic [TRK_W-1:0] trk;
    cz_grant_e        grant;
    logic [ACK_W-1:0] acks;
  } rd_meta_t;

  typedef struct packed {
    cz_line_t         line;
    cz_node_t         src;
    logic [TRK_W-1:0] trk;
  } wr_meta_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    cz_line_t            line;
  } ax_entry_t;

  typedef struct packed {
    wr_id_t id;
    logic   err;
  } b_entry_t;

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

  // Read slots
  logic        [  RD_SLOTS-1:0] rd_busy_r;
  logic        [  RD_SLOTS-1:0] rd_err_r;
  beat_t                        rd_beat_r     [RD_SLOTS];
  logic                         rd_free_any;
  rd_id_t                       rd_free_id;
  logic                         rd_alloc;
  rd_meta_t                     rd_meta_wdata;
  rd_meta_t                     rd_meta_rdata;

  // Write slots
  logic        [  WR_SLOTS-1:0] wr_busy_r;
  wr_meta_t                     wr_meta_r     [WR_SLOTS];
  logic        [  WR_SLOTS-1:0] wr_hit;
  logic                         wr_conflict;
  logic                         wr_free_any;
  wr_id_t                       wr_free_id;
  logic                         wr_alloc;

  // AXI queues
  ax_entry_t                    ar_in;
  ax_entry_t                    ar_head;
  logic                         ar_q_ready;
  logic                         ar_q_valid;
  ax_entry_t                    aw_in;
  ax_entry_t                    aw_head;
  logic                         aw_q_ready;
  logic                         aw_q_valid;
  cz_axi_w_t                    w_in;
  cz_axi_w_t                    w_head;
  logic                         w_push;
  logic                         w_q_ready;
  logic                         w_q_valid;
  b_entry_t                     b_in;
  b_entry_t                     b_head;
  logic                         b_q_ready;
  logic                         b_q_valid;
  logic                         b_pop;

  // Read data intake
  logic                         axr_valid_r;
  cz_axi_r_t                    axr_r;
  logic                         axr_take;
  rd_id_t                       axr_id;
  beat_t                        axr_beat;
  logic                         axr_line_done;

  // Output sequencer
  logic                         out_valid_r;
  out_kind_e                    out_kind_r;
  logic                         out_last_r;
  logic                         out_err_r;
  wr_meta_t                     out_ack_r;
  logic                         pkt_active_r;
  rd_id_t                       pkt_id_r;
  beat_t                        pkt_beat_r;
  logic                         out_free;
  logic                         out_take;
  logic                         done_q_valid;
  rd_id_t                       done_q_id;
  logic        [     RD_ID_W:0] done_q_count;
  logic        [           1:0] kind_grant;
  logic                         start_data;
  logic                         start_ack;
  logic                         beat_issue;
  logic                         pkt_done;
  logic        [ PAYLOAD_W-1:0] buf_rdata;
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
          in_ready = rd_free_any && ar_q_ready;
        end else if (in_is_write) begin
          in_ready = wr_free_any && !wr_conflict && aw_q_ready;
        end else begin
          in_ready = !(out_valid_r && out_kind_r != OUT_BEAT && out_err_r);
        end
      end
      IN_DATA: in_ready = w_q_ready;
      default: in_ready = 1'b1;
    endcase
  end

  assign in_take  = f_valid_r && in_ready;
  assign rd_alloc = in_take && in_is_read;
  assign wr_alloc = in_take && in_is_write;
  assign w_push   = in_take && in_state_r == IN_DATA;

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

  // Read slot allocation
  always_comb begin
    rd_free_any = 1'b0;
    rd_free_id  = '0;
    for (int i = RD_SLOTS - 1; i >= 0; i--) begin
      if (!rd_busy_r[i]) begin
        rd_free_any = 1'b1;
        rd_free_id  = rd_id_t'(i);
      end
    end
  end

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

  cz_ram_1r1w #(
      .WIDTH($bits(rd_meta_t)),
      .DEPTH(RD_SLOTS)
  ) u_rd_meta (
      .i_clk  (i_clk),
      .i_re   (start_data),
      .i_raddr(done_q_id),
      .o_rdata(rd_meta_rdata),
      .i_we   (rd_alloc),
      .i_waddr(rd_free_id),
      .i_wdata(rd_meta_wdata)
  );

  // Write slot allocation and same-line check
  always_comb begin
    wr_free_any = 1'b0;
    wr_free_id  = '0;
    for (int i = WR_SLOTS - 1; i >= 0; i--) begin
      if (!wr_busy_r[i]) begin
        wr_free_any = 1'b1;
        wr_free_id  = wr_id_t'(i);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < WR_SLOTS; i++) begin
      wr_hit[i] = wr_busy_r[i] && wr_meta_r[i].line == in_hdr.line;
    end
  end

  assign wr_conflict = |wr_hit;

  always_ff @(posedge i_clk) begin
    if (wr_alloc) begin
      wr_meta_r[wr_free_id] <= '{line: in_hdr.line, src: in_hdr.src, trk: in_hdr.trk};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r <= '0;
    end else begin
      if (b_pop) begin
        wr_busy_r[b_head.id] <= 1'b0;
      end
      if (wr_alloc) begin
        wr_busy_r[wr_free_id] <= 1'b1;
      end
    end
  end

  // AR queue
  // Some queue and arbiter outputs are not needed and are left open, up to
  // the output packet choice. The done queue has room for every read slot.
  // verilator lint_off PINCONNECTEMPTY
  assign ar_in = '{id: AXI_ID_W'(rd_free_id), line: in_hdr.line};

  cz_fifo #(
      .WIDTH($bits(ax_entry_t)),
      .DEPTH(LINE_Q_DEPTH)
  ) u_ar_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_alloc),
      .o_ready(ar_q_ready),
      .i_data (ar_in),
      .o_valid(ar_q_valid),
      .i_ready(i_ar_ready),
      .o_data (ar_head),
      .o_count()
  );

  assign o_ar_valid = i_rst_n && ar_q_valid;

  always_comb begin
    o_ar = '{
        id: ar_head.id,
        addr: {ar_head.line, OFFSET_W'(0)},
        len: AXI_LEN_LINE,
        size: AXI_SIZE_BEAT,
        burst: AXI_BURST_INCR,
        lock: 1'b0,
        cache: AXI_CACHE_MEM,
        prot: AXI_PROT_DATA
    };
  end

  // AW queue
  assign aw_in = '{id: AXI_ID_W'(wr_free_id), line: in_hdr.line};

  cz_fifo #(
      .WIDTH($bits(ax_entry_t)),
      .DEPTH(LINE_Q_DEPTH)
  ) u_aw_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wr_alloc),
      .o_ready(aw_q_ready),
      .i_data (aw_in),
      .o_valid(aw_q_valid),
      .i_ready(i_aw_ready),
      .o_data (aw_head),
      .o_count()
  );

  assign o_aw_valid = i_rst_n && aw_q_valid;

  always_comb begin
    o_aw = '{
        id: aw_head.id,
        addr: {aw_head.line, OFFSET_W'(0)},
        len: AXI_LEN_LINE,
        size: AXI_SIZE_BEAT,
        burst: AXI_BURST_INCR,
        lock: 1'b0,
        cache: AXI_CACHE_MEM,
        prot: AXI_PROT_DATA
    };
  end

  // W queue
  always_comb begin
    w_in.data = f_flit_r.payload;
    w_in.strb = in_partial_r ? in_mask_r[in_beat_r*AXI_STRB_W+:AXI_STRB_W] : '1;
    w_in.last = in_beat_r == BEAT_LAST;
  end

  cz_fifo #(
      .WIDTH($bits(cz_axi_w_t)),
      .DEPTH(BEAT_Q_DEPTH)
  ) u_w_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_push),
      .o_ready(w_q_ready),
      .i_data (w_in),
      .o_valid(w_q_valid),
      .i_ready(i_w_ready),
      .o_data (w_head),
      .o_count()
  );

  assign o_w_valid = i_rst_n && w_q_valid;
  assign o_w = w_head;

  // B queue
  assign b_in = '{id: i_b.id[WR_ID_W-1:0], err: i_b.resp[1]};

  cz_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(LINE_Q_DEPTH)
  ) u_b_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_b_valid),
      .o_ready(b_q_ready),
      .i_data (b_in),
      .o_valid(b_q_valid),
      .i_ready(start_ack),
      .o_data (b_head),
      .o_count()
  );

  assign o_b_ready = i_rst_n && b_q_ready;
  assign b_pop = start_ack;

  // Read data intake
  // Every read slot owns four buffer words from its AR on, so read data is
  // always accepted. A beat is registered at the port before its count is
  // looked up, to keep the input path short.
  assign o_axr_ready = i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axr_valid_r <= 1'b0;
    end else begin
      axr_valid_r <= i_axr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axr_valid) begin
      axr_r <= i_axr;
    end
  end

  assign axr_take = axr_valid_r;
  assign axr_id = axr_r.id;
  assign axr_beat = rd_beat_r[axr_id];
  assign axr_line_done = axr_take && axr_r.last;

  cz_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_line_buf (
      .i_clk  (i_clk),
      .i_re   (beat_issue),
      .i_raddr({pkt_id_r, pkt_beat_r}),
      .o_rdata(buf_rdata),
      .i_we   (axr_take),
      .i_waddr({axr_id, axr_beat}),
      .i_wdata(axr_r.data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= '0;
      rd_err_r  <= '0;
      for (int i = 0; i < RD_SLOTS; i++) begin
        rd_beat_r[i] <= '0;
      end
    end else begin
      if (pkt_done) begin
        rd_busy_r[pkt_id_r] <= 1'b0;
      end
      if (rd_alloc) begin
        rd_busy_r[rd_free_id] <= 1'b1;
        rd_err_r[rd_free_id]  <= 1'b0;
      end
      if (axr_take) begin
        rd_beat_r[axr_id] <= axr_beat + 1'b1;
        if (axr_r.resp[1]) begin
          rd_err_r[axr_id] <= 1'b1;
        end
      end
    end
  end

  // Output packet choice
  // Complete lines go out oldest first, and Data and MemWriteAck packets take
  // turns at packet boundaries.
  cz_fifo #(
      .WIDTH(RD_ID_W),
      .DEPTH(RD_SLOTS)
  ) u_done_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(axr_line_done),
      .o_ready(),
      .i_data (axr_id),
      .o_valid(done_q_valid),
      .i_ready(start_data),
      .o_data (done_q_id),
      .o_count(done_q_count)
  );

  cz_rr_arb #(
      .N(2)
  ) u_kind_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      ({b_q_valid, done_q_valid}),
      .i_advance  (start_data || start_ack),
      .o_grant    (kind_grant),
      .o_grant_idx(),
      .o_valid    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign out_free   = !out_valid_r || i_r_ready;
  assign start_data = out_free && !pkt_active_r && kind_grant[0];
  assign start_ack  = out_free && !pkt_active_r && kind_grant[1];
  assign beat_issue = out_free && pkt_active_r;
  assign pkt_done   = beat_issue && pkt_beat_r == BEAT_LAST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_active_r <= 1'b0;
      pkt_id_r <= '0;
      pkt_beat_r <= '0;
    end else begin
      if (start_data) begin
        pkt_active_r <= 1'b1;
        pkt_id_r <= done_q_id;
        pkt_beat_r <= '0;
      end else if (beat_issue) begin
        pkt_beat_r <= pkt_beat_r + 1'b1;
        if (pkt_beat_r == BEAT_LAST) begin
          pkt_active_r <= 1'b0;
        end
      end
    end
  end

  // Output stage
  // The stage holds the kind of flit only. A header's fields or a data beat
  // sit in the output register of the metadata or line RAM, which is read
  // only when the stage advances.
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
        out_err_r  <= b_head.err;
      end else if (start_data) begin
        out_kind_r <= OUT_HEAD;
        out_err_r  <= rd_err_r[done_q_id];
      end else begin
        out_kind_r <= OUT_BEAT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_ack) begin
      out_ack_r <= wr_meta_r[b_head.id];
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
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_f_ready && !o_r_valid && !o_aw_valid && !o_w_valid && !o_b_ready
          && !o_ar_valid && !o_axr_ready);
  // verilog_format: off
  a_known : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !$isunknown({o_f_ready, o_r_valid, o_aw_valid, o_w_valid, o_b_ready, o_ar_valid,
          o_err_valid}));
  // verilog_format: on

  // Valid held until ready, payload stable
  // verilog_format: off
  property p_hold(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n)
        valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_ar_hold :
  assert property (p_hold(o_ar_valid, i_ar_ready, o_ar));
  a_aw_hold :
  assert property (p_hold(o_aw_valid, i_aw_ready, o_aw));
  a_w_hold :
  assert property (p_hold(o_w_valid, i_w_ready, o_w));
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

  // IDs unique among outstanding transfers
  a_rd_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_alloc |-> !rd_busy_r[rd_free_id]);
  a_wr_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_alloc |-> !wr_busy_r[wr_free_id] && !wr_conflict);
  a_ar_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> rd_busy_r[o_ar.id] && rd_beat_r[o_ar.id] == '0);
  a_aw_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> o_aw.id < AXI_ID_W'(WR_SLOTS) && wr_busy_r[o_aw.id[WR_ID_W-1:0]]);
  a_axr_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      axr_valid_r |-> rd_busy_r[axr_id] && !(pkt_active_r && pkt_id_r == axr_id));
  a_axr_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      axr_valid_r |-> axr_r.last == (axr_beat == BEAT_LAST));
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> i_b.id < AXI_ID_W'(WR_SLOTS) && wr_busy_r[i_b.id[WR_ID_W-1:0]]);

  for (genvar i = 0; i < WR_SLOTS; i++) begin : g_wr_line_unique
    for (genvar j = i + 1; j < WR_SLOTS; j++) begin : g_pair
      a_line_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(wr_busy_r[i] && wr_busy_r[j] && wr_meta_r[i].line == wr_meta_r[j].line));
    end
  end

  // Slot state consistency
  a_done_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_q_valid |-> rd_busy_r[done_q_id] && !(pkt_active_r && pkt_id_r == done_q_id));
  // verilog_format: off
  a_done_count : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones(rd_busy_r) >= 32'(done_q_count) + 32'(pkt_active_r));
  // verilog_format: on
  a_pkt_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pkt_active_r |-> rd_busy_r[pkt_id_r]);
  a_beat_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_active_r |-> rd_beat_r[pkt_id_r] == '0);

  // Output framing
  a_head_then_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_take && out_kind_r == OUT_HEAD |=> out_valid_r && out_kind_r == OUT_BEAT);
  a_beat_then_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_take && out_kind_r == OUT_BEAT && !out_last_r |=> out_valid_r && out_kind_r == OUT_BEAT);
  a_out_one_pkt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(start_data && start_ack) && !(beat_issue && (start_data || start_ack)));

endmodule
