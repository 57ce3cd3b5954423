// Burst splitter of one address channel of the I/O port. Bursts wait in a
// two-entry queue, and the head burst is cut into runs of beats that fall in
// one line, one run a cycle. An unsupported burst becomes a single run marked
// bad that carries its whole beat count. With MERGE_WRAP, the run that brings
// a WRAP burst back to its first line is marked as a continuation of the
// first run, and with CONT_ENTRY that continuation takes an entry of its own.
module cz_iop_split
  import cz_pkg::*;
  import cz_iop_pkg::*;
#(
    parameter bit MERGE_WRAP = 1'b0,
    parameter bit CONT_ENTRY = 1'b0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_ax_valid,
    output logic       o_ax_ready,
    input  cz_axi_ax_t i_ax,
    output logic       o_desc_valid,
    input  logic       i_desc_ready,
    output iop_desc_t  o_desc
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned LINE_INDEX_W = 12 - OFFSET_W;

  typedef logic [LINE_INDEX_W-1:0] line_index_t;

  // Burst queue
  logic                                    queue_ready;
  logic                                    head_valid;
  logic                                    head_pop;
  // LOCK, CACHE and PROT do not change how a burst is served.
  /* verilator lint_off UNUSEDSIGNAL */
  cz_axi_ax_t                              head;
  /* verilator lint_on UNUSEDSIGNAL */
  // The queue's count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Head burst decode
  logic                                    head_size_ok;
  logic                                    head_wrap_len_ok;
  logic                                    head_aligned;
  logic                                    head_bad;
  logic        [                      3:0] head_wrap_log;
  logic        [                      3:0] head_container_log;
  logic                                    head_single;
  iop_offset_t                             head_wrap;
  line_index_t                             head_line_step;
  iop_offset_t                             head_step;
  logic        [               OFFSET_W:0] head_room;

  // Burst state
  logic                                    busy_r;
  logic        [             AXI_ID_W-1:0] id_r;
  cz_line_t                                line_r;
  iop_offset_t                             offset_r;
  logic        [                      2:0] size_r;
  logic        [                      7:0] left_r;
  logic                                    single_r;
  logic                                    split_r;
  logic                                    first_r;
  line_index_t                             start_index_r;
  logic                                    head_split;
  logic                                    run_cont;
  logic                                    bad_r;
  iop_offset_t                             wrap_r;
  line_index_t                             line_step_r;
  logic        [                      7:0] room_r;

  // Current run
  logic        [                      7:0] run_beats;
  logic                                    run_last;
  logic                                    take;
  logic                                    load;
  line_index_t                             next_index;

  cz_fifo #(
      .WIDTH($bits(cz_axi_ax_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ax_valid && i_rst_n),
      .o_ready(queue_ready),
      .i_data (i_ax),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head),
      .o_count(queue_count)
  );

  assign o_ax_ready = queue_ready;

  // Burst decode
  // A WRAP container is (len+1) << size bytes; a container of at most one
  // line is walked as one run, a larger one line by line.
  always_comb begin
    head_size_ok = head.size <= 3'(MAX_SIZE);
    unique case (head.len)
      8'd1: head_wrap_log = 4'd1;
      8'd3: head_wrap_log = 4'd2;
      8'd7: head_wrap_log = 4'd3;
      8'd15: head_wrap_log = 4'd4;
      default: head_wrap_log = 4'd0;
    endcase
    head_wrap_len_ok = head_wrap_log != '0;
    head_aligned = (head.addr[3:0] & 4'((16'd1 << head.size) - 1'b1)) == '0;
    head_bad = !head_size_ok || (head.burst != AXI_BURST_INCR && head.burst != AXI_BURST_WRAP)
        || (head.burst == AXI_BURST_WRAP && (!head_wrap_len_ok || !head_aligned));
    head_container_log = head_wrap_log + 4'(head.size);
    head_single = head_bad || (head.burst == AXI_BURST_WRAP && head_container_log <= 4'(OFFSET_W));
    head_wrap = '1;
    head_line_step = '1;
    if (head.burst == AXI_BURST_WRAP && !head_bad) begin
      if (head_container_log <= 4'(OFFSET_W)) begin
        head_wrap = iop_offset_t'((7'd1 << head_container_log) - 1'b1);
      end else begin
        head_line_step = line_index_t'((7'd1 << (head_container_log - 4'(OFFSET_W))) - 1'b1);
      end
    end
  end

  // Beats that fit in the rest of the first line, minus one. Later lines
  // start at offset zero. The count is kept in a register so that the run
  // choice is only a compare.
  assign head_step = iop_offset_t'(1) << head.size;
  assign head_room = (OFFSET_W + 1)'(LINE_BYTES)
      - {1'b0, head.addr[OFFSET_W-1:0] & ~(head_step - 1'b1)};

  // A WRAP burst over several lines that starts inside a line
  assign head_split = MERGE_WRAP && !head_single && head.burst == AXI_BURST_WRAP
      && head.addr[OFFSET_W-1:0] != '0;

  // Run of the current line
  assign run_beats = (single_r || room_r >= left_r) ? left_r : room_r;
  assign run_last = run_beats == left_r;
  assign run_cont = split_r && !first_r && line_r[LINE_INDEX_W-1:0] == start_index_r;

  assign o_desc_valid = busy_r;
  always_comb begin
    o_desc = '0;
    o_desc.id = id_r;
    o_desc.line = line_r;
    o_desc.offset = offset_r;
    o_desc.size = size_r;
    o_desc.wrap = wrap_r;
    o_desc.beats = run_beats;
    // A continuation that takes no entry leaves the burst's last entry to the
    // run before it.
    o_desc.last = run_last || (!CONT_ENTRY && split_r && !first_r && next_index == start_index_r);
    o_desc.bad = bad_r;
    o_desc.split = split_r && first_r;
    o_desc.cont = run_cont;
  end

  assign take = busy_r && i_desc_ready;
  assign load = head_valid && (!busy_r || (take && run_last));
  assign head_pop = load;

  // The line index inside the 4 KB page advances under the step mask, so an
  // INCR burst stays in its page and a WRAP burst in its container.
  assign next_index = (line_r[LINE_INDEX_W-1:0] & ~line_step_r)
      | ((line_r[LINE_INDEX_W-1:0] + 1'b1) & line_step_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (load) begin
      busy_r <= 1'b1;
    end else if (take && run_last) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      id_r <= head.id;
      line_r <= head.addr[PADDR_W-1:OFFSET_W];
      offset_r <= head_bad ? '0 : head.addr[OFFSET_W-1:0];
      size_r <= head_bad ? '0 : head.size;
      left_r <= head.len;
      single_r <= head_single;
      bad_r <= head_bad;
      wrap_r <= head_wrap;
      line_step_r <= head_line_step;
      room_r <= 8'(head_room >> head.size) - 1'b1;
      split_r <= head_split;
      first_r <= 1'b1;
      start_index_r <= head.addr[OFFSET_W+:LINE_INDEX_W];
    end else if (take) begin
      first_r <= 1'b0;
      line_r[LINE_INDEX_W-1:0] <= next_index;
      offset_r <= '0;
      left_r <= left_r - run_beats - 1'b1;
      room_r <= 8'(LINE_BYTES >> size_r) - 1'b1;
    end
  end

  // Assertions
  a_desc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_desc_valid && !i_desc_ready |=> o_desc_valid && $stable(
      o_desc
  ));
  a_run_in_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_desc_valid && !single_r |-> 32'(run_beats) < 32'(LINE_BYTES) >> size_r);
  a_cont_is_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_desc_valid && run_cont |-> run_last && offset_r == '0);

endmodule
