// Two link ends joined by a PHY model, with the properties of the link proof.
// End 0 is socket 0 and end 1 socket 1. Every stream source, consumer and
// credit return is a free input held to the rules of the bridge parts. One
// watched stream of end 0 carries two marked flits, A and then a later flit
// B, in payload bits 127:126, which nothing in the link reads.
module cz_sock_link_prop_fv #(
    parameter int unsigned LINK_DELAY  = 1,
    parameter int unsigned WATCH       = 0,
    parameter int unsigned PHY_DEPTH   = 2,
    parameter bit          ONE_SESSION = 1'b0
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic [1:0]                                    i_enable,
    input  logic [1:0]                                    i_train_ok,
    input  logic [1:0]                                    i_agent_closed,
    input  logic [1:0]                                    i_home_closed,
    input  logic [1:0]                                    i_stall,
    input  logic [1:0][3:0]                               i_src_valid,
    input  logic [1:0][3:0][$bits(cz_pkg::cz_flit_t)-1:0] i_src_flit,
    input  logic [1:0]                                    i_rsph_ready,
    input  logic [1:0]                                    i_rspa_ready,
    input  logic [1:0]                                    i_req_ret,
    input  logic [1:0]                                    i_snp_ret,
    input  logic [1:0]                                    i_line_ret,
    output logic                                          o_env_ok,
    output logic [8:0]                                    o_ok,
    output logic [1:0]                                    o_cover,
    output logic                                          o_inv_ok,
    output logic                                          o_mark_inv_ok
);

  import cz_pkg::*;
  import cz_sock_pkg::*;

  localparam int unsigned ENDS = 2;
  localparam int unsigned STREAMS = 4;
  localparam int unsigned S_REQ = 0;
  localparam int unsigned S_SNP = 1;
  localparam int unsigned S_RSPH = 2;
  localparam int unsigned S_RSPA = 3;
  localparam int unsigned RSP_SLOTS = cz_rsp_credits(LINK_DELAY);
  localparam int unsigned PTR_W = $clog2(PHY_DEPTH);
  localparam int unsigned CNT_W = $clog2(PHY_DEPTH + 1);
  localparam int unsigned REQ_HELD_W = $clog2(REQ_CREDITS + 1);
  localparam int unsigned SNP_HELD_W = $clog2(SNP_CREDITS + 1);
  localparam int unsigned LINES_W = $clog2(LINE_CREDITS + 1);

  typedef logic [1:0] mark_t;

  localparam mark_t MARK_NONE = 2'b00;
  localparam mark_t MARK_A = 2'b01;
  localparam mark_t MARK_B = 2'b10;

  // Payload bits a source may set: kind, dirty and the mark
  function automatic cz_payload_t src_bits();
    cz_sock_hdr_t hdr;
    hdr = '0;
    hdr.kind = '1;
    hdr.dirty = 1'b1;
    return cz_payload_t'(hdr) | {2'b11, 126'd0};
  endfunction

  // Payload bits that cross the PHY: the above and the CTRL fields
  function automatic cz_payload_t phy_bits();
    cz_sock_ctrl_t ctrl;
    ctrl = '0;
    ctrl.kind = '1;
    ctrl.ack = 1'b1;
    ctrl.socket = 1'b1;
    ctrl.sock_bit = '1;
    ctrl.round = '1;
    ctrl.echo = '1;
    return src_bits() | cz_payload_t'(ctrl);
  endfunction

  localparam cz_payload_t SRC_KEPT = src_bits();
  localparam cz_payload_t PHY_KEPT = phy_bits();

  function automatic logic [SKIND_W-1:0] kind_of(input cz_flit_t flit);
    cz_sock_hdr_t hdr;
    hdr = cz_sock_hdr_t'(flit.payload);
    return hdr.kind;
  endfunction

  function automatic logic dirty_of(input cz_flit_t flit);
    cz_sock_hdr_t hdr;
    hdr = cz_sock_hdr_t'(flit.payload);
    return hdr.dirty;
  endfunction

  function automatic mark_t mark_of(input cz_flit_t flit);
    return flit.payload[127:126];
  endfunction

  // One cycle on one direction of the PHY
  typedef struct packed {
    logic           valid;
    cz_sock_class_e sclass;
    cz_flit_t       flit;
    logic [2:0]     credit;
  } phy_beat_t;

  // Sources and ends
  logic           [STREAMS-1:0] src_valid    [ENDS];
  cz_flit_t                     src_flit     [ENDS] [STREAMS];
  logic           [STREAMS-1:0] src_ready    [ENDS];
  logic                         tx_valid     [ENDS];
  cz_sock_class_e               tx_class     [ENDS];
  cz_flit_t                     tx_flit      [ENDS];
  logic           [        2:0] tx_credit    [ENDS];
  logic                         rx_valid     [ENDS];
  cz_sock_class_e               rx_class     [ENDS];
  cz_flit_t                     rx_flit      [ENDS];
  logic           [        2:0] rx_credit    [ENDS];
  logic                         req_rx_valid [ENDS];
  cz_flit_t                     req_rx_flit  [ENDS];
  logic                         snp_rx_valid [ENDS];
  cz_flit_t                     snp_rx_flit  [ENDS];
  logic                         rsph_rx_valid[ENDS];
  cz_flit_t                     rsph_rx_flit [ENDS];
  logic                         rspa_rx_valid[ENDS];
  cz_flit_t                     rspa_rx_flit [ENDS];
  logic                         req_ret      [ENDS];
  logic                         snp_ret      [ENDS];
  logic                         line_ret     [ENDS];
  cz_link_state_e               state        [ENDS];
  logic                         up           [ENDS];
  logic                         times_out    [ENDS];

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    for (genvar s = 0; s < STREAMS; s++) begin : g_src
      always_comb begin
        src_flit[e][s] = cz_flit_t'(i_src_flit[e][s]);
        src_flit[e][s].payload &= SRC_KEPT;
      end
    end

    assign src_valid[e] = i_src_valid[e];
    assign req_ret[e]   = i_req_ret[e];
    assign snp_ret[e]   = i_snp_ret[e];
    assign line_ret[e]  = i_line_ret[e];

    // verilog_format: off
    /* verilator lint_off UNUSEDSIGNAL */
    logic       mismatch;
    logic [7:0] req_credits;
    logic [7:0] snp_credits;
    logic [7:0] rsp_credits;
    logic       downs_inc;
    logic       link_err_inc;
    logic       err_valid;
    cz_err_rec_t err;
    /* verilator lint_on UNUSEDSIGNAL */
    // verilog_format: on

    cz_sock_link #(
        .LINK_DELAY(LINK_DELAY)
    ) u_link (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_socket        (1'(e)),
        .i_sock_bit      (6'(SOCK_BIT_RESET)),
        .i_enable        (i_enable[e]),
        .i_train_ok      (i_train_ok[e]),
        .o_sock_tx_valid (tx_valid[e]),
        .o_sock_tx_class (tx_class[e]),
        .o_sock_tx_flit  (tx_flit[e]),
        .i_sock_tx_credit(tx_credit[e]),
        .i_sock_rx_valid (rx_valid[e]),
        .i_sock_rx_class (rx_class[e]),
        .i_sock_rx_flit  (rx_flit[e]),
        .o_sock_rx_credit(rx_credit[e]),
        .i_req_valid     (src_valid[e][S_REQ]),
        .o_req_ready     (src_ready[e][S_REQ]),
        .i_req_flit      (src_flit[e][S_REQ]),
        .i_snp_valid     (src_valid[e][S_SNP]),
        .o_snp_ready     (src_ready[e][S_SNP]),
        .i_snp_flit      (src_flit[e][S_SNP]),
        .i_rsph_valid    (src_valid[e][S_RSPH]),
        .o_rsph_ready    (src_ready[e][S_RSPH]),
        .i_rsph_flit     (src_flit[e][S_RSPH]),
        .i_rspa_valid    (src_valid[e][S_RSPA]),
        .o_rspa_ready    (src_ready[e][S_RSPA]),
        .i_rspa_flit     (src_flit[e][S_RSPA]),
        .i_line_credit   (line_ret[e]),
        .o_req_rx_valid  (req_rx_valid[e]),
        .o_req_rx_flit   (req_rx_flit[e]),
        .o_snp_rx_valid  (snp_rx_valid[e]),
        .o_snp_rx_flit   (snp_rx_flit[e]),
        .o_rsph_rx_valid (rsph_rx_valid[e]),
        .i_rsph_rx_ready (i_rsph_ready[e]),
        .o_rsph_rx_flit  (rsph_rx_flit[e]),
        .o_rspa_rx_valid (rspa_rx_valid[e]),
        .i_rspa_rx_ready (i_rspa_ready[e]),
        .o_rspa_rx_flit  (rspa_rx_flit[e]),
        .i_req_credit_ret(req_ret[e]),
        .i_snp_credit_ret(snp_ret[e]),
        .o_state         (state[e]),
        .i_agent_closed  (i_agent_closed[e]),
        .i_home_closed   (i_home_closed[e]),
        .o_mismatch      (mismatch),
        .o_req_credits   (req_credits),
        .o_snp_credits   (snp_credits),
        .o_rsp_credits   (rsp_credits),
        .o_downs_inc     (downs_inc),
        .o_link_err_inc  (link_err_inc),
        .o_err_valid     (err_valid),
        .o_err           (err)
    );

    assign up[e] = state[e] == LINK_UP;
    assign times_out[e] = u_link.u_ctrl.timeout;
  end

  // PHY, direction d from end d to end 1-d
  // A delay line of LINK_DELAY - 1 stages feeds a FIFO, and a stall holds the
  // FIFO's head back. A stall may last as long as the FIFO has room, so the
  // model never drops a beat. Longer stalls than the PHY's 32 cycles only
  // add time-outs, which the properties allow.
  phy_beat_t             phy_in   [ENDS];
  phy_beat_t             phy_out  [ENDS];
  phy_beat_t             fifo_r   [ENDS] [PHY_DEPTH];
  logic      [PTR_W-1:0] fifo_rd_r[ENDS];
  logic      [PTR_W-1:0] fifo_wr_r[ENDS];
  logic      [CNT_W-1:0] fifo_n_r [ENDS];
  logic                  phy_push [ENDS];
  logic                  phy_pop  [ENDS];
  phy_beat_t             delay_out[ENDS];

  for (genvar d = 0; d < ENDS; d++) begin : g_phy
    always_comb begin
      phy_in[d].valid  = tx_valid[d];
      phy_in[d].sclass = tx_class[d];
      phy_in[d].flit   = tx_flit[d];
      phy_in[d].flit.payload &= PHY_KEPT;
      phy_in[d].credit = rx_credit[d];
    end

    if (LINK_DELAY > 1) begin : g_delay
      phy_beat_t stage_r[LINK_DELAY-1];
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          for (int unsigned k = 0; k < LINK_DELAY - 1; k++) begin
            stage_r[k] <= '0;
          end
        end else begin
          stage_r[0] <= phy_in[d];
          for (int unsigned k = 1; k < LINK_DELAY - 1; k++) begin
            stage_r[k] <= stage_r[k-1];
          end
        end
      end
      assign delay_out[d] = stage_r[LINK_DELAY-2];
    end else begin : g_no_delay
      assign delay_out[d] = phy_in[d];
    end

    assign phy_push[d] = delay_out[d].valid || delay_out[d].credit != '0;
    assign phy_pop[d]  = fifo_n_r[d] != '0 && !i_stall[d];

    always_comb begin
      phy_out[d] = '0;
      if (phy_pop[d]) phy_out[d] = fifo_r[d][fifo_rd_r[d]];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fifo_rd_r[d] <= '0;
        fifo_wr_r[d] <= '0;
        fifo_n_r[d]  <= '0;
      end else begin
        if (phy_push[d]) begin
          fifo_r[d][fifo_wr_r[d]] <= delay_out[d];
          fifo_wr_r[d] <= fifo_wr_r[d] == PTR_W'(PHY_DEPTH - 1) ? '0 : fifo_wr_r[d] + 1'b1;
        end
        if (phy_pop[d]) begin
          fifo_rd_r[d] <= fifo_rd_r[d] == PTR_W'(PHY_DEPTH - 1) ? '0 : fifo_rd_r[d] + 1'b1;
        end
        fifo_n_r[d] <= fifo_n_r[d] + CNT_W'(phy_push[d]) - CNT_W'(phy_pop[d]);
      end
    end

    assign rx_valid[1-d]  = phy_out[d].valid;
    assign rx_class[1-d]  = phy_out[d].sclass;
    assign rx_flit[1-d]   = phy_out[d].flit;
    assign tx_credit[1-d] = phy_out[d].credit;
  end

  // Models of the bridge parts: trackers held, line buffers in use, and the
  // packet each source is in. A source may change what it offers before the
  // link takes it, which the link must not mind, so the proof does not hold
  // it to the stream rule.
  logic [REQ_HELD_W-1:0] req_held_r[ENDS];
  logic [SNP_HELD_W-1:0] snp_held_r[ENDS];
  logic [   LINES_W-1:0] lines_r   [ENDS];
  logic [   STREAMS-1:0] src_open_r[ENDS];
  logic [           2:0] src_left_r[ENDS] [STREAMS];

  function automatic cz_sock_class_e stream_class(input int unsigned s);
    return s == S_REQ ? SCLASS_REQ : s == S_SNP ? SCLASS_SNP : SCLASS_RSP;
  endfunction

  function automatic logic kind_ok(input int unsigned s, input logic [SKIND_W-1:0] kind);
    unique case (s)
      S_REQ:   return kind <= REQ_DOWNGRADE;
      S_SNP:   return kind <= SNP_RECALL;
      S_RSPH:  return kind <= RSP_LAST_HOME_KIND;
      default: return kind > RSP_LAST_HOME_KIND && kind <= RSP_UNBLOCK;
    endcase
  endfunction

  for (genvar e = 0; e < ENDS; e++) begin : g_model
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_held_r[e] <= '0;
        snp_held_r[e] <= '0;
        lines_r[e]    <= '0;
        src_open_r[e] <= '0;
        for (int unsigned s = 0; s < STREAMS; s++) begin
          src_left_r[e][s] <= '0;
        end
      end else begin
        // A part frees its trackers before the link trains again
        if (!up[e]) begin
          req_held_r[e] <= '0;
          snp_held_r[e] <= '0;
          lines_r[e]    <= '0;
        end else begin
          req_held_r[e] <= req_held_r[e] + REQ_HELD_W'(req_rx_valid[e] && req_rx_flit[e].head)
              - REQ_HELD_W'(req_ret[e]);
          snp_held_r[e] <= snp_held_r[e] + SNP_HELD_W'(snp_rx_valid[e] && snp_rx_flit[e].head)
              - SNP_HELD_W'(snp_ret[e]);
          lines_r[e] <= lines_r[e] + LINES_W'(g_end[e].u_link.u_tx.spend_line)
              - LINES_W'(line_ret[e]);
        end
        for (int unsigned s = 0; s < STREAMS; s++) begin
          if (src_valid[e][s] && src_ready[e][s]) begin
            src_open_r[e][s] <= !src_flit[e][s].tail;
            src_left_r[e][s] <= src_flit[e][s].head ? cz_sock_data_flits(
                stream_class(s), kind_of(src_flit[e][s]), dirty_of(src_flit[e][s])
            ) : src_left_r[e][s] - 1'b1;
          end
        end
      end
    end
  end

  // Watched flits, from end 0's stream WATCH to end 1
  logic     both_up;
  logic     a_enters;
  logic     b_enters;
  logic     a_leaves;
  logic     b_leaves;
  logic     a_in_r;
  logic     a_out_r;
  logic     b_in_r;
  logic     b_out_r;
  logic     live_r;
  logic     out_valid;
  cz_flit_t out_flit;

  assign both_up = up[0] && up[1];
  assign a_enters = src_valid[0][WATCH] && src_ready[0][WATCH] && mark_of(
      src_flit[0][WATCH]
  ) == MARK_A;
  assign b_enters = src_valid[0][WATCH] && src_ready[0][WATCH] && mark_of(
      src_flit[0][WATCH]
  ) == MARK_B;

  always_comb begin
    unique case (WATCH)
      S_REQ: begin
        out_valid = req_rx_valid[1];
        out_flit  = req_rx_flit[1];
      end
      S_SNP: begin
        out_valid = snp_rx_valid[1];
        out_flit  = snp_rx_flit[1];
      end
      S_RSPH: begin
        out_valid = rsph_rx_valid[1] && i_rsph_ready[1];
        out_flit  = rsph_rx_flit[1];
      end
      default: begin
        out_valid = rspa_rx_valid[1] && i_rspa_ready[1];
        out_flit  = rspa_rx_flit[1];
      end
    endcase
  end

  assign a_leaves = out_valid && mark_of(out_flit) == MARK_A;
  assign b_leaves = out_valid && mark_of(out_flit) == MARK_B;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_in_r  <= 1'b0;
      a_out_r <= 1'b0;
      b_in_r  <= 1'b0;
      b_out_r <= 1'b0;
      live_r  <= 1'b0;
    end else begin
      if (a_enters) a_in_r <= 1'b1;
      if (b_enters) b_in_r <= 1'b1;
      if (a_leaves) a_out_r <= 1'b1;
      if (b_leaves) b_out_r <= 1'b1;
      live_r <= (live_r || a_enters) && both_up;
    end
  end

  // Copies of A and B held in the path: end 0's transmit register, the PHY,
  // end 1's receive register and its RSP buffer. The count and the invariants
  // below know no delay line, so the proof runs at LINK_DELAY = 1.
  if (LINK_DELAY != 1) begin : g_delay_check
    $error("cz_sock_link_prop_fv: the invariants need LINK_DELAY = 1");
  end
  logic [3:0] a_copies;
  logic [3:0] b_copies;

  always_comb begin
    automatic cz_flit_t flit;
    a_copies = '0;
    b_copies = '0;
    if (g_end[0].u_link.u_tx.tx_valid_r) begin
      flit = g_end[0].u_link.u_tx.tx_flit_r;
      a_copies += 4'(mark_of(flit) == MARK_A);
      b_copies += 4'(mark_of(flit) == MARK_B);
    end
    for (int unsigned k = 0; k < PHY_DEPTH; k++) begin
      if (32'(k) < 32'(fifo_n_r[0])) begin
        automatic int unsigned slot = (32'(fifo_rd_r[0]) + k) % PHY_DEPTH;
        if (fifo_r[0][slot].valid) begin
          flit = fifo_r[0][slot].flit;
          a_copies += 4'(mark_of(flit) == MARK_A);
          b_copies += 4'(mark_of(flit) == MARK_B);
        end
      end
    end
    if (g_end[1].u_link.u_rx.rx_valid_r) begin
      flit = g_end[1].u_link.u_rx.rx_flit_r;
      a_copies += 4'(mark_of(flit) == MARK_A);
      b_copies += 4'(mark_of(flit) == MARK_B);
    end
    for (int unsigned k = 0; k < RSP_SLOTS; k++) begin
      if (32'(k) < 32'(g_end[1].u_link.u_rx.u_rsp_buf.count_r)) begin
        automatic
        int unsigned
        slot = (32'(g_end[1].u_link.u_rx.u_rsp_buf.rd_ptr_r) + k) % RSP_SLOTS;
        flit = g_end[1].u_link.u_rx.u_rsp_buf.flit_r[slot];
        a_copies += 4'(mark_of(flit) == MARK_A);
        b_copies += 4'(mark_of(flit) == MARK_B);
      end
    end
  end

  // Legal stimulus
  always_comb begin
    o_env_ok = 1'b1;
    // One session: both ends stay enabled once out of reset, and the PHY
    // never holds a direction back long enough to time the link out
    if (ONE_SESSION && (i_enable != '1 || i_train_ok != '1)) o_env_ok = 1'b0;
    for (int unsigned e = 0; e < ENDS; e++) begin
      if (ONE_SESSION && up[e] && times_out[e]) begin
        o_env_ok = 1'b0;
      end
    end
    for (int unsigned d = 0; d < ENDS; d++) begin
      if (i_stall[d] && 32'(fifo_n_r[d]) >= PHY_DEPTH) begin
        o_env_ok = 1'b0;
      end
    end
    for (int unsigned e = 0; e < ENDS; e++) begin
      // A part reports closed only between packets
      if (i_home_closed[e] && (src_open_r[e][S_REQ] || src_open_r[e][S_RSPH])) o_env_ok = 1'b0;
      if (i_agent_closed[e] && (src_open_r[e][S_SNP] || src_open_r[e][S_RSPA])) o_env_ok = 1'b0;
      // Credits come back only for what a part holds
      if (req_ret[e] && (!up[e] || req_held_r[e] == '0)) o_env_ok = 1'b0;
      if (snp_ret[e] && (!up[e] || snp_held_r[e] == '0)) o_env_ok = 1'b0;
      if (line_ret[e] && (!up[e] || lines_r[e] == '0)) o_env_ok = 1'b0;
      for (int unsigned s = 0; s < STREAMS; s++) begin
        if (src_valid[e][s]) begin
          // A part starts a packet only while the link is UP, and it may
          // finish one after the link has gone down
          if (!src_open_r[e][s] && src_ready[e][s] && !up[e]) o_env_ok = 1'b0;
          if (src_open_r[e][s]) begin
            if (src_flit[e][s].head || src_flit[e][s].tail != (src_left_r[e][s] == 3'd1)) begin
              o_env_ok = 1'b0;
            end
          end else begin
            if (!src_flit[e][s].head || !kind_ok(
                    s, kind_of(src_flit[e][s])
                ) || src_flit[e][s].tail != (cz_sock_data_flits(
                    stream_class(s), kind_of(src_flit[e][s]), dirty_of(src_flit[e][s])
                ) == '0)) begin
              o_env_ok = 1'b0;
            end
          end
        end
        // Marks: A once and B once after it, on end 0's watched stream while
        // both ends are UP
        if (mark_of(src_flit[e][s]) != MARK_NONE) begin
          if (e != 0 || s != WATCH || mark_of(src_flit[e][s]) == 2'b11) o_env_ok = 1'b0;
        end
      end
    end
    if (mark_of(
            src_flit[0][WATCH]
        ) == MARK_A && src_valid[0][WATCH] && src_ready[0][WATCH] && (a_in_r || !both_up)) begin
      o_env_ok = 1'b0;
    end
    if (mark_of(
            src_flit[0][WATCH]
        ) == MARK_B && src_valid[0][WATCH] && src_ready[0][WATCH] &&
            (b_in_r || !a_in_r || !live_r || !both_up)) begin
      o_env_ok = 1'b0;
    end
  end


  // Invariants of one session
  // With ONE_SESSION the link comes up once and stays up, and these
  // relations between the two ends, the PHY and the parts' models make the
  // credit properties inductive. Each direction d is a path of positions from
  // the far end's receive register (oldest) through the PHY FIFO to end d's
  // transmit register (youngest). A position holds a flit and the credits
  // that travel with it.
  localparam int unsigned POSITIONS = PHY_DEPTH + 2;
  localparam int unsigned CREDITED = 3;

  logic                 path_valid [ENDS][POSITIONS];
  cz_sock_class_e       path_class [ENDS][POSITIONS];
  cz_flit_t             path_flit  [ENDS][POSITIONS];
  logic           [2:0] path_credit[ENDS][POSITIONS];

  for (genvar d = 0; d < ENDS; d++) begin : g_path
    always_comb begin
      path_valid[d][0] = g_end[1-d].u_link.u_rx.rx_valid_r;
      path_class[d][0] = g_end[1-d].u_link.u_rx.rx_class_r;
      path_flit[d][0] = g_end[1-d].u_link.u_rx.rx_flit_r;
      path_credit[d][0] = {
        g_end[1-d].u_link.u_tx.u_rsp_credit.credit_in_r,
        g_end[1-d].u_link.u_tx.u_snp_credit.credit_in_r,
        g_end[1-d].u_link.u_tx.u_req_credit.credit_in_r
      };
      for (int unsigned k = 0; k < PHY_DEPTH; k++) begin
        automatic int unsigned slot = (32'(fifo_rd_r[d]) + k) % PHY_DEPTH;
        path_valid[d][k+1]  = 32'(k) < 32'(fifo_n_r[d]) && fifo_r[d][slot].valid;
        path_class[d][k+1]  = fifo_r[d][slot].sclass;
        path_flit[d][k+1]   = fifo_r[d][slot].flit;
        path_credit[d][k+1] = 32'(k) < 32'(fifo_n_r[d]) ? fifo_r[d][slot].credit : '0;
      end
      path_valid[d][POSITIONS-1] = g_end[d].u_link.u_tx.tx_valid_r;
      path_class[d][POSITIONS-1] = g_end[d].u_link.u_tx.tx_class_r;
      path_flit[d][POSITIONS-1] = g_end[d].u_link.u_tx.tx_flit_r;
      path_credit[d][POSITIONS-1] = {
        g_end[d].u_link.u_rx.u_rsp_ret.credit_r,
        g_end[d].u_link.u_rx.u_snp_ret.credit_r,
        g_end[d].u_link.u_rx.u_req_ret.credit_r
      };
    end
  end

  function automatic int unsigned full_of(input int unsigned c);
    return c == 0 ? REQ_CREDITS : c == 1 ? SNP_CREDITS : RSP_SLOTS;
  endfunction

  localparam int unsigned BAD_W = 25;

  logic [ENDS-1:0] dir_ok;

  for (genvar d = 0; d < ENDS; d++) begin : g_inv
    localparam int unsigned E = 1 - d;
    int unsigned       given  [CREDITED];
    int unsigned       owed   [CREDITED];
    int unsigned       count  [CREDITED];
    int unsigned       held   [CREDITED];
    logic              busy   [CREDITED];
    logic              open_in[CREDITED];
    logic        [2:0] left_in[CREDITED];

    always_comb begin
      // Far end e counts what it gave out for the flits from d
      given[0] = 32'(g_end[E].u_link.u_rx.u_req_ret.given_r);
      given[1] = 32'(g_end[E].u_link.u_rx.u_snp_ret.given_r);
      given[2] = 32'(g_end[E].u_link.u_rx.u_rsp_ret.given_r);
      owed[0]  = 32'(g_end[E].u_link.u_rx.u_req_ret.owed_r);
      owed[1]  = 32'(g_end[E].u_link.u_rx.u_snp_ret.owed_r);
      owed[2]  = 32'(g_end[E].u_link.u_rx.u_rsp_ret.owed_r);
      held[0]  = 32'(req_held_r[E]);
      held[1]  = 32'(snp_held_r[E]);
      held[2]  = 32'(g_end[E].u_link.u_rx.u_rsp_buf.count_r);
      count[0] = 32'(g_end[d].u_link.u_tx.u_req_credit.count_r);
      count[1] = 32'(g_end[d].u_link.u_tx.u_snp_credit.count_r);
      count[2] = 32'(g_end[d].u_link.u_tx.u_rsp_credit.count_r);
      for (int unsigned c = 0; c < CREDITED; c++) begin
        busy[c] = g_end[d].u_link.u_tx.busy_r[c];
        open_in[c] = g_end[E].u_link.u_rx.open_r[c];
        left_in[c] = g_end[E].u_link.u_rx.left_r[c];
      end
    end

    logic [BAD_W-1:0] bad;

    assign dir_ok[d] = bad == '0;

    always_comb begin
      logic ack_seen;
      logic early_credit;
      bad = '0;
      ack_seen = 1'b0;
      early_credit = 1'b0;

      // One session is training round 1 at both ends
      if (g_end[d].u_link.u_ctrl.round_r != (state[d] == LINK_DOWN ? 8'd0 : 8'd1)
          || g_end[d].u_link.u_ctrl.got_init_r && g_end[d].u_link.u_ctrl.far_round_r != 8'd1
          || up[d] && g_end[d].u_link.u_ctrl.paired_r != 8'd1) begin
        bad[BAD_W-4] = 1'b1;
      end
      // The far end has heard from d only once d has sent its round
      if (state[d] == LINK_TRAINING && !g_end[d].u_link.u_ctrl.init_sent_r
          && (up[E] || g_end[E].u_link.u_ctrl.got_init_r)) begin
        bad[BAD_W-4] = 1'b1;
      end
      for (int unsigned k = 0; k < POSITIONS; k++) begin
        if (path_valid[d][k] && path_class[d][k] == SCLASS_CTRL
            && path_flit[d][k].payload[3:0] == 4'(CTRL_INIT)
            && (path_flit[d][k].payload[19:12] != 8'd1
                || path_flit[d][k].payload[4] && path_flit[d][k].payload[27:20] != 8'd1
                || state[d] == LINK_TRAINING && !g_end[d].u_link.u_ctrl.init_sent_r)) begin
          bad[BAD_W-4] = 1'b1;
        end
      end

      // Positions hold only what an end of this session sends
      for (int unsigned k = 0; k < POSITIONS; k++) begin
        if (path_valid[d][k] && path_class[d][k] == SCLASS_CTRL) begin
          if (!path_flit[d][k].head || !path_flit[d][k].tail
              || path_flit[d][k].payload[3:0] > 4'(CTRL_DOWN))
            bad[0] = 1'b1;
          if (path_flit[d][k].payload[3:0] == 4'(CTRL_DOWN)) bad[1] = 1'b1;
          if (path_flit[d][k].payload[3:0] == 4'(CTRL_INIT)
              && (path_flit[d][k].payload[5] != 1'(d)
                  || path_flit[d][k].payload[11:6] != 6'(SOCK_BIT_RESET)))
            bad[2] = 1'b1;
          if (up[E] && path_flit[d][k].payload[3:0] == 4'(CTRL_INIT) && !path_flit[d][k].payload[4])
            bad[3] = 1'b1;
        end
        // A LinkInit with ack set comes from an end that has had a good one
        if (path_valid[d][k] && path_class[d][k] == SCLASS_CTRL
            && path_flit[d][k].payload[3:0] == 4'(CTRL_INIT) && path_flit[d][k].payload[4]
            && !(up[d] || state[d] == LINK_TRAINING && g_end[d].u_link.u_ctrl.got_init_r)) begin
          bad[BAD_W-2] = 1'b1;
        end
        if (!up[d] && (path_credit[d][k] != '0
                       || path_valid[d][k] && path_class[d][k] != SCLASS_CTRL))
          bad[4] = 1'b1;
        if (!up[E] && path_valid[d][k] && path_class[d][k] != SCLASS_CTRL) bad[5] = 1'b1;
      end
      if (state[d] == LINK_CLOSING) bad[6] = 1'b1;
      // Both ends leave reset together and train at once, so neither waits
      // for the other in DOWN
      if (state[d] == LINK_DOWN && (state[E] != LINK_DOWN || g_end[d].u_link.u_ctrl.got_init_r
                                    || !g_end[d].u_link.u_ctrl.far_down_r
                                    || fifo_n_r[d] != '0 || path_valid[d][0]
                                    || path_valid[d][POSITIONS-1])) begin
        bad[6] = 1'b1;
      end
      if (up[E] && !(up[d] || state[d] == LINK_TRAINING && g_end[d].u_link.u_ctrl.got_init_r)) begin
        bad[7] = 1'b1;
      end
      if (32'(fifo_n_r[d]) > PHY_DEPTH || 32'(fifo_rd_r[d]) >= PHY_DEPTH
          || 32'(fifo_wr_r[d]) != (32'(fifo_rd_r[d]) + 32'(fifo_n_r[d])) % PHY_DEPTH) begin
        bad[8] = 1'b1;
      end

      // LinkInits keep their order: none with ack clear after one with it set
      ack_seen = 1'b0;
      for (int unsigned k = 0; k < POSITIONS; k++) begin
        if (path_valid[d][k] && path_class[d][k] == SCLASS_CTRL
            && path_flit[d][k].payload[3:0] == 4'(CTRL_INIT)) begin
          if (path_flit[d][k].payload[4]) begin
            ack_seen = 1'b1;
          end else if (ack_seen) begin
            bad[BAD_W-3] = 1'b1;
          end
        end
      end

      // While d is UP, or has sent its ack, and e is not UP, d's LinkInit
      // with ack set is on its way, ahead of every credit from d
      if ((up[d] || g_end[d].u_link.u_ctrl.got_init_r) && !up[E]) begin
        ack_seen = 1'b0;
        early_credit = 1'b0;
        for (int unsigned k = 0; k < POSITIONS; k++) begin
          if (!ack_seen && path_credit[d][k] != '0) early_credit = 1'b1;
          if (path_valid[d][k] && path_class[d][k] == SCLASS_CTRL
              && path_flit[d][k].payload[3:0] == 4'(CTRL_INIT) && path_flit[d][k].payload[4]) begin
            ack_seen = 1'b1;
          end
        end
        if (!ack_seen || early_credit || state[E] != LINK_TRAINING) bad[9] = 1'b1;
      end

      // Credits of the flow from d to e
      for (int unsigned c = 0; c < CREDITED; c++) begin
        automatic int unsigned       returned = 0;
        automatic int unsigned       spending = 0;
        automatic logic              open = open_in[c];
        automatic logic        [2:0] left = left_in[c];
        for (int unsigned k = 0; k < POSITIONS; k++) begin
          // credits for d's flits come back on the other path
          returned += 32'(path_credit[E][k][c]);
          if (path_valid[d][k] && 32'(path_class[d][k]) == c) begin
            automatic cz_flit_t f = path_flit[d][k];
            if (c == 2 || f.head) spending += 1;
            // the packet rules hold flit by flit
            if (f.head) begin
              if (open || !kind_ok(
                      c == 2 ? (kind_of(f) <= RSP_LAST_HOME_KIND ? S_RSPH : S_RSPA) : c, kind_of(f)
                  ) || f.tail != (cz_sock_data_flits(
                      cz_sock_class_e'(c), kind_of(f), dirty_of(f)
                  ) == '0)) begin
                bad[10] = 1'b1;
              end
              open = !f.tail;
              left = cz_sock_data_flits(cz_sock_class_e'(c), kind_of(f), dirty_of(f));
            end else begin
              if (!open || f.tail != (left == 3'd1)) bad[11] = 1'b1;
              open = !f.tail;
              left = left - 3'd1;
            end
          end
        end
        if (up[E]) begin
          if (given[c] != returned + count[c] + spending) bad[12] = 1'b1;
          if (owed[c] + given[c] + held[c] != full_of(c)) bad[13] = 1'b1;
        end else if (count[c] != 0 || returned != 0 || given[c] != 0 || owed[c] != full_of(
                c
            ) || held[c] != 0) begin
          bad[14] = 1'b1;
        end
        // The sender's packet state matches the last flit on the way
        if (busy[c] != open) bad[15] = 1'b1;
        if (c < 2) begin
          if (src_open_r[d][c] != open || open && src_left_r[d][c] != left) bad[16] = 1'b1;
        end else begin
          automatic int unsigned src = g_end[d].u_link.u_tx.rsp_src_r ? S_RSPA : S_RSPH;
          automatic int unsigned other = g_end[d].u_link.u_tx.rsp_src_r ? S_RSPH : S_RSPA;
          if (src_open_r[d][other] || src_open_r[d][src] != open
              || open && src_left_r[d][src] != left) begin
            bad[17] = 1'b1;
          end
        end
      end

      // Open packets at the receiver have flits to come, and SNP has none
      if (open_in[1] || src_open_r[d][S_SNP]) bad[BAD_W-1] = 1'b1;
      if (open_in[0] && (left_in[0] == '0 || left_in[0] > 3'd5)) bad[BAD_W-1] = 1'b1;
      if (open_in[2] && (left_in[2] == '0 || left_in[2] > 3'd4)) bad[BAD_W-1] = 1'b1;

      // Line credits of d's REQ packets with data
      if (up[d] && 32'(g_end[d].u_link.u_tx.line_r) + 32'(lines_r[d]) != LINE_CREDITS) begin
        bad[18] = 1'b1;
      end
      if (32'(g_end[d].u_link.u_tx.u_class_arb.ptr_r) >= CREDITED) bad[19] = 1'b1;

      // The RSP buffer's pointers agree with its count
      if (32'(g_end[d].u_link.u_rx.u_rsp_buf.wr_ptr_r) != (32'(g_end[d].u_link.u_rx.u_rsp_buf.rd_ptr_r)
          + 32'(g_end[d].u_link.u_rx.u_rsp_buf.count_r)) % RSP_SLOTS
          || 32'(g_end[d].u_link.u_rx.u_rsp_buf.rd_ptr_r) >= RSP_SLOTS) begin
        bad[20] = 1'b1;
      end
    end
  end

  assign o_inv_ok = dir_ok == '1;

  // Invariants of the marked flits in one session
  // A position counts from the oldest: the slots of end 1's RSP buffer, its
  // receive register, the PHY FIFO and end 0's transmit register.
  localparam int unsigned NO_POS = 255;

  logic [6:0] mark_bad;
  int unsigned a_pos;
  int unsigned b_pos;

  always_comb begin
    automatic logic open = g_end[1].u_link.u_rx.open_r[2];
    automatic logic home = g_end[1].u_link.u_rx.rsp_home_r;
    automatic int unsigned pos;
    mark_bad[2:0] = '0;
    a_pos = NO_POS;
    b_pos = NO_POS;

    // RSP buffer, oldest slot first
    for (int unsigned k = 0; k < RSP_SLOTS; k++) begin
      if (32'(k) < 32'(g_end[1].u_link.u_rx.u_rsp_buf.count_r)) begin
        automatic
        int unsigned
        slot = (32'(g_end[1].u_link.u_rx.u_rsp_buf.rd_ptr_r) + k) % RSP_SLOTS;
        automatic cz_flit_t f = g_end[1].u_link.u_rx.u_rsp_buf.flit_r[slot];
        if (mark_of(f) != MARK_NONE) begin
          if (WATCH < S_RSPH || g_end[1].u_link.u_rx.u_rsp_buf.home_r[slot] != (WATCH == S_RSPH)) begin
            mark_bad[0] = 1'b1;
          end
          if (mark_of(f) == MARK_A) a_pos = k;
          if (mark_of(f) == MARK_B) b_pos = k;
        end
      end
    end

    // The path, oldest first, with the part of each RSP packet
    for (int unsigned k = 0; k < POSITIONS; k++) begin
      pos = RSP_SLOTS + k;
      if (path_valid[0][k] && path_class[0][k] == SCLASS_RSP) begin
        if (path_flit[0][k].head) home = kind_of(path_flit[0][k]) <= RSP_LAST_HOME_KIND;
      end
      if (path_valid[0][k] && mark_of(path_flit[0][k]) != MARK_NONE) begin
        if (path_class[0][k] != stream_class(WATCH)) mark_bad[1] = 1'b1;
        if (WATCH >= S_RSPH && home != (WATCH == S_RSPH)) mark_bad[1] = 1'b1;
        if (mark_of(path_flit[0][k]) == MARK_A) a_pos = pos;
        if (mark_of(path_flit[0][k]) == MARK_B) b_pos = pos;
      end
    end
    if (g_end[0].u_link.u_tx.busy_r[2] && home != (g_end[0].u_link.u_tx.rsp_src_r == 1'b0))
      mark_bad[2] = 1'b1;

  end

  // Entered marks stay in the path until they leave, in their order
  assign mark_bad[3] = !a_in_r && (a_copies != '0 || a_out_r)
      || !b_in_r && (b_copies != '0 || b_out_r);
  assign mark_bad[4] = b_in_r && !a_in_r || a_in_r && !(live_r && both_up);
  assign mark_bad[5] = a_in_r && 32'(a_copies) + 32'(a_out_r) != 1
      || b_in_r && 32'(b_copies) + 32'(b_out_r) != 1;
  assign mark_bad[6] = b_out_r && !a_out_r || a_copies != '0 && b_copies != '0 && a_pos >= b_pos;

  assign o_mark_inv_ok = mark_bad == '0;

  // Properties
  // 0 send credits within the full count, never spent without one
  // 1 no credit arrives at a full count
  // 2 owed and given-out counts within the full count, RSP buffer never
  //   written when full
  // 3 line credits within their count
  // 4 A and B leave at most once each, and only after they entered
  // 5 B never leaves before A
  // 6 while both ends stay UP, A and B are each in the path until they leave
  // 7 the PHY model never overflows
  // 8 no flit breaks a rule of the link at either end
  for (genvar e = 0; e < ENDS; e++) begin : g_check
    logic credit_ok;
    logic arrive_ok;
    logic owed_ok;
    logic line_ok;

    always_comb begin
      credit_ok = 32'(g_end[e].u_link.u_tx.u_req_credit.count_r) <= REQ_CREDITS
          && 32'(g_end[e].u_link.u_tx.u_snp_credit.count_r) <= SNP_CREDITS
          && 32'(g_end[e].u_link.u_tx.u_rsp_credit.count_r) <= RSP_SLOTS
          && (!g_end[e].u_link.u_tx.spend[0] || g_end[e].u_link.u_tx.has_credit[0])
          && (!g_end[e].u_link.u_tx.spend[1] || g_end[e].u_link.u_tx.has_credit[1])
          && (!g_end[e].u_link.u_tx.spend[2] || g_end[e].u_link.u_tx.has_credit[2]);
      arrive_ok = !(up[e] && g_end[e].u_link.u_tx.u_req_credit.credit_in_r
                    && 32'(g_end[e].u_link.u_tx.u_req_credit.count_r) == REQ_CREDITS
                    && !g_end[e].u_link.u_tx.spend[0])
          && !(up[e] && g_end[e].u_link.u_tx.u_snp_credit.credit_in_r
               && 32'(g_end[e].u_link.u_tx.u_snp_credit.count_r) == SNP_CREDITS
               && !g_end[e].u_link.u_tx.spend[1])
          && !(up[e] && g_end[e].u_link.u_tx.u_rsp_credit.credit_in_r
               && 32'(g_end[e].u_link.u_tx.u_rsp_credit.count_r) == RSP_SLOTS
               && !g_end[e].u_link.u_tx.spend[2]);
      owed_ok = 32'(g_end[e].u_link.u_rx.u_req_ret.owed_r)
          + 32'(g_end[e].u_link.u_rx.u_req_ret.given_r) <= REQ_CREDITS
          && 32'(g_end[e].u_link.u_rx.u_snp_ret.owed_r)
          + 32'(g_end[e].u_link.u_rx.u_snp_ret.given_r) <= SNP_CREDITS
          && 32'(g_end[e].u_link.u_rx.u_rsp_ret.owed_r)
          + 32'(g_end[e].u_link.u_rx.u_rsp_ret.given_r) <= RSP_SLOTS
          && 32'(g_end[e].u_link.u_rx.u_rsp_buf.count_r) <= RSP_SLOTS
          && !(g_end[e].u_link.u_rx.take[2]
               && 32'(g_end[e].u_link.u_rx.u_rsp_buf.count_r) == RSP_SLOTS);
      line_ok = 32'(g_end[e].u_link.u_tx.line_r) <= LINE_CREDITS
          && !(g_end[e].u_link.u_tx.spend_line && g_end[e].u_link.u_tx.line_r == '0);
    end
  end

  always_comb begin
    o_ok[0] = g_check[0].credit_ok && g_check[1].credit_ok;
    o_ok[1] = g_check[0].arrive_ok && g_check[1].arrive_ok;
    o_ok[2] = g_check[0].owed_ok && g_check[1].owed_ok;
    o_ok[3] = g_check[0].line_ok && g_check[1].line_ok;
    o_ok[4] = !(a_leaves && (a_out_r || !a_in_r)) && !(b_leaves && (b_out_r || !b_in_r));
    o_ok[5] = !(b_leaves && live_r && !a_out_r);
    o_ok[6] = !(live_r && both_up && a_in_r && 32'(a_copies) + 32'(a_out_r) != 1)
        && !(live_r && both_up && b_in_r && 32'(b_copies) + 32'(b_out_r) != 1);
    o_ok[8] = !g_end[0].u_link.u_rx.o_rule_err && !g_end[1].u_link.u_rx.o_rule_err;
    o_ok[7] = !(phy_push[0] && !phy_pop[0] && 32'(fifo_n_r[0]) == PHY_DEPTH)
        && !(phy_push[1] && !phy_pop[1] && 32'(fifo_n_r[1]) == PHY_DEPTH);
  end

  // A and B both through, and B after a link that went down and up again
  logic cycled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycled_r <= 1'b0;
    end else if (state[0] == LINK_CLOSING) begin
      cycled_r <= 1'b1;
    end
  end

  assign o_cover[0] = a_out_r && b_leaves && live_r;
  assign o_cover[1] = cycled_r && a_leaves && live_r;

endmodule
