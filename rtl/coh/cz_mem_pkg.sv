// Types shared by the memory bridge's read and write paths.
package cz_mem_pkg;
  import cz_pkg::*;

  // Outstanding transfers
  localparam int unsigned RD_SLOTS = 32;
  localparam int unsigned WR_SLOTS = 16;
  localparam int unsigned RD_ID_W = $clog2(RD_SLOTS);
  localparam int unsigned WR_ID_W = $clog2(WR_SLOTS);
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);

  // Queue depths by the rate each channel needs. W carries a beat a cycle,
  // which a two-entry queue sustains. AR, AW and B carry one entry per line
  // of four beats, so one entry, which moves every other cycle, is enough.
  localparam int unsigned BEAT_Q_DEPTH = 2;
  localparam int unsigned LINE_Q_DEPTH = 1;

  typedef logic [RD_ID_W-1:0] rd_id_t;
  typedef logic [WR_ID_W-1:0] wr_id_t;
  typedef logic [BEAT_W-1:0] beat_t;

  localparam beat_t BEAT_LAST = beat_t'(BEATS_PER_LINE - 1);

  // Burst attributes: one line of four 16-byte beats, normal non-cacheable
  // and non-bufferable, so a B means the write reached memory
  localparam logic [7:0] AXI_LEN_LINE = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(AXI_STRB_W));
  localparam logic [3:0] AXI_CACHE_MEM = 4'b0010;
  localparam logic [2:0] AXI_PROT_DATA = 3'b000;

  // Header fields a Data packet copies from its MemRead
  typedef struct packed {
    cz_line_t         line;
    cz_node_t         req;
    cz_unit_e         dunit;
    logic [TXN_W-1:0] txn;
    logic [TRK_W-1:0] trk;
    cz_grant_e        grant;
    logic [ACK_W-1:0] acks;
  } rd_meta_t;

  // Header fields a MemWriteAck copies from its MemWrite
  typedef struct packed {
    cz_line_t         line;
    cz_node_t         src;
    logic [TRK_W-1:0] trk;
  } wr_meta_t;

  // AR or AW queue entry
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    cz_line_t            line;
  } ax_entry_t;

  // Address of a whole-line burst
  function automatic cz_axi_ax_t line_burst(input ax_entry_t entry);
    cz_axi_ax_t address;
    address = '{
        id: entry.id,
        addr: {entry.line, OFFSET_W'(0)},
        len: AXI_LEN_LINE,
        size: AXI_SIZE_BEAT,
        burst: AXI_BURST_INCR,
        lock: 1'b0,
        cache: AXI_CACHE_MEM,
        prot: AXI_PROT_DATA
    };
    return address;
  endfunction

endpackage
