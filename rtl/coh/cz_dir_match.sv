// Per-way view of one directory row in the compare stage: raw tag match,
// SECDED syndrome and error class, and the number of recall targets that
// victim choice ranks by. Ways in the clean mask hold data that the
// pipeline wrote moments ago without check bits yet, and report no error.
// With two sockets the tag bit at SOCK_BIT records the other socket, so the
// compare leaves it out and reports it per way.
module cz_dir_match
  import cz_pkg::*;
  import cz_home_pkg::*;
#(
    parameter int unsigned TAG_W = 33
) (
    input  logic      [DIR_WAYS-1:0][TAG_W+ENTRY_BODY_W+ECC_W-1:0] i_row,
    input  way_mask_t                                              i_clean,
    input  logic      [   TAG_W-1:0]                               i_tag,
    input  logic      [   TAG_W-1:0]                               i_tag_mask,
    input  logic      [COARSE_W-1:0][                         2:0] i_group_live,
    output way_mask_t                                              o_hit,
    output way_mask_t                                              o_invalid,
    output way_mask_t                                              o_retired,
    output way_mask_t                                              o_single,
    output way_mask_t                                              o_double,
    output way_mask_t                                              o_sock_tag,
    output logic      [DIR_WAYS-1:0][                   ECC_W-1:0] o_syndrome,
    output logic      [DIR_WAYS-1:0][                 COUNT_W-1:0] o_targets
);

  localparam int unsigned DATA_W = TAG_W + ENTRY_BODY_W;

  for (genvar w = 0; w < DIR_WAYS; w++) begin : g_way
    logic          [  DATA_W-1:0] data;
    logic          [   ECC_W-1:0] check;
    logic          [   TAG_W-1:0] tag;
    cz_dir_state_e                state;
    logic          [SHARER_W-1:0] sharers;
    logic          [   ECC_W-1:0] syndrome;
    logic                         single;
    logic                         double;
    count_t                       coarse;

    assign data = i_row[w][DATA_W-1:0];
    assign check = i_row[w][DATA_W+:ECC_W];
    assign {tag, state, sharers} = data;

    cz_dir_ecc_chk #(
        .DATA_W(DATA_W)
    ) u_chk (
        .i_data    (data),
        .i_check   (check),
        .o_syndrome(syndrome),
        .o_single  (single),
        .o_double  (double)
    );

    assign o_syndrome[w] = i_clean[w] ? '0 : syndrome;
    assign o_single[w] = single && !i_clean[w];
    assign o_double[w] = double && !i_clean[w];

    // Raw compare, the syndrome decides later whether it counts
    assign o_hit[w] = ((tag ^ i_tag) & ~i_tag_mask) == '0 && state != DIR_I && state != DIR_X;
    assign o_sock_tag[w] = |(tag & i_tag_mask);
    assign o_invalid[w] = state == DIR_I;
    assign o_retired[w] = state == DIR_X;

    // Recall targets: live nodes of the coarse groups, or the pointers
    always_comb begin
      coarse = '0;
      for (int unsigned g = 0; g < COARSE_W; g++) begin
        coarse += sharers[g] ? count_t'(i_group_live[g]) : '0;
      end
    end

    always_comb begin
      unique case (state)
        DIR_O, DIR_S1: o_targets[w] = count_t'(1);
        DIR_S2: o_targets[w] = count_t'(2);
        DIR_S3: o_targets[w] = count_t'(3);
        DIR_S4: o_targets[w] = count_t'(4);
        DIR_C: o_targets[w] = coarse;
        default: o_targets[w] = '0;
      endcase
    end
  end

endmodule
