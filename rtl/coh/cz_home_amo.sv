// AMO execution of the home slice. The tracker file offers one AMO whose
// line and operand are in its line buffer. We register the choice, read the
// target beat and the operand into a second register, run the three-stage
// AMO unit, and write the merged beat back with the old value in the side
// field, where the AmoResult picks it up. One AMO can start every cycle.
module cz_home_amo
  import cz_pkg::*;
  import cz_home_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Choice from the trackers
    input  logic                     i_valid,
    // Only the tracker, operation fields and buffer of the request are used.
    // verilator lint_off UNUSEDSIGNAL
    input  pipe_req_t                i_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     o_take,
    // Line buffer read
    output buf_idx_t                 o_rd_buf,
    output logic        [BEAT_W-1:0] o_rd_beat,
    input  cz_payload_t              i_rd_data,
    input  logic        [SIDE_W-1:0] i_rd_side,
    // Write back
    output logic                     o_wr_valid,
    output buf_idx_t                 o_wr_buf,
    output logic        [BEAT_W-1:0] o_wr_beat,
    output cz_payload_t              o_wr_data,
    output logic        [SIDE_W-1:0] o_wr_side,
    output trk_idx_t                 o_done_trk
);

  localparam int unsigned TAG_W = TRK_IDX_W + BUF_IDX_W + BEAT_W;

  typedef struct packed {
    trk_idx_t          trk;
    buf_idx_t          buf_idx;
    logic [BEAT_W-1:0] beat;
  } tag_t;

  // Chosen AMO
  logic          pick_valid_r;
  tag_t          pick_tag_r;
  cz_amo_e       pick_op_r;
  logic          pick_dw_r;
  logic    [3:0] pick_byte_r;

  assign o_take = i_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      pick_tag_r  <= '{trk: i_req.trk, buf_idx: i_req.buf_idx, beat: i_req.offset[5:4]};
      pick_op_r   <= i_req.amo_op;
      pick_dw_r   <= i_req.amo_dw;
      pick_byte_r <= i_req.offset[3:0];
    end
  end

  // Beat and operand read
  logic                     in_valid_r;
  tag_t                     in_tag_r;
  cz_amo_e                  in_op_r;
  logic                     in_dw_r;
  logic        [       3:0] in_byte_r;
  logic        [SIDE_W-1:0] in_operand_r;
  cz_payload_t              in_beat_r;

  assign o_rd_buf  = pick_tag_r.buf_idx;
  assign o_rd_beat = pick_tag_r.beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= pick_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid_r) begin
      in_tag_r     <= pick_tag_r;
      in_op_r      <= pick_op_r;
      in_dw_r      <= pick_dw_r;
      in_byte_r    <= pick_byte_r;
      in_operand_r <= i_rd_side;
      in_beat_r    <= i_rd_data;
    end
  end

  // Arithmetic
  logic             out_valid;
  logic [TAG_W-1:0] out_tag;
  tag_t             done_tag;

  cz_amo #(
      .TAG_W(TAG_W)
  ) u_amo (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (in_valid_r),
      .i_op     (in_op_r),
      .i_dw     (in_dw_r),
      .i_byte   (in_byte_r),
      .i_operand(in_operand_r),
      .i_beat   (in_beat_r),
      .i_tag    (in_tag_r),
      .o_valid  (out_valid),
      .o_tag    (out_tag),
      .o_beat   (o_wr_data),
      .o_old    (o_wr_side)
  );

  assign done_tag   = tag_t'(out_tag);
  assign o_wr_valid = out_valid;
  assign o_wr_buf   = done_tag.buf_idx;
  assign o_wr_beat  = done_tag.beat;
  assign o_done_trk = done_tag.trk;

  a_result_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && in_valid_r |-> ##AMO_LATENCY out_valid && tag_t'(out_tag) == $past(
      in_tag_r, AMO_LATENCY
  ));

endmodule
