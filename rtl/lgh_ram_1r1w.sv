// ----------------------------------------------------------------------------
// lgh_ram_1r1w.sv
// One-read one-write RAM with per-bit write mask
// ----------------------------------------------------------------------------

module lgh_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_mask_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

`ifndef SYNTHESIS

  // --------------------------------------------------------------------------
  // Behavioral model
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] mem_q     [DEPTH];
  logic [WIDTH-1:0] rd_data_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  // A read of the row being written returns X, because the macro gives no
  // defined result and no caller may depend on one.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      if (wr_en_i && (wr_addr_i == rd_addr_i)) begin
        rd_data_q <= 'x;
      end else begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end
  end

  assign rd_data_o = rd_data_q;

`else

  // --------------------------------------------------------------------------
  // Synthesis mapping
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned TILES       = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_WIDTH   = TILES * MACRO_WIDTH;
  // verilog_format: on

  // A 64-row array of one macro or more goes to fakeregfile_64x64 tiles.
  // Exactly 4,096 bits is included, because every data bank and way is one
  // full macro.
  if (DEPTH == MACRO_DEPTH && DEPTH * WIDTH >= MACRO_DEPTH * MACRO_WIDTH) begin : g_macro
    logic [PAD_WIDTH-1:0] rd_data_pad;
    logic [PAD_WIDTH-1:0] wr_mask_pad;
    logic [PAD_WIDTH-1:0] wr_data_pad;

    always_comb begin
      wr_mask_pad            = '0;
      wr_data_pad            = '0;
      wr_mask_pad[WIDTH-1:0] = wr_mask_i;
      wr_data_pad[WIDTH-1:0] = wr_data_i;
    end

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_i),
          .rdata_out(rd_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_i),
          .wmask_in (wr_mask_pad[tile*MACRO_WIDTH+:MACRO_WIDTH]),
          .wdata_in (wr_data_pad[tile*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end

    assign rd_data_o = rd_data_pad[WIDTH-1:0];

  end else begin : g_flops
    logic [WIDTH-1:0] mem_q     [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem_q[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

`endif

endmodule
