// Types and reference functions of the I/O port testbench. Beat addresses
// and byte lanes follow the formulas of the AXI specification, not the
// port's own walk.
package tb_iop_pkg;
  import cz_pkg::*;

  localparam int unsigned BUS_BYTES = AXI_STRB_W;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [AXI_DATA_W-1:0] chunk_data_t;

  // One beat of a burst as the master sees it
  typedef struct {
    logic [PADDR_W-1:0] addr;
    cz_line_t           line;
    int unsigned        chunk;
    logic [15:0]        lanes;
  } beat_t;

  // A burst with its beats, W data and expected outcome
  typedef struct {
    int unsigned serial;
    logic        write;
    cz_axi_ax_t  ax;
    logic        bad;
    beat_t       beats[$];
    cz_axi_w_t   wbeats[$];
    int unsigned runs;
    longint      accepted;
  } burst_t;

  // One line write that the port must send for a burst
  typedef struct {
    int unsigned         serial;
    int unsigned         run;
    logic                last_run;
    logic [AXI_ID_W-1:0] id;
    cz_line_t            line;
    line_mask_t          mask;
    line_data_t          data;
  } line_write_t;

  typedef struct {
    chunk_data_t data;
    longint      written;
  } version_t;

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // Remap index: XOR of the seven 6-bit groups
  function automatic logic [5:0] ref_fold(input cz_line_t line);
    logic [5:0] fold;
    fold = 6'(line) ^ 6'(line >> 6) ^ 6'(line >> 12) ^ 6'(line >> 18) ^ 6'(line >> 24)
        ^ 6'(line >> 30) ^ 6'(line >> 36);
    return fold;
  endfunction

  // Initial memory contents of a 16-byte chunk
  function automatic chunk_data_t init_chunk(input logic [PADDR_W-1:0] addr, input int seed);
    logic [31:0] h;
    chunk_data_t value;
    h = 32'(addr >> 4) * 32'h9e3779b1 ^ 32'(seed);
    for (int k = 0; k < 4; k++) begin
      h = h * 32'h01000193 + 32'h7f4a7c15 + 32'(k);
      value[k*32+:32] = h ^ (h >> 13);
    end
    return value;
  endfunction

  // Beats of a supported burst, from the address formulas of the AXI
  // specification: beat addresses, the wrap boundary and byte lanes.
  function automatic void burst_beats(input cz_axi_ax_t ax, ref beat_t beats[$]);
    longint unsigned number_bytes;
    longint unsigned burst_length;
    longint unsigned start;
    longint unsigned aligned;
    longint unsigned wrap_boundary;
    longint unsigned address;
    longint unsigned lower;
    longint unsigned upper;
    logic wrapped;
    beat_t beat;
    beats.delete();
    number_bytes = 64'd1 << ax.size;
    burst_length = 64'(ax.len) + 1;
    start = 64'(ax.addr);
    aligned = (start / number_bytes) * number_bytes;
    wrap_boundary = (start / (number_bytes * burst_length)) * (number_bytes * burst_length);
    wrapped = 1'b0;
    address = start;
    for (longint unsigned n = 1; n <= burst_length; n++) begin
      if (n > 1) begin
        address = aligned + (n - 1) * number_bytes;
        if (ax.burst == AXI_BURST_WRAP) begin
          if (wrapped) begin
            address = start + (n - 1) * number_bytes - number_bytes * burst_length;
          end else if (address == wrap_boundary + number_bytes * burst_length) begin
            address = wrap_boundary;
            wrapped = 1'b1;
          end
        end
      end
      lower = address - (address / BUS_BYTES) * BUS_BYTES;
      if (n == 1) begin
        upper = aligned + (number_bytes - 1) - (address / BUS_BYTES) * BUS_BYTES;
      end else begin
        upper = lower + number_bytes - 1;
      end
      beat.addr  = PADDR_W'(address);
      beat.line  = cz_line_t'(address >> OFFSET_W);
      beat.chunk = int'((address >> 4) & 3);
      for (int b = 0; b < 16; b++) begin
        beat.lanes[b] = 64'(b) >= lower && 64'(b) <= upper;
      end
      beats.push_back(beat);
    end
  endfunction

  // The specification's list of bursts the port does not serve
  function automatic logic burst_unsupported(input cz_axi_ax_t ax);
    if (ax.size > 3'd4) return 1'b1;
    if (ax.burst == AXI_BURST_INCR) return 1'b0;
    if (ax.burst != AXI_BURST_WRAP) return 1'b1;
    if (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1'b1;
    return (ax.addr & ((48'd1 << ax.size) - 1)) != '0;
  endfunction

endpackage
