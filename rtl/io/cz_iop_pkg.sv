// Types and helpers private to the I/O port.
package cz_iop_pkg;

  import cz_pkg::*;

  // Line reads and line writes in flight
  localparam int unsigned IOP_READS = 8;
  localparam int unsigned IOP_WRITES = 8;
  localparam int unsigned IOP_IDX_W = 3;
  localparam int unsigned CHUNK_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned LANES = AXI_STRB_W;
  localparam int unsigned MAX_SIZE = $clog2(AXI_STRB_W);

  // Transaction numbers: reads use 0 to 7 and writes 8 to 15
  localparam logic [TXN_W-1:0] TXN_READ_BASE = TXN_W'(0);
  localparam logic [TXN_W-1:0] TXN_WRITE_BASE = TXN_W'(IOP_READS);

  typedef logic [IOP_IDX_W-1:0] iop_idx_t;
  typedef logic [OFFSET_W-1:0] iop_offset_t;
  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [LANES-1:0] lanes_t;

  // One line's run of beats from a burst. Beat addresses start at offset and
  // advance by the size; only the offset bits set in wrap advance, which
  // keeps a wrapping burst inside its container when that is within a line.
  // A WRAP burst over several lines that starts inside a line comes back to
  // that line at its end. The first run is marked split and the last cont,
  // so that each line of a burst is read or written once. A write
  // continuation fills the split entry, and a read continuation takes an
  // entry of its own that plays from the split entry's buffer. last marks
  // the burst's last entry.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    cz_line_t            line;
    iop_offset_t         offset;
    logic [2:0]          size;
    iop_offset_t         wrap;
    logic [7:0]          beats;
    logic                last;
    logic                bad;
    logic                split;
    logic                cont;
  } iop_desc_t;

  // Offset of the beat after the one at offset
  function automatic iop_offset_t iop_next_offset(input iop_offset_t offset, input logic [2:0] size,
                                                  input iop_offset_t wrap);
    iop_offset_t step;
    iop_offset_t aligned;
    step = iop_offset_t'(1) << size;
    aligned = offset & ~(step - 1'b1);
    return (offset & ~wrap) | ((aligned + step) & wrap);
  endfunction

  // Byte lanes of the beat at offset: from the address up to the end of its
  // size-aligned container
  // The chunk bits of the offset do not matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lanes_t iop_lanes(input iop_offset_t offset, input logic [2:0] size);
    logic [3:0] low;
    logic [3:0] high;
    lanes_t lanes;
    low  = offset[3:0];
    high = offset[3:0] | 4'((16'd1 << size) - 1'b1);
    for (int unsigned b = 0; b < LANES; b++) begin
      lanes[b] = 4'(b) >= low && 4'(b) <= high;
    end
    return lanes;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
