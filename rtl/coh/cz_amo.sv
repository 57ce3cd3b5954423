// RISC-V AMO datapath of the home slice.
// We take one operation a cycle and return the old value and the merged beat
// three cycles later. Stage 1 picks the target word or doubleword and extends
// both operands to 65 bits, stage 2 adds and compares in 32-bit halves, and
// stage 3 joins the halves, picks the new value and merges it back.
module cz_amo #(
    parameter int unsigned TAG_W = 3
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_valid,
    input  cz_pkg::cz_amo_e                         i_op,
    input  logic                                    i_dw,
    input  logic            [                  3:0] i_byte,
    input  logic            [                 63:0] i_operand,
    input  logic            [cz_pkg::PAYLOAD_W-1:0] i_beat,
    input  logic            [            TAG_W-1:0] i_tag,
    output logic                                    o_valid,
    output logic            [            TAG_W-1:0] o_tag,
    output logic            [cz_pkg::PAYLOAD_W-1:0] o_beat,
    output logic            [                 63:0] o_old
);

  import cz_pkg::*;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned DWORD_W = 64;
  localparam int unsigned EXT_W = DWORD_W + 1;
  localparam int unsigned WORDS = PAYLOAD_W / WORD_W;
  localparam int unsigned LANE_W = $clog2(WORDS);

  typedef enum logic [1:0] {
    RESULT_SWAP  = 2'd0,
    RESULT_LOGIC = 2'd1,
    RESULT_ADD   = 2'd2,
    RESULT_PICK  = 2'd3
  } result_e;

  // Stage 1: lane select and operand extension
  logic                    s1_valid_r;
  logic    [    TAG_W-1:0] s1_tag_r;
  cz_amo_e                 s1_op_r;
  logic                    s1_dw_r;
  logic    [   LANE_W-1:0] s1_lane_r;
  logic    [    EXT_W-1:0] s1_old_r;
  logic    [    EXT_W-1:0] s1_operand_r;
  logic    [PAYLOAD_W-1:0] s1_beat_r;

  logic    [   LANE_W-1:0] lane;
  logic    [   WORD_W-1:0] word_old;
  logic    [  DWORD_W-1:0] dword_old;
  logic                    signed_op;
  logic    [    EXT_W-1:0] old_ext;
  logic    [    EXT_W-1:0] operand_ext;
  logic                    unused_offset;

  // A doubleword sits on an even lane, so the low lane bit is dropped for it
  assign lane = i_dw ? {i_byte[3], 1'b0} : i_byte[3:2];
  assign word_old = i_beat[i_byte[3:2]*WORD_W+:WORD_W];
  assign dword_old = i_beat[i_byte[3]*DWORD_W+:DWORD_W];
  assign signed_op = (i_op == AMO_MIN) || (i_op == AMO_MAX);
  assign unused_offset = ^i_byte[1:0];

  // Word operands are extended to the full width by the operation's
  // signedness, so that one 65-bit signed compare serves every case
  always_comb begin
    if (i_dw) begin
      old_ext = {signed_op && dword_old[DWORD_W-1], dword_old};
      operand_ext = {signed_op && i_operand[DWORD_W-1], i_operand};
    end else begin
      old_ext = {{(EXT_W - WORD_W) {signed_op && word_old[WORD_W-1]}}, word_old};
      operand_ext = {{(EXT_W - WORD_W) {signed_op && i_operand[WORD_W-1]}}, i_operand[WORD_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_tag_r <= '0;
      s1_op_r <= AMO_SWAP;
      s1_dw_r <= 1'b0;
      s1_lane_r <= '0;
    end else begin
      s1_valid_r <= i_valid;
      if (i_valid) begin
        s1_tag_r  <= i_tag;
        s1_op_r   <= i_op;
        s1_dw_r   <= i_dw;
        s1_lane_r <= lane;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_old_r <= old_ext;
      s1_operand_r <= operand_ext;
      s1_beat_r <= i_beat;
    end
  end

  // Stage 2: add, compare and the bitwise operations
  logic                    s2_valid_r;
  logic    [    TAG_W-1:0] s2_tag_r;
  result_e                 s2_result_r;
  logic                    s2_dw_r;
  logic    [   LANE_W-1:0] s2_lane_r;
  logic                    s2_min_r;
  logic                    s2_high_less_r;
  logic                    s2_high_equal_r;
  logic                    s2_low_less_r;
  logic                    s2_low_carry_r;
  logic    [  DWORD_W-1:0] s2_old_r;
  logic    [  DWORD_W-1:0] s2_operand_r;
  logic    [   WORD_W-1:0] s2_sum_low_r;
  logic    [   WORD_W-1:0] s2_sum_high_r;
  logic    [   WORD_W-1:0] s2_sum_high_carry_r;
  logic    [  DWORD_W-1:0] s2_logic_r;
  logic    [PAYLOAD_W-1:0] s2_beat_r;

  result_e                 result_kind;
  logic    [  DWORD_W-1:0] logic_value;
  logic    [     WORD_W:0] sum_low;

  // We split the 64-bit add and the 65-bit compare into 32-bit halves,
  // because the whole width missed the clock in a tile. The upper sum is
  // formed for both carries, and stage 3 picks one and joins the compare.
  assign sum_low = {1'b0, s1_old_r[WORD_W-1:0]} + {1'b0, s1_operand_r[WORD_W-1:0]};

  always_comb begin
    logic_value = s1_old_r[DWORD_W-1:0] | s1_operand_r[DWORD_W-1:0];
    unique case (s1_op_r)
      AMO_SWAP: result_kind = RESULT_SWAP;
      AMO_ADD:  result_kind = RESULT_ADD;
      AMO_XOR: begin
        result_kind = RESULT_LOGIC;
        logic_value = s1_old_r[DWORD_W-1:0] ^ s1_operand_r[DWORD_W-1:0];
      end
      AMO_AND: begin
        result_kind = RESULT_LOGIC;
        logic_value = s1_old_r[DWORD_W-1:0] & s1_operand_r[DWORD_W-1:0];
      end
      AMO_OR:   result_kind = RESULT_LOGIC;
      default:  result_kind = RESULT_PICK;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_tag_r <= '0;
      s2_result_r <= RESULT_SWAP;
      s2_dw_r <= 1'b0;
      s2_lane_r <= '0;
      s2_min_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      if (s1_valid_r) begin
        s2_tag_r <= s1_tag_r;
        s2_result_r <= result_kind;
        s2_dw_r <= s1_dw_r;
        s2_lane_r <= s1_lane_r;
        s2_min_r <= s1_op_r == AMO_MIN || s1_op_r == AMO_MINU;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_old_r <= s1_old_r[DWORD_W-1:0];
      s2_operand_r <= s1_operand_r[DWORD_W-1:0];
      s2_sum_low_r <= sum_low[WORD_W-1:0];
      s2_low_carry_r <= sum_low[WORD_W];
      s2_sum_high_r <= s1_old_r[DWORD_W-1:WORD_W] + s1_operand_r[DWORD_W-1:WORD_W];
      s2_sum_high_carry_r <= s1_old_r[DWORD_W-1:WORD_W] + s1_operand_r[DWORD_W-1:WORD_W] + 1'b1;
      s2_high_less_r <= $signed(s1_old_r[EXT_W-1:WORD_W]) < $signed(s1_operand_r[EXT_W-1:WORD_W]);
      s2_high_equal_r <= s1_old_r[EXT_W-1:WORD_W] == s1_operand_r[EXT_W-1:WORD_W];
      s2_low_less_r <= s1_old_r[WORD_W-1:0] < s1_operand_r[WORD_W-1:0];
      s2_logic_r <= logic_value;
      s2_beat_r <= s1_beat_r;
    end
  end

  // Stage 3: join the halves, new value and merge
  logic               old_less;
  logic               take_old;
  logic [DWORD_W-1:0] sum;
  logic [DWORD_W-1:0] new_value;

  assign sum = {s2_low_carry_r ? s2_sum_high_carry_r : s2_sum_high_r, s2_sum_low_r};
  assign old_less = s2_high_less_r || (s2_high_equal_r && s2_low_less_r);

  // Min keeps the old value when it is the smaller, max when it is not
  assign take_old = s2_min_r ? old_less : !old_less;
  logic [PAYLOAD_W-1:0] merged;
  logic [  DWORD_W-1:0] old_value;

  always_comb begin
    unique case (s2_result_r)
      RESULT_SWAP: new_value = s2_operand_r;
      RESULT_ADD: new_value = sum;
      RESULT_LOGIC: new_value = s2_logic_r;
      default: new_value = take_old ? s2_old_r : s2_operand_r;
    endcase
  end

  always_comb begin
    merged = s2_beat_r;
    if (s2_dw_r) begin
      merged[s2_lane_r[LANE_W-1]*DWORD_W+:DWORD_W] = new_value;
    end else begin
      merged[s2_lane_r*WORD_W+:WORD_W] = new_value[WORD_W-1:0];
    end
  end

  assign old_value = s2_dw_r ? s2_old_r
      : {{(DWORD_W - WORD_W) {s2_old_r[WORD_W-1]}}, s2_old_r[WORD_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_tag   <= '0;
    end else begin
      o_valid <= s2_valid_r;
      if (s2_valid_r) begin
        o_tag <= s2_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      o_beat <= merged;
      o_old  <= old_value;
    end
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n ##1 i_rst_n ##1 i_rst_n ##1 i_rst_n |-> o_valid == $past(
      i_valid, AMO_LATENCY
  ));
  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown({o_tag, o_old}));
  a_op_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(
      {i_op, i_dw, i_byte[3:2]}
  ));

endmodule
