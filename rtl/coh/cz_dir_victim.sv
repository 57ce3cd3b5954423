// Victim choice over the ways of one row: an invalid way first, then the
// entry with the fewest recall targets, ties going to the first way at or
// after the rotating pointer. Every way is ranked by one key (invalid bit,
// target count, distance from the pointer) and a four-level minimum tree
// picks the smallest, so no way is looked at twice.
module cz_dir_victim
  import cz_pkg::*;
  import cz_home_pkg::*;
(
    input  way_mask_t                             i_eligible,
    input  way_mask_t                             i_invalid,
    input  logic      [DIR_WAYS-1:0][COUNT_W-1:0] i_targets,
    input  way_t                                  i_pointer,
    output logic                                  o_valid,
    output way_t                                  o_way,
    output logic                                  o_invalid
);

  localparam int unsigned KEY_W = 1 + COUNT_W + WAY_W;
  localparam int unsigned LEVELS = WAY_W;

  typedef struct packed {
    logic             none;
    logic [KEY_W-1:0] key;
    way_t             way;
  } candidate_t;

  candidate_t leaf [DIR_WAYS];
  // The key of the winner is not needed once it has won.
  // verilator lint_off UNUSEDSIGNAL
  candidate_t best;
  // verilator lint_on UNUSEDSIGNAL

  // Leaves
  for (genvar w = 0; w < DIR_WAYS; w++) begin : g_leaf
    assign leaf[w] = '{
            none: !i_eligible[w],
            key: {!i_invalid[w], i_targets[w], way_t'(way_t'(w) - i_pointer)},
            way: way_t'(w)
        };
  end

  // Minimum tree, one generate level per halving
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    candidate_t node[DIR_WAYS>>l];

    if (l == 0) begin : g_base
      assign node = leaf;
    end else begin : g_pair
      for (genvar n = 0; n < (DIR_WAYS >> l); n++) begin : g_node
        candidate_t left;
        candidate_t right;
        assign left = g_level[l-1].node[2*n];
        assign right = g_level[l-1].node[2*n+1];
        assign node[n] = (left.none || (!right.none && right.key < left.key)) ? right : left;
      end
    end
  end

  assign best = g_level[LEVELS].node[0];
  assign o_valid = !best.none;
  assign o_way = best.way;
  assign o_invalid = o_valid && i_invalid[o_way];

endmodule
