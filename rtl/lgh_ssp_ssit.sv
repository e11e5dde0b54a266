// ----------------------------------------------------------------------------
// lgh_ssp_ssit.sv
// One copy of the store-set ID table
// ----------------------------------------------------------------------------

module lgh_ssp_ssit
  import lgh_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        ssp_ssit_rd_en_i,
    input  ssit_idx_t   ssp_ssit_rd_idx_i,
    output ssit_entry_t ssit_ssp_rd_entry_o,

    input ssit_wr_t ssp_ssit_wr_i
);

  localparam int unsigned ROW_DATA_W = SSIT_LANES * SSIT_ENTRY_W;

  typedef logic [SSIT_ROW_W-1:0] row_t;
  typedef logic [SSIT_LANE_W-1:0] lane_t;

  // --------------------------------------------------------------------------
  // Write register
  // --------------------------------------------------------------------------

  // The write is registered in every copy before it reaches the macro. The
  // sweep and training select drove all lanes of all copies directly and did
  // not close timing.
  ssit_wr_t wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q <= '0;
    end else begin
      wr_q <= ssp_ssit_wr_i;
    end
  end

  // --------------------------------------------------------------------------
  // Row RAM
  // --------------------------------------------------------------------------

  row_t                   rd_row;
  lane_t                  rd_lane;
  logic  [ROW_DATA_W-1:0] rd_data;
  logic  [ROW_DATA_W-1:0] wr_mask;
  logic  [ROW_DATA_W-1:0] wr_data;

  assign rd_row  = ssp_ssit_rd_idx_i[SSIT_ROW_W-1:0];
  assign rd_lane = ssp_ssit_rd_idx_i[SSIT_IDX_W-1:SSIT_ROW_W];
  assign wr_data = {SSIT_LANES{wr_q.entry}};

  always_comb begin
    for (int lane = 0; lane < SSIT_LANES; lane++) begin
      wr_mask[lane*SSIT_ENTRY_W+:SSIT_ENTRY_W] = {SSIT_ENTRY_W{wr_q.lanes[lane]}};
    end
  end

  lgh_ram_1r1w #(
      .DEPTH(SSIT_ROWS),
      .WIDTH(ROW_DATA_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (ssp_ssit_rd_en_i),
      .rd_addr_i(rd_row),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_q.valid),
      .wr_addr_i(wr_q.row),
      .wr_mask_i(wr_mask),
      .wr_data_i(wr_data)
  );

  // --------------------------------------------------------------------------
  // Lane select
  // --------------------------------------------------------------------------

  // A read of the row being written gives no defined data from the macro. The
  // written entry is forwarded when it is the one read, and any other lane of
  // that row reads as no set.
  lane_t       lane_q;
  logic        collide_q;
  ssit_entry_t forward_q;
  logic        collide;

  assign collide = ssp_ssit_rd_en_i && wr_q.valid && wr_q.row == rd_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q    <= '0;
      collide_q <= 1'b0;
      forward_q <= '0;
    end else if (ssp_ssit_rd_en_i) begin
      lane_q    <= rd_lane;
      collide_q <= collide;
      forward_q <= wr_q.lanes[rd_lane] ? wr_q.entry : '0;
    end
  end

  assign ssit_ssp_rd_entry_o = collide_q ? forward_q : rd_data[lane_q*SSIT_ENTRY_W+:SSIT_ENTRY_W];

endmodule
