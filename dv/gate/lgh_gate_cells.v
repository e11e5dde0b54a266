// ----------------------------------------------------------------------------
// lgh_gate_cells.v
// Asynchronous-reset flop model for Verilator
// ----------------------------------------------------------------------------

// The library model of this flop is a sequential UDP, which Verilator does
// not read. Icarus takes the library model itself.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) begin
      QN <= 1'b1;
    end else if (!SETN) begin
      QN <= 1'b0;
    end else begin
      QN <= ~D;
    end
  end

endmodule
