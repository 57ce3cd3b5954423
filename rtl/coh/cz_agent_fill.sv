// Fill sequencer of the agent. It takes trackers whose fill is ready in
// round-robin order, reads their line from the miss data RAM one beat a cycle
// and hands the beats to the L2 through a small FIFO. A new fill starts
// reading as soon as the previous one has issued its last read, and the
// tracker is told when the last beat of its fill has been accepted.
module cz_agent_fill
  import cz_pkg::*;
  import cz_agent_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Trackers
    input  logic        [AGENT_MSHRS-1:0] i_ready,
    input  cz_fill_e                      i_kind       [AGENT_MSHRS],
    input  cz_line_t                      i_line       [AGENT_MSHRS],
    input  logic        [AGENT_MSHRS-1:0] i_err,
    output logic                          o_start,
    output mshr_id_t                      o_start_id,
    output logic                          o_done,
    output mshr_id_t                      o_done_id,
    // Probe presented to the L2
    input  logic                          i_probe_valid,
    input  cz_line_t                      i_probe_line,
    // Miss data RAM read port
    output logic                          o_ram_re,
    output miss_addr_t                    o_ram_raddr,
    input  cz_payload_t                   i_ram_rdata,
    // L2 fill channel
    output logic                          o_fill_valid,
    input  logic                          i_fill_ready,
    output cz_l2_fill_t                   o_fill
);

  // The issue rule leaves the L2's ready out of the RAM enable path and
  // still sends a beat every cycle, given entries to spare.
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    mshr_id_t    id;
    cz_l2_fill_t fill;
  } beat_entry_t;

  // Issue stage
  logic                          active_r;
  mshr_id_t                      id_r;
  cz_fill_e                      kind_r;
  cz_line_t                      line_r;
  logic                          err_r;
  beat_t                         beat_r;
  logic                          read_r;

  // RAM return stage
  logic                          ret_valid_r;
  beat_entry_t                   ret_r;

  // Selection and output
  // Only the grant index is used
  // verilator lint_off UNUSEDSIGNAL
  logic        [AGENT_MSHRS-1:0] grant;
  // verilator lint_on UNUSEDSIGNAL
  mshr_id_t                      grant_id;
  logic                          grant_valid;
  logic                          start;
  logic                          issue;
  logic                          issue_last;
  logic                          issue_read;
  logic                          room;
  logic                          direct_push;
  logic                          push;
  beat_entry_t                   push_entry;
  beat_entry_t                   direct_entry;
  beat_entry_t                   head;
  logic                          fifo_ready;
  logic                          pop;
  logic        [      CNT_W-1:0] fifo_count;

  // Tracker choice
  cz_rr_arb #(
      .N(AGENT_MSHRS)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ready),
      .i_advance  (start),
      .o_grant    (grant),
      .o_grant_idx(grant_id),
      .o_valid    (grant_valid)
  );

  // A fill waits while a probe of its line is presented
  assign start = grant_valid && (!active_r || issue_last)
      && !(i_probe_valid && i_probe_line == i_line[grant_id]);
  assign o_start = start;
  assign o_start_id = grant_id;

  // Beat issue
  // A beat leaves the issue stage when the FIFO can still take it after the
  // beat in the RAM return stage. A dataless beat also waits for that beat,
  // so the two never reach the FIFO together.
  assign room = fifo_count + CNT_W'(ret_valid_r) < CNT_W'(FIFO_DEPTH);
  assign issue = active_r && room && (read_r || !ret_valid_r);
  assign issue_last = issue && (!fill_is_line(kind_r) || beat_r == BEAT_LAST);
  assign issue_read = issue && read_r;
  assign o_ram_re = issue_read;
  assign o_ram_raddr = miss_addr(id_r, beat_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      beat_r   <= '0;
    end else if (start) begin
      active_r <= 1'b1;
      beat_r   <= '0;
    end else if (issue_last) begin
      active_r <= 1'b0;
    end else if (issue) begin
      beat_r <= beat_r + 1'b1;
    end
  end

  // A one-beat fill without data needs no read. An AMO result that carries
  // data will read beat 0 of its tracker's slot.
  always_ff @(posedge i_clk) begin
    if (start) begin
      id_r <= grant_id;
      kind_r <= i_kind[grant_id];
      line_r <= i_line[grant_id];
      err_r <= i_err[grant_id];
      read_r <= fill_is_line(
          i_kind[grant_id]
      ) || (i_kind[grant_id] == FILL_AMO && !i_err[grant_id]);
    end
  end

  // RAM return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= issue_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_read) begin
      ret_r.id <= id_r;
      ret_r.fill.kind <= kind_r;
      ret_r.fill.line <= line_r;
      ret_r.fill.err <= err_r;
      ret_r.fill.last <= issue_last;
    end
  end

  // FIFO input
  // Read beats enter from the return stage, dataless beats from the issue stage
  assign direct_push = issue && !read_r;

  always_comb begin
    direct_entry.id = id_r;
    direct_entry.fill.kind = kind_r;
    direct_entry.fill.line = line_r;
    direct_entry.fill.data = '0;
    direct_entry.fill.err = err_r;
    direct_entry.fill.last = 1'b1;
    push_entry = ret_r;
    push_entry.fill.data = i_ram_rdata;
    if (direct_push) begin
      push_entry = direct_entry;
    end
  end

  assign push = ret_valid_r || direct_push;

  cz_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(fifo_ready),
      .i_data (push_entry),
      .o_valid(o_fill_valid),
      .i_ready(i_fill_ready),
      .o_data (head),
      .o_count(fifo_count)
  );

  assign pop = o_fill_valid && i_fill_ready;
  assign o_fill = head.fill;
  assign o_done = pop && head.fill.last;
  assign o_done_id = head.id;

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ret_valid_r && direct_push));
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready);
  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_ready[grant_id]);

endmodule
