// Write path of the memory bridge. Each MemWrite takes the lowest free of 16
// write slots, whose number is its AWID, and its beats stream onto W while
// the slot keeps the fields of its MemWriteAck. A write to a line that still
// has a slot in use is refused until that slot's B has been answered, so
// writes to one line reach memory in order.
module cz_mem_wr
  import cz_pkg::*;
  import cz_mem_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_alloc,
    input  wr_meta_t   i_meta,
    output logic       o_ready,
    input  logic       i_beat_valid,
    output logic       o_beat_ready,
    input  cz_axi_w_t  i_beat,
    output logic       o_aw_valid,
    input  logic       i_aw_ready,
    output cz_axi_ax_t o_aw,
    output logic       o_w_valid,
    input  logic       i_w_ready,
    output cz_axi_w_t  o_w,
    input  logic       i_b_valid,
    output logic       o_b_ready,
    input  cz_axi_b_t  i_b,
    output logic       o_ack_valid,
    input  logic       i_ack_start,
    output logic       o_ack_err,
    output wr_meta_t   o_ack_meta
);

  typedef struct packed {
    wr_id_t id;
    logic   err;
  } b_entry_t;

  // Write slots
  logic      [WR_SLOTS-1:0] wr_busy_r;
  wr_meta_t                 wr_meta_r   [WR_SLOTS];
  logic      [WR_SLOTS-1:0] wr_hit;
  logic                     wr_conflict;
  logic                     wr_free_any;
  wr_id_t                   wr_free_id;

  // AXI queues
  ax_entry_t                aw_in;
  ax_entry_t                aw_head;
  logic                     aw_q_ready;
  logic                     aw_q_valid;
  logic                     w_q_valid;
  b_entry_t                 b_in;
  b_entry_t                 b_head;
  logic                     b_q_ready;
  logic                     b_q_valid;

  // Slot allocation and same-line check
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
      wr_hit[i] = wr_busy_r[i] && wr_meta_r[i].line == i_meta.line;
    end
  end

  assign wr_conflict = |wr_hit;
  assign o_ready = wr_free_any && !wr_conflict && aw_q_ready;

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      wr_meta_r[wr_free_id] <= i_meta;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r <= '0;
    end else begin
      if (i_ack_start) begin
        wr_busy_r[b_head.id] <= 1'b0;
      end
      if (i_alloc) begin
        wr_busy_r[wr_free_id] <= 1'b1;
      end
    end
  end

  // AW queue
  // The queues' counts are not needed.
  // verilator lint_off PINCONNECTEMPTY
  assign aw_in = '{id: AXI_ID_W'(wr_free_id), line: i_meta.line};

  cz_fifo #(
      .WIDTH($bits(ax_entry_t)),
      .DEPTH(LINE_Q_DEPTH)
  ) u_aw_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_alloc),
      .o_ready(aw_q_ready),
      .i_data (aw_in),
      .o_valid(aw_q_valid),
      .i_ready(i_aw_ready),
      .o_data (aw_head),
      .o_count()
  );

  assign o_aw_valid = aw_q_valid;
  assign o_aw = line_burst(aw_head);

  // W queue
  cz_fifo #(
      .WIDTH($bits(cz_axi_w_t)),
      .DEPTH(BEAT_Q_DEPTH)
  ) u_w_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .o_ready(o_beat_ready),
      .i_data (i_beat),
      .o_valid(w_q_valid),
      .i_ready(i_w_ready),
      .o_data (o_w),
      .o_count()
  );

  assign o_w_valid = w_q_valid;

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
      .i_ready(i_ack_start),
      .o_data (b_head),
      .o_count()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign o_b_ready   = b_q_ready;

  // Acknowledgement of the oldest B
  assign o_ack_valid = b_q_valid;
  assign o_ack_err   = b_head.err;
  assign o_ack_meta  = wr_meta_r[b_head.id];

  // Valid held until ready, payload stable
  // verilog_format: off
  property p_hold(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && valid && !ready |=> valid && $stable(payload);
  endproperty
  // verilog_format: on

  a_aw_hold :
  assert property (p_hold(o_aw_valid, i_aw_ready, o_aw));
  a_w_hold :
  assert property (p_hold(o_w_valid, i_w_ready, o_w));

  // IDs unique among outstanding writes
  a_wr_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc |-> !wr_busy_r[wr_free_id] && !wr_conflict);
  a_aw_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> o_aw.id < AXI_ID_W'(WR_SLOTS) && wr_busy_r[o_aw.id[WR_ID_W-1:0]]);
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_b_valid |-> i_b.id < AXI_ID_W'(WR_SLOTS) && wr_busy_r[i_b.id[WR_ID_W-1:0]]);

  // One slot per line
  for (genvar i = 0; i < WR_SLOTS; i++) begin : g_wr_line_unique
    for (genvar j = i + 1; j < WR_SLOTS; j++) begin : g_pair
      a_line_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(wr_busy_r[i] && wr_busy_r[j] && wr_meta_r[i].line == wr_meta_r[j].line));
    end
  end

endmodule
