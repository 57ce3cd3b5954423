// Formal environment of one home slice with two tiles and two lines. Tiles 0
// and 1 send only requests that their line state allows, and every response
// answers a message that the home sent, from the node that was asked. The
// properties watch the home's outgoing headers.
module cz_home_prop_fv #(
    parameter int unsigned K = 2,
    parameter int unsigned DIR_SETS = 4,
    parameter int unsigned SLOTS = 8,
    // AMOs from the tiles, for a home that has the AMO unit
    parameter bit AMO_ON = 1'b1,
    // Start from any directory that the entries' own rules allow, instead
    // of the empty directory of the init sweep
    parameter bit FREE_START = 1'b1
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic [63:0]                              i_live,
    input  logic                                     i_q_go,
    input  logic                                     i_q_tile,
    input  logic                                     i_q_line,
    input  logic [ 2:0]                              i_q_kind,
    input  logic                                     i_r_go,
    input  logic [ 2:0]                              i_r_slot,
    input  logic                                     i_dirty,
    input  logic                                     i_drop,
    input  logic                                     i_drop_tile,
    input  logic                                     i_drop_line,
    input  logic                                     i_txf_ready,
    input  logic                                     i_txr_ready,
    input  logic [ 1:0][                   2:0]      i_start_state,
    input  logic [ 1:0][cz_home_pkg::WAY_W-1:0]      i_start_way,
    input  logic [ 1:0]                              i_start_first,
    input  logic [ 1:0][                   1:0][1:0] i_start_tile,
    output logic                                     o_env_ok,
    output logic [ 4:0]                              o_ok,
    output logic [ 5:0]                              o_cover
);

  import cz_pkg::*;
  import cz_home_pkg::*;

  typedef enum logic [1:0] {
    L_I = 2'd0,
    L_S = 2'd1,
    L_O = 2'd2
  } line_state_e;

  typedef struct packed {
    logic       valid;
    cz_msg_e    msg;
    logic [4:0] trk;
    cz_node_t   src;
    logic       line;
    logic [2:0] acks;
    logic       tile;
    logic [1:0] grant;
  } slot_t;

  localparam cz_node_t HOME_NODE = '{y: 3'd1, x: 3'd0};
  localparam cz_line_t LINE0 = cz_line_t'(0);
  localparam cz_line_t LINE1 = cz_line_t'(DIR_SETS);

  function automatic cz_node_t tile_node(input logic tile);
    return '{y: 3'd0, x: {2'b00, tile}};
  endfunction

  function automatic cz_line_t line_of(input logic l);
    return l ? LINE1 : LINE0;
  endfunction

  function automatic cz_node_t bridge_of(input logic l);
    return cz_bridge_node(K, cz_fold2(line_of(l)));
  endfunction

  // Tile of a node, and whether the node is one of the two tiles
  function automatic logic is_tile(input cz_node_t n);
    return n.y == '0 && n.x[2:1] == '0;
  endfunction

  function automatic logic is_line(input cz_line_t line);
    return line == LINE0 || line == LINE1;
  endfunction

  // Live mask, taken in reset and held, with both tiles live. Loading it
  // from an input keeps the synthesis passes of the proof from folding a
  // register that only holds itself.
  logic [63:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= i_live;
  end

  // Home
  logic        rxq_valid;
  logic        rxq_ready;
  cz_flit_t    rxq_flit;
  logic        rxr_valid;
  logic        rxr_ready;
  cz_flit_t    rxr_flit;
  logic        txf_valid;
  cz_flit_t    txf_flit;
  logic        txr_valid;
  cz_flit_t    txr_flit;
  logic        err_valid;
  cz_err_rec_t err;
  logic        sbe;

  cz_home #(
      .K         (K),
      .DIR_SETS  (DIR_SETS),
      .INIT_SWEEP(!FREE_START)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_node       (HOME_NODE),
      .i_live       (live_r),
      .i_two_sockets(1'b0),
      .i_sock_bit   (6'd47),
      .i_socket     (1'b0),
      .i_rxq_valid  (rxq_valid),
      .o_rxq_ready  (rxq_ready),
      .i_rxq_flit   (rxq_flit),
      .i_rxr_valid  (rxr_valid),
      .o_rxr_ready  (rxr_ready),
      .i_rxr_flit   (rxr_flit),
      .o_txf_valid  (txf_valid),
      .i_txf_ready  (i_txf_ready),
      .o_txf_flit   (txf_flit),
      .o_txr_valid  (txr_valid),
      .i_txr_ready  (i_txr_ready),
      .o_txr_flit   (txr_flit),
      .o_err_valid  (err_valid),
      .o_err        (err),
      .o_sbe        (sbe),

      // A slice has no link.
      // verilator lint_off PINCONNECTEMPTY
      .i_link('0),
      .o_link()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Tile state per line as the agents see it. An AMO leaves the L2's copy
  // as it is until the home recalls it.
  line_state_e       state_r     [    2] [2];
  logic              req_r       [    2] [2];
  logic              wb_r        [    2] [2];
  slot_t             slots_r     [SLOTS];
  logic        [2:0] invs_r      [    2];
  logic        [2:0] acks_r      [    2];
  logic              acks_known_r[    2];
  logic              writer_r    [    2] [2];

  // Outgoing headers taken this cycle
  cz_hdr_t           f_hdr;
  cz_hdr_t           r_hdr;
  logic              f_take;
  logic              r_take;
  logic              f_line;
  logic              r_line;
  logic              f_tile;
  logic              f_req_tile;
  logic              r_tile;

  assign f_hdr = cz_hdr_t'(txf_flit.payload);
  assign r_hdr = cz_hdr_t'(txr_flit.payload);
  assign f_take = txf_valid && i_txf_ready && txf_flit.head;
  assign r_take = txr_valid && i_txr_ready && txr_flit.head;
  assign f_line = f_hdr.line == LINE1;
  assign r_line = r_hdr.line == LINE1;
  assign f_tile = f_hdr.dst.x[0];
  assign f_req_tile = f_hdr.req.x[0];
  assign r_tile = r_hdr.dst.x[0];

  // Request stream: a header is offered in the cycle it is chosen and held
  // until taken, then the data flits of a PutM or AMO follow
  logic           q_busy_r;
  logic     [2:0] q_left_r;
  cz_flit_t       q_flit_r;
  cz_msg_e        q_msg;
  cz_hdr_t        q_hdr;
  cz_flit_t       q_head;
  logic     [2:0] q_data;
  logic           q_start;
  logic           q_legal;

  always_comb begin
    unique case (i_q_kind)
      3'd0: q_msg = MSG_GETS;
      3'd1: q_msg = MSG_GETM;
      3'd2: q_msg = MSG_UPGRADE;
      3'd3: q_msg = MSG_PUTE;
      3'd4: q_msg = MSG_PUTM;
      default: q_msg = MSG_AMO;
    endcase
    q_hdr = '0;
    q_hdr.dst = HOME_NODE;
    q_hdr.src = tile_node(i_q_tile);
    q_hdr.msg = q_msg;
    q_hdr.dunit = UNIT_HOME;
    q_hdr.txn = {3'b000, i_q_tile, i_q_line};
    q_hdr.line = line_of(i_q_line);
    q_legal = !req_r[i_q_tile][i_q_line] && !wb_r[i_q_tile][i_q_line];
    unique case (q_msg)
      MSG_GETS, MSG_GETM: q_legal = q_legal && state_r[i_q_tile][i_q_line] == L_I;
      MSG_UPGRADE: q_legal = q_legal && state_r[i_q_tile][i_q_line] == L_S;
      MSG_AMO: q_legal = q_legal && AMO_ON;
      default: q_legal = q_legal && state_r[i_q_tile][i_q_line] == L_O;
    endcase
  end

  assign q_start = i_q_go && !q_busy_r && q_legal && i_q_kind <= 3'd5;
  assign q_data = 3'(cz_msg_data_flits(q_msg, 1'b0));
  assign q_head = '{head: 1'b1, tail: q_data == '0, payload: cz_payload_t'(q_hdr)};
  assign rxq_valid = q_busy_r || q_start;
  assign rxq_flit = q_busy_r ? q_flit_r : q_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_busy_r <= 1'b0;
      q_left_r <= '0;
      q_flit_r <= '0;
    end else if (q_start && !rxq_ready) begin
      q_busy_r <= 1'b1;
      q_left_r <= q_data;
      q_flit_r <= q_head;
    end else if (q_start) begin
      if (q_data != '0) begin
        q_busy_r <= 1'b1;
        q_left_r <= q_data - 1'b1;
        q_flit_r <= '{head: 1'b0, tail: q_data == 3'd1, payload: '0};
      end
    end else if (q_busy_r && rxq_ready) begin
      if (q_left_r == '0) begin
        q_busy_r <= 1'b0;
      end else begin
        q_left_r <= q_left_r - 1'b1;
        q_flit_r <= '{head: 1'b0, tail: q_left_r == 3'd1, payload: '0};
      end
    end
  end

  // Response stream: one owed message at a time
  logic           r_busy_r;
  logic     [2:0] r_left_r;
  cz_flit_t       r_flit_r;
  slot_t          r_pick;
  cz_hdr_t        r_out_hdr;
  logic           r_start;
  logic           r_has_data;

  always_comb begin
    r_pick = slots_r[i_r_slot];
    r_has_data = r_pick.msg inside {MSG_COPYBACK, MSG_RECALLDATA, MSG_DATA};
    r_out_hdr = '0;
    r_out_hdr.dst = HOME_NODE;
    r_out_hdr.src = r_pick.src;
    r_out_hdr.msg = r_pick.msg;
    r_out_hdr.dunit = UNIT_HOME;
    r_out_hdr.trk = r_pick.trk;
    r_out_hdr.line = line_of(r_pick.line);
    r_out_hdr.dirty = r_has_data && i_dirty;
  end

  // An Unblock goes only after as many Invs as the requester was promised
  assign r_start = i_r_go && !r_busy_r && r_pick.valid
      && (r_pick.msg != MSG_UNBLOCK || invs_r[r_pick.line] >= r_pick.acks);
  assign rxr_valid = r_busy_r;
  assign rxr_flit = r_flit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_busy_r <= 1'b0;
      r_left_r <= '0;
      r_flit_r <= '0;
    end else if (r_start) begin
      r_busy_r <= 1'b1;
      r_left_r <= r_has_data ? 3'd4 : 3'd0;
      r_flit_r <= '{head: 1'b1, tail: !r_has_data, payload: cz_payload_t'(r_out_hdr)};
    end else if (r_busy_r && rxr_ready) begin
      if (r_left_r == '0) begin
        r_busy_r <= 1'b0;
      end else begin
        r_left_r <= r_left_r - 1'b1;
        r_flit_r <= '{head: 1'b0, tail: r_left_r == 3'd1, payload: '0};
      end
    end
  end

  // Owed responses
  slot_t f_owe[2];
  slot_t r_owe;
  logic overflow;
  cz_msg_e recall_msg;
  logic [1:0] r_grant;

  assign recall_msg = f_hdr.owner ? MSG_RECALLDATA : MSG_RECALLACK;
  assign r_grant = r_hdr.err ? 2'd3 : (r_hdr.msg == MSG_GRANT ? GRANT_M : r_hdr.grant);

  function automatic slot_t owed(input cz_msg_e msg, input logic [4:0] trk, input cz_node_t src,
                                 input logic line, input logic [2:0] acks, input logic tile,
                                 input logic [1:0] grant);
    slot_t entry;
    entry.valid = 1'b1;
    entry.msg   = msg;
    entry.trk   = trk;
    entry.src   = src;
    entry.line  = line;
    entry.acks  = acks;
    entry.tile  = tile;
    entry.grant = grant;
    return entry;
  endfunction

  always_comb begin
    f_owe[0] = '0;
    f_owe[1] = '0;
    r_owe = '0;
    if (f_take) begin
      unique case (f_hdr.msg)
        MSG_FWDGETS: begin
          f_owe[0] = owed(MSG_COPYBACK, f_hdr.trk, f_hdr.dst, f_line, '0, f_tile, GRANT_S);
          f_owe[1] = owed(MSG_UNBLOCK, f_hdr.trk, f_hdr.req, f_line, '0, f_req_tile, GRANT_S);
        end
        MSG_FWDGETM: begin
          f_owe[1] = owed(MSG_UNBLOCK, f_hdr.trk, f_hdr.req, f_line, '0, f_req_tile, GRANT_M);
        end
        MSG_RECALL: begin
          f_owe[0] = owed(recall_msg, f_hdr.trk, f_hdr.dst, f_line, '0, f_tile, GRANT_S);
        end
        MSG_MEMREAD: begin
          if (f_hdr.dunit == UNIT_HOME) begin
            f_owe[0] = owed(MSG_DATA, f_hdr.trk, bridge_of(f_line), f_line, '0, 1'b0, GRANT_S);
          end else begin
            f_owe[1] = owed(MSG_UNBLOCK, f_hdr.trk, f_hdr.req, f_line, 3'(f_hdr.acks), f_req_tile,
                            f_hdr.grant);
          end
        end
        MSG_MEMWRITE: begin
          f_owe[0] = owed(MSG_MEMWRITEACK, f_hdr.trk, bridge_of(f_line), f_line, '0, 1'b0, GRANT_S);
        end
        default: ;
      endcase
    end
    if (r_take && (r_hdr.msg == MSG_GRANT || r_hdr.msg == MSG_DATA)) begin
      r_owe = owed(MSG_UNBLOCK, r_hdr.trk, r_hdr.dst, r_line, 3'(r_hdr.acks), r_tile, r_grant);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned s = 0; s < SLOTS; s++) slots_r[s] <= '0;
      overflow <= 1'b0;
    end else begin
      automatic slot_t owe[3] = '{f_owe[0], f_owe[1], r_owe};
      automatic logic [SLOTS-1:0] used;
      for (int unsigned s = 0; s < SLOTS; s++) used[s] = slots_r[s].valid;
      if (r_start) begin
        slots_r[i_r_slot].valid <= 1'b0;
        used[i_r_slot] = 1'b0;
      end
      for (int unsigned m = 0; m < 3; m++) begin
        if (owe[m].valid) begin
          automatic logic placed = 1'b0;
          for (int unsigned s = 0; s < SLOTS; s++) begin
            if (!placed && !used[s]) begin
              slots_r[s] <= owe[m];
              used[s] = 1'b1;
              placed  = 1'b1;
            end
          end
          if (!placed) overflow <= 1'b1;
        end
      end
    end
  end

  // Agent line state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned l = 0; l < 2; l++) begin
          state_r[t][l] <= FREE_START ? line_state_e'(i_start_tile[l][t]) : L_I;
          req_r[t][l] <= 1'b0;
          wb_r[t][l] <= 1'b0;
        end
      end
    end else begin
      if (q_start) begin
        if (q_msg == MSG_PUTE || q_msg == MSG_PUTM) begin
          state_r[i_q_tile][i_q_line] <= L_I;
          wb_r[i_q_tile][i_q_line] <= 1'b1;
        end else begin
          req_r[i_q_tile][i_q_line] <= 1'b1;
        end
      end
      if (i_drop && state_r[i_drop_tile][i_drop_line] == L_S && !req_r[i_drop_tile][i_drop_line]) begin
        state_r[i_drop_tile][i_drop_line] <= L_I;
      end
      if (f_take && is_tile(f_hdr.dst) && is_line(f_hdr.line)) begin
        unique case (f_hdr.msg)
          MSG_FWDGETS: if (state_r[f_tile][f_line] == L_O) state_r[f_tile][f_line] <= L_S;
          MSG_FWDGETM, MSG_INV, MSG_RECALL: state_r[f_tile][f_line] <= L_I;
          default: ;
        endcase
      end
      if (r_take && r_hdr.msg == MSG_PUTACK && is_tile(r_hdr.dst) && is_line(r_hdr.line)) begin
        wb_r[r_tile][r_line] <= 1'b0;
      end
      if (r_take && r_hdr.msg == MSG_AMORESULT && is_tile(r_hdr.dst) && is_line(r_hdr.line)) begin
        req_r[r_tile][r_line] <= 1'b0;
      end
      // The requester holds the line once it sends its Unblock
      if (r_start && r_pick.msg == MSG_UNBLOCK) begin
        req_r[r_pick.tile][r_pick.line] <= 1'b0;
        unique case (r_pick.grant)
          GRANT_S: state_r[r_pick.tile][r_pick.line] <= L_S;
          GRANT_E, GRANT_M: state_r[r_pick.tile][r_pick.line] <= L_O;
          default: ;
        endcase
      end
    end
  end

  // Starting directory
  // Each line is either absent or held in one way of set 0 as O, S1, S2 or
  // C, and every tile's state is one that the entry allows. The other ways
  // are invalid, and pointers past the ones in use are zero, as the home
  // writes them. A coarse entry names group 0 only, which holds both tiles.
  localparam int unsigned SET_W = $clog2(DIR_SETS);
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned DATA_W = TAG_W + ENTRY_BODY_W;
  localparam int unsigned ENTRY_W = DATA_W + ECC_W;

  typedef logic [DIR_WAYS-1:0][ENTRY_W-1:0] row_t;

  // The choice is taken in reset, like the live mask
  logic [1:0][      2:0]      start_state_r;
  logic [1:0][WAY_W-1:0]      start_way_r;
  logic [1:0]                 start_first_r;
  logic [1:0][      1:0][1:0] start_tile_r;
  logic                       start_cycle_r;

  always_ff @(posedge i_clk) begin
    start_cycle_r <= !i_rst_n;
    if (!i_rst_n) begin
      start_state_r <= i_start_state;
      start_way_r   <= i_start_way;
      start_first_r <= i_start_first;
      start_tile_r  <= i_start_tile;
    end
  end

  dir_rec_t             start_rec    [2];
  logic     [ECC_W-1:0] start_check  [2];
  logic                 start_line_ok[2];
  row_t                 start_row;
  logic                 start_ok;

  for (genvar l = 0; l < 2; l++) begin : g_start
    line_state_e first_state;
    line_state_e other_state;

    assign first_state = line_state_e'(start_tile_r[l][start_first_r[l]]);
    assign other_state = line_state_e'(start_tile_r[l][!start_first_r[l]]);

    always_comb begin
      start_rec[l].state   = cz_dir_state_e'(start_state_r[l]);
      start_rec[l].sharers = '0;
      unique case (start_rec[l].state)
        DIR_O, DIR_S1: start_rec[l].sharers = SHARER_W'(tile_node(start_first_r[l]));
        DIR_S2: begin
          start_rec[l].sharers = SHARER_W'({
            tile_node(!start_first_r[l]), tile_node(start_first_r[l])
          });
        end
        DIR_C: start_rec[l].sharers = SHARER_W'(1);
        default: ;
      endcase
    end

    always_comb begin
      unique case (start_rec[l].state)
        DIR_I:   start_line_ok[l] = first_state == L_I && other_state == L_I;
        DIR_O:   start_line_ok[l] = first_state == L_O && other_state == L_I;
        DIR_S1:  start_line_ok[l] = first_state inside {L_I, L_S} && other_state == L_I;
        DIR_S2:  start_line_ok[l] = first_state inside {L_I, L_S} && other_state inside {L_I, L_S};
        DIR_C:   start_line_ok[l] = first_state inside {L_I, L_S} && other_state inside {L_I, L_S};
        default: start_line_ok[l] = 1'b0;
      endcase
    end

    cz_dir_ecc_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .i_data ({TAG_W'(l), start_rec[l]}),
        .o_check(start_check[l])
    );
  end

  always_comb begin
    for (int unsigned w = 0; w < DIR_WAYS; w++) begin
      start_row[w] = '0;
      for (int unsigned l = 0; l < 2; l++) begin
        if (start_rec[l].state != DIR_I && start_way_r[l] == WAY_W'(w)) begin
          start_row[w] = {start_check[l], TAG_W'(l), start_rec[l]};
        end
      end
    end
    start_ok = start_line_ok[0] && start_line_ok[1]
        && !(start_rec[0].state != DIR_I && start_rec[1].state != DIR_I
             && start_way_r[0] == start_way_r[1]);
  end

  // The proof's reset is its first cycle, in which the row write register
  // has no value yet and may write the array, so the row is chosen in the
  // cycle after. Set 0 is row 0 of bank 0.
  logic start_held;

  if (FREE_START) begin : g_free_start
    assign start_held = start_ok && u_dut.u_pipe.u_dir.g_bank[0].u_ram.g_flops.mem_r[0] == start_row;
  end else begin : g_reset_start
    assign start_held = 1'b1;
  end

  // Legal stimulus: both tiles live, and a legal start in the cycle after
  // reset
  always_comb begin
    o_env_ok = live_r[0] && live_r[1] && (!(i_rst_n && start_cycle_r) || start_held);
  end

  // Single writer: a grant of E or M, a Grant, or a FwdGetM names a writer,
  // and a forward, Inv or Recall to it, or its Put, ends its permission
  logic writer_clear[2][2];
  logic writer_set  [2][2];
  logic writer_ok;

  always_comb begin
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        writer_clear[t][l] = 1'b0;
        writer_set[t][l]   = 1'b0;
      end
    end
    if (f_take && f_hdr.msg inside {MSG_FWDGETS, MSG_FWDGETM, MSG_INV, MSG_RECALL} && is_tile(
            f_hdr.dst
        )) begin
      writer_clear[f_tile][f_line] = 1'b1;
    end
    if (rxq_valid && rxq_ready && rxq_flit.head) begin
      automatic cz_hdr_t h = cz_hdr_t'(rxq_flit.payload);
      if (h.msg == MSG_PUTE || h.msg == MSG_PUTM) writer_clear[h.src.x[0]][h.line==LINE1] = 1'b1;
    end
    if (f_take && is_tile(
            f_hdr.req
        ) && (f_hdr.msg == MSG_FWDGETM || f_hdr.msg == MSG_MEMREAD && f_hdr.dunit == UNIT_AGENT &&
              f_hdr.grant != GRANT_S)) begin
      writer_set[f_req_tile][f_line] = 1'b1;
    end
    if (r_take && is_tile(
            r_hdr.dst
        ) && (r_hdr.msg == MSG_GRANT ||
              r_hdr.msg == MSG_DATA && !r_hdr.err && r_hdr.grant != GRANT_S)) begin
      writer_set[r_tile][r_line] = 1'b1;
    end
    writer_ok = 1'b1;
    for (int unsigned l = 0; l < 2; l++) begin
      for (int unsigned t = 0; t < 2; t++) begin
        if (writer_set[t][l] && writer_r[1-t][l] && !writer_clear[1-t][l]) writer_ok = 1'b0;
        if (writer_set[t][l] && writer_set[1-t][l]) writer_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned l = 0; l < 2; l++) begin
          writer_r[t][l] <= FREE_START && line_state_e'(i_start_tile[l][t]) == L_O;
        end
      end
    end else begin
      for (int unsigned t = 0; t < 2; t++) begin
        for (int unsigned l = 0; l < 2; l++) begin
          if (writer_set[t][l]) begin
            writer_r[t][l] <= 1'b1;
          end else if (writer_clear[t][l]) begin
            writer_r[t][l] <= 1'b0;
          end
        end
      end
    end
  end

  // Acknowledgement count: the acks promised for a line equal the Invs sent
  // for it before the requester's Unblock
  logic f_acks;
  logic r_acks;
  logic acks_ok;
  logic unblock_start;

  assign f_acks = f_take && f_hdr.msg == MSG_MEMREAD && f_hdr.dunit == UNIT_AGENT && f_hdr.grant == GRANT_M;
  assign r_acks = r_take && r_hdr.msg == MSG_GRANT;
  assign unblock_start = r_start && r_pick.msg == MSG_UNBLOCK;

  // Every live node of group 0 but the requester, since a coarse entry names
  // nodes 2 and 3 beside the tiles
  logic [ACK_W-1:0] acks_max;

  assign acks_max = ACK_W'(live_r[2]) + ACK_W'(live_r[3]) + ACK_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned l = 0; l < 2; l++) begin
        invs_r[l] <= '0;
        acks_r[l] <= '0;
        acks_known_r[l] <= 1'b0;
      end
    end else begin
      for (int unsigned l = 0; l < 2; l++) begin
        if (unblock_start && r_pick.line == l) begin
          invs_r[l] <= '0;
          acks_known_r[l] <= 1'b0;
        end else if (f_take && f_hdr.msg == MSG_INV && f_line == l && invs_r[l] != '1) begin
          invs_r[l] <= invs_r[l] + 1'b1;
        end
        if (f_acks && f_line == l) begin
          acks_r[l] <= 3'(f_hdr.acks);
          acks_known_r[l] <= 1'b1;
        end
        if (r_acks && r_line == l) begin
          acks_r[l] <= 3'(r_hdr.acks);
          acks_known_r[l] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    acks_ok = 1'b1;
    for (int unsigned l = 0; l < 2; l++) begin
      if (acks_known_r[l] && invs_r[l] > acks_r[l]) acks_ok = 1'b0;
      if (unblock_start && r_pick.line == l && acks_known_r[l] && invs_r[l] != acks_r[l]) begin
        acks_ok = 1'b0;
      end
      // An Inv belongs to a GetM or Upgrade in progress on its line
      if (f_take && f_hdr.msg == MSG_INV && f_line == l && !(req_r[f_req_tile][l] && is_tile(
              f_hdr.req
          ))) begin
        acks_ok = 1'b0;
      end
    end
    if (f_acks && f_hdr.acks > acks_max) acks_ok = 1'b0;
    if (r_acks && r_hdr.acks > acks_max) acks_ok = 1'b0;
  end

  // Commands go only to live nodes, never to the requester itself. Only a
  // tile can own a line, and an Inv stays inside group 0.
  logic target_ok;

  always_comb begin
    target_ok = 1'b1;
    if (f_take && f_hdr.msg inside {MSG_FWDGETS, MSG_FWDGETM, MSG_INV, MSG_RECALL}) begin
      if (!live_r[f_hdr.dst]) target_ok = 1'b0;
      if (f_hdr.msg != MSG_RECALL && f_hdr.dst == f_hdr.req) target_ok = 1'b0;
      if (f_hdr.msg inside {MSG_FWDGETS, MSG_FWDGETM} && !is_tile(f_hdr.dst)) target_ok = 1'b0;
      if (f_hdr.dst.y != '0 || f_hdr.dst.x[2]) target_ok = 1'b0;
    end
  end

  assign o_ok = {!err_valid, !overflow, target_ok, acks_ok, writer_ok};

  // Reachability: one promised acknowledgement settled, a write permission
  // handed from one tile to the other, an Inv sent, a coarse entry
  // invalidated for a GetM or Upgrade while a node of its group is dead,
  // that requester's Unblock, and three acknowledgements settled
  dir_rec_t inv_rec;
  logic     coarse_inv;
  logic     coarse_line;
  logic     coarse_pending_r[2];

  assign inv_rec = u_dut.u_pipe.s5_act_r.inv_rec;
  assign coarse_inv = u_dut.u_pipe.s5_valid_r && u_dut.u_pipe.s5_act_r.kind == ACT_DO
      && u_dut.u_pipe.s5_act_r.send_inv && inv_rec.state == DIR_C && inv_rec.sharers[0]
      && !(&live_r[COARSE_GROUP-1:0]);
  assign coarse_line = u_dut.u_pipe.s5_req_r.line == LINE1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_pending_r[0] <= 1'b0;
      coarse_pending_r[1] <= 1'b0;
    end else begin
      for (int unsigned l = 0; l < 2; l++) begin
        if (coarse_inv && coarse_line == l) begin
          coarse_pending_r[l] <= 1'b1;
        end else if (unblock_start && r_pick.line == l) begin
          coarse_pending_r[l] <= 1'b0;
        end
      end
    end
  end

  assign o_cover[0] = unblock_start && acks_known_r[r_pick.line] && acks_r[r_pick.line] == 3'd1;
  assign o_cover[1] = f_take && f_hdr.msg == MSG_FWDGETM;
  assign o_cover[2] = f_take && f_hdr.msg == MSG_INV;
  assign o_cover[3] = coarse_inv;
  assign o_cover[4] = unblock_start && coarse_pending_r[r_pick.line];
  assign o_cover[5] = unblock_start && acks_known_r[r_pick.line] && acks_r[r_pick.line] == 3'd3;

endmodule
