// AMO datapath testbench with its own reference model.
module tb_amo;
  import cz_pkg::*;

  localparam int unsigned TAG_W = 4;
  localparam int unsigned WORDS = PAYLOAD_W / 32;

  typedef struct {
    longint unsigned issued;
    logic [TAG_W-1:0] tag;
    logic [PAYLOAD_W-1:0] beat;
    logic [63:0] old;
  } expect_t;

  // Settings
  int unsigned num_ops;
  int unsigned gap_pct;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  logic in_valid;
  cz_amo_e in_op;
  logic in_dw;
  logic [3:0] in_byte;
  logic [63:0] in_operand;
  logic [PAYLOAD_W-1:0] in_beat;
  logic [TAG_W-1:0] in_tag;
  logic out_valid;
  logic [TAG_W-1:0] out_tag;
  logic [PAYLOAD_W-1:0] out_beat;
  logic [63:0] out_old;

  expect_t pending[$];
  logic [63:0] edges[$];
  int unsigned errors;
  int unsigned checked;
  int unsigned issued;
  int unsigned op_count[cz_amo_e];

  cz_amo #(
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_valid),
      .i_op     (in_op),
      .i_dw     (in_dw),
      .i_byte   (in_byte),
      .i_operand(in_operand),
      .i_beat   (in_beat),
      .i_tag    (in_tag),
      .o_valid  (out_valid),
      .o_tag    (out_tag),
      .o_beat   (out_beat),
      .o_old    (out_old)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model
  // Works on the machine's integer types: an int or longint for the signed
  // compare, their unsigned forms for the rest.
  function automatic void amo_model(input cz_amo_e op, input logic dw, input logic [3:0] offset,
                                    input logic [63:0] operand, input logic [PAYLOAD_W-1:0] beat,
                                    output logic [PAYLOAD_W-1:0] new_beat, output logic [63:0] old);
    new_beat = beat;
    if (dw) begin
      longint unsigned a;
      longint unsigned b;
      longint unsigned r;
      int unsigned at;
      at = offset[3] ? 64 : 0;
      a  = beat[at+:64];
      b  = operand;
      case (op)
        AMO_SWAP: r = b;
        AMO_ADD:  r = a + b;
        AMO_XOR:  r = a ^ b;
        AMO_AND:  r = a & b;
        AMO_OR:   r = a | b;
        AMO_MIN:  r = (longint'(a) < longint'(b)) ? a : b;
        AMO_MAX:  r = (longint'(a) > longint'(b)) ? a : b;
        AMO_MINU: r = (a < b) ? a : b;
        AMO_MAXU: r = (a > b) ? a : b;
        default:  r = 'x;
      endcase
      new_beat[at+:64] = r;
      old = a;
    end else begin
      int unsigned a;
      int unsigned b;
      int unsigned r;
      int unsigned at;
      at = 32 * offset[3:2];
      a  = beat[at+:32];
      b  = operand[31:0];
      case (op)
        AMO_SWAP: r = b;
        AMO_ADD:  r = a + b;
        AMO_XOR:  r = a ^ b;
        AMO_AND:  r = a & b;
        AMO_OR:   r = a | b;
        AMO_MIN:  r = (int'(a) < int'(b)) ? a : b;
        AMO_MAX:  r = (int'(a) > int'(b)) ? a : b;
        AMO_MINU: r = (a < b) ? a : b;
        AMO_MAXU: r = (a > b) ? a : b;
        default:  r = 'x;
      endcase
      new_beat[at+:32] = r;
      old = longint'(int'(a));
    end
  endfunction

  function automatic logic [PAYLOAD_W-1:0] random_beat();
    logic [PAYLOAD_W-1:0] beat;
    for (int unsigned w = 0; w < WORDS; w++) begin
      beat[w*32+:32] = $urandom();
    end
    return beat;
  endfunction

  // Drive one operation for one cycle
  task automatic issue(input cz_amo_e op, input logic dw, input logic [3:0] offset,
                       input logic [63:0] operand, input logic [PAYLOAD_W-1:0] beat);
    in_valid <= 1'b1;
    in_op <= op;
    in_dw <= dw;
    in_byte <= offset;
    in_operand <= operand;
    in_beat <= beat;
    in_tag <= in_tag + 1'b1;
    issued++;
    @(posedge clk);
  endtask

  // An idle cycle, with random values on the other inputs
  task automatic idle();
    in_valid <= 1'b0;
    in_op <= cz_amo_e'($urandom_range(8, 0));
    in_dw <= 1'($urandom());
    in_byte <= 4'($urandom());
    in_operand <= {$urandom(), $urandom()};
    in_beat <= random_beat();
    @(posedge clk);
  endtask

  // Place a target value at the offset of a random beat
  function automatic logic [PAYLOAD_W-1:0] beat_with(input logic dw, input logic [3:0] offset,
                                                     input logic [63:0] value);
    logic [PAYLOAD_W-1:0] beat;
    beat = random_beat();
    if (dw) begin
      beat[offset[3]*64+:64] = value;
    end else begin
      beat[offset[3:2]*32+:32] = value[31:0];
    end
    return beat;
  endfunction

  // Input monitor and output check
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (in_valid) begin
        expect_t entry;
        entry.issued = cycle;
        entry.tag = in_tag;
        amo_model(in_op, in_dw, in_byte, in_operand, in_beat, entry.beat, entry.old);
        pending.push_back(entry);
        op_count[in_op]++;
      end
      if (out_valid !== 1'b0) begin
        if (pending.size() == 0) begin
          $error("result with nothing outstanding (o_valid %b)", out_valid);
          errors++;
        end else begin
          expect_t entry;
          entry = pending.pop_front();
          checked++;
          if (cycle != entry.issued + longint'(AMO_LATENCY)) begin
            $error("result at cycle %0d for an operation issued at %0d", cycle, entry.issued);
            errors++;
          end
          if (out_tag !== entry.tag || out_old !== entry.old || out_beat !== entry.beat) begin
            $error("tag %h old %h beat %h, expected tag %h old %h beat %h", out_tag, out_old,
                   out_beat, entry.tag, entry.old, entry.beat);
            errors++;
          end
        end
      end else if (pending.size() != 0 && cycle >= pending[0].issued + longint'(AMO_LATENCY)) begin
        $error("no result for the operation issued at cycle %0d", pending[0].issued);
        errors++;
        void'(pending.pop_front());
      end
    end
  end

  initial begin
    if (!$value$plusargs("OPS=%d", num_ops)) num_ops = 20000;
    if (!$value$plusargs("GAP_PCT=%d", gap_pct)) gap_pct = 0;
    errors = 0;
    checked = 0;
    issued = 0;

    // Boundary operands
    edges = '{
        64'h0000_0000_0000_0000,
        64'h0000_0000_0000_0001,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'h0000_0000_7FFF_FFFF,
        64'h0000_0000_8000_0000,
        64'h0000_0000_FFFF_FFFF,
        64'hFFFF_FFFF_0000_0000,
        64'h0000_0001_0000_0000,
        64'hFFFF_FFFF_8000_0000,
        64'h8000_0000_7FFF_FFFF
    };
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_op = AMO_SWAP;
    in_dw = 1'b0;
    in_byte = '0;
    in_operand = '0;
    in_beat = '0;
    in_tag = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every operation, size and offset on every pair of boundary values.
    // The offset's low bits and a word operand's upper half are random,
    // because the unit must ignore them.
    for (int op = int'(AMO_SWAP); op <= int'(AMO_MAXU); op++) begin
      for (int dw = 0; dw < 2; dw++) begin
        for (int slot = 0; slot < (dw != 0 ? 2 : 4); slot++) begin
          foreach (edges[i]) begin
            foreach (edges[j]) begin
              logic [ 3:0] offset;
              logic [63:0] operand;
              offset  = dw[0] ? {slot[0], 3'($urandom())} : {slot[1:0], 2'($urandom())};
              operand = edges[j];
              if (!dw[0]) operand[63:32] = $urandom();
              issue(cz_amo_e'(op), dw[0], offset, operand, beat_with(dw[0], offset, edges[i]));
            end
          end
        end
      end
    end

    // Word results in both halves of a doubleword, with the other half
    // at an extreme so that a carry or sign leaking across shows
    for (int op = int'(AMO_SWAP); op <= int'(AMO_MAXU); op++) begin
      for (int slot = 0; slot < 4; slot++) begin
        logic [PAYLOAD_W-1:0] beat;
        beat = random_beat();
        beat[slot*32+:32] = 32'hFFFF_FFFF;
        beat[(slot^1)*32+:32] = slot[0] ? 32'h8000_0000 : 32'h7FFF_FFFF;
        issue(cz_amo_e'(op), 1'b0, 4'(slot * 4), 64'h0000_0000_0000_0001, beat);
        issue(cz_amo_e'(op), 1'b0, 4'(slot * 4), 64'hFFFF_FFFF_8000_0000, beat);
      end
    end

    // Random operations, back to back unless GAP_PCT is set
    for (int unsigned n = 0; n < num_ops; n++) begin
      cz_amo_e op;
      logic dw;
      logic [3:0] offset;
      logic [63:0] operand;
      op = cz_amo_e'($urandom_range(8, 0));
      dw = 1'($urandom());
      offset = 4'($urandom());
      operand = {$urandom(), $urandom()};
      // Bias a third of the operands towards the extremes
      if ($urandom_range(2, 0) == 0) operand = edges[$urandom_range(edges.size()-1, 0)];
      if ($urandom_range(2, 0) == 0) begin
        issue(op, dw, offset, operand, beat_with(
              dw, offset, edges[$urandom_range(edges.size()-1, 0)]));
      end else begin
        issue(op, dw, offset, operand, random_beat());
      end
      while ($urandom_range(99, 0) < gap_pct) idle();
    end

    repeat (AMO_LATENCY + 2) idle();
    if (pending.size() != 0) begin
      $error("%0d operations never completed", pending.size());
      errors++;
    end
    foreach (op_count[op]) begin
      $display("%s: %0d operations", op.name(), op_count[op]);
    end
    if (checked != issued) begin
      $error("%0d operations issued, %0d results checked", issued, checked);
      errors++;
    end
    $display("%0d results checked, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
