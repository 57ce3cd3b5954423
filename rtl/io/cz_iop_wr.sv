// Write side of the I/O port. Each line run of a write burst takes one of
// eight entries with its own line buffer and byte mask, filled from W in
// burst order. A filled entry is sent as WriteLine or WritePartial once every
// older entry of its AWID has its WriteDone, and B is answered from the last
// entry of a burst after the older bursts of its ID have been answered.
module cz_iop_wr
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

    // Line runs from the splitter
    input  logic      i_desc_valid,
    output logic      o_desc_ready,
    input  iop_desc_t i_desc,

    // AXI write data and response
    input  logic      i_w_valid,
    output logic      o_w_ready,
    // Beats are counted from AWLEN, so WLAST is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cz_axi_w_t i_w,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_b_valid,
    input  logic      i_b_ready,
    output cz_axi_b_t o_b,

    // Write packets to the transmit stage
    output logic               o_q_valid,
    input  logic               i_q_take,
    output cz_hdr_t            o_q_hdr,
    output iop_idx_t           o_q_idx,
    input  iop_idx_t           i_read_idx,
    input  chunk_t             i_read_chunk,
    output cz_payload_t        o_read_data,
    output logic        [63:0] o_read_mask,

    // WriteDone from the receive stage
    output logic     [IOP_WRITES-1:0] o_wait_done,
    input  logic                      i_done_valid,
    input  iop_idx_t                  i_done_entry,
    input  logic                      i_done_err
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  typedef logic [IOP_WRITES-1:0] entry_mask_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;

  // Entry state
  entry_mask_t           valid_r;
  entry_mask_t           filled_r;
  entry_mask_t           issued_r;
  entry_mask_t           done_r;
  entry_mask_t           err_r;
  entry_mask_t           dep_r        [IOP_WRITES];
  iop_desc_t             desc_r       [IOP_WRITES];
  cz_node_t              home_r       [IOP_WRITES];
  cz_unit_e              home_unit_r  [IOP_WRITES];
  logic                  alloc_remote;
  byte_mask_t            mask_r       [IOP_WRITES];
  logic        [    7:0] data_r       [IOP_WRITES] [LINE_BYTES];
  logic        [IDS-1:0] burst_err_r;

  // Allocation and release
  entry_mask_t           alloc_onehot;
  iop_idx_t              alloc_idx;
  logic                  alloc;
  entry_mask_t           same_id;
  entry_mask_t           release_mask;
  entry_mask_t           older_done;

  // Fill order: an entry's run, or the continuation of a split entry
  typedef struct packed {
    iop_idx_t    idx;
    iop_offset_t offset;
    logic [7:0]  beats;
    logic        cont;
  } fill_t;

  localparam int unsigned FILL_DEPTH = 2 * IOP_WRITES;

  logic                                   fill_push;
  fill_t                                  fill_in;
  logic                                   fill_valid;
  fill_t                                  fill_head;
  logic                                   fill_pop;
  logic                                   fill_ready;
  // The queue's count is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_mask_t                            wait_cont_r;
  iop_idx_t                               split_idx_r;
  logic                                   w_cont_r;

  // W stage
  logic                                   w_active_r;
  iop_idx_t                               w_idx_r;
  iop_offset_t                            w_offset_r;
  logic        [                     7:0] w_left_r;
  logic        [                     2:0] w_size_r;
  iop_offset_t                            w_wrap_r;
  logic                                   w_bad_r;
  logic                                   w_take;
  logic                                   w_finish;
  lanes_t                                 w_lanes;
  chunk_t                                 w_chunk;

  // Completion
  entry_mask_t                            bad_done;
  entry_mask_t                            write_done;
  entry_mask_t                            done_now;
  entry_mask_t                            done_err;

  // Issue
  entry_mask_t                            q_want;
  // The arbiters' one-hot grants are not needed beside their indices.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_mask_t                            q_grant;
  entry_mask_t                            b_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  iop_idx_t                               q_idx;
  logic                                   q_any;
  logic                                   q_full;
  logic                                   q_load;
  logic                                   q_valid_r;
  iop_idx_t                               q_idx_r;
  cz_hdr_t                                q_hdr_r;

  // B
  entry_mask_t                            b_want;
  iop_idx_t                               b_idx;
  logic                                   b_any;
  logic                                   b_load;
  logic                                   b_valid_r;
  cz_axi_b_t                              b_r;

  // Allocation: the lowest free entry
  always_comb begin
    alloc_onehot = '0;
    alloc_idx = '0;
    for (int i = IOP_WRITES - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        alloc_onehot = entry_mask_t'(1) << i;
        alloc_idx = iop_idx_t'(i);
      end
    end
  end

  // A continuation takes no entry; it goes back to the burst's first one
  assign o_desc_ready = i_rst_n && fill_ready && (i_desc.cont || valid_r != '1);
  assign alloc = i_desc_valid && o_desc_ready && !i_desc.cont;

  always_comb begin
    for (int i = 0; i < IOP_WRITES; i++) begin
      same_id[i] = valid_r[i] && !release_mask[i] && desc_r[i].id == i_desc.id;
    end
  end

  // A line that is not a burst's last is released at its WriteDone; the
  // last one holds its entry until B is taken into the output register.
  always_comb begin
    release_mask = '0;
    for (int i = 0; i < IOP_WRITES; i++) begin
      release_mask[i] = valid_r[i] && done_r[i] && !desc_r[i].last;
    end
    if (b_load) begin
      release_mask[b_idx] = 1'b1;
    end
  end

  // Every older entry of the ID has its WriteDone
  always_comb begin
    for (int i = 0; i < IOP_WRITES; i++) begin
      older_done[i] = (dep_r[i] & ~done_r) == '0;
    end
  end

  // Fill order. Each entry has at most two runs queued, so the queue never
  // refuses one.
  assign fill_push = i_desc_valid && o_desc_ready;
  always_comb begin
    fill_in.idx = i_desc.cont ? split_idx_r : alloc_idx;
    fill_in.offset = i_desc.offset;
    fill_in.beats = i_desc.beats;
    fill_in.cont = i_desc.cont;
  end

  always_ff @(posedge i_clk) begin
    if (alloc && i_desc.split) begin
      split_idx_r <= alloc_idx;
    end
  end

  cz_fifo #(
      .WIDTH($bits(fill_t)),
      .DEPTH(FILL_DEPTH)
  ) u_fill (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fill_push),
      .o_ready(fill_ready),
      .i_data (fill_in),
      .o_valid(fill_valid),
      .i_ready(fill_pop),
      .o_data (fill_head),
      .o_count(fill_count)
  );

  // W stage
  assign o_w_ready = w_active_r;
  assign w_take = i_w_valid && o_w_ready;
  assign w_finish = w_take && w_left_r == '0;
  assign fill_pop = fill_valid && (!w_active_r || w_finish);
  assign w_lanes = w_bad_r ? '0 : iop_lanes(w_offset_r, w_size_r) & i_w.strb;
  assign w_chunk = w_offset_r[OFFSET_W-1-:CHUNK_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r <= 1'b0;
    end else if (fill_pop) begin
      w_active_r <= 1'b1;
    end else if (w_finish) begin
      w_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_pop) begin
      w_idx_r <= fill_head.idx;
      w_offset_r <= fill_head.offset;
      w_left_r <= fill_head.beats;
      w_size_r <= desc_r[fill_head.idx].size;
      w_wrap_r <= desc_r[fill_head.idx].wrap;
      w_bad_r <= desc_r[fill_head.idx].bad;
      w_cont_r <= fill_head.cont;
    end else if (w_take) begin
      w_offset_r <= iop_next_offset(w_offset_r, w_size_r, w_wrap_r);
      w_left_r   <= w_left_r - 1'b1;
    end
  end

  // Line buffers
  always_ff @(posedge i_clk) begin
    if (w_take) begin
      for (int b = 0; b < LANES; b++) begin
        if (w_lanes[b]) begin
          data_r[w_idx_r][{w_chunk, 4'(b)}] <= i_w.data[8*b+:8];
        end
      end
    end
  end

  // Completion: a write at its WriteDone, an unsupported burst once its
  // beats are drained and the older writes of its ID are done
  always_comb begin
    for (int i = 0; i < IOP_WRITES; i++) begin
      bad_done[i] = valid_r[i] && desc_r[i].bad && filled_r[i] && !done_r[i] && older_done[i];
    end
    write_done = i_done_valid ? entry_mask_t'(1) << i_done_entry : '0;
    done_now   = bad_done | write_done;
    done_err   = bad_done | (i_done_valid && i_done_err ? write_done : '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      filled_r <= '0;
      wait_cont_r <= '0;
      issued_r <= '0;
      done_r <= '0;
      err_r <= '0;
      burst_err_r <= '0;
      for (int i = 0; i < IOP_WRITES; i++) begin
        dep_r[i]  <= '0;
        mask_r[i] <= '0;
      end
    end else begin
      valid_r <= (valid_r & ~release_mask) | (alloc ? alloc_onehot : '0);
      done_r  <= done_r | done_now;
      for (int i = 0; i < IOP_WRITES; i++) begin
        dep_r[i] <= dep_r[i] & ~release_mask;
      end
      if (alloc) begin
        filled_r[alloc_idx] <= 1'b0;
        wait_cont_r[alloc_idx] <= i_desc.split;
        issued_r[alloc_idx] <= 1'b0;
        done_r[alloc_idx] <= 1'b0;
        err_r[alloc_idx] <= 1'b0;
        dep_r[alloc_idx] <= same_id;
        mask_r[alloc_idx] <= '0;
      end
      // A split entry is filled by its continuation
      if (w_finish && (!wait_cont_r[w_idx_r] || w_cont_r)) begin
        filled_r[w_idx_r] <= 1'b1;
      end
      if (w_take) begin
        mask_r[w_idx_r][w_chunk*LANES+:LANES] <= mask_r[w_idx_r][w_chunk*LANES+:LANES] | w_lanes;
      end
      if (q_load) begin
        issued_r[q_idx] <= 1'b1;
      end

      // The response of a burst is SLVERR when any of its lines failed. The
      // lines of one ID complete in order, so one bit per ID collects them.
      for (int i = 0; i < IOP_WRITES; i++) begin
        if (done_now[i]) begin
          if (desc_r[i].last) begin
            err_r[i] <= burst_err_r[desc_r[i].id] || done_err[i];
            burst_err_r[desc_r[i].id] <= 1'b0;
          end else if (done_err[i]) begin
            burst_err_r[desc_r[i].id] <= 1'b1;
          end
        end
      end
    end
  end

  // A remote line's home is the proxy home
  assign alloc_remote = cz_sock_pkg::cz_sock_remote(i_desc.line, i_sock_mask, i_socket);

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      desc_r[alloc_idx] <= i_desc;
      home_r[alloc_idx] <= alloc_remote ? i_sock_node : cz_node_t'(i_remap[cz_fold6(i_desc.line)]);
      home_unit_r[alloc_idx] <= alloc_remote ? UNIT_SOCK_HOME : UNIT_HOME;
    end
  end

  assign o_wait_done = valid_r & issued_r & ~done_r;

  // Issue
  always_comb begin
    for (int i = 0; i < IOP_WRITES; i++) begin
      q_want[i] = valid_r[i] && filled_r[i] && !issued_r[i] && !desc_r[i].bad && older_done[i];
    end
  end

  cz_rr_arb #(
      .N(IOP_WRITES)
  ) u_q_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (q_want),
      .i_advance  (q_load),
      .o_grant    (q_grant),
      .o_grant_idx(q_idx),
      .o_valid    (q_any)
  );

  // The chosen header waits in a register for the request stream
  assign q_full = &mask_r[q_idx];
  assign q_load = q_any && (!q_valid_r || i_q_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
    end else if (q_load) begin
      q_valid_r <= 1'b1;
    end else if (i_q_take) begin
      q_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_load) begin
      q_idx_r <= q_idx;
      q_hdr_r <= '0;
      q_hdr_r.dst <= home_r[q_idx];
      q_hdr_r.msg <= q_full ? MSG_WRITELINE : MSG_WRITEPARTIAL;
      q_hdr_r.dunit <= home_unit_r[q_idx];
      q_hdr_r.runit <= UNIT_IOP;
      q_hdr_r.txn <= TXN_WRITE_BASE | TXN_W'(q_idx);
      q_hdr_r.line <= desc_r[q_idx].line;
      q_hdr_r.req <= i_node;
      q_hdr_r.partial <= !q_full;
    end
  end

  assign o_q_valid = q_valid_r;
  assign o_q_idx   = q_idx_r;
  assign o_q_hdr   = q_hdr_r;

  // Packet data read port
  always_comb begin
    for (int b = 0; b < LANES; b++) begin
      o_read_data[8*b+:8] = data_r[i_read_idx][{i_read_chunk, 4'(b)}];
    end
  end
  assign o_read_mask = mask_r[i_read_idx];

  // B in order per ID
  always_comb begin
    for (int i = 0; i < IOP_WRITES; i++) begin
      b_want[i] = valid_r[i] && done_r[i] && desc_r[i].last && dep_r[i] == '0;
    end
  end

  cz_rr_arb #(
      .N(IOP_WRITES)
  ) u_b_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (b_want),
      .i_advance  (b_load),
      .o_grant    (b_grant),
      .o_grant_idx(b_idx),
      .o_valid    (b_any)
  );

  assign b_load = b_any && (!b_valid_r || i_b_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (b_load) begin
      b_valid_r <= 1'b1;
    end else if (i_b_ready) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_r.id   <= desc_r[b_idx].id;
      b_r.resp <= err_r[b_idx] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign o_b_valid = b_valid_r;
  assign o_b = b_r;

  // Assertions
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_b_valid && !i_b_ready |=> o_b_valid && $stable(
      o_b
  ));
  a_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_done_valid |-> o_wait_done[i_done_entry]);
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> fill_ready);
  a_cont_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_desc_valid && i_desc.cont |-> valid_r[split_idx_r] && wait_cont_r[split_idx_r]);
  a_no_self_dep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && alloc |-> (same_id & alloc_onehot) == '0);
  a_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && q_load |-> older_done[q_idx] && filled_r[q_idx]);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_desc_ready);

endmodule
