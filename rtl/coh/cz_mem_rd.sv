// Read path of the memory bridge. Each MemRead takes the lowest free of 32
// read slots, whose number is its ARID, and keeps its header fields in the
// metadata RAM and four beats in the line buffer. Beats of different IDs may
// interleave, and a slot's number joins the done queue at RLAST. The Data
// packet of the oldest complete line is then read out a flit at a time.
module cz_mem_rd
  import cz_pkg::*;
  import cz_mem_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_alloc,
    input  rd_meta_t    i_meta,
    output logic        o_ready,
    output logic        o_ar_valid,
    input  logic        i_ar_ready,
    output cz_axi_ax_t  o_ar,
    input  logic        i_axr_valid,
    output logic        o_axr_ready,
    input  cz_axi_r_t   i_axr,
    output logic        o_done_valid,
    output logic        o_done_err,
    input  logic        i_out_free,
    input  logic        i_start,
    output logic        o_active,
    output logic        o_beat,
    output logic        o_last,
    output rd_meta_t    o_meta,
    output cz_payload_t o_data
);

  localparam int unsigned BUF_DEPTH = RD_SLOTS * BEATS_PER_LINE;

  // Read slots
  logic      [RD_SLOTS-1:0] rd_busy_r;
  logic      [RD_SLOTS-1:0] rd_err_r;
  beat_t                    rd_beat_r     [RD_SLOTS];
  logic                     rd_free_any;
  rd_id_t                   rd_free_id;

  // AR queue
  ax_entry_t                ar_in;
  ax_entry_t                ar_head;
  logic                     ar_q_ready;
  logic                     ar_q_valid;

  // Read data intake
  logic                     axr_valid_r;
  cz_axi_r_t                axr_r;
  logic                     axr_take;
  rd_id_t                   axr_id;
  beat_t                    axr_beat;
  logic                     axr_line_done;

  // Data packet sequencer
  logic                     done_q_valid;
  rd_id_t                   done_q_id;
  logic      [   RD_ID_W:0] done_q_count;
  logic                     pkt_active_r;
  rd_id_t                   pkt_id_r;
  beat_t                    pkt_beat_r;
  logic                     beat_issue;
  logic                     pkt_done;

  // Slot allocation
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

  assign o_ready = rd_free_any && ar_q_ready;

  cz_ram_1r1w #(
      .WIDTH($bits(rd_meta_t)),
      .DEPTH(RD_SLOTS)
  ) u_rd_meta (
      .i_clk  (i_clk),
      .i_re   (i_start),
      .i_raddr(done_q_id),
      .o_rdata(o_meta),
      .i_we   (i_alloc),
      .i_waddr(rd_free_id),
      .i_wdata(i_meta)
  );

  // AR queue
  // The queues' counts and the done queue's ready are left open. The done
  // queue has room for every read slot.
  // verilator lint_off PINCONNECTEMPTY
  assign ar_in = '{id: AXI_ID_W'(rd_free_id), line: i_meta.line};

  cz_fifo #(
      .WIDTH($bits(ax_entry_t)),
      .DEPTH(LINE_Q_DEPTH)
  ) u_ar_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_alloc),
      .o_ready(ar_q_ready),
      .i_data (ar_in),
      .o_valid(ar_q_valid),
      .i_ready(i_ar_ready),
      .o_data (ar_head),
      .o_count()
  );

  assign o_ar_valid = ar_q_valid;
  assign o_ar = line_burst(ar_head);

  // Read data intake
  // Every read slot owns four buffer words from its AR on, so read data is
  // always accepted. A beat is registered at the port before its count is
  // looked up, to keep the input path short.
  assign o_axr_ready = 1'b1;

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
      .o_rdata(o_data),
      .i_we   (axr_take),
      .i_waddr({axr_id, axr_beat}),
      .i_wdata(axr_r.data)
  );

  // Slot state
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
      if (i_alloc) begin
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

  // Complete lines, oldest first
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
      .i_ready(i_start),
      .o_data (done_q_id),
      .o_count(done_q_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_done_valid = done_q_valid;
  assign o_done_err = rd_err_r[done_q_id];

  // Data packet sequencer
  assign beat_issue = i_out_free && pkt_active_r;
  assign pkt_done = beat_issue && pkt_beat_r == BEAT_LAST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_active_r <= 1'b0;
      pkt_id_r <= '0;
      pkt_beat_r <= '0;
    end else begin
      if (i_start) begin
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

  assign o_active = pkt_active_r;
  assign o_beat   = beat_issue;
  assign o_last   = pkt_done;

  // Valid held until ready, payload stable
  // verilog_format: off
  a_ar_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(o_ar));
  // verilog_format: on

  // IDs unique among outstanding reads
  a_rd_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !rd_busy_r[rd_free_id]);
  a_ar_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ar_valid |-> rd_busy_r[o_ar.id] && rd_beat_r[o_ar.id] == '0);
  a_axr_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      axr_valid_r |-> rd_busy_r[axr_id] && !(pkt_active_r && pkt_id_r == axr_id));
  a_axr_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      axr_valid_r |-> axr_r.last == (axr_beat == BEAT_LAST));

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

endmodule
