// Helpers of the home slice testbench: line data patterns and messages.
package tb_home_pkg;
  import cz_pkg::*;

  typedef logic [LINE_BITS-1:0] line_data_t;

  // One message in flight in the modelled network
  // A partial write's byte mask travels in its first data flit.
  class msg_c;
    cz_hdr_t     hdr;
    line_data_t  data;
    logic [63:0] mask;
    longint      due;

    function new(input cz_hdr_t hdr_in, input line_data_t data_in, input longint due_in);
      hdr  = hdr_in;
      data = data_in;
      mask = '0;
      due  = due_in;
    endfunction
  endclass

  // Bytes of new under the mask, the rest from old
  function automatic line_data_t merge_bytes(input line_data_t old, input line_data_t new_data,
                                             input logic [63:0] mask);
    line_data_t out;
    for (int b = 0; b < LINE_BYTES; b++) begin
      out[b*8+:8] = mask[b] ? new_data[b*8+:8] : old[b*8+:8];
    end
    return out;
  endfunction

  int unsigned error_count;

  function automatic void fail(input string text);
    error_count++;
    $error("%s", text);
  endfunction

  // 64-bit mixer for data patterns
  function automatic logic [63:0] mix(input logic [63:0] a, input logic [63:0] b);
    logic [63:0] x;
    x = a ^ (b * 64'h9e3779b97f4a7c15);
    x = x ^ (x >> 33);
    x = x * 64'hff51afd7ed558ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ceb9fe1a85ec53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  // Line contents after a number of stores: the version sits in the low
  // word, so a checker can read it back, and the rest is a pattern of it.
  function automatic line_data_t line_data(input cz_line_t line, input int unsigned version);
    line_data_t data;
    data[63:0] = {32'(line), 32'(version)};
    for (int w = 1; w < LINE_BITS / 64; w++) begin
      data[w*64+:64] = mix(64'(line), 64'(version) * 64 + 64'(w));
    end
    return data;
  endfunction

  function automatic int unsigned data_version(input line_data_t data);
    return data[31:0];
  endfunction

  function automatic logic data_ok(input cz_line_t line, input line_data_t data);
    return data == line_data(line, data_version(data));
  endfunction

endpackage
