// ----------------------------------------------------------------------------
// lgh_gate_macro.v
// Register-file macro model for netlist simulation
// ----------------------------------------------------------------------------

// Pins follow the macro's liberty cell and the behaviour follows the RAM
// wrapper: a masked write, and a registered read that returns X for the row
// being written in the same cycle. The rows start at X.
module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wmask_in,
    input  wire [63:0] wdata_in
);

  reg [63:0] rows[0:63];

  always @(posedge wclk) begin
    if (wen_in) begin
      rows[waddr_in] <= (rows[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= 64'bx;
      end else begin
        rdata_out <= rows[raddr_in];
      end
    end
  end

endmodule
