// Testbench of the register block with one configuration receiver per tile.
// Expected values come from the register map and link rules of the
// interface specification, computed here independently of the RTL.
module tb_csr #(
    parameter int unsigned K = 8
);

  import cz_pkg::*;

  localparam int unsigned N_NODES = MAX_NODES;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Register offsets
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_CONFIG = 12'h004;
  localparam logic [11:0] R_CONTROL = 12'h008;
  localparam logic [11:0] R_STATUS = 12'h00C;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] R_IRQ_STATUS = 12'h014;
  localparam logic [11:0] R_ERR_CLEAR = 12'h018;
  localparam logic [11:0] R_RB_NODE = 12'h01C;
  localparam logic [11:0] R_ERR_INFO = 12'h020;
  localparam logic [11:0] R_ERR_LINE_LO = 12'h024;
  localparam logic [11:0] R_ERR_LINE_HI = 12'h028;
  localparam logic [11:0] R_ERR_CAUSE = 12'h02C;
  localparam logic [11:0] R_SBE_COUNT = 12'h030;
  localparam logic [11:0] R_UNREACH_LO = 12'h034;
  localparam logic [11:0] R_UNREACH_HI = 12'h038;
  localparam logic [11:0] R_ALIVE_LO = 12'h040;
  localparam logic [11:0] R_LIVE_LO = 12'h048;
  localparam logic [11:0] R_FAULT_H_LO = 12'h050;
  localparam logic [11:0] R_FAULT_V_LO = 12'h058;
  localparam logic [11:0] R_ERR_PEND_LO = 12'h060;
  localparam logic [11:0] R_UNREACH_PEND_LO = 12'h068;
  localparam logic [11:0] R_ERR_LOST_LO = 12'h078;
  localparam logic [11:0] R_SOCKET = 12'h080;
  localparam logic [11:0] R_LINK_CTRL = 12'h084;
  localparam logic [11:0] R_LINK_STATUS = 12'h088;
  localparam logic [11:0] R_LINK_ERR = 12'h08C;
  localparam logic [11:0] R_REMAP = 12'h100;

  localparam int unsigned LOCAL_WAITS = 1;
  localparam int unsigned TILE_WAITS = 4;
  localparam int unsigned COMMIT_CYCLES = K * K + 67;

  // Error sources of a tile: home, agent, NI, bridge, I/O port
  localparam int unsigned SOURCES = 5;
  localparam int unsigned CAUSES = 9;

  // The bridge sits at node K-1 unless the build leaves it out
`ifdef CZ_NO_SOCK
  localparam bit HAS_SOCK = 1'b0;
`else
  localparam bit HAS_SOCK = 1'b1;
`endif
  localparam int unsigned SOCK_NODE = K - 1;

  logic clk;
  logic rst_n;
  logic socket_strap;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // Register block side
  cz_cfg_bus_t cfg;
  logic rb_valid;
  logic [5:0] rb_node;
  logic [3:0] rb_reg;
  logic [N_NODES-1:0][31:0] rb_data;
  logic [N_NODES-1:0] err_sum;
  logic [N_NODES-1:0] err_lost;
  logic [N_NODES-1:0] unreach_sum;
  logic [N_NODES-1:0] wave_done;

  // Tile side
  logic [N_NODES-1:0][31:0] tile_rb_data;
  logic [N_NODES-1:0] tile_err_sum;
  logic [N_NODES-1:0] tile_err_lost;
  logic [N_NODES-1:0][N_NODES-1:0][5:0] tile_remap;
  logic [N_NODES-1:0][N_NODES-1:0] tile_live;
  cz_tile_links_t [N_NODES-1:0] tile_links;
  logic [N_NODES-1:0] tile_inject;
  logic [N_NODES-1:0][SOURCES-1:0] err_valid;
  cz_err_rec_t [N_NODES-1:0][SOURCES-1:0] err_rec;
  logic [N_NODES-1:0] sbe;
  logic [N_NODES-1:0][N_NODES-1:0] unreach;
  logic [N_NODES-1:0] tile_wave_done;
  logic [N_NODES-1:0] tile_two_sockets;
  logic [N_NODES-1:0][5:0] tile_sock_bit;
  cz_line_t [N_NODES-1:0] tile_sock_mask;
  logic [N_NODES-1:0] tile_link_enable;
  logic [N_NODES-1:0] tile_link_clear;
  logic [N_NODES-1:0] tile_sock_cfg_err;
  logic [N_NODES-1:0] cfg_err_valid;
  cz_err_rec_t [N_NODES-1:0] cfg_err_rec;
  logic [31:0] link_status;
  logic [31:0] link_err;
  int unsigned link_clears;

  // Dead tiles drive junk in place of their outputs
  logic [N_NODES-1:0] junk_en;
  logic junk_x;
  logic [N_NODES-1:0][31:0] junk_data;
  logic [N_NODES-1:0] junk_bits;

  // Testbench view of the registers
  logic [N_NODES-1:0] m_alive;
  logic [N_NODES-1:0] m_live;
  logic [N_NODES-1:0] m_fault_h;
  logic [N_NODES-1:0] m_fault_v;
  logic [N_NODES-1:0][5:0] m_remap;
  logic [CAUSES-1:0] m_irq_en;
  logic [1:0] m_sockets;
  logic [5:0] m_sock_bit;
  logic m_link_en;
  logic m_sock_cfg_err;

  // Testbench model of each tile's error log
  logic [N_NODES-1:0] m_rec_valid;
  cz_err_rec_t [N_NODES-1:0] m_rec;
  int unsigned m_err_count[N_NODES];
  int unsigned m_sbe_count[N_NODES];
  logic [N_NODES-1:0][CAUSES-1:0] m_cause;

  int unsigned errors;
  int unsigned cycle;
  bit reset_seen;
  string test_name;

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Design under test
  cz_csr #(
      .K(K)
  ) u_csr (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_socket      (socket_strap),
      .i_apb_psel    (psel),
      .i_apb_penable (penable),
      .i_apb_pwrite  (pwrite),
      .i_apb_paddr   (paddr),
      .i_apb_pwdata  (pwdata),
      .o_apb_prdata  (prdata),
      .o_apb_pready  (pready),
      .o_apb_pslverr (pslverr),
      .o_irq         (irq),
      .o_cfg         (cfg),
      .o_rb_valid    (rb_valid),
      .o_rb_node     (rb_node),
      .o_rb_reg      (rb_reg),
      .i_rb_data     (rb_data),
      .i_err_sum     (err_sum),
      .i_err_lost    (err_lost),
      .i_unreach_sum (unreach_sum),
      .i_wave_done   (wave_done)
  );

  for (genvar n = 0; n < N_NODES; n++) begin : g_node
    if ((n % 8) < K && (n / 8) < K) begin : g_tile
      // The configuration check of node K-1 is one more error source,
      // fed back as in the tile
      cz_cfg_rx #(
          .K          (K),
          .ERR_SOURCES(SOURCES + 1),
          .SOCK       (HAS_SOCK && n == SOCK_NODE)
      ) u_rx (
          .i_clk           (clk),
          .i_rst_n         (rst_n),
          .i_node          (cz_node_t'(n)),
          .i_cfg           (cfg),
          .o_remap         (tile_remap[n]),
          .o_live          (tile_live[n]),
          .o_links         (tile_links[n]),
          .o_inject_en     (tile_inject[n]),
          .o_wave_start    (),
          .o_two_sockets   (tile_two_sockets[n]),
          .o_sock_bit      (tile_sock_bit[n]),
          .o_sock_mask     (tile_sock_mask[n]),
          .o_link_enable   (tile_link_enable[n]),
          .o_link_err_clear(tile_link_clear[n]),
          .o_sock_cfg_err  (tile_sock_cfg_err[n]),
          .o_cfg_err_valid (cfg_err_valid[n]),
          .o_cfg_err       (cfg_err_rec[n]),
          .i_link_status   (n == SOCK_NODE ? link_status : '0),
          .i_link_err      (n == SOCK_NODE ? link_err : '0),
          .i_err_valid     ({cfg_err_valid[n], err_valid[n]}),
          .i_err           ({cfg_err_rec[n], err_rec[n]}),
          .i_sbe      (sbe[n]),
          .i_unreach  (unreach[n]),
          .i_rb_valid (rb_valid),
          .i_rb_node  (rb_node),
          .i_rb_reg   (rb_reg),
          .o_rb_data  (tile_rb_data[n]),
          .o_err_sum  (tile_err_sum[n]),
          .o_err_lost (tile_err_lost[n])
      );
      assign rb_data[n] = junk_en[n] ? (junk_x ? 'x : junk_data[n]) : tile_rb_data[n];
      assign err_sum[n] = junk_en[n] ? (junk_x ? 1'bx : junk_bits[n]) : tile_err_sum[n];
      assign err_lost[n] = junk_en[n] ? (junk_x ? 1'bx : !junk_bits[n]) : tile_err_lost[n];
      assign unreach_sum[n] = junk_en[n] ? (junk_x ? 1'bx : !junk_bits[n]) : |unreach[n];
      assign wave_done[n] = junk_en[n] ? (junk_x ? 1'bx : 1'b0) : tile_wave_done[n];
    end else begin : g_pad
      assign rb_data[n] = '0;
      assign err_sum[n] = 1'b0;
      assign err_lost[n] = 1'b0;
      assign unreach_sum[n] = 1'b0;
      assign wave_done[n] = 1'b1;
      assign tile_remap[n] = '0;
      assign tile_live[n] = '0;
      assign tile_links[n] = '0;
      assign tile_inject[n] = 1'b0;
      assign tile_rb_data[n] = '0;
      assign tile_err_sum[n] = 1'b0;
      assign tile_err_lost[n] = 1'b0;
      assign tile_two_sockets[n] = 1'b0;
      assign tile_sock_bit[n] = '0;
      assign tile_sock_mask[n] = '0;
      assign tile_link_enable[n] = 1'b0;
      assign tile_link_clear[n] = 1'b0;
      assign tile_sock_cfg_err[n] = 1'b0;
      assign cfg_err_valid[n] = 1'b0;
      assign cfg_err_rec[n] = '0;
    end
  end

  // LINK_ERR clears seen at node K-1
  always @(posedge clk) begin
    if (rst_n && tile_link_clear[SOCK_NODE]) link_clears <= link_clears + 1;
  end

  always @(posedge clk) begin
    for (int n = 0; n < N_NODES; n++) begin
      junk_data[n] <= $urandom;
      junk_bits[n] <= 1'($urandom);
    end
    junk_x <= $urandom_range(0, 3) == 0;
  end

  // Nothing is offered in reset: PREADY at once, the registered outputs
  // from the first edge in reset
  always @(posedge clk) begin
    if (!rst_n && (pready !== 1'b0 || pslverr !== 1'b0)) begin
      $error("PREADY or PSLVERR high in reset");
      errors++;
    end
    if (reset_seen && !rst_n) begin
      if (rb_valid || cfg.valid || irq) begin
        $error("output active in reset: rb_valid %b cfg %b irq %b", rb_valid, cfg.valid, irq);
        errors++;
      end
      if (tile_inject != '0) begin
        $error("injection enabled in reset");
        errors++;
      end
    end
    reset_seen <= !rst_n;
  end

  // Mesh helpers
  function automatic bit is_real(int n);
    return (n % 8) < K && (n / 8) < K;
  endfunction

  function automatic logic [N_NODES-1:0] real_nodes();
    logic [N_NODES-1:0] mask = '0;
    for (int y = 0; y < K; y++) begin
      for (int x = 0; x < K; x++) begin
        mask[8*y+x] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [N_NODES-1:0] east_links();
    logic [N_NODES-1:0] mask = '0;
    for (int y = 0; y < K; y++) begin
      for (int x = 0; x + 1 < K; x++) begin
        mask[8*y+x] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [N_NODES-1:0] south_links();
    logic [N_NODES-1:0] mask = '0;
    for (int y = 0; y + 1 < K; y++) begin
      for (int x = 0; x < K; x++) begin
        mask[8*y+x] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [5:0] reset_remap(int i);
    int t = i % (K * K);
    int y = 0;
    while (t >= K) begin
      t -= K;
      y++;
    end
    return 6'(8 * y + t);
  endfunction

  // Neighbour of (y, x) in direction d: N, E, S, W
  function automatic bit neighbour(int y, int x, int d, output int ny, output int nx);
    int dy[4] = '{-1, 0, 1, 0};
    int dx[4] = '{0, 1, 0, -1};
    ny = y + dy[d];
    nx = x + dx[d];
    return ny >= 0 && ny < K && nx >= 0 && nx < K;
  endfunction

  function automatic bit link_failed(int y, int x, int d);
    int n = 8 * y + x;
    case (d)
      0: return m_fault_v[n-8];
      1: return m_fault_h[n];
      2: return m_fault_v[n];
      default: return m_fault_h[n-1];
    endcase
  endfunction

  function automatic bit link_ok(int y, int x, int d);
    int ny, nx;
    if (!neighbour(y, x, d, ny, nx)) return 1'b0;
    return m_alive[8*y+x] && m_alive[8*ny+nx] && !link_failed(y, x, d);
  endfunction

  function automatic bit node_pf(int y, int x);
    int ny, nx;
    if (!m_alive[8*y+x]) return 1'b0;
    for (int d = 0; d < 4; d++) begin
      if (neighbour(y, x, d, ny, nx) && !link_ok(y, x, d)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic cz_tile_links_t expected_links(int n);
    cz_tile_links_t rec;
    int y = n / 8;
    int x = n % 8;
    int ny, nx;
    rec = '0;
    rec.alive = m_alive[n];
    rec.pf = node_pf(y, x);
    for (int d = 0; d < 4; d++) begin
      rec.link_good[d] = link_ok(y, x, d);
      if (neighbour(y, x, d, ny, nx)) rec.nbr_pf[d] = node_pf(ny, nx);
    end
    return rec;
  endfunction

  // APB master; call at a falling edge, returns at a falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit slverr, output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > 10000) $fatal(1, "APB access to %h never completed", addr);
    end
    rdata = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    int waits;
    apb(1'b1, addr, data, rdata, slverr, waits);
    if (slverr) begin
      $error("write %h: unexpected PSLVERR", addr);
      errors++;
    end
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] expected,
                          input string what);
    logic [31:0] rdata;
    bit slverr;
    int waits;
    int want_waits;
    apb(1'b0, addr, '0, rdata, slverr, waits);
    want_waits = (addr >= R_ERR_INFO && addr <= R_UNREACH_HI) || addr == R_IRQ_STATUS ||
        addr == R_LINK_STATUS || addr == R_LINK_ERR ? TILE_WAITS : LOCAL_WAITS;
    if (slverr || rdata !== expected || waits != want_waits) begin
      $error("read %s (%h): got %h slverr %b waits %0d, expected %h waits %0d", what, addr, rdata,
             slverr, waits, expected, want_waits);
      errors++;
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_reset();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    rst_n = 1'b0;
    idle(4);
    rst_n = 1'b1;
    model_reset();
  endtask

  task automatic model_reset();
    m_alive = real_nodes();
    m_live = real_nodes();
    m_fault_h = '0;
    m_fault_v = '0;
    for (int i = 0; i < N_NODES; i++) m_remap[i] = reset_remap(i);
    m_irq_en = '0;
    m_sockets = 2'd1;
    m_sock_bit = 6'd47;
    m_link_en = 1'b0;
    m_sock_cfg_err = 1'b0;
    m_rec_valid = '0;
    m_rec = '0;
    m_cause = '0;
    for (int n = 0; n < N_NODES; n++) begin
      m_err_count[n] = 0;
      m_sbe_count[n] = 0;
    end
  endtask

  // Expected register values
  function automatic logic [31:0] expected_config();
    logic [31:0] value = '0;
    value[3:0] = 4'(K);
    value[14:8] = 7'(K * K);
`ifndef CZ_NO_FT
    value[16] = 1'b1;
    value[19] = 1'b1;
`endif
`ifndef CZ_NO_AMO
    value[17] = 1'b1;
`endif
`ifndef CZ_NO_IOP
    value[18] = 1'b1;
`endif
    value[20] = HAS_SOCK;
    return value;
  endfunction

  function automatic logic [CAUSES-1:0] all_causes();
    logic [CAUSES-1:0] causes = '0;
    for (int n = 0; n < N_NODES; n++) begin
      if (m_alive[n]) causes |= m_cause[n];
    end
    return causes;
  endfunction

  // Tiles that counted an error their record does not hold
  function automatic logic [N_NODES-1:0] lost_tiles();
    logic [N_NODES-1:0] lost = '0;
    for (int n = 0; n < N_NODES; n++) lost[n] = m_alive[n] && m_err_count[n] > 1;
    return lost;
  endfunction

  function automatic logic [N_NODES-1:0] pending_tiles();
    logic [N_NODES-1:0] pending = '0;
    for (int n = 0; n < N_NODES; n++) begin
      pending[n] = m_alive[n] && (m_cause[n] & m_irq_en) != '0;
    end
    return pending;
  endfunction

  task automatic check_status(input bit committed);
    logic [31:0] status;
    status = '0;
    status[0] = committed;
    status[2] = 1'b1;
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n) && m_alive[n] && !tile_wave_done[n]) status[2] = 1'b0;
    end
    status[3] = pending_tiles() != '0;
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n) && m_alive[n] && unreach[n] != '0) status[4] = 1'b1;
    end
    status[5] = lost_tiles() != '0;
    status[6] = m_sock_cfg_err;
    rd_check(R_STATUS, status, "STATUS");
  endtask

  task automatic check_tables();
    rd_check(R_ALIVE_LO, m_alive[31:0], "ROUTER_ALIVE_LO");
    rd_check(R_ALIVE_LO + 4, m_alive[63:32], "ROUTER_ALIVE_HI");
    rd_check(R_LIVE_LO, m_live[31:0], "TILE_LIVE_LO");
    rd_check(R_LIVE_LO + 4, m_live[63:32], "TILE_LIVE_HI");
    rd_check(R_FAULT_H_LO, m_fault_h[31:0], "LINK_FAULT_H_LO");
    rd_check(R_FAULT_H_LO + 4, m_fault_h[63:32], "LINK_FAULT_H_HI");
    rd_check(R_FAULT_V_LO, m_fault_v[31:0], "LINK_FAULT_V_LO");
    rd_check(R_FAULT_V_LO + 4, m_fault_v[63:32], "LINK_FAULT_V_HI");
    for (int i = 0; i < N_NODES; i++) begin
      rd_check(R_REMAP + 12'(4 * i), 32'(m_remap[i]), $sformatf("REMAP[%0d]", i));
    end
  endtask

  task automatic check_tile(int n);
    logic [31:0] info;
    info = '0;
    info[0] = m_rec_valid[n];
    info[1] = m_err_count[n] > 1;
    info[7:4] = m_rec[n].code;
    info[12:8] = m_rec[n].msg;
    info[31:16] = 16'(m_err_count[n] > 32'hFFFF ? 32'hFFFF : m_err_count[n]);
    wr(R_RB_NODE, 32'(n));
    rd_check(R_RB_NODE, 32'(n), "RB_NODE");
    if (!m_alive[n]) begin
      rd_check(R_ERR_INFO, '0, "ERR_INFO of a dead tile");
      rd_check(R_ERR_CAUSE, '0, "ERR_CAUSE of a dead tile");
      return;
    end
    rd_check(R_ERR_INFO, info, $sformatf("ERR_INFO[%0d]", n));
    rd_check(R_ERR_LINE_LO, m_rec[n].line[31:0], $sformatf("ERR_LINE_LO[%0d]", n));
    rd_check(R_ERR_LINE_HI, 32'(m_rec[n].line[41:32]), $sformatf("ERR_LINE_HI[%0d]", n));
    rd_check(R_ERR_CAUSE, 32'(m_cause[n]), $sformatf("ERR_CAUSE[%0d]", n));
    rd_check(R_SBE_COUNT, 32'(m_sbe_count[n] > 32'hFFFF ? 32'hFFFF : m_sbe_count[n]),
             $sformatf("SBE_COUNT[%0d]", n));
    rd_check(R_UNREACH_LO, unreach[n][31:0], $sformatf("UNREACH_LO[%0d]", n));
    rd_check(R_UNREACH_HI, unreach[n][63:32], $sformatf("UNREACH_HI[%0d]", n));
  endtask

  task automatic check_summaries();
    logic [N_NODES-1:0] pending;
    logic [N_NODES-1:0] lost;
    idle(8);
    pending = pending_tiles();
    lost = lost_tiles();
    rd_check(R_IRQ_STATUS, 32'(all_causes()), "IRQ_STATUS");
    rd_check(R_ERR_PEND_LO, pending[31:0], "ERR_PENDING_LO");
    rd_check(R_ERR_PEND_LO + 4, pending[63:32], "ERR_PENDING_HI");
    rd_check(R_ERR_LOST_LO, lost[31:0], "ERR_LOST_LO");
    rd_check(R_ERR_LOST_LO + 4, lost[63:32], "ERR_LOST_HI");
    if (irq !== (pending != '0)) begin
      $error("o_irq %b, expected %b", irq, pending != '0);
      errors++;
    end
  endtask

  function automatic logic [N_NODES-1:0] unreach_pending();
    logic [N_NODES-1:0] pending = '0;
    for (int n = 0; n < N_NODES; n++) pending[n] = is_real(n) && m_alive[n] && unreach[n] != '0;
    return pending;
  endfunction

  // Every summary register and the interrupt, after the summaries settle
  task automatic check_flags();
    logic [N_NODES-1:0] pending;
    check_summaries();
    pending = unreach_pending();
    rd_check(R_UNREACH_PEND_LO, pending[31:0], "UNREACH_PENDING_LO");
    rd_check(R_UNREACH_PEND_LO + 4, pending[63:32], "UNREACH_PENDING_HI");
    check_status(1'b1);
  endtask

  // Commit, checking the broadcast against the expected sequence
  task automatic commit_and_check(input bit wave);
    int msg;
    int busy_cycles;
    logic [31:0] rdata;
    bit slverr;
    int waits;
    cz_cfg_bus_t want;
    cz_cfg_bus_t seen[$];
    fork
      begin
        apb(1'b1, R_CONTROL, {30'd0, wave, 1'b1}, rdata, slverr, waits);
        if (slverr) begin
          $error("COMMIT write: PSLVERR");
          errors++;
        end
      end
      begin
        // The first message follows the write by one or two cycles
        int quiet = 0;
        @(posedge clk);
        while (!cfg.valid && quiet < 10) begin
          @(posedge clk);
          quiet++;
        end
        while (cfg.valid && seen.size() < COMMIT_CYCLES) begin
          seen.push_back(cfg);
          @(posedge clk);
        end
      end
    join
    busy_cycles = seen.size();
    if (busy_cycles != COMMIT_CYCLES) begin
      $error("commit sent %0d messages, expected %0d", busy_cycles, COMMIT_CYCLES);
      errors++;
    end
    msg = 0;
    for (int step = 0; step < COMMIT_CYCLES && msg < seen.size(); step++) begin
      want = '0;
      want.valid = 1'b1;
      if (step == 0 || step == COMMIT_CYCLES - 1) begin
        want.kind = CFG_CTRL;
        want.index = 6'd0;
        want.data[0] = step != 0;
        want.data[1] = step != 0 && wave;
        want.data[16:8] = m_irq_en;
      end else if (step <= K * K) begin
        int t = step - 1;
        int n = 8 * (t / K) + (t % K);
        want.kind = CFG_TILE;
        want.index = 6'(n);
        want.data[9:0] = expected_links(n);
        want.data[32] = m_sockets == 2'd2;
        want.data[38:33] = m_sock_bit;
      end else if (step <= K * K + 64) begin
        int i = step - 1 - K * K;
        want.kind = CFG_REMAP;
        want.index = 6'(i);
        want.data[5:0] = m_remap[i];
      end else begin
        want.kind = CFG_LIVE;
        want.data = m_live;
      end
      if (seen[msg] !== want) begin
        $error("commit message %0d: got kind %0d index %0d data %h, expected kind %0d index %0d data %h",
               step, seen[msg].kind, seen[msg].index, seen[msg].data, want.kind, want.index,
               want.data);
        errors++;
      end
      msg++;
    end

    // Every tile's copies
    idle(2);
    for (int n = 0; n < N_NODES; n++) begin
      if (!is_real(n)) continue;
      if (tile_links[n] !== expected_links(n)) begin
        $error("node %0d link record %b, expected %b", n, tile_links[n], expected_links(n));
        errors++;
      end
      if (tile_remap[n] !== m_remap || tile_live[n] !== m_live || tile_inject[n] !== 1'b1) begin
        $error("node %0d tables differ after the commit", n);
        errors++;
      end
      if (tile_two_sockets[n] !== (m_sockets == 2'd2) || tile_sock_bit[n] !== m_sock_bit ||
          tile_sock_mask[n] !== expected_sock_mask()) begin
        $error("node %0d socket settings: two %b bit %0d mask %h, expected %b %0d %h", n,
               tile_two_sockets[n], tile_sock_bit[n], tile_sock_mask[n], m_sockets == 2'd2,
               m_sock_bit, expected_sock_mask());
        errors++;
      end
    end
    m_sock_cfg_err = m_sockets == 2'd2 && remap_names_sock();
    if (HAS_SOCK && tile_sock_cfg_err[SOCK_NODE] !== m_sock_cfg_err) begin
      $error("node K-1 configuration error flag %b, expected %b", tile_sock_cfg_err[SOCK_NODE],
             m_sock_cfg_err);
      errors++;
    end
    check_status(1'b1);
  endtask

  // Line mask of the home socket's bit: line bit SOCK_BIT - 6
  function automatic cz_line_t expected_sock_mask();
    cz_line_t mask = '0;
    if (m_sockets == 2'd2) mask[m_sock_bit-6] = 1'b1;
    return mask;
  endfunction

  function automatic bit remap_names_sock();
    for (int i = 0; i < N_NODES; i++) begin
      if (m_remap[i] == 6'(SOCK_NODE)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Error pulses into one tile in one cycle, one code per source (ERR_NONE
  // for a source that reports nothing), modelled as the specification
  // states: the lowest-numbered source is recorded, every report counts.
  task automatic log_errors(int n, cz_err_e codes[SOURCES], bit with_sbe, bit clear_now);
    cz_err_rec_t rec[SOURCES];
    for (int s = 0; s < SOURCES; s++) begin
      rec[s].code = codes[s];
      rec[s].msg = cz_msg_e'($urandom_range(0, 26));
      rec[s].line = {$urandom, $urandom};
      err_valid[n][s] = codes[s] != ERR_NONE;
      err_rec[n][s] = rec[s];
    end
    sbe[n] = with_sbe;
    @(negedge clk);
    err_valid[n] = '0;
    sbe[n] = 1'b0;
    if (clear_now) begin
      m_rec_valid[n] = 1'b0;
      m_rec[n] = '0;
      m_err_count[n] = 0;
      m_sbe_count[n] = 0;
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (codes[s] == ERR_NONE) continue;
      if (!m_rec_valid[n]) begin
        m_rec_valid[n] = 1'b1;
        m_rec[n] = rec[s];
      end
      m_err_count[n]++;
      m_cause[n][codes[s]-1] = 1'b1;
    end
    if (with_sbe) begin
      m_sbe_count[n]++;
      m_cause[n][0] = 1'b1;
    end
  endtask

  // One report from a random source
  task automatic log_error(int n, cz_err_e code, bit with_sbe, bit clear_now);
    cz_err_e codes[SOURCES];
    foreach (codes[s]) codes[s] = ERR_NONE;
    codes[$urandom_range(0, SOURCES - 1)] = code;
    log_errors(n, codes, with_sbe, clear_now);
  endtask

  function automatic int random_tile();
    int n;
    do n = $urandom_range(0, N_NODES - 1); while (!is_real(n));
    return n;
  endfunction

  // Tests
  task automatic test_regs();
    logic [31:0] rdata;
    bit slverr;
    int waits;
    logic [31:0] value;
    bit defined;

    // Reset values
    rd_check(R_ID, 32'h435A0100, "ID");
    rd_check(R_CONFIG, expected_config(), "CONFIG");
    rd_check(R_CONTROL, '0, "CONTROL");
    check_status(1'b0);
    rd_check(R_IRQ_ENABLE, '0, "IRQ_ENABLE");
    rd_check(R_IRQ_STATUS, '0, "IRQ_STATUS");
    rd_check(R_ERR_CLEAR, '0, "ERR_CLEAR");
    rd_check(R_RB_NODE, '0, "RB_NODE");
    rd_check(R_ERR_PEND_LO, '0, "ERR_PENDING_LO");
    rd_check(R_ERR_PEND_LO + 4, '0, "ERR_PENDING_HI");
    rd_check(R_UNREACH_PEND_LO, '0, "UNREACH_PENDING_LO");
    rd_check(R_UNREACH_PEND_LO + 4, '0, "UNREACH_PENDING_HI");
    rd_check(R_ERR_LOST_LO, '0, "ERR_LOST_LO");
    rd_check(R_ERR_LOST_LO + 4, '0, "ERR_LOST_HI");
    check_tables();
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n)) check_tile(n);
    end

    // Writes land under their masks
    for (int round = 0; round < 3; round++) begin
      value = $urandom;
      wr(R_ALIVE_LO, value);
      m_alive[31:0] = value & real_nodes() >> 0;
      value = $urandom;
      wr(R_ALIVE_LO + 4, value);
      m_alive[63:32] = value & real_nodes() >> 32;
      value = $urandom;
      wr(R_LIVE_LO, value);
      m_live[31:0] = value & real_nodes() >> 0;
      value = $urandom;
      wr(R_LIVE_LO + 4, value);
      m_live[63:32] = value & real_nodes() >> 32;
      value = $urandom;
      wr(R_FAULT_H_LO, value);
      m_fault_h[31:0] = value & east_links() >> 0;
      value = $urandom;
      wr(R_FAULT_H_LO + 4, value);
      m_fault_h[63:32] = value & east_links() >> 32;
      value = $urandom;
      wr(R_FAULT_V_LO, value);
      m_fault_v[31:0] = value & south_links() >> 0;
      value = $urandom;
      wr(R_FAULT_V_LO + 4, value);
      m_fault_v[63:32] = value & south_links() >> 32;
      for (int i = 0; i < N_NODES; i++) begin
        value = $urandom;
        wr(R_REMAP + 12'(4 * i), value);
        m_remap[i] = value[5:0];
      end
      value = $urandom;
      wr(R_IRQ_ENABLE, value);
      m_irq_en = value[CAUSES-1:0];
      value = $urandom;
      wr(R_RB_NODE, value);
      rd_check(R_RB_NODE, 32'(value[5:0]), "RB_NODE");
      rd_check(R_IRQ_ENABLE, 32'(m_irq_en), "IRQ_ENABLE");
      check_tables();
    end

    // Read-only registers ignore writes
    wr(R_ID, '1);
    wr(R_CONFIG, '1);
    wr(R_STATUS, '1);
    wr(R_ERR_PEND_LO, '1);
    wr(R_UNREACH_PEND_LO + 4, '1);
    wr(R_ERR_LOST_LO, '1);
    rd_check(R_ID, 32'h435A0100, "ID after a write");
    rd_check(R_CONFIG, expected_config(), "CONFIG after a write");
    check_status(1'b0);

    // Every word address, and unaligned ones
    for (int word = 0; word < 1024; word++) begin
      defined = word <= 14 || (word >= 16 && word <= 27) || (word >= 30 && word <= 35) ||
          (word >= 64 && word <= 127);
      apb(1'b0, 12'(4 * word), '0, rdata, slverr, waits);
      if (slverr != !defined || (!defined && rdata != '0)) begin
        $error("read of %h: PSLVERR %b data %h", 12'(4 * word), slverr, rdata);
        errors++;
      end
      if (!defined && word % 7 == 0) begin
        apb(1'b1, 12'(4 * word), '1, rdata, slverr, waits);
        if (!slverr || waits != LOCAL_WAITS) begin
          $error("write of %h: PSLVERR %b waits %0d", 12'(4 * word), slverr, waits);
          errors++;
        end
      end
    end
    for (int off = 1; off < 4; off++) begin
      apb(1'b0, R_IRQ_ENABLE + 12'(off), '0, rdata, slverr, waits);
      if (!slverr) begin
        $error("unaligned read at offset %0d: no PSLVERR", off);
        errors++;
      end
      apb(1'b1, R_REMAP + 12'(off), '1, rdata, slverr, waits);
      if (!slverr) begin
        $error("unaligned write at offset %0d: no PSLVERR", off);
        errors++;
      end
    end
    check_tables();
    rd_check(R_IRQ_ENABLE, 32'(m_irq_en), "IRQ_ENABLE after the sweep");
  endtask

  task automatic set_fault_map(logic [N_NODES-1:0] alive, logic [N_NODES-1:0] fault_h,
                               logic [N_NODES-1:0] fault_v);
    m_alive = alive & real_nodes();
    m_live = m_alive;
    m_fault_h = fault_h & east_links();
    m_fault_v = fault_v & south_links();
    wr(R_ALIVE_LO, m_alive[31:0]);
    wr(R_ALIVE_LO + 4, m_alive[63:32]);
    wr(R_LIVE_LO, m_live[31:0]);
    wr(R_LIVE_LO + 4, m_live[63:32]);
    wr(R_FAULT_H_LO, fault_h[31:0]);
    wr(R_FAULT_H_LO + 4, fault_h[63:32]);
    wr(R_FAULT_V_LO, fault_v[31:0]);
    wr(R_FAULT_V_LO + 4, fault_v[63:32]);
  endtask

  task automatic test_commit();
    logic [N_NODES-1:0] alive;
    logic [N_NODES-1:0] fault_h;
    logic [N_NODES-1:0] fault_v;
    logic [31:0] rdata;
    bit slverr;
    int waits;

    // Before a commit every link is masked and injection held
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n) && (tile_links[n].link_good != '0 || tile_inject[n])) begin
        $error("node %0d: links or injection open before the commit", n);
        errors++;
      end
    end

    // Fault-free commit with the reset values
    commit_and_check(1'b0);

    // The die of the routing paper's example at K = 7: its node 24 is our
    // node 27, and a few links around it and elsewhere have failed.
    if (K == 7) begin
      alive = real_nodes();
      alive[27] = 1'b0;
      fault_h = '0;
      fault_v = '0;
      fault_h[8*1+2] = 1'b1;
      fault_h[8*2+3] = 1'b1;
      fault_h[8*4+4] = 1'b1;
      fault_h[8*5+0] = 1'b1;
      fault_v[8*1+1] = 1'b1;
      fault_v[8*2+2] = 1'b1;
      fault_v[8*3+5] = 1'b1;
      fault_v[8*5+6] = 1'b1;
      set_fault_map(alive, fault_h, fault_v);
      for (int i = 0; i < N_NODES; i++) begin
        if (m_remap[i] == 6'd27) begin
          m_remap[i] = 6'd0;
          wr(R_REMAP + 12'(4 * i), 0);
        end
      end
      commit_and_check(1'b1);
      if (tile_links[26].link_good[DIR_EAST] || !tile_links[26].pf ||
          tile_links[28].nbr_pf[DIR_WEST]) begin
        $error("node 26 or 28 wrong around dead node 27");
        errors++;
      end
    end

    // Random fault maps
    for (int round = 0; round < 4; round++) begin
      alive = {$urandom, $urandom} | {$urandom, $urandom};
      fault_h = {$urandom, $urandom} & {$urandom, $urandom};
      fault_v = {$urandom, $urandom} & {$urandom, $urandom};
      set_fault_map(alive, fault_h, fault_v);
      for (int i = 0; i < N_NODES; i++) begin
        m_remap[i] = 6'($urandom);
        wr(R_REMAP + 12'(4 * i), 32'(m_remap[i]));
      end
      commit_and_check(round[0]);
    end

    // A write during a commit waits for its end
    wr(R_CONTROL, 32'h1);
    apb(1'b1, R_IRQ_ENABLE, 32'h3F, rdata, slverr, waits);
    if (waits < COMMIT_CYCLES - 5 || slverr) begin
      $error("write during a commit took %0d waits, slverr %b", waits, slverr);
      errors++;
    end
    m_irq_en = 6'h3F;
    rd_check(R_IRQ_ENABLE, 32'h3F, "IRQ_ENABLE written during a commit");
    idle(2);
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n) && tile_inject[n] !== 1'b1) begin
        $error("node %0d: an IRQ_ENABLE write changed injection", n);
        errors++;
      end
    end

    test_summaries();
  endtask

  function automatic int random_alive_tile();
    int n;
    do n = random_tile(); while (!m_alive[n]);
    return n;
  endfunction

  // Summaries in operation, on the last fault map. Alive and dead tiles
  // raise causes and unreachable reports and hold a wave running.
  task automatic test_summaries();
    int n;
    int dead;
    logic [5:0] cause;

    if ((m_alive & real_nodes()) == '0) begin
      $display("summaries: no alive tile in the last fault map");
      return;
    end
    dead = -1;
    for (int t = 0; t < N_NODES; t++) begin
      if (is_real(t) && !m_alive[t]) dead = t;
    end
    check_flags();

    // A cause with its enable clear shows in IRQ_STATUS only
    n = random_alive_tile();
    cause = 6'b1 << $urandom_range(5, 0);
    m_irq_en = ~cause;
    wr(R_IRQ_ENABLE, 32'(m_irq_en));
    log_error(n, cz_err_e'($clog2(cause) + 1), 1'b0, 1'b0);
    check_flags();
    if (irq !== 1'b0 || all_causes() == '0) begin
      $error("a disabled cause: o_irq %b, causes %b", irq, all_causes());
      errors++;
    end

    // Its enable raises the interrupt
    m_irq_en = 6'h3F;
    wr(R_IRQ_ENABLE, 32'(m_irq_en));
    check_flags();
    if (irq !== 1'b1) begin
      $error("an enabled cause left o_irq low");
      errors++;
    end

    // More tiles with errors, corrected ones included
    for (int i = 0; i < 6; i++) begin
      log_error(random_alive_tile(), cz_err_e'($urandom_range(1, 6)), $urandom_range(0, 1), 1'b0);
    end
    check_flags();
    check_tile(n);

    // A dead tile's error stays out of every summary
    if (dead >= 0) begin
      log_error(dead, ERR_DIR_DBE, 1'b1, 1'b0);
      check_flags();
    end

    // Unreachable reports from alive tiles and a dead one
    for (int i = 0; i < 3; i++) unreach[random_alive_tile()] = {$urandom, $urandom} | 64'h1;
    if (dead >= 0) unreach[dead] = '1;
    check_flags();
    check_tile(n);

    // A wave still running in one alive tile clears WAVE_DONE
    n = random_alive_tile();
    tile_wave_done[n] = 1'b0;
    check_flags();
    tile_wave_done[n] = 1'b1;
    check_flags();
    if (dead >= 0) begin
      tile_wave_done[dead] = 1'b0;
      check_flags();
    end

    // Everything clears again
    unreach = '0;
    tile_wave_done = '1;
    wr(R_IRQ_STATUS, 32'h3F);
    for (int t = 0; t < N_NODES; t++) m_cause[t] = '0;
    check_flags();
    if (irq !== 1'b0) begin
      $error("o_irq still high after every cause was cleared");
      errors++;
    end
  endtask

  task automatic test_errors();
    logic [N_NODES-1:0] alive;
    int n;
    int victim;
    logic [31:0] rdata;
    bit slverr;
    int waits;

    for (int i = 0; i < N_NODES; i++) unreach[i] = is_real(i) ? {$urandom, $urandom} : '0;
    commit_and_check(1'b0);
    check_summaries();

    // Errors without enables set causes but raise no interrupt
    for (int i = 0; i < 20; i++) begin
      log_error(random_tile(), cz_err_e'($urandom_range(1, 6)), $urandom_range(0, 1), 1'b0);
    end
    check_summaries();
    for (int i = 0; i < 6; i++) check_tile(random_tile());

    // Enables, W1C and clears
    m_irq_en = 6'b011110;
    wr(R_IRQ_ENABLE, 32'(m_irq_en));
    check_summaries();
    wr(R_IRQ_STATUS, 32'h0000_0006);
    for (int t = 0; t < N_NODES; t++) m_cause[t] &= ~9'h006;
    check_summaries();
    n = random_tile();
    wr(R_ERR_CLEAR, 32'(n));
    m_rec_valid[n] = 1'b0;
    m_rec[n] = '0;
    m_err_count[n] = 0;
    m_sbe_count[n] = 0;
    check_tile(n);
    for (int i = 0; i < 300; i++) begin
      log_error(n, cz_err_e'($urandom_range(1, 6)), 1'b1, 1'b0);
    end
    check_tile(n);

    // An error in the cycle that a clear reaches the tile is kept
    fork
      begin
        @(negedge clk);
        apb(1'b1, R_ERR_CLEAR, 32'(n), rdata, slverr, waits);
      end
      begin
        @(negedge clk);
        while (!(cfg.valid && cfg.kind == CFG_CTRL && cfg.index == 6'd2)) @(negedge clk);
        log_error(n, ERR_UNEXPECTED, 1'b0, 1'b1);
      end
    join
    check_tile(n);

    // Same for a cause cleared while a new one arrives
    fork
      begin
        @(negedge clk);
        apb(1'b1, R_IRQ_STATUS, 32'h3F, rdata, slverr, waits);
      end
      begin
        @(negedge clk);
        while (!(cfg.valid && cfg.kind == CFG_CTRL && cfg.index == 6'd1)) @(negedge clk);
        for (int t = 0; t < N_NODES; t++) m_cause[t] = '0;
        log_error(n, ERR_AXI, 1'b0, 1'b0);
      end
    join
    check_summaries();
    check_tile(n);

    // Both counts saturate
    n = random_tile();
    err_valid[n][3] = 1'b1;
    err_rec[n][3] = '{code: ERR_AXI, msg: MSG_MEMREAD, line: 42'h2AB_CDEF_0123};
    sbe[n] = 1'b1;
    idle(70000);
    err_valid[n] = '0;
    sbe[n] = 1'b0;
    if (!m_rec_valid[n]) begin
      m_rec_valid[n] = 1'b1;
      m_rec[n] = err_rec[n][3];
    end
    m_err_count[n] += 70000;
    m_sbe_count[n] += 70000;
    m_cause[n][0] = 1'b1;
    m_cause[n][ERR_AXI-1] = 1'b1;
    check_tile(n);

    // A dead tile drives junk, which must not reach a read or the interrupt
    victim = K == 7 ? 27 : random_tile();
    alive = real_nodes();
    alive[victim] = 1'b0;
    m_alive = alive;
    wr(R_ALIVE_LO, alive[31:0]);
    wr(R_ALIVE_LO + 4, alive[63:32]);
    junk_en[victim] = 1'b1;
    wr(R_IRQ_STATUS, 32'h3F);
    for (int t = 0; t < N_NODES; t++) m_cause[t] = '0;
    check_summaries();
    check_status(1'b1);
    rd_check(R_UNREACH_PEND_LO, unreach_mask_lo(victim), "UNREACH_PENDING_LO");
    for (int i = 0; i < 8; i++) check_tile(victim);
    check_tile(victim == 0 ? 1 : 0);
    log_error(victim, ERR_DIR_DBE, 1'b1, 1'b0);
    m_cause[victim] = '0;
    check_summaries();
    n = victim == 0 ? 1 : 0;
    log_error(n, ERR_DIR_DBE, 1'b0, 1'b0);
    check_summaries();
    check_tile(n);
    junk_en[victim] = 1'b0;
  endtask

  task automatic clear_tile(int n);
    wr(R_ERR_CLEAR, 32'(n));
    idle(4);
    m_rec_valid[n] = 1'b0;
    m_rec[n] = '0;
    m_err_count[n] = 0;
    m_sbe_count[n] = 0;
  endtask

  // Reports from several units of one tile in one cycle
  task automatic test_multi();
    cz_err_e codes[SOURCES];
    int n;
    int other;

    m_irq_en = 6'h3F;
    wr(R_IRQ_ENABLE, 32'(m_irq_en));
    n = random_tile();
    do other = random_tile(); while (other == n && K > 1);

    // Two units: the agent's report is kept, the NI's is counted and lost
    codes = '{ERR_NONE, ERR_UNEXPECTED, ERR_UNREACHABLE, ERR_NONE, ERR_NONE};
    log_errors(n, codes, 1'b0, 1'b0);
    check_tile(n);
    check_summaries();
    check_status(1'b0);

    // Three units, home among them
    clear_tile(n);
    check_tile(n);
    codes = '{ERR_DIR_DBE, ERR_NONE, ERR_UNREACHABLE, ERR_AXI, ERR_NONE};
    log_errors(n, codes, 1'b1, 1'b0);
    check_tile(n);
    check_summaries();

    // Three units without home, the I/O port last
    clear_tile(n);
    codes = '{ERR_NONE, ERR_UNEXPECTED, ERR_NONE, ERR_AXI, ERR_DMA};
    log_errors(n, codes, 1'b0, 1'b0);
    check_tile(n);
    check_summaries();

    // A single report is kept and nothing is lost, a second one is lost
    clear_tile(n);
    check_summaries();
    codes = '{ERR_NONE, ERR_NONE, ERR_NONE, ERR_AXI, ERR_NONE};
    log_errors(other, codes, 1'b0, 1'b0);
    check_tile(other);
    check_summaries();
    codes = '{ERR_NONE, ERR_NONE, ERR_UNREACHABLE, ERR_NONE, ERR_NONE};
    log_errors(other, codes, 1'b0, 1'b0);
    check_tile(other);
    check_summaries();

    // Every unit at once
    codes = '{ERR_DIR_DBE, ERR_UNEXPECTED, ERR_UNREACHABLE, ERR_AXI, ERR_DMA};
    log_errors(n, codes, 1'b1, 1'b0);
    check_tile(n);
    check_summaries();

    // Two reports in the cycle that a clear reaches the tile
    fork
      begin
        @(negedge clk);
        wr(R_ERR_CLEAR, 32'(n));
      end
      begin
        @(negedge clk);
        while (!(cfg.valid && cfg.kind == CFG_CTRL && cfg.index == 6'd2)) @(negedge clk);
        codes = '{ERR_NONE, ERR_NONE, ERR_UNREACHABLE, ERR_AXI, ERR_NONE};
        log_errors(n, codes, 1'b0, 1'b1);
      end
    join
    check_tile(n);
    check_summaries();

    // Random bursts over a few tiles, with the counts checked on the way
    for (int i = 0; i < 60; i++) begin
      int t;
      t = $urandom_range(0, 2) == 0 ? n : random_tile();
      foreach (codes[s]) begin
        codes[s] = $urandom_range(0, 1) ? cz_err_e'($urandom_range(1, 6)) : ERR_NONE;
      end
      log_errors(t, codes, $urandom_range(0, 1), 1'b0);
      if (i % 10 == 9) begin
        check_tile(t);
        clear_tile(t);
      end
    end
    check_tile(n);
    check_summaries();
    check_status(1'b0);

    // Clearing every tile drops the lost flags from the summary
    wr(R_ERR_CLEAR, 32'h100);
    idle(4);
    for (int t = 0; t < N_NODES; t++) begin
      m_rec_valid[t] = 1'b0;
      m_rec[t] = '0;
      m_err_count[t] = 0;
      m_sbe_count[t] = 0;
    end
    check_summaries();
    check_status(1'b0);
    check_tile(n);
  endtask

  function automatic logic [31:0] unreach_mask_lo(int dead);
    logic [31:0] mask = '0;
    for (int i = 0; i < 32; i++) mask[i] = is_real(i) && i != dead && unreach[i] != '0;
    return mask;
  endfunction

  task automatic test_reset();
    logic [31:0] rdata;
    bit slverr;
    int waits;

    // Reset in the middle of a readback
    commit_and_check(1'b0);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = R_ERR_INFO;
    @(negedge clk);
    penable = 1'b1;
    idle(2);
    rst_n = 1'b0;
    idle(3);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    model_reset();

    // An access in the first cycle after reset
    apb(1'b0, R_STATUS, '0, rdata, slverr, waits);
    if (rdata !== 32'h4 || slverr || waits != LOCAL_WAITS) begin
      $error("first read after reset: %h slverr %b waits %0d", rdata, slverr, waits);
      errors++;
    end
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n) && (tile_links[n].link_good != '0 || tile_inject[n])) begin
        $error("node %0d: links or injection open after reset", n);
        errors++;
      end
    end

    // Reset in the middle of a commit
    fork
      begin
        apb(1'b1, R_CONTROL, 32'h1, rdata, slverr, waits);
      end
      begin
        idle(20);
      end
    join
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    model_reset();
    check_status(1'b0);
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n) && (tile_links[n].link_good != '0 || tile_inject[n])) begin
        $error("node %0d: links or injection left open by a commit cut by reset", n);
        errors++;
      end
    end

    // Reset in the middle of a write held by a commit, then a write in the
    // first cycle after reset
    fork
      apb(1'b1, R_CONTROL, 32'h1, rdata, slverr, waits);
    join
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = R_FAULT_H_LO;
    pwdata = '1;
    @(negedge clk);
    penable = 1'b1;
    idle(5);
    rst_n = 1'b0;
    idle(2);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    model_reset();
    wr(R_FAULT_V_LO, 32'h0000_0001);
    m_fault_v[0] = 1'b1;
    check_tables();
    commit_and_check(1'b0);
  endtask

  // SOCKET as the register map gives it
  function automatic logic [31:0] expected_socket();
    return {15'd0, socket_strap, 2'd0, m_sock_bit, 6'd0, m_sockets};
  endfunction

  // A write that must complete with PSLVERR and change nothing
  task automatic wr_refused(input logic [11:0] addr, input logic [31:0] data, input string what);
    logic [31:0] rdata;
    bit slverr;
    int waits;
    apb(1'b1, addr, data, rdata, slverr, waits);
    if (!slverr || waits != LOCAL_WAITS) begin
      $error("%s: PSLVERR %b waits %0d, expected PSLVERR", what, slverr, waits);
      errors++;
    end
  endtask

  task automatic check_link_words();
    logic [31:0] status_word;
    logic [31:0] err_word;
    // The words come from node K-1 over the readback bus, and a build
    // without the bridge returns zero for both
    status_word = HAS_SOCK && m_alive[SOCK_NODE] ? link_status : '0;
    err_word = HAS_SOCK && m_alive[SOCK_NODE] ? link_err : '0;
    rd_check(R_LINK_STATUS, status_word, "LINK_STATUS");
    rd_check(R_LINK_ERR, err_word, "LINK_ERR");
  endtask

  // Bridge registers: reset values by strap, write checks, delivery by a
  // commit, LINK_CTRL at once, the status words and the remap check
  task automatic test_sock();
    logic [31:0] value;
    int config_entries;
    int first_index;
    int clears_before;

    // Reset values in socket 0 and socket 1; the strap changes only in reset
    for (int strap = 0; strap < 2; strap++) begin
      rst_n = 1'b0;
      socket_strap = strap[0];
      idle(3);
      rst_n = 1'b1;
      model_reset();
      rd_check(R_SOCKET, strap == 0 ? 32'h0000_2F01 : 32'h0001_2F01, "SOCKET reset value");
      rd_check(R_LINK_CTRL, '0, "LINK_CTRL reset value");
      check_link_words();
      check_status(1'b0);
      if (tile_link_enable[SOCK_NODE] !== 1'b0) begin
        $error("link enabled at node K-1 after reset");
        errors++;
      end
    end

    // The link down: state DOWN, no credits, as node K-1 returns it
    link_status = '0;
    link_err = '0;
    check_link_words();

    // Readback of other words from node K-1, and a dead node K-1 reads zero
    link_status = 32'h1504_3002;
    link_err = 32'h0102_0304;
    check_link_words();
    m_alive[SOCK_NODE] = 1'b0;
    wr(R_ALIVE_LO, m_alive[31:0]);
    check_link_words();
    m_alive = real_nodes();
    wr(R_ALIVE_LO, m_alive[31:0]);
    check_link_words();

    // Refused SOCKET writes
    wr_refused(R_SOCKET, 32'h0000_2F00, "SOCKET with SOCKETS = 0");
    wr_refused(R_SOCKET, 32'h0000_2F03, "SOCKET with SOCKETS = 3");
    wr_refused(R_SOCKET, 32'h0000_0E01, "SOCKET with SOCK_BIT = 14");
    wr_refused(R_SOCKET, 32'h0000_3001, "SOCKET with SOCK_BIT = 48");
    wr_refused(R_SOCKET, 32'h0000_3F02, "SOCKET with SOCK_BIT = 63");
    wr_refused(R_SOCKET, 32'h0000_0002, "SOCKET with SOCK_BIT = 0");
    if (!HAS_SOCK) wr_refused(R_SOCKET, 32'h0000_2802, "SOCKET with SOCKETS = 2 and no bridge");
    rd_check(R_SOCKET, expected_socket(), "SOCKET after refused writes");

    // Accepted writes; ID and the other bits are read-only
    wr(R_SOCKET, 32'hFFFE_CF01);
    m_sock_bit = 6'd15;
    rd_check(R_SOCKET, expected_socket(), "SOCKET with SOCK_BIT = 15");
    wr(R_SOCKET, 32'h0000_2F01);
    m_sock_bit = 6'd47;
    rd_check(R_SOCKET, expected_socket(), "SOCKET with SOCK_BIT = 47");
    if (HAS_SOCK) begin
      wr(R_SOCKET, 32'h0001_2802);
      m_sockets = 2'd2;
      m_sock_bit = 6'd40;
      rd_check(R_SOCKET, expected_socket(), "SOCKET with two sockets");
    end

    // Nothing reaches the tiles before a commit
    for (int n = 0; n < N_NODES; n++) begin
      if (is_real(n) && (tile_two_sockets[n] !== 1'b0 || tile_sock_bit[n] !== 6'd47)) begin
        $error("node %0d took socket settings without a commit", n);
        errors++;
      end
    end

    // A commit with a remap table that leaves node K-1 out
    for (int i = 0; i < N_NODES; i++) begin
      if (m_remap[i] == 6'(SOCK_NODE)) begin
        m_remap[i] = 6'(SOCK_NODE == 0 ? 1 : 0);
        wr(R_REMAP + 12'(4 * i), 32'(m_remap[i]));
      end
    end
    commit_and_check(1'b0);
    check_tile(SOCK_NODE);

    // LINK_CTRL acts at node K-1 at once, and SOCKET is then refused
    wr(R_LINK_CTRL, 32'hFFFF_FFFF);
    m_link_en = 1'b1;
    rd_check(R_LINK_CTRL, 32'h1, "LINK_CTRL enabled");
    idle(2);
    if (tile_link_enable[SOCK_NODE] !== HAS_SOCK) begin
      $error("LINK_CTRL.ENABLE did not reach node K-1");
      errors++;
    end
    wr_refused(R_SOCKET, 32'h0000_2F01, "SOCKET while ENABLE is 1");
    wr_refused(R_SOCKET, expected_socket(), "SOCKET rewritten while ENABLE is 1");
    rd_check(R_SOCKET, expected_socket(), "SOCKET after writes while enabled");

    // A write of LINK_ERR clears the counters at node K-1 and keeps ENABLE
    clears_before = link_clears;
    wr(R_LINK_ERR, 32'h0);
    idle(3);
    if (HAS_SOCK && link_clears != clears_before + 1) begin
      $error("LINK_ERR write: %0d clears at node K-1, expected 1", link_clears - clears_before);
      errors++;
    end
    if (tile_link_enable[SOCK_NODE] !== HAS_SOCK) begin
      $error("LINK_ERR write changed LINK_CTRL.ENABLE at node K-1");
      errors++;
    end
    wr(R_LINK_STATUS, '1);
    rd_check(R_LINK_CTRL, 32'h1, "LINK_CTRL after a LINK_STATUS write");
    wr(R_LINK_CTRL, 32'h0);
    m_link_en = 1'b0;
    idle(2);
    if (tile_link_enable[SOCK_NODE] !== 1'b0) begin
      $error("LINK_CTRL.ENABLE = 0 did not reach node K-1");
      errors++;
    end
    if (!HAS_SOCK) return;

    // A commit with SOCKETS = 2 and remap entries that name node K-1
    config_entries = 0;
    first_index = -1;
    for (int i = 0; i < N_NODES; i++) begin
      if (i % 5 == 2) begin
        m_remap[i] = 6'(SOCK_NODE);
        wr(R_REMAP + 12'(4 * i), 32'(SOCK_NODE));
      end
      if (m_remap[i] == 6'(SOCK_NODE)) begin
        config_entries++;
        if (first_index < 0) first_index = i;
      end
    end
    wr(R_ERR_CLEAR, 32'h100);
    for (int n = 0; n < N_NODES; n++) begin
      m_rec_valid[n] = 1'b0;
      m_rec[n] = '0;
      m_err_count[n] = 0;
      m_sbe_count[n] = 0;
    end
    m_irq_en = 9'h100;
    wr(R_IRQ_ENABLE, 32'(m_irq_en));
    m_rec_valid[SOCK_NODE] = 1'b1;
    m_rec[SOCK_NODE].code = ERR_CONFIG;
    m_rec[SOCK_NODE].msg = cz_msg_e'(0);
    m_rec[SOCK_NODE].line = LINE_W'(first_index);
    m_err_count[SOCK_NODE] = config_entries;
    m_cause[SOCK_NODE][8] = 1'b1;
    commit_and_check(1'b0);
    check_tile(SOCK_NODE);
    check_flags();
    if (irq !== 1'b1) begin
      $error("ERR_CONFIG with its enable set left o_irq low");
      errors++;
    end

    // The flag stays while the table is unchanged, and SOCKETS = 1 clears it
    m_err_count[SOCK_NODE] += config_entries;
    commit_and_check(1'b0);
    check_tile(SOCK_NODE);
    wr(R_SOCKET, 32'h0000_2801);
    m_sockets = 2'd1;
    commit_and_check(1'b0);
    check_tile(SOCK_NODE);

    // A good table with two sockets clears it too
    wr(R_SOCKET, 32'h0000_1002);
    m_sockets = 2'd2;
    m_sock_bit = 6'd16;
    for (int i = 0; i < N_NODES; i++) begin
      if (m_remap[i] == 6'(SOCK_NODE)) begin
        m_remap[i] = 6'(SOCK_NODE == 0 ? 1 : 0);
        wr(R_REMAP + 12'(4 * i), 32'(m_remap[i]));
      end
    end
    commit_and_check(1'b0);
    check_tile(SOCK_NODE);
    wr(R_IRQ_STATUS, 32'h1FF);
    for (int t = 0; t < N_NODES; t++) m_cause[t] = '0;
    check_flags();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reset_seen = 1'b0;
    socket_strap = 1'b0;
    link_status = '0;
    link_err = '0;
    link_clears = 0;
    junk_en = '0;
    err_valid = '0;
    err_rec = '0;
    sbe = '0;
    unreach = '0;
    tile_wave_done = '1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    do_reset();
    @(negedge clk);

    if (test_name == "regs" || test_name == "all") test_regs();
    if (test_name == "commit" || test_name == "all") begin
      do_reset();
      test_commit();
    end
    if (test_name == "errors" || test_name == "all") begin
      do_reset();
      test_errors();
    end
    if (test_name == "multi" || test_name == "all") begin
      do_reset();
      test_multi();
    end
    if (test_name == "reset" || test_name == "all") begin
      do_reset();
      test_reset();
    end
    if (test_name == "sock" || test_name == "all") begin
      do_reset();
      test_sock();
    end

    idle(4);
    if (errors == 0) begin
      $display("TEST PASSED: %s, K = %0d, %0d cycles", test_name, K, cycle);
    end else begin
      $fatal(1, "TEST FAILED: %s, K = %0d, %0d errors", test_name, K, errors);
    end
    $finish;
  end

endmodule
