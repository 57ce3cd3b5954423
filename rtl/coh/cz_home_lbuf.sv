// Line buffers of the home slice: eight lines of data in flops, each with a
// 64-bit side field (byte mask, AMO operand, then the AMO's old value). A
// buffer is bound on demand and filled beat by beat in line order from the
// request or the response stream, and its full bit tells the tracker that
// the line can go out. A partial write merges dirty recall data under its
// mask, and the AMO unit reads and writes back one beat.
// Intake of a data-carrying request takes the lowest free buffer and must
// leave one free; the pipeline takes the highest and may take the last.
module cz_home_lbuf
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    // Proxy home: intake leaves two free, and the link reads give-ups and
    // snoop answers
    parameter bit PROXY = 1'b0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Binding
    output logic                      o_q_avail,
    output buf_idx_t                  o_q_idx,
    input  logic                      i_q_bind,
    output logic                      o_p_avail,
    output buf_idx_t                  o_p_idx,
    input  logic                      i_p_bind,
    input  buf_mask_t                 i_release,
    output logic        [BUF_IDX_W:0] o_free_count,
    // Flits from the request stream: the side field or the next beat
    input  logic                      i_qwr_valid,
    input  logic                      i_qwr_side,
    input  logic                      i_qwr_last,
    input  buf_idx_t                  i_qwr_buf,
    input  cz_payload_t               i_qwr_data,
    // Beats from the response stream, merged under the mask or whole
    input  logic                      i_rwr_start,
    input  buf_idx_t                  i_rwr_start_buf,
    input  logic                      i_rwr_valid,
    input  logic                      i_rwr_merge,
    input  buf_idx_t                  i_rwr_buf,
    input  cz_payload_t               i_rwr_data,
    // AMO beat read and write back
    input  buf_idx_t                  i_amo_rd_buf,
    input  logic        [ BEAT_W-1:0] i_amo_rd_beat,
    output cz_payload_t               o_amo_rd_data,
    output logic        [ SIDE_W-1:0] o_amo_rd_side,
    input  logic                      i_amo_wr_valid,
    input  buf_idx_t                  i_amo_wr_buf,
    input  logic        [ BEAT_W-1:0] i_amo_wr_beat,
    input  cz_payload_t               i_amo_wr_data,
    input  logic        [ SIDE_W-1:0] i_amo_wr_side,
    // Reads for the class F and class R outputs
    input  buf_idx_t                  i_rd_buf,
    input  logic        [ BEAT_W-1:0] i_rd_beat,
    output cz_payload_t               o_rd_data,
    output logic        [ SIDE_W-1:0] o_side_data,
    input  buf_idx_t                  i_rrd_buf,
    input  logic        [ BEAT_W-1:0] i_rrd_beat,
    output cz_payload_t               o_rrd_data,
    output logic        [ SIDE_W-1:0] o_rrd_side,
    input  buf_idx_t                  i_lrd_buf,
    input  logic        [ BEAT_W-1:0] i_lrd_beat,
    output cz_payload_t               o_lrd_data,
    output logic        [ SIDE_W-1:0] o_lrd_side,
    input  buf_idx_t                  i_srd_buf,
    input  logic        [ BEAT_W-1:0] i_srd_beat,
    output cz_payload_t               o_srd_data,
    output buf_mask_t                 o_full,
    output buf_mask_t                 o_loaded
);

  localparam int unsigned BEAT_BYTES = PAYLOAD_W / 8;

  typedef logic [BEAT_W-1:0] beat_t;

  buf_mask_t                                     busy_r;
  buf_mask_t                                     full_r;
  buf_mask_t                                     loaded_r;
  beat_t                                         wr_beat_r  [HOME_LINE_BUFS];
  logic      [BEATS_PER_LINE-1:0][PAYLOAD_W-1:0] data_r     [HOME_LINE_BUFS];
  logic      [        SIDE_W-1:0]                side_r     [HOME_LINE_BUFS];
  buf_mask_t                                     free;
  logic      [       BUF_IDX_W:0]                free_count;
  logic                                          free_any;
  logic                                          free_two;
  buf_idx_t                                      low_idx;
  buf_idx_t                                      high_idx;

  // Free buffers, lowest and highest
  assign free = ~busy_r;

  always_comb begin
    low_idx = '0;
    high_idx = '0;
    free_count = '0;
    for (int i = HOME_LINE_BUFS - 1; i >= 0; i--) begin
      if (free[i]) begin
        low_idx = buf_idx_t'(i);
      end
    end
    for (int i = 0; i < HOME_LINE_BUFS; i++) begin
      if (free[i]) begin
        high_idx = buf_idx_t'(i);
      end
      free_count += (BUF_IDX_W + 1)'(free[i]);
    end
  end

  assign free_any = free != '0;
  assign free_two = free_count >= (BUF_IDX_W + 1)'(2);

  // Intake keeps one buffer back for CopyBack and recall data
  // A proxy home keeps one more, because give-ups hold buffers on the far
  // end's time
  assign o_q_avail = PROXY ? free_count >= (BUF_IDX_W + 1)'(3) : free_two;
  assign o_q_idx = low_idx;
  assign o_p_avail = free_any;
  assign o_p_idx = high_idx;
  assign o_free_count = free_count;

  // Binding state and fill pointers
  // A merge refills a full buffer, so full drops until its last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= '0;
      full_r   <= '0;
      loaded_r <= '0;
      for (int i = 0; i < HOME_LINE_BUFS; i++) begin
        wr_beat_r[i] <= '0;
      end
    end else begin
      busy_r   <= busy_r & ~i_release;
      full_r   <= full_r & ~i_release;
      loaded_r <= loaded_r & ~i_release;
      if (i_q_bind) begin
        busy_r[low_idx] <= 1'b1;
        wr_beat_r[low_idx] <= '0;
      end
      if (i_p_bind) begin
        busy_r[high_idx] <= 1'b1;
        wr_beat_r[high_idx] <= '0;
      end
      if (i_rwr_start) begin
        full_r[i_rwr_start_buf] <= 1'b0;
        wr_beat_r[i_rwr_start_buf] <= '0;
      end
      if (i_qwr_valid && i_qwr_last) begin
        loaded_r[i_qwr_buf] <= 1'b1;
      end
      if (i_qwr_valid && !i_qwr_side) begin
        wr_beat_r[i_qwr_buf] <= wr_beat_r[i_qwr_buf] + 1'b1;
        if (wr_beat_r[i_qwr_buf] == beat_t'(BEATS_PER_LINE - 1)) begin
          full_r[i_qwr_buf] <= 1'b1;
        end
      end
      if (i_rwr_valid) begin
        wr_beat_r[i_rwr_buf] <= wr_beat_r[i_rwr_buf] + 1'b1;
        if (wr_beat_r[i_rwr_buf] == beat_t'(BEATS_PER_LINE - 1)) begin
          full_r[i_rwr_buf] <= 1'b1;
        end
      end
    end
  end

  // Line storage
  logic [BEAT_BYTES-1:0] keep;

  assign keep = i_rwr_merge ? side_r[i_rwr_buf][wr_beat_r[i_rwr_buf]*BEAT_BYTES+:BEAT_BYTES] : '0;

  always_ff @(posedge i_clk) begin
    if (i_qwr_valid && !i_qwr_side) begin
      data_r[i_qwr_buf][wr_beat_r[i_qwr_buf]] <= i_qwr_data;
    end
    if (i_rwr_valid) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (!keep[b]) begin
          data_r[i_rwr_buf][wr_beat_r[i_rwr_buf]][b*8+:8] <= i_rwr_data[b*8+:8];
        end
      end
    end
    if (i_amo_wr_valid) begin
      data_r[i_amo_wr_buf][i_amo_wr_beat] <= i_amo_wr_data;
    end
    if (i_qwr_valid && i_qwr_side) begin
      side_r[i_qwr_buf] <= i_qwr_data[SIDE_W-1:0];
    end
    if (i_amo_wr_valid) begin
      side_r[i_amo_wr_buf] <= i_amo_wr_side;
    end
  end

  assign o_rd_data = data_r[i_rd_buf][i_rd_beat];
  assign o_side_data = side_r[i_rd_buf];
  assign o_rrd_data = data_r[i_rrd_buf][i_rrd_beat];
  assign o_rrd_side = side_r[i_rrd_buf];
  assign o_amo_rd_data = data_r[i_amo_rd_buf][i_amo_rd_beat];
  assign o_amo_rd_side = side_r[i_amo_rd_buf];
  assign o_lrd_data = PROXY ? data_r[i_lrd_buf][i_lrd_beat] : '0;
  assign o_lrd_side = PROXY ? side_r[i_lrd_buf] : '0;
  assign o_srd_data = PROXY ? data_r[i_srd_buf][i_srd_beat] : '0;
  assign o_full = full_r;
  assign o_loaded = loaded_r;

  // Binding rules
  a_q_bind_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_q_bind |-> free_two);
  a_q_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PROXY && i_q_bind |-> free_count >= (BUF_IDX_W + 1)'(3));
  a_p_bind_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p_bind |-> free_any && !(i_q_bind && low_idx == high_idx));
  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~busy_r) == '0);
  a_write_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_qwr_valid || (busy_r[i_qwr_buf] && !full_r[i_qwr_buf] && !loaded_r[i_qwr_buf]))
          && (!i_rwr_valid || (busy_r[i_rwr_buf] && !full_r[i_rwr_buf])));
  a_two_writers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_qwr_valid && i_rwr_valid |-> i_qwr_buf != i_rwr_buf);
  a_merge_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rwr_valid && i_rwr_merge |-> loaded_r[i_rwr_buf]);
  a_amo_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_amo_wr_valid |-> busy_r[i_amo_wr_buf] && full_r[i_amo_wr_buf]
          && !(i_qwr_valid && i_qwr_buf == i_amo_wr_buf)
          && !(i_rwr_valid && i_rwr_buf == i_amo_wr_buf));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_count) <= HOME_LINE_BUFS);

endmodule
