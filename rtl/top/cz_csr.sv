// Register block on APB3. It holds the fault map, the remap table and the
// interrupt enables, and a commit sends them to every tile over the
// registered configuration bus. Per-tile state (error records, causes) is
// read over the readback bus, and every tile's readback word and summary
// bits are gated with our own router-alive mask before they are reduced.
module cz_csr #(
    parameter int unsigned K = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Socket number strap
    input logic i_socket,

    // APB3
    input  logic        i_apb_psel,
    input  logic        i_apb_penable,
    input  logic        i_apb_pwrite,
    input  logic [11:0] i_apb_paddr,
    input  logic [31:0] i_apb_pwdata,
    output logic [31:0] o_apb_prdata,
    output logic        o_apb_pready,
    output logic        o_apb_pslverr,
    output logic        o_irq,

    // Configuration broadcast and gating
    output cz_pkg::cz_cfg_bus_t o_cfg,

    // Readback request and the tiles' words and summaries
    output logic                               o_rb_valid,
    output logic [                  5:0]       o_rb_node,
    output logic [                  3:0]       o_rb_reg,
    input  logic [cz_pkg::MAX_NODES-1:0][31:0] i_rb_data,
    input  logic [cz_pkg::MAX_NODES-1:0]       i_err_sum,
    input  logic [cz_pkg::MAX_NODES-1:0]       i_err_lost,
    input  logic [cz_pkg::MAX_NODES-1:0]       i_unreach_sum,
    input  logic [cz_pkg::MAX_NODES-1:0]       i_wave_done
);

  import cz_pkg::*;
  import cz_csr_pkg::*;

  localparam int unsigned WORD_ADDR_W = 10;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_SIZE = MAX_NODES / GROUPS;
  localparam int unsigned LINK_REC_W = $bits(cz_tile_links_t);

  localparam logic [MAX_NODES-1:0] REAL_MASK = cz_real_mask(K);
  localparam logic [MAX_NODES-1:0] EAST_MASK = cz_east_mask(K);
  localparam logic [MAX_NODES-1:0] SOUTH_MASK = cz_south_mask(K);
  localparam logic [MAX_NODES-1:0][NODE_W-1:0] REMAP_RESET = cz_remap_reset(K);

  // Register word addresses
  localparam logic [WORD_ADDR_W-1:0] A_ID = 10'h000;
  localparam logic [WORD_ADDR_W-1:0] A_CONFIG = 10'h001;
  localparam logic [WORD_ADDR_W-1:0] A_CONTROL = 10'h002;
  localparam logic [WORD_ADDR_W-1:0] A_STATUS = 10'h003;
  localparam logic [WORD_ADDR_W-1:0] A_IRQ_ENABLE = 10'h004;
  localparam logic [WORD_ADDR_W-1:0] A_IRQ_STATUS = 10'h005;
  localparam logic [WORD_ADDR_W-1:0] A_ERR_CLEAR = 10'h006;
  localparam logic [WORD_ADDR_W-1:0] A_RB_NODE = 10'h007;
  localparam logic [WORD_ADDR_W-1:0] A_TILE_FIRST = 10'h008;
  localparam logic [WORD_ADDR_W-1:0] A_TILE_LAST = 10'h00E;
  localparam logic [WORD_ADDR_W-1:0] A_ALIVE_LO = 10'h010;
  localparam logic [WORD_ADDR_W-1:0] A_ALIVE_HI = 10'h011;
  localparam logic [WORD_ADDR_W-1:0] A_LIVE_LO = 10'h012;
  localparam logic [WORD_ADDR_W-1:0] A_LIVE_HI = 10'h013;
  localparam logic [WORD_ADDR_W-1:0] A_FAULT_H_LO = 10'h014;
  localparam logic [WORD_ADDR_W-1:0] A_FAULT_H_HI = 10'h015;
  localparam logic [WORD_ADDR_W-1:0] A_FAULT_V_LO = 10'h016;
  localparam logic [WORD_ADDR_W-1:0] A_FAULT_V_HI = 10'h017;
  localparam logic [WORD_ADDR_W-1:0] A_ERR_PEND_LO = 10'h018;
  localparam logic [WORD_ADDR_W-1:0] A_ERR_PEND_HI = 10'h019;
  localparam logic [WORD_ADDR_W-1:0] A_UNREACH_PEND_LO = 10'h01A;
  localparam logic [WORD_ADDR_W-1:0] A_UNREACH_PEND_HI = 10'h01B;
  localparam logic [WORD_ADDR_W-1:0] A_ERR_LOST_LO = 10'h01E;
  localparam logic [WORD_ADDR_W-1:0] A_ERR_LOST_HI = 10'h01F;
  localparam logic [WORD_ADDR_W-1:0] A_SOCKET = 10'h020;
  localparam logic [WORD_ADDR_W-1:0] A_LINK_CTRL = 10'h021;
  localparam logic [WORD_ADDR_W-1:0] A_LINK_STATUS = 10'h022;
  localparam logic [WORD_ADDR_W-1:0] A_LINK_ERR = 10'h023;
  localparam logic [3:0] A_REMAP_PAGE = 4'h1;

  // Identification
  localparam logic [15:0] ID_PART = 16'h435A;
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd0;
`ifdef CZ_NO_FT
  localparam logic HAS_FT = 1'b0;
`else
  localparam logic HAS_FT = 1'b1;
`endif
`ifdef CZ_NO_AMO
  localparam logic HAS_AMO = 1'b0;
`else
  localparam logic HAS_AMO = 1'b1;
`endif
`ifdef CZ_NO_IOP
  localparam logic HAS_IOP = 1'b0;
`else
  localparam logic HAS_IOP = 1'b1;
`endif
`ifdef CZ_NO_SOCK
  localparam logic HAS_SOCK = 1'b0;
`else
  localparam logic HAS_SOCK = 1'b1;
`endif
  // The wave comes with fault-tolerant routing
  localparam logic HAS_WAVE = HAS_FT;
  localparam logic [31:0] ID_VALUE = {ID_PART, ID_MAJOR, ID_MINOR};
  localparam logic [31:0] CONFIG_VALUE = {
    11'd0, HAS_SOCK, HAS_WAVE, HAS_IOP, HAS_AMO, HAS_FT, 1'b0, 7'(K * K), 4'd0, 4'(K)
  };

  // SOCKET fields and the bridge's node
  localparam int unsigned SOCKETS_W = 2;
  localparam logic [SOCKETS_W-1:0] SOCKETS_RESET = 2'd1;
  localparam logic [SOCKETS_W-1:0] SOCKETS_MAX = HAS_SOCK ? 2'd2 : 2'd1;
  localparam int unsigned SOCK_BIT_LSB = 8;
  localparam int unsigned SOCKET_ID_BIT = 16;
  localparam logic [NODE_W-1:0] SOCK_NODE = NODE_W'(K - 1);

  // Commit sequence
  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_HOLD    = 3'd1,
    SEQ_TILE    = 3'd2,
    SEQ_REMAP   = 3'd3,
    SEQ_LIVE    = 3'd4,
    SEQ_RELEASE = 3'd5
  } seq_state_e;

  // Readback pipeline: request out, tile word in, group OR, final OR
  localparam int unsigned RB_STAGES = 3;

  // Registers
  logic [MAX_NODES-1:0] alive_r;
  logic [MAX_NODES-1:0] live_r;
  logic [MAX_NODES-1:0] fault_h_r;
  logic [MAX_NODES-1:0] fault_v_r;
  logic [MAX_NODES-1:0][NODE_W-1:0] remap_r;
  cz_cause_t irq_en_r;
  logic [NODE_W-1:0] rb_sel_r;
  logic committed_r;
  logic inject_r;
  logic wave_req_r;
  logic [SOCKETS_W-1:0] sockets_r;
  logic [NODE_W-1:0] sock_bit_r;
  logic link_en_r;
  logic sock_cfg_err_r;
  logic remap_hits_sock_r;

  // APB
  logic [WORD_ADDR_W-1:0] word_addr;
  logic access;
  logic start;
  logic rd_start;
  logic wr_start;
  logic addr_defined;
  logic addr_tile;
  logic addr_remap;
  logic addr_link_rb;
  logic wr_reject;
  logic socket_bad;
  logic [SOCKETS_W-1:0] socket_wr_count;
  logic [NODE_W-1:0] socket_wr_bit;
  logic [NODE_W-1:0] remap_index;
  logic [31:0] local_rdata;
  logic [31:0] prdata_r;
  logic pready_r;
  logic pslverr_r;

  // Readback
  logic rb_start;
  cz_rb_reg_e rb_code;
  logic rb_valid_r;
  logic [NODE_W-1:0] rb_node_r;
  cz_rb_reg_e rb_reg_r;
  logic [RB_STAGES-1:0] rb_pipe_r;
  logic [GROUPS-1:0][31:0] rb_group_r;
  logic [31:0] rb_final;

  // Summaries
  logic [MAX_NODES-1:0] err_pend_r;
  logic [MAX_NODES-1:0] err_lost_r;
  logic err_lost_any_r;
  logic [MAX_NODES-1:0] unreach_pend_r;
  logic [MAX_NODES-1:0] wave_ok_r;
  logic irq_r;
  logic unreach_any_r;
  logic wave_done_r;

  // Commit sequencer and broadcast
  seq_state_e seq_state_r;
  seq_state_e seq_state_nxt;
  cz_coord_t seq_x_r;
  cz_coord_t seq_y_r;
  logic [NODE_W-1:0] seq_index_r;
  logic seq_busy;
  logic seq_start;
  cz_cfg_bus_t cfg_r;
  cz_cfg_bus_t cfg_nxt;

  // Link records of every node
  logic [MAX_NODES-1:0][3:0] link_good;
  logic [MAX_NODES-1:0] node_pf;
  cz_tile_links_t [MAX_NODES-1:0] link_rec;

  // Address decode
  assign word_addr = i_apb_paddr[11:2];
  assign addr_tile = word_addr >= A_TILE_FIRST && word_addr <= A_TILE_LAST;
  assign addr_remap = word_addr[WORD_ADDR_W-1:NODE_W] == A_REMAP_PAGE;
  assign remap_index = word_addr[NODE_W-1:0];
  assign addr_link_rb = word_addr == A_LINK_STATUS || word_addr == A_LINK_ERR;

  always_comb begin
    addr_defined = 1'b0;
    if (i_apb_paddr[1:0] == 2'b00) begin
      unique case (word_addr)
        A_ID, A_CONFIG, A_CONTROL, A_STATUS, A_IRQ_ENABLE, A_IRQ_STATUS, A_ERR_CLEAR, A_RB_NODE,
            A_ALIVE_LO, A_ALIVE_HI, A_LIVE_LO, A_LIVE_HI, A_FAULT_H_LO, A_FAULT_H_HI, A_FAULT_V_LO,
            A_FAULT_V_HI, A_ERR_PEND_LO, A_ERR_PEND_HI, A_UNREACH_PEND_LO, A_UNREACH_PEND_HI,
            A_ERR_LOST_LO, A_ERR_LOST_HI, A_SOCKET, A_LINK_CTRL, A_LINK_STATUS, A_LINK_ERR:
        addr_defined = 1'b1;
        default: addr_defined = addr_tile || addr_remap;
      endcase
    end
  end

  // Access start
  // A write waits while a commit runs, so that the tables a commit is
  // sending cannot change under it.
  assign seq_busy = seq_state_r != SEQ_IDLE;
  assign access = i_apb_psel && i_apb_penable;
  assign start = access && !pready_r && rb_pipe_r == '0 && !(i_apb_pwrite && seq_busy);
  assign rd_start = start && !i_apb_pwrite;
  assign wr_start = start && i_apb_pwrite && addr_defined && !wr_reject;
  assign rb_start = rd_start && addr_defined &&
      (addr_tile || word_addr == A_IRQ_STATUS || addr_link_rb);

  always_comb begin
    unique case (word_addr)
      A_IRQ_STATUS: rb_code = RB_CAUSE_ALL;
      A_LINK_STATUS: rb_code = RB_LINK_STATUS;
      A_LINK_ERR: rb_code = RB_LINK_ERR;
      default: rb_code = cz_rb_reg_e'(word_addr[3:0] - A_TILE_FIRST[3:0]);
    endcase
  end

  // SOCKET write check
  // A bad write completes with PSLVERR and changes nothing.
  assign socket_wr_count = i_apb_pwdata[SOCKETS_W-1:0];
  assign socket_wr_bit = i_apb_pwdata[SOCK_BIT_LSB+:NODE_W];
  assign socket_bad = socket_wr_count == '0 || socket_wr_count > SOCKETS_MAX
      || socket_wr_bit < NODE_W'(cz_sock_pkg::SOCK_BIT_MIN)
      || socket_wr_bit > NODE_W'(cz_sock_pkg::SOCK_BIT_MAX) || link_en_r;
  assign wr_reject = word_addr == A_SOCKET && socket_bad;
  assign seq_start = wr_start && word_addr == A_CONTROL && i_apb_pwdata[0];

  // Local read data
  always_comb begin
    local_rdata = '0;
    unique case (word_addr)
      A_ID: local_rdata = ID_VALUE;
      A_CONFIG: local_rdata = CONFIG_VALUE;
      A_STATUS: begin
        local_rdata = {
          25'd0,
          sock_cfg_err_r,
          err_lost_any_r,
          unreach_any_r,
          irq_r,
          wave_done_r,
          seq_busy,
          committed_r
        };
      end
      A_SOCKET: begin
        local_rdata = '0;
        local_rdata[SOCKETS_W-1:0] = sockets_r;
        local_rdata[SOCK_BIT_LSB+:NODE_W] = sock_bit_r;
        local_rdata[SOCKET_ID_BIT] = i_socket;
      end
      A_LINK_CTRL: local_rdata = 32'(link_en_r);
      A_IRQ_ENABLE: local_rdata = 32'(irq_en_r);
      A_RB_NODE: local_rdata = 32'(rb_sel_r);
      A_ALIVE_LO: local_rdata = alive_r[31:0];
      A_ALIVE_HI: local_rdata = alive_r[63:32];
      A_LIVE_LO: local_rdata = live_r[31:0];
      A_LIVE_HI: local_rdata = live_r[63:32];
      A_FAULT_H_LO: local_rdata = fault_h_r[31:0];
      A_FAULT_H_HI: local_rdata = fault_h_r[63:32];
      A_FAULT_V_LO: local_rdata = fault_v_r[31:0];
      A_FAULT_V_HI: local_rdata = fault_v_r[63:32];
      A_ERR_PEND_LO: local_rdata = err_pend_r[31:0];
      A_ERR_PEND_HI: local_rdata = err_pend_r[63:32];
      A_UNREACH_PEND_LO: local_rdata = unreach_pend_r[31:0];
      A_UNREACH_PEND_HI: local_rdata = unreach_pend_r[63:32];
      A_ERR_LOST_LO: local_rdata = err_lost_r[31:0];
      A_ERR_LOST_HI: local_rdata = err_lost_r[63:32];
      default: begin
        if (addr_remap) begin
          local_rdata = 32'(remap_r[remap_index]);
        end
      end
    endcase
  end

  // APB response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
      if (start && !rb_start) begin
        pready_r  <= 1'b1;
        pslverr_r <= !addr_defined || (i_apb_pwrite && wr_reject);
        prdata_r  <= (rd_start && addr_defined) ? local_rdata : '0;
      end else if (rb_pipe_r[RB_STAGES-1]) begin
        pready_r <= 1'b1;
        prdata_r <= rb_final;
      end
    end
  end

  // Gated with reset so that no access completes in a reset cycle
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pready  = pready_r && i_rst_n;
  assign o_apb_pslverr = pslverr_r && i_rst_n;

  // Register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r <= REAL_MASK;
      live_r <= REAL_MASK;
      fault_h_r <= '0;
      fault_v_r <= '0;
      remap_r <= REMAP_RESET;
      irq_en_r <= '0;
      rb_sel_r <= '0;
      sockets_r <= SOCKETS_RESET;
      sock_bit_r <= NODE_W'(cz_sock_pkg::SOCK_BIT_RESET);
      link_en_r <= 1'b0;
    end else if (wr_start) begin
      unique case (word_addr)
        A_SOCKET: begin
          sockets_r  <= socket_wr_count;
          sock_bit_r <= socket_wr_bit;
        end
        A_LINK_CTRL: link_en_r <= i_apb_pwdata[0];
        A_IRQ_ENABLE: irq_en_r <= i_apb_pwdata[NUM_CAUSES-1:0];
        A_RB_NODE: rb_sel_r <= i_apb_pwdata[NODE_W-1:0];
        A_ALIVE_LO: alive_r[31:0] <= i_apb_pwdata & REAL_MASK[31:0];
        A_ALIVE_HI: alive_r[63:32] <= i_apb_pwdata & REAL_MASK[63:32];
        A_LIVE_LO: live_r[31:0] <= i_apb_pwdata & REAL_MASK[31:0];
        A_LIVE_HI: live_r[63:32] <= i_apb_pwdata & REAL_MASK[63:32];
        A_FAULT_H_LO: fault_h_r[31:0] <= i_apb_pwdata & EAST_MASK[31:0];
        A_FAULT_H_HI: fault_h_r[63:32] <= i_apb_pwdata & EAST_MASK[63:32];
        A_FAULT_V_LO: fault_v_r[31:0] <= i_apb_pwdata & SOUTH_MASK[31:0];
        A_FAULT_V_HI: fault_v_r[63:32] <= i_apb_pwdata & SOUTH_MASK[63:32];
        default: begin
          if (addr_remap) begin
            remap_r[remap_index] <= i_apb_pwdata[NODE_W-1:0];
          end
        end
      endcase
    end
  end

  // Readback request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_valid_r <= 1'b0;
      rb_node_r  <= '0;
      rb_reg_r   <= RB_ERR_INFO;
      rb_pipe_r  <= '0;
    end else begin
      rb_valid_r <= rb_start;
      rb_pipe_r  <= {rb_pipe_r[RB_STAGES-2:0], rb_start};
      if (rb_start) begin
        rb_node_r <= addr_link_rb ? SOCK_NODE : rb_sel_r;
        rb_reg_r  <= rb_code;
      end
    end
  end

  assign o_rb_valid = rb_valid_r;
  assign o_rb_node  = rb_node_r;
  assign o_rb_reg   = rb_reg_r;

  // Gated OR tree, first level
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_group_r <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        logic [31:0] word;
        word = '0;
        for (int unsigned j = 0; j < GROUP_SIZE; j++) begin
          word |= i_rb_data[g*GROUP_SIZE+j] & {32{alive_r[g*GROUP_SIZE+j]}};
        end
        rb_group_r[g] <= word;
      end
    end
  end

  always_comb begin
    rb_final = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      rb_final |= rb_group_r[g];
    end
  end

  // Summary bits, gated then reduced
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_pend_r <= '0;
      err_lost_r <= '0;
      err_lost_any_r <= 1'b0;
      unreach_pend_r <= '0;
      wave_ok_r <= '1;
      irq_r <= 1'b0;
      unreach_any_r <= 1'b0;
      wave_done_r <= 1'b1;
    end else begin
      // The tiles apply IRQ_ENABLE themselves, but a dead router still marked
      // alive can drive anything here, so a zero IRQ_ENABLE also gates it.
      err_pend_r <= i_err_sum & alive_r & {MAX_NODES{|irq_en_r}};
      err_lost_r <= i_err_lost & alive_r;
      err_lost_any_r <= |err_lost_r;
      unreach_pend_r <= i_unreach_sum & alive_r;
      wave_ok_r <= i_wave_done | ~alive_r;
      irq_r <= |err_pend_r;
      unreach_any_r <= |unreach_pend_r;
      wave_done_r <= &wave_ok_r;
    end
  end

  assign o_irq = irq_r;

  // Link records
  // Directions follow cz_pkg DIR_*: north is row-1, east col+1, south
  // row+1, west col-1. Only neighbours on the K by K mesh count.
  for (genvar y = 0; y < 8; y++) begin : g_rec_row
    for (genvar x = 0; x < 8; x++) begin : g_rec_col
      localparam int unsigned N = 8 * y + x;
      localparam bit HAS_N = y > 0 && y < K && x < K;
      localparam bit HAS_E = x + 1 < K && y < K;
      localparam bit HAS_S = y + 1 < K && x < K;
      localparam bit HAS_W = x > 0 && x < K && y < K;

      if (HAS_N) begin : g_n
        assign link_good[N][DIR_NORTH] = alive_r[N] && alive_r[N-8] && !fault_v_r[N-8];
        assign link_rec[N].nbr_pf[DIR_NORTH] = node_pf[N-8];
      end else begin : g_no_n
        assign link_good[N][DIR_NORTH] = 1'b0;
        assign link_rec[N].nbr_pf[DIR_NORTH] = 1'b0;
      end

      if (HAS_E) begin : g_e
        assign link_good[N][DIR_EAST] = alive_r[N] && alive_r[N+1] && !fault_h_r[N];
        assign link_rec[N].nbr_pf[DIR_EAST] = node_pf[N+1];
      end else begin : g_no_e
        assign link_good[N][DIR_EAST] = 1'b0;
        assign link_rec[N].nbr_pf[DIR_EAST] = 1'b0;
      end

      if (HAS_S) begin : g_s
        assign link_good[N][DIR_SOUTH] = alive_r[N] && alive_r[N+8] && !fault_v_r[N];
        assign link_rec[N].nbr_pf[DIR_SOUTH] = node_pf[N+8];
      end else begin : g_no_s
        assign link_good[N][DIR_SOUTH] = 1'b0;
        assign link_rec[N].nbr_pf[DIR_SOUTH] = 1'b0;
      end

      if (HAS_W) begin : g_w
        assign link_good[N][DIR_WEST] = alive_r[N] && alive_r[N-1] && !fault_h_r[N-1];
        assign link_rec[N].nbr_pf[DIR_WEST] = node_pf[N-1];
      end else begin : g_no_w
        assign link_good[N][DIR_WEST] = 1'b0;
        assign link_rec[N].nbr_pf[DIR_WEST] = 1'b0;
      end

      assign node_pf[N] = alive_r[N] &&
          ((HAS_N && !link_good[N][DIR_NORTH]) || (HAS_E && !link_good[N][DIR_EAST]) ||
           (HAS_S && !link_good[N][DIR_SOUTH]) || (HAS_W && !link_good[N][DIR_WEST]));
      assign link_rec[N].alive = alive_r[N];
      assign link_rec[N].link_good = link_good[N];
      assign link_rec[N].pf = node_pf[N];
    end
  end

  // Commit sequence
  always_comb begin
    seq_state_nxt = seq_state_r;
    unique case (seq_state_r)
      SEQ_IDLE: begin
        if (seq_start) begin
          seq_state_nxt = SEQ_HOLD;
        end
      end
      SEQ_HOLD: seq_state_nxt = SEQ_TILE;
      SEQ_TILE: begin
        if (32'(seq_x_r) == K - 1 && 32'(seq_y_r) == K - 1) begin
          seq_state_nxt = SEQ_REMAP;
        end
      end
      SEQ_REMAP: begin
        if (seq_index_r == NODE_W'(MAX_NODES - 1)) begin
          seq_state_nxt = SEQ_LIVE;
        end
      end
      SEQ_LIVE: seq_state_nxt = SEQ_RELEASE;
      SEQ_RELEASE: seq_state_nxt = SEQ_IDLE;
      default: seq_state_nxt = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_state_r <= SEQ_IDLE;
      seq_x_r <= '0;
      seq_y_r <= '0;
      seq_index_r <= '0;
      wave_req_r <= 1'b0;
      committed_r <= 1'b0;
      inject_r <= 1'b0;
      remap_hits_sock_r <= 1'b0;
      sock_cfg_err_r <= 1'b0;
    end else begin
      seq_state_r <= seq_state_nxt;
      if (seq_start) begin
        wave_req_r <= i_apb_pwdata[1];
      end

      if (seq_state_r == SEQ_HOLD) begin
        inject_r <= 1'b0;
        seq_x_r <= '0;
        seq_y_r <= '0;
        remap_hits_sock_r <= 1'b0;
      end

      if (seq_state_r == SEQ_TILE) begin
        if (32'(seq_x_r) == K - 1) begin
          seq_x_r <= '0;
          seq_y_r <= seq_y_r + 1'b1;
        end else begin
          seq_x_r <= seq_x_r + 1'b1;
        end
        seq_index_r <= '0;
      end

      if (seq_state_r == SEQ_REMAP) begin
        seq_index_r <= seq_index_r + 1'b1;
        if (remap_r[seq_index_r] == SOCK_NODE) begin
          remap_hits_sock_r <= 1'b1;
        end
      end

      // Same check as the configuration receiver of node K-1 makes
      if (seq_state_r == SEQ_RELEASE) begin
        inject_r <= 1'b1;
        committed_r <= 1'b1;
        sock_cfg_err_r <= remap_hits_sock_r && sockets_r == 2'd2;
      end
    end
  end

  // Broadcast message of this cycle
  always_comb begin
    cfg_nxt = '0;
    unique case (seq_state_r)
      SEQ_HOLD, SEQ_RELEASE: begin
        cfg_nxt.valid = 1'b1;
        cfg_nxt.kind = CFG_CTRL;
        cfg_nxt.index = CTRL_SET;
        cfg_nxt.data[CTRL_INJECT_BIT] = seq_state_r == SEQ_RELEASE;
        cfg_nxt.data[CTRL_WAVE_BIT] = seq_state_r == SEQ_RELEASE && wave_req_r;
        cfg_nxt.data[CTRL_IRQ_EN_LSB+:NUM_CAUSES] = irq_en_r;
      end
      SEQ_TILE: begin
        cfg_nxt.valid = 1'b1;
        cfg_nxt.kind = CFG_TILE;
        cfg_nxt.index = {seq_y_r, seq_x_r};
        cfg_nxt.data[LINK_REC_W-1:0] = link_rec[{seq_y_r, seq_x_r}];
        cfg_nxt.data[CFG_TWO_SOCKETS_BIT] = sockets_r == 2'd2;
        cfg_nxt.data[CFG_SOCK_BIT_LSB+:NODE_W] = sock_bit_r;
      end
      SEQ_REMAP: begin
        cfg_nxt.valid = 1'b1;
        cfg_nxt.kind = CFG_REMAP;
        cfg_nxt.index = seq_index_r;
        cfg_nxt.data[NODE_W-1:0] = remap_r[seq_index_r];
      end
      SEQ_LIVE: begin
        cfg_nxt.valid = 1'b1;
        cfg_nxt.kind  = CFG_LIVE;
        cfg_nxt.data  = live_r;
      end
      default: begin
        // Writes that act in the tiles at once
        if (wr_start) begin
          unique case (word_addr)
            A_IRQ_ENABLE: begin
              cfg_nxt.valid = 1'b1;
              cfg_nxt.kind = CFG_CTRL;
              cfg_nxt.index = CTRL_SET;
              cfg_nxt.data[CTRL_INJECT_BIT] = inject_r;
              cfg_nxt.data[CTRL_IRQ_EN_LSB+:NUM_CAUSES] = i_apb_pwdata[NUM_CAUSES-1:0];
            end
            A_IRQ_STATUS: begin
              cfg_nxt.valid = 1'b1;
              cfg_nxt.kind = CFG_CTRL;
              cfg_nxt.index = CTRL_CLEAR_CAUSE;
              cfg_nxt.data[NUM_CAUSES-1:0] = i_apb_pwdata[NUM_CAUSES-1:0];
            end
            A_ERR_CLEAR: begin
              cfg_nxt.valid = 1'b1;
              cfg_nxt.kind = CFG_CTRL;
              cfg_nxt.index = CTRL_CLEAR_ERR;
              cfg_nxt.data[NODE_W-1:0] = i_apb_pwdata[NODE_W-1:0];
              cfg_nxt.data[CTRL_CLEAR_ALL_BIT] = i_apb_pwdata[8];
            end
            A_LINK_CTRL: begin
              cfg_nxt.valid = 1'b1;
              cfg_nxt.kind = CFG_CTRL;
              cfg_nxt.index = CTRL_LINK;
              cfg_nxt.data[CTRL_LINK_ENABLE_BIT] = i_apb_pwdata[0];
            end
            A_LINK_ERR: begin
              cfg_nxt.valid = 1'b1;
              cfg_nxt.kind = CFG_CTRL;
              cfg_nxt.index = CTRL_LINK;
              cfg_nxt.data[CTRL_LINK_ENABLE_BIT] = link_en_r;
              cfg_nxt.data[CTRL_LINK_CLEAR_BIT] = 1'b1;
            end
            default: ;
          endcase
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else begin
      cfg_r <= cfg_nxt;
    end
  end

  assign o_cfg = cfg_r;

  // APB protocol from the master
  a_penable_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_apb_psel && i_apb_penable && !o_apb_pready |=>
      $stable(
      {i_apb_paddr, i_apb_pwrite, i_apb_pwdata}
  ));

  // Our side of APB
  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_apb_pready |=> !o_apb_pready);
  a_pready_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pready |-> i_apb_psel && i_apb_penable);
  a_pslverr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready);

  // Readback and commit
  a_rb_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_rb_valid |=> !o_rb_valid);
  a_rb_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rb_pipe_r));
  a_no_write_in_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_busy |-> !wr_start);
  a_seq_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && seq_start |=> seq_busy [* (K * K + 67)] ##1 !seq_busy);
  a_socket_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sockets_r != '0 && sockets_r <= SOCKETS_MAX
      && sock_bit_r >= NODE_W'(cz_sock_pkg::SOCK_BIT_MIN)
      && sock_bit_r <= NODE_W'(cz_sock_pkg::SOCK_BIT_MAX));
  a_socket_held_while_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && link_en_r |=> $stable(
      {sockets_r, sock_bit_r}
  ));
  a_cfg_masks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((alive_r | live_r) & ~REAL_MASK) == '0 && (fault_h_r & ~EAST_MASK) == '0 &&
      (fault_v_r & ~SOUTH_MASK) == '0);

endmodule
