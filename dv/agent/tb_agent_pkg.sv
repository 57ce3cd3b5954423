// Helpers of the agent testbench.
package tb_agent_pkg;
  import cz_pkg::*;

  typedef logic [LINE_BITS-1:0] line_bits_t;

  localparam int unsigned MAX_LINES = 64;

  // A broken agent can repeat one error every cycle while traffic still
  // moves, so the test stops once this many have been logged
  localparam int unsigned MAX_ERRORS = 10;

  // The tile under test and the tiles the network model plays
  localparam cz_node_t DUT_NODE = 6'd27;
  localparam cz_node_t SOCK_HOME_NODE = 6'd7;
  localparam cz_node_t IOP_NODE = 6'd0;
  localparam int unsigned OTHER_TILES = 6;

  int unsigned error_count;

  function automatic void fail(input string msg);
    error_count++;
    $error("%s", msg);
    if (error_count >= MAX_ERRORS) begin
      $fatal(1, "TEST FAILED after %0d errors", error_count);
    end
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic line_bits_t rand_line_data();
    line_bits_t data;
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      data[w*32+:32] = $urandom;
    end
    return data;
  endfunction

  // Test lines spread over the upper address bits so that their homes differ
  function automatic cz_line_t line_of(input int unsigned index);
    cz_line_t line;
    line = '0;
    line[5:0] = 6'(index);
    line[17:12] = 6'(index * 7 + 3);
    line[41:36] = 6'(index * 13 + 5);
    return line;
  endfunction

  // Node of another tile, never the tile under test
  function automatic cz_node_t other_node(input int unsigned index);
    cz_node_t node;
    node = cz_node_t'(6'(index * 9 + 2));
    if (node == DUT_NODE) begin
      node = node + 6'd1;
    end
    return node;
  endfunction

  function automatic string state_name(input cz_l2_state_e state);
    case (state)
      L2_STATE_I: return "I";
      L2_STATE_S: return "S";
      L2_STATE_E: return "E";
      default: return "M";
    endcase
  endfunction

endpackage
