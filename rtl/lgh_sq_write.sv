// ----------------------------------------------------------------------------
// lgh_sq_write.sv
// Store queue address and data write decode
// ----------------------------------------------------------------------------

module lgh_sq_write
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    // Writes of this cycle
    input sp_sq_wr_t [SP_N-1:0] sp_sq_wr_sm_i,
    input logic      [SP_N-1:0] core_sq_std_valid_i,
    input st_data_t  [SP_N-1:0] core_sq_std_i,
    input logic                 tlb_sq_wake_valid_i,
    input walk_idx_t            tlb_sq_wake_slot_i,

    // Entries
    input logic  [SQ_N-1:0]                 sq_write_store_i,
    input logic  [SQ_N-1:0]                 sq_write_size_known_i,
    input logic  [SQ_N-1:0][WORD_OFF_W-1:0] sq_write_offset_i,
    input xlen_t [SQ_N-1:0]                 sq_write_data_i,

    // Writes of each entry
    output logic      [SQ_N-1:0] write_addr_en_o,
    output sp_sq_wr_t [SQ_N-1:0] write_addr_o,
    output logic      [SQ_N-1:0] write_addr_valid_o,
    output logic      [SQ_N-1:0] write_faulted_o,
    output logic      [SQ_N-1:0] write_walk_o,
    output logic      [SQ_N-1:0] write_wake_now_o,
    output logic      [SQ_N-1:0] write_data_en_o,
    output xlen_t     [SQ_N-1:0] write_data_o
);

  typedef logic [SQ_IDX_W-1:0] sq_idx_t;

  // --------------------------------------------------------------------------
  // Per pipe
  // --------------------------------------------------------------------------

  logic  [SP_N-1:0] wr_walk;
  logic  [SP_N-1:0] wr_wake_now;
  logic  [SP_N-1:0] addr_valid_written;
  logic  [SP_N-1:0] faulted_written;
  xlen_t [SP_N-1:0] wr_lanes;
  xlen_t [SP_N-1:0] std_lanes;

  always_comb begin
    for (int unsigned pipe = 0; pipe < SP_N; pipe++) begin
      wr_walk[pipe] = sp_sq_wr_sm_i[pipe].park && !sp_sq_wr_sm_i[pipe].hold;
      wr_wake_now[pipe] = tlb_sq_wake_valid_i && (tlb_sq_wake_slot_i == sp_sq_wr_sm_i[pipe].walk);
      addr_valid_written[pipe] = !sp_sq_wr_sm_i[pipe].park && !sp_sq_wr_sm_i[pipe].exc.valid &&
          !sp_sq_wr_sm_i[pipe].second_pending;
      faulted_written[pipe] = !sp_sq_wr_sm_i[pipe].park && sp_sq_wr_sm_i[pipe].exc.valid;
      wr_lanes[pipe] = lanes_from_value(sq_write_data_i[sp_sq_wr_sm_i[pipe].sq.idx],
                                        sp_sq_wr_sm_i[pipe].va[WORD_OFF_W-1:0]);
    end
  end

  // Data of other operations is kept as it came, since it is an operand.
  // Store data is moved into its lanes once, when both the data and the
  // address offset are known, because a replayed address is written again.
  // The address of the entry may arrive on either pipe in the same cycle.
  for (genvar port = 0; port < SP_N; port++) begin : g_std
    sq_idx_t                  std_idx;
    logic                     std_same_entry;
    logic    [WORD_OFF_W-1:0] std_offset;

    always_comb begin
      std_idx        = core_sq_std_i[port].sq.idx;
      std_same_entry = 1'b0;
      std_offset     = sq_write_offset_i[std_idx];
      for (int unsigned pipe = 0; pipe < SP_N; pipe++) begin
        if (sp_sq_wr_sm_i[pipe].valid && (sp_sq_wr_sm_i[pipe].sq.idx == std_idx)) begin
          std_same_entry = 1'b1;
          std_offset     = sp_sq_wr_sm_i[pipe].va[WORD_OFF_W-1:0];
        end
      end
    end

    assign std_lanes[port] =
        (sq_write_store_i[std_idx] && (std_same_entry || sq_write_size_known_i[std_idx])) ?
        lanes_from_value(
        core_sq_std_i[port].data, std_offset
    ) : core_sq_std_i[port].data;
  end

  // --------------------------------------------------------------------------
  // Per entry
  // --------------------------------------------------------------------------

  // The two address writes name different entries, and so do the two data
  // writes, so each entry takes at most one of each
  for (genvar entry = 0; entry < SQ_N; entry++) begin : g_entry
    logic [SP_N-1:0] addr_hit;
    logic [SP_N-1:0] data_hit;

    always_comb begin
      write_addr_o[entry] = '0;
      write_data_o[entry] = '0;
      for (int unsigned pipe = 0; pipe < SP_N; pipe++) begin
        addr_hit[pipe] = sp_sq_wr_sm_i[pipe].valid &&
            (sp_sq_wr_sm_i[pipe].sq.idx == sq_idx_t'(entry));
        if (addr_hit[pipe]) begin
          write_addr_o[entry] = sp_sq_wr_sm_i[pipe];
          write_data_o[entry] = wr_lanes[pipe];
        end
      end
      for (int unsigned port = 0; port < SP_N; port++) begin
        data_hit[port] = core_sq_std_valid_i[port] &&
            (core_sq_std_i[port].sq.idx == sq_idx_t'(entry));
        if (data_hit[port]) write_data_o[entry] = std_lanes[port];
      end
    end

    assign write_addr_en_o[entry]    = |addr_hit;
    assign write_addr_valid_o[entry] = |(addr_hit & addr_valid_written);
    assign write_faulted_o[entry]    = |(addr_hit & faulted_written);
    assign write_walk_o[entry]       = |(addr_hit & wr_walk);
    assign write_wake_now_o[entry]   = |(addr_hit & wr_wake_now);
    assign write_data_en_o[entry]    = |data_hit;
  end

endmodule
