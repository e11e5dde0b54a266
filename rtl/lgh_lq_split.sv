// ----------------------------------------------------------------------------
// lgh_lq_split.sv
// Load queue state of split misaligned loads
// ----------------------------------------------------------------------------

module lgh_lq_split
  import lgh_pkg::*;
#(
    parameter int unsigned SP_N = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry writes from the load queue, each entry's writeback already selected
    input logic       [LQ_N-1:0] lq_split_alloc_i,
    input logic       [LQ_N-1:0] lq_split_wb_write_i,
    input logic       [LQ_N-1:0] lq_split_wb_half_i,
    input logic       [LQ_N-1:0] lq_split_wb_second_i,
    input logic       [LQ_N-1:0] lq_split_wb_done_i,
    input logic       [LQ_N-1:0] lq_split_wb_pa_valid_i,
    input word_addr_t [LQ_N-1:0] lq_split_wb_word_i,
    input byte_mask_t [LQ_N-1:0] lq_split_wb_bytes_i,
    input xlen_t      [LQ_N-1:0] lq_split_wb_held_i,
    input word_addr_t [LQ_N-1:0] lq_split_word_i,
    input byte_mask_t [LQ_N-1:0] lq_split_bytes_i,
    input logic       [LQ_N-1:0] lq_split_fill_i,

    // Squash sources
    input line_event_t up_split_inv_u4_i,
    input set_event_t  up_split_lost_u4_i,
    input sp_viol_t    [SP_N-1:0] sp_split_viol_sm_i,

    // Entry state
    output logic [LQ_N-1:0] split_lq_half_o,
    output xlen_t [LQ_N-1:0] split_lq_held_o,
    output logic [LQ_N-1:0] split_lq_inv_o,
    output logic [SP_N-1:0][LQ_N-1:0] split_lq_viol_o
);

  localparam int unsigned LINE_LO = LINE_OFF_W - WORD_OFF_W;

  logic       [LQ_N-1:0] half_q;
  logic       [LQ_N-1:0] second_seen_q;
  logic       [LQ_N-1:0] second_done_q;
  logic       [LQ_N-1:0] second_read;
  xlen_t      [LQ_N-1:0] held_q;
  word_addr_t [LQ_N-1:0] second_word_q;
  byte_mask_t [LQ_N-1:0] second_bytes_q;

  // --------------------------------------------------------------------------
  // Held first half and second word
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q        <= '0;
      second_seen_q <= '0;
      second_done_q <= '0;
    end else begin
      for (int entry = 0; entry < LQ_N; entry++) begin
        if (lq_split_alloc_i[entry]) begin
          half_q[entry]        <= 1'b0;
          second_seen_q[entry] <= 1'b0;
          second_done_q[entry] <= 1'b0;
        end else if (lq_split_wb_write_i[entry]) begin
          if (lq_split_wb_half_i[entry]) half_q[entry] <= 1'b1;
          if (lq_split_wb_second_i[entry] && lq_split_wb_pa_valid_i[entry]) begin
            second_seen_q[entry] <= 1'b1;
          end
          if (lq_split_wb_second_i[entry] && lq_split_wb_done_i[entry]) begin
            second_done_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      if (lq_split_wb_write_i[entry]) begin
        if (lq_split_wb_half_i[entry]) held_q[entry] <= lq_split_wb_held_i[entry];
        if (lq_split_wb_second_i[entry] && lq_split_wb_pa_valid_i[entry]) begin
          second_word_q[entry]  <= lq_split_wb_word_i[entry];
          second_bytes_q[entry] <= lq_split_wb_bytes_i[entry];
        end
      end
    end
  end

  assign split_lq_half_o = half_q;
  assign split_lq_held_o = held_q;

  // --------------------------------------------------------------------------
  // Squash matches the queue does not make itself
  // --------------------------------------------------------------------------

  // The queue compares an entry's first word with the store's first half.
  // The rest is here: the store's second half against the first word, and
  // both halves against the second word once the second half has read, by
  // its result or by the install of the fill it waits for.
  always_comb begin
    for (int entry = 0; entry < LQ_N; entry++) begin
      second_read[entry] = second_seen_q[entry] && (second_done_q[entry] || lq_split_fill_i[entry]);

      split_lq_inv_o[entry] = second_read[entry] && (
          (up_split_inv_u4_i.valid &&
           second_word_q[entry][WORD_ADDR_W-1:LINE_LO] == up_split_inv_u4_i.line) ||
          (up_split_lost_u4_i.valid &&
           second_word_q[entry][LINE_LO+:SET_W] == up_split_lost_u4_i.set));

      for (int port = 0; port < SP_N; port++) begin
        split_lq_viol_o[port][entry] = sp_split_viol_sm_i[port].valid && (
            (lq_split_word_i[entry] == sp_split_viol_sm_i[port].second_pa &&
             |(lq_split_bytes_i[entry] & sp_split_viol_sm_i[port].second_mask)) ||
            (second_read[entry] && second_word_q[entry] == sp_split_viol_sm_i[port].pa &&
             |(second_bytes_q[entry] & sp_split_viol_sm_i[port].mask)) ||
            (second_read[entry] && second_word_q[entry] == sp_split_viol_sm_i[port].second_pa &&
             |(second_bytes_q[entry] & sp_split_viol_sm_i[port].second_mask)));
      end
    end
  end

  // Only the addresses, masks and flags of the broadcasts are read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SP_N-1:0] unused_inputs;

  for (genvar port = 0; port < SP_N; port++) begin : g_unused
    assign unused_inputs[port] = ^{
            sp_split_viol_sm_i[port].sq, sp_split_viol_sm_i[port].lq_younger
        };
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
