// Helpers shared by the memory bridge testbench and its AXI slave model.
package tb_mem_pkg;
  import cz_pkg::*;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;

  int unsigned error_count;

  function automatic void fail(input string msg);
    error_count++;
    $error("%s", msg);
  endfunction

  // 64-bit mixer for address-derived patterns
  function automatic logic [63:0] mix(input cz_line_t line, input logic [63:0] salt);
    logic [63:0] x;
    x = {{(64 - LINE_W) {1'b0}}, line} ^ salt;
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  // Memory contents before any write
  function automatic line_data_t init_line(input cz_line_t line);
    line_data_t data;
    for (int w = 0; w < LINE_BITS / 64; w++) begin
      data[w*64+:64] = mix(line, 64'h9e3779b97f4a7c15 * 64'(w + 1));
    end
    return data;
  endfunction

  // Error injection
  // A line is erroneous with err_pct percent probability, fixed by its
  // address, so the checker knows the expected error bit without asking the
  // slave. Reads of such a line fail on one beat or more, writes on B.
  function automatic logic line_has_err(input cz_line_t line, input int unsigned err_pct);
    return err_pct != 0 && (mix(line, 64'h5eed_0e77) % 100) < 64'(err_pct);
  endfunction

  function automatic logic [1:0] read_resp(input cz_line_t line, input int unsigned beat,
                                           input int unsigned err_pct);
    logic [63:0] h;
    h = mix(line, 64'h0bad_bea7);
    if (!line_has_err(line, err_pct)) begin
      return AXI_RESP_OKAY;
    end
    if (32'(h[1:0]) == beat || h[4+beat]) begin
      return h[2] ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic logic [1:0] write_resp(input cz_line_t line, input int unsigned err_pct);
    logic [63:0] h;
    h = mix(line, 64'h0bad_0b0b);
    if (!line_has_err(line, err_pct)) begin
      return AXI_RESP_OKAY;
    end
    return h[3] ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  // Bytes of a line under a mask
  function automatic line_data_t merge(input line_data_t old, input line_data_t data,
                                       input line_mask_t mask);
    line_data_t result;
    for (int b = 0; b < LINE_BYTES; b++) begin
      result[b*8+:8] = mask[b] ? data[b*8+:8] : old[b*8+:8];
    end
    return result;
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

endpackage
