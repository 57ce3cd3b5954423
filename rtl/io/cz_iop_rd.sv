// Read side of the I/O port. Each line run of a read burst takes one of
// eight entries, which sends a ReadOnce to the line's home, keeps the Data in
// its own line buffer, answers it with Unblock and then plays its beats out
// on R. The run that brings a WRAP burst back to its first line sends no
// ReadOnce and plays from the first run's buffer, which is held for it. An
// entry depends on every older entry of its ARID that has not finished its
// beats, so R keeps AXI order per ID while IDs overtake.
module cz_iop_rd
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

    // ReadOnce to the transmit stage
    output logic    o_q_valid,
    input  logic    i_q_ready,
    output cz_hdr_t o_q_hdr,

    // Data from the receive stage
    output logic        [IOP_READS-1:0] o_wait_data,
    input  logic                        i_data_head,
    input  iop_idx_t                    i_data_entry,
    // Only the error bit and the tracker number are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  cz_hdr_t                     i_data_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_data_beat,
    input  chunk_t                      i_data_chunk,
    input  cz_payload_t                 i_data_payload,
    input  logic                        i_data_end,

    // Unblock
    output logic     o_txr_valid,
    input  logic     i_txr_ready,
    output cz_flit_t o_txr_flit,

    // AXI read data
    output logic      o_r_valid,
    input  logic      i_r_ready,
    output cz_axi_r_t o_r
);

  typedef logic [IOP_READS-1:0] entry_mask_t;

  // Entry state
  entry_mask_t             valid_r;
  entry_mask_t             sent_r;
  entry_mask_t             arrived_r;
  entry_mask_t             unblock_r;
  entry_mask_t             err_r;
  entry_mask_t             played_r;
  entry_mask_t             hold_r;
  entry_mask_t             dep_r           [IOP_READS];
  iop_desc_t               desc_r          [IOP_READS];
  cz_node_t                home_r          [IOP_READS];
  cz_unit_e                home_unit_r     [IOP_READS];
  logic                    alloc_remote;
  iop_idx_t                source_r        [IOP_READS];
  logic        [TRK_W-1:0] trk_r           [IOP_READS];
  cz_payload_t             data_r          [IOP_READS] [BEATS_PER_LINE];

  // Allocation
  entry_mask_t             free;
  entry_mask_t             alloc_onehot;
  iop_idx_t                alloc_idx;
  logic                    alloc;
  entry_mask_t             same_id;
  entry_mask_t             release_mask;
  iop_idx_t                split_idx_r;

  // ReadOnce issue
  entry_mask_t             q_want;
  // The arbiters' one-hot grants are not needed beside their indices.
  /* verilator lint_off UNUSEDSIGNAL */
  entry_mask_t             q_grant;
  entry_mask_t             unblock_grant;
  entry_mask_t             r_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  iop_idx_t                q_idx;
  logic                    q_any;
  logic                    q_load;
  logic                    q_valid_r;
  cz_hdr_t                 q_hdr_r;

  // Unblock
  entry_mask_t             unblock_want;
  iop_idx_t                unblock_idx;
  logic                    unblock_any;
  logic                    unblock_load;
  logic                    unblock_valid_r;
  cz_hdr_t                 unblock_hdr;

  // R playback
  entry_mask_t             r_want;
  iop_idx_t                r_pick;
  logic                    r_any;
  logic                    r_start;
  logic                    r_active_r;
  iop_idx_t                r_idx_r;
  iop_idx_t                r_source_r;
  iop_offset_t             r_offset_r;
  logic        [      7:0] r_left_r;
  logic                    r_load;
  logic                    r_out_valid_r;
  cz_axi_r_t               r_out_r;
  logic                    r_finish;
  entry_mask_t             finish_mask;
  // The line, offset and beat count of a playing entry are in r_* registers
  /* verilator lint_off UNUSEDSIGNAL */
  iop_desc_t               r_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocation: the lowest free entry
  assign free = ~valid_r;

  always_comb begin
    alloc_onehot = '0;
    alloc_idx = '0;
    for (int i = IOP_READS - 1; i >= 0; i--) begin
      if (free[i]) begin
        alloc_onehot = entry_mask_t'(1) << i;
        alloc_idx = iop_idx_t'(i);
      end
    end
  end

  assign o_desc_ready = i_rst_n && free != '0;
  assign alloc = i_desc_valid && o_desc_ready;

  // Older entries of the same ID that still have beats to play
  always_comb begin
    for (int i = 0; i < IOP_READS; i++) begin
      same_id[i] = valid_r[i] && !played_r[i] && !finish_mask[i] && desc_r[i].id == i_desc.id;
    end
  end

  // An entry is released once its beats are out and its Unblock has gone.
  // A split entry also waits for its continuation to play from its buffer.
  assign release_mask = valid_r & played_r & ~unblock_r & ~hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      sent_r <= '0;
      arrived_r <= '0;
      unblock_r <= '0;
      err_r <= '0;
      played_r <= '0;
      hold_r <= '0;
      for (int i = 0; i < IOP_READS; i++) begin
        dep_r[i] <= '0;
      end
    end else begin
      valid_r  <= (valid_r & ~release_mask) | (alloc ? alloc_onehot : '0);
      played_r <= (played_r | finish_mask) & ~release_mask;
      if (r_finish && r_desc.cont) begin
        hold_r[r_source_r] <= 1'b0;
      end
      if (alloc) begin
        sent_r[alloc_idx] <= i_desc.bad || i_desc.cont;
        arrived_r[alloc_idx] <= i_desc.bad || i_desc.cont;
        err_r[alloc_idx] <= i_desc.bad;
        played_r[alloc_idx] <= 1'b0;
        hold_r[alloc_idx] <= i_desc.split;
        dep_r[alloc_idx] <= same_id;
      end
      if (q_load) begin
        sent_r[q_idx] <= 1'b1;
      end
      if (i_data_head) begin
        err_r[i_data_entry] <= i_data_hdr.err;
      end
      if (i_data_end) begin
        arrived_r[i_data_entry] <= 1'b1;
        unblock_r[i_data_entry] <= 1'b1;
      end
      if (unblock_load) begin
        unblock_r[unblock_idx] <= 1'b0;
      end
      for (int i = 0; i < IOP_READS; i++) begin
        if (!(alloc && alloc_idx == iop_idx_t'(i))) begin
          dep_r[i] <= dep_r[i] & ~finish_mask;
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
      source_r[alloc_idx] <= i_desc.cont ? split_idx_r : alloc_idx;
    end
    if (alloc && i_desc.split) begin
      split_idx_r <= alloc_idx;
    end
    if (i_data_head) begin
      trk_r[i_data_entry] <= i_data_hdr.trk;
    end
    if (i_data_beat) begin
      data_r[i_data_entry][i_data_chunk] <= i_data_payload;
    end
  end

  assign o_wait_data = valid_r & sent_r & ~arrived_r & ~unblock_r;

  // ReadOnce issue in any order, since R restores the order
  assign q_want = valid_r & ~sent_r;

  cz_rr_arb #(
      .N(IOP_READS)
  ) u_q_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (q_want),
      .i_advance  (q_load),
      .o_grant    (q_grant),
      .o_grant_idx(q_idx),
      .o_valid    (q_any)
  );

  // The chosen header waits in a register, which keeps the arbiter off the
  // request stream's choice path.
  assign q_load = q_any && (!q_valid_r || i_q_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r <= 1'b0;
    end else if (q_load) begin
      q_valid_r <= 1'b1;
    end else if (i_q_ready) begin
      q_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_load) begin
      q_hdr_r <= '0;
      q_hdr_r.dst <= home_r[q_idx];
      q_hdr_r.msg <= MSG_READONCE;
      q_hdr_r.dunit <= home_unit_r[q_idx];
      q_hdr_r.runit <= UNIT_IOP;
      q_hdr_r.txn <= TXN_READ_BASE | TXN_W'(q_idx);
      q_hdr_r.line <= desc_r[q_idx].line;
      q_hdr_r.req <= i_node;
    end
  end

  assign o_q_valid = q_valid_r;
  assign o_q_hdr = q_hdr_r;

  // Unblock to the tracker named in the Data
  assign unblock_want = unblock_r;
  assign unblock_load = unblock_any && (!unblock_valid_r || i_txr_ready);

  cz_rr_arb #(
      .N(IOP_READS)
  ) u_u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (unblock_want),
      .i_advance  (unblock_load),
      .o_grant    (unblock_grant),
      .o_grant_idx(unblock_idx),
      .o_valid    (unblock_any)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unblock_valid_r <= 1'b0;
    end else if (unblock_load) begin
      unblock_valid_r <= 1'b1;
    end else if (i_txr_ready) begin
      unblock_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unblock_load) begin
      unblock_hdr <= '0;
      unblock_hdr.dst <= home_r[unblock_idx];
      unblock_hdr.msg <= MSG_UNBLOCK;
      unblock_hdr.dunit <= home_unit_r[unblock_idx];
      unblock_hdr.trk <= trk_r[unblock_idx];
      unblock_hdr.line <= desc_r[unblock_idx].line;
    end
  end

  assign o_txr_valid = i_rst_n && unblock_valid_r;
  assign o_txr_flit  = '{head: 1'b1, tail: 1'b1, payload: cz_payload_t'(unblock_hdr)};

  // R playback: an entry with its data and no older entry of its ID ahead
  // plays all its beats before the next entry starts.
  always_comb begin
    for (int i = 0; i < IOP_READS; i++) begin
      r_want[i] = valid_r[i] && arrived_r[i] && !played_r[i] && dep_r[i] == '0
          && !(r_active_r && r_idx_r == iop_idx_t'(i));
    end
  end

  cz_rr_arb #(
      .N(IOP_READS)
  ) u_r_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (r_want),
      .i_advance  (r_start),
      .o_grant    (r_grant),
      .o_grant_idx(r_pick),
      .o_valid    (r_any)
  );

  assign r_desc = desc_r[r_idx_r];
  assign r_load = r_active_r && (!r_out_valid_r || i_r_ready);
  assign r_finish = r_load && r_left_r == '0;
  assign r_start = r_any && (!r_active_r || r_finish);
  assign finish_mask = r_finish ? entry_mask_t'(1) << r_idx_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_active_r <= 1'b0;
      r_out_valid_r <= 1'b0;
    end else begin
      if (r_start) begin
        r_active_r <= 1'b1;
      end else if (r_finish) begin
        r_active_r <= 1'b0;
      end
      if (r_load) begin
        r_out_valid_r <= 1'b1;
      end else if (i_r_ready) begin
        r_out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_start) begin
      r_idx_r <= r_pick;
      r_source_r <= source_r[r_pick];
      r_offset_r <= desc_r[r_pick].offset;
      r_left_r <= desc_r[r_pick].beats;
    end else if (r_load) begin
      r_offset_r <= iop_next_offset(r_offset_r, r_desc.size, r_desc.wrap);
      r_left_r   <= r_left_r - 1'b1;
    end
  end

  // A beat carries the 16 bytes of the line that hold its address; a beat
  // with an error carries zero.
  always_ff @(posedge i_clk) begin
    if (r_load) begin
      r_out_r.id   <= r_desc.id;
      r_out_r.data <= err_r[r_source_r] ? '0 : data_r[r_source_r][r_offset_r[OFFSET_W-1-:CHUNK_W]];
      r_out_r.resp <= err_r[r_source_r] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_out_r.last <= r_left_r == '0 && r_desc.last;
    end
  end

  assign o_r_valid = r_out_valid_r;
  assign o_r = r_out_r;

  // Assertions
  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_r_valid && !i_r_ready |=> o_r_valid && $stable(
      o_r
  ));
  a_txr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_txr_valid && !i_txr_ready |=> o_txr_valid && $stable(
      o_txr_flit
  ));
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_data_head |-> o_wait_data[i_data_entry]);
  a_dep_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && r_active_r |-> dep_r[r_idx_r] == '0);
  a_play_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && r_active_r |-> valid_r[r_idx_r] && arrived_r[r_idx_r]);
  a_source_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && r_active_r |-> valid_r[r_source_r] && arrived_r[r_source_r]);
  a_cont_source_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && r_active_r && r_desc.cont |-> hold_r[r_source_r] && r_source_r != r_idx_r);
  a_hold_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n |-> (hold_r & ~valid_r) == '0);
  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_desc_ready && !o_txr_valid);

endmodule
