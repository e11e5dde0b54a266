// ----------------------------------------------------------------------------
// lgh_amo_alu.sv
// Read-modify-write arithmetic of the A extension
// ----------------------------------------------------------------------------

module lgh_amo_alu
  import lgh_pkg::*;
(
    input  amo_op_e amo_i,
    input  logic    word_i,
    input  xlen_t   mem_i,
    input  xlen_t   src_i,
    output xlen_t   result_o
);

  xlen_t mem_signed;
  xlen_t src_signed;
  xlen_t mem_unsigned;
  xlen_t src_unsigned;
  xlen_t sum;
  logic  less_signed;
  logic  less_unsigned;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------

  // Word operands are extended so that one 64-bit compare serves both sizes
  always_comb begin
    if (word_i) begin
      mem_signed   = {{32{mem_i[31]}}, mem_i[31:0]};
      src_signed   = {{32{src_i[31]}}, src_i[31:0]};
      mem_unsigned = {32'b0, mem_i[31:0]};
      src_unsigned = {32'b0, src_i[31:0]};
    end else begin
      mem_signed   = mem_i;
      src_signed   = src_i;
      mem_unsigned = mem_i;
      src_unsigned = src_i;
    end
  end

  assign sum           = mem_i + src_i;
  assign less_signed   = $signed(mem_signed) < $signed(src_signed);
  assign less_unsigned = mem_unsigned < src_unsigned;

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  always_comb begin
    case (amo_i)
      AMO_SWAP: result_o = src_i;
      AMO_ADD:  result_o = sum;
      AMO_XOR:  result_o = mem_i ^ src_i;
      AMO_AND:  result_o = mem_i & src_i;
      AMO_OR:   result_o = mem_i | src_i;
      AMO_MIN:  result_o = less_signed ? mem_i : src_i;
      AMO_MAX:  result_o = less_signed ? src_i : mem_i;
      AMO_MINU: result_o = less_unsigned ? mem_i : src_i;
      AMO_MAXU: result_o = less_unsigned ? src_i : mem_i;
      default:  result_o = src_i;
    endcase
  end

endmodule
